dv/common/tb_flw_fifo.sv
