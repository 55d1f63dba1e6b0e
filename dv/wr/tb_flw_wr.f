dv/wr/tb_flw_wr.sv
