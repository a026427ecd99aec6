`verilator_config
// =============================================================================
// coverage.vlt : coverage instrumentation limited to the RTL
// =============================================================================

// Testbenches, models, checkers and probes carry no line coverage
coverage_off -file "*dv/*"
coverage_off -file "*rtl/*_checker.sv"
coverage_off -file "*rtl/*_bind.sv"
coverage_off -file "*rtl/*/arn_*_probe*.sv"
coverage_off -file "*rtl/*/arn_probe_pkg.sv"
