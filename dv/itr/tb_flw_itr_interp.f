dv/itr/tb_flw_itr_interp.sv
