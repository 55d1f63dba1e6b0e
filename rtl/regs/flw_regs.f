rtl/flw_pkg.sv
rtl/regs/flw_regs_pkg.sv
rtl/regs/flw_regs.sv
