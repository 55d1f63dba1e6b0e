dv/itr/tb_flw_itr_cordic.sv
