-f rtl/buf/flw_buf.f
dv/model/flw_avg_dpi_pkg.sv
dv/buf/fv_flw_buf_props.sv
dv/buf/fv_flw_buf_bind.sv
dv/buf/tb_flw_buf_route.sv
