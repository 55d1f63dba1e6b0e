// =============================================================================
// lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Shared packages: each unit reads only some of their constants and tables
lint_off -rule UNUSEDPARAM -file "*rtl/flw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/flw_code_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/flw_regs_pkg.sv"
// Latency constants that only the top level sums
lint_off -rule UNUSEDPARAM -file "*rtl/itr/flw_itr_pkg.sv" -match "*ITR_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*rtl/eq/flw_eq_pkg.sv" -match "*EQ_LATENCY*"

// flw_det only reads samples, so the write data of its sample port are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/buf/flw_buf.sv" -match "*i_det_sample_req*"
// Only the top bits of the zone frequency set the acquisition length
lint_off -rule UNUSEDSIGNAL -file "*rtl/sync/flw_sync.sv" -match "*i_zone_freq*"
// Reserved bits of SYNC_CFG
lint_off -rule UNUSEDSIGNAL -file "*rtl/sync/flw_sync_capture.sv" -match "*i_cfg*"
// The window store reads only the read and load fields of the schedule
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/flw_det_store.sv" -match "*i_sched*"
// The window module reads only the start, alpha and hold fields of the schedule
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/flw_det_window.sv" -match "*i_sched*"
// Each branch-metric unit reads only the constants of its own cost form
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/flw_det_bm.sv" -match "*i_param*"
// The trainer reads only the step sizes of the training configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/flw_det_train.sv" -match "*i_cfg*"

// The zone number of the configuration bundle is read inside the register
// file only, which selects the zone's own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/flw_top.sv" -match "*'cfg'[352:350]*"

// Acquisition-done and forced strobes are observed by the unit benches only
lint_off -rule PINCONNECTEMPTY -file "*rtl/flw_top.sv" -match "*'o_acq_done'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/flw_top.sv" -match "*'o_forced'*"
// Timing recovery has a detector path of its own and never reads the
// equalizer, so the equalizer's feedback samples go to the testbenches only
lint_off -rule PINCONNECTEMPTY -file "*rtl/flw_top.sv" -match "*'o_feedback'*"
// The sync unit takes the sector's target from the capture target, and the
// equalizer's target snapshot holds the same value
lint_off -rule PINCONNECTEMPTY -file "*rtl/flw_top.sv" -match "*'o_target_snap'*"
// The specification ignores APB protection
lint_off -rule UNUSEDSIGNAL -file "*rtl/flw_top.sv" -match "*i_pprot*"
// The scheduler takes only the tag and LBA of an announced fragment
lint_off -rule UNUSEDSIGNAL -file "*rtl/flw_top.sv" -match "*'announce_frag'*"

// The tiled size of each RAM is read from the elaborated design by the SRAM count
lint_off -rule UNUSEDPARAM -file "*rtl/common/flw_ram_*.sv" -match "*TILED_BITS*"
