dv/common/tb_flw_fifo.sv
dv/common/fv_flw_fifo_props.sv
dv/common/fv_flw_fifo_bind.sv
