rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/sched/flw_sched_pkg.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/flw_ram_sp.sv
rtl/buf/flw_buf_merge.sv
rtl/buf/flw_buf.sv
rtl/sched/flw_sched_avg.sv
rtl/sched/flw_sched.sv
dv/sched/tb_flw_sched.sv
dv/sched/fv_flw_sched_props.sv
dv/sched/fv_flw_sched_bind.sv
dv/buf/fv_flw_buf_props.sv
dv/buf/fv_flw_buf_bind.sv
