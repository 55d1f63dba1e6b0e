dv/common/tb_flw_ram_pair.sv
dv/common/tb_flw_ram.sv
