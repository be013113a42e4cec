# =============================================================================
# repair.tcl : unit settings for the resizer's timing repair
# =============================================================================

source [file join [file dirname [info script]] io_latency.tcl]

# EU_HOLD_BUFFERS (percent, 60 by default) is set per unit in syn/pnr.mk.
# The resizer's own default of 20 percent is too small for the hold padding
# of the units with SRAM macros.
if { [info exists ::env(EU_HOLD_BUFFERS)] && $::env(EU_HOLD_BUFFERS) ne "" } {
  set ::eu_hold_buffers $::env(EU_HOLD_BUFFERS)
} else {
  set ::eu_hold_buffers 60
}

# Each repair after the clock tree first moves the port delays onto the
# tree's median register clock pin
if { [info procs eu_repair_timing_base] eq "" } {
  rename repair_timing_helper eu_repair_timing_base
  proc repair_timing_helper { args } {
    eu_io_latency
    eu_repair_timing_base {*}$args -max_buffer_percent $::eu_hold_buffers
  }
}
