rtl/flw_pkg.sv
rtl/eq/flw_eq_pkg.sv
rtl/eq/flw_eq_lms.sv
rtl/eq/flw_eq.sv
