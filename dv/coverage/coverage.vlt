`verilator_config
// =============================================================================
// coverage.vlt : coverage instrumentation of the RTL only
// =============================================================================

// Line coverage of testbench code costs run time and is not reported
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "syn/*"
