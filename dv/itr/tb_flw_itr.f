dv/itr/tb_flw_itr.sv
