// =============================================================================
// waivers.vlt : Verilator waivers of the angle unit testbench
// =============================================================================

`verilator_config

// Only the twiddle ROM of eu_fft is built here, so the constants of
// eu_fft_pkg that size its pipeline are unused.
lint_off -rule UNUSEDPARAM -file "*rtl/fft/eu_fft_pkg.sv"
