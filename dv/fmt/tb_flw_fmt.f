dv/fmt/tb_flw_fmt.sv
