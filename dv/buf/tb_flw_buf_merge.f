-f rtl/buf/flw_buf.f
dv/model/flw_avg_dpi_pkg.sv
dv/buf/tb_flw_buf_merge.sv
