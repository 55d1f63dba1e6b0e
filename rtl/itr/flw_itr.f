rtl/flw_pkg.sv
rtl/itr/flw_itr_pkg.sv
rtl/itr/flw_farrow_pkg.sv
rtl/itr/flw_itr_phase.sv
rtl/itr/flw_itr_interp.sv
rtl/itr/flw_itr_ted.sv
rtl/itr/flw_itr_gearbox.sv
rtl/itr/flw_itr_cordic.sv
rtl/itr/flw_itr_acq.sv
rtl/itr/flw_itr.sv
