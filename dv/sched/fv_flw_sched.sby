# =============================================================================
# fv_flw_sched.sby : proofs of the scheduler properties
# =============================================================================

[tasks]
prove proof
prove8 proof
cover reach
cover8 reach

[options]
proof: mode prove
proof: depth 10
reach: mode cover
reach: depth 40
# The solver takes about eight minutes to give every signal of the 33-step
# lost-sector trace for a VCD, so cover8 keeps only its witness file
cover8: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FV_INVARIANTS --top fv_flw_sched flw_pkg.sv flw_sched_pkg.sv flw_sched_avg.sv flw_sched.sv fv_flw_sched_props.sv fv_flw_sched_bind.sv fv_flw_sched.sv
prove8: read_slang -D FORMAL -D FV_INVARIANTS -G QUEUE_DEPTH=8 --top fv_flw_sched flw_pkg.sv flw_sched_pkg.sv flw_sched_avg.sv flw_sched.sv fv_flw_sched_props.sv fv_flw_sched_bind.sv fv_flw_sched.sv
cover: read_slang -D FORMAL --top fv_flw_sched flw_pkg.sv flw_sched_pkg.sv flw_sched_avg.sv flw_sched.sv fv_flw_sched_props.sv fv_flw_sched_bind.sv fv_flw_sched.sv
cover8: read_slang -D FORMAL -G QUEUE_DEPTH=8 --top fv_flw_sched flw_pkg.sv flw_sched_pkg.sv flw_sched_avg.sv flw_sched.sv fv_flw_sched_props.sv fv_flw_sched_bind.sv fv_flw_sched.sv
prep -top fv_flw_sched

[files]
../../rtl/flw_pkg.sv
../../rtl/sched/flw_sched_pkg.sv
../../rtl/sched/flw_sched_avg.sv
../../rtl/sched/flw_sched.sv
fv_flw_sched_props.sv
fv_flw_sched_bind.sv
fv_flw_sched.sv
