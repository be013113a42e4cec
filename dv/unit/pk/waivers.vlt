// =============================================================================
// waivers.vlt : Verilator waivers of the range-pass unit testbench
// =============================================================================

`verilator_config

// The read model class belongs to this testbench only.
lint_off -rule DECLFILENAME -file "*dv/unit/pk/tb_pkdet.sv" -match "*RdModel*"
