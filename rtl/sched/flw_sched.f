rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/sched/flw_sched_pkg.sv
rtl/sched/flw_sched_avg.sv
rtl/sched/flw_sched.sv
