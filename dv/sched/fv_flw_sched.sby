# =============================================================================
# fv_flw_sched.sby : bounded proofs of the scheduler properties
# =============================================================================

[tasks]
bmc
deep
cover

[options]
bmc: mode bmc
bmc: depth 14
deep: mode bmc
deep: depth 18
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_flw_sched flw_pkg.sv flw_sched_pkg.sv flw_sched.sv fv_flw_sched_props.sv fv_flw_sched_bind.sv fv_flw_sched.sv
prep -top fv_flw_sched

[files]
../../rtl/flw_pkg.sv
../../rtl/sched/flw_sched_pkg.sv
../../rtl/sched/flw_sched.sv
fv_flw_sched_props.sv
fv_flw_sched_bind.sv
fv_flw_sched.sv
