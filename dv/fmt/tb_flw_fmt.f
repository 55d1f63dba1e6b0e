dv/fmt/tb_flw_fmt.sv
dv/fmt/fv_flw_fmt_props.sv
dv/fmt/fv_flw_fmt_bind.sv
