// =============================================================================
// tb_ang_eng.vlt : Verilator waivers of the angle engine test
// =============================================================================

`verilator_config

// The engine test builds the FFT and angle packages without the Doppler FFT
// and the angle input path, which alone use some of their constants.
lint_off -rule UNUSEDPARAM -file "*rtl/fft/eu_fft_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ang/eu_ang_pkg.sv"
