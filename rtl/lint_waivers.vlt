// =============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// =============================================================================

`verilator_config

// =============================================================================
// Design
// =============================================================================

// The assertion macros use rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses rst_ni that way.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The package holds every shared constant and decoder. A unit uses only some
// of them, and the decoders read whole descriptor words of which some bits are
// reserved.
lint_off -rule UNUSEDPARAM -file "*rtl/eu_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/eu_pkg.sv"

// Every unit build compiles the shared math package, and most use only the log
// table or only the rounder.
lint_off -rule UNUSEDPARAM -file "*rtl/common/eu_math_pkg.sv"

// =============================================================================
// Testbench
// =============================================================================

// Reference models in clocked testbench processes update with blocking
// assignments on purpose, so the checks that follow in the same process see
// the new state.
lint_off -rule BLKSEQ -file "dv/*"
lint_off -rule BLKSEQ -file "*/dv/*"

// =============================================================================
// ASAP7 macro models
// =============================================================================

// The module names are the platform's macro names, and one file holds them all.
lint_off -rule DECLFILENAME -file "*syn/asap7_macros.sv"
