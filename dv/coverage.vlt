// =============================================================================
// coverage.vlt : benches built without line coverage
// =============================================================================

`verilator_config

// Only rtl/ is measured, and counting every block of the plant models and
// test sequences would slow each run. Their cover properties stay.
coverage_off -file "dv/*"
