dv/common/tb_flw_ram.sv
