rtl/regs/flw_regs_pkg.sv
dv/eq/tb_flw_eq_lms.sv
