// =============================================================================
// lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Shared packages: each unit reads only some of their constants and tables
lint_off -rule UNUSEDPARAM -file "*rtl/flw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/flw_code_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/flw_regs_pkg.sv"
