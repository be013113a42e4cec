# =============================================================================
# io_latency.tcl : port delays relative to the unit's clock tree
# =============================================================================

# In eu_top every unit's registers get the clock at the block's one insertion
# delay, while a unit laid out alone times its ports from the clock port.
# Once the unit's own tree exists, every port delay is made relative to the
# clock pin of the register with the median insertion delay, at each corner.
# Macro clock pins are left out, because the tree balances them against
# their internal clock delay.
proc eu_reference_pin {} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_property [get_cells -of_objects $pin] ref_name]
    set arrival [get_property $pin arrival_max_rise]
    if {[string match *_ASAP7_75t_* $cell] && $arrival ne ""} {
      lappend pins [list $arrival [get_full_name $pin]]
    }
  }
  if {[llength $pins] == 0} {
    error "io_latency.tcl: no register clock pin with an arrival"
  }
  set pins [lsort -real -index 0 $pins]
  return [lindex $pins [expr {[llength $pins] / 2}]]
}

proc eu_io_latency {} {
  set_propagated_clock [get_clocks clk_i]
  lassign [eu_reference_pin] arrival reference
  set file [file join [pwd] io_latency.sdc]
  write_sdc -no_timestamp $file
  set stream [open $file]
  set lines [split [read $stream] "\n"]
  close $stream

  # Each delay is set again without -add_delay, so it replaces its own
  set count 0
  foreach line $lines {
    if {![regexp {^set_(input|output)_delay } $line]} {
      continue
    }
    regsub { -reference_pin \[get_pins \{[^\}]*\}\]} $line {} line
    regsub { -add_delay} $line {} line
    regsub { -clock (\[get_clocks \{[^\}]*\}\])} $line \
      " -clock \\1 -reference_pin \[get_pins \{$reference\}\]" line
    eval $line
    incr count
  }
  if {$count == 0} {
    error "io_latency.tcl: no port delay found"
  }
  puts [format "Port delays relative to %s (%.1f ps at the worst corner): %d" \
          $reference $arrival $count]
}
