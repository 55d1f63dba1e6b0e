-f rtl/buf/flw_buf.f
dv/buf/tb_flw_buf_merge.sv
