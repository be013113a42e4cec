# =============================================================================
# hold_budget.tcl : resizer buffer budget for hold repair
# =============================================================================

# The unit SDC launches every input from the ideal clock, so each input to
# flop path needs about the clock insertion delay as hold padding. In units
# with SRAM macros that exceeds the resizer's default budget of 20 percent
# new buffers, so the budget is raised here. No constraint changes.
# EU_HOLD_BUFFERS (percent, 60 by default) is set per unit in syn/pnr.mk.
if { [info exists ::env(EU_HOLD_BUFFERS)] && $::env(EU_HOLD_BUFFERS) ne "" } {
  set ::eu_hold_buffers $::env(EU_HOLD_BUFFERS)
} else {
  set ::eu_hold_buffers 60
}

if { [info procs eu_repair_timing_base] eq "" } {
  rename repair_timing_helper eu_repair_timing_base
  proc repair_timing_helper { args } {
    eu_repair_timing_base {*}$args -max_buffer_percent $::eu_hold_buffers
  }
}
