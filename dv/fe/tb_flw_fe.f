dv/fe/tb_flw_fe.sv
