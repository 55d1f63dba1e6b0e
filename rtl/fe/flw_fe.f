rtl/flw_pkg.sv
rtl/regs/flw_regs_pkg.sv
rtl/fe/flw_fe_pkg.sv
rtl/fe/flw_fe.sv
