`verilator_config
// =============================================================================
// coverage.vlt : coverage points in the RTL only
// =============================================================================

coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
