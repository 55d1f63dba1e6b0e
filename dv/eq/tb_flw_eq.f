dv/eq/tb_flw_eq.sv
