# =============================================================================
# sta.tcl : setup timing of the synthesized netlist
# =============================================================================

set path_count 10
set top [expr {[info exists ::env(EU_SYNTH_TOP)] ? $::env(EU_SYNTH_TOP) : "eu_top"}]
set units {u_job u_rd u_wr u_ct u_fft u_nci u_cfe u_cm u_thr u_pk u_det u_ang u_dar}
if {$top ne "eu_top"} {
  set units {}
}

# Slack kept for wires and clock skew in layout, 10% of the period
set margin_share 0.10

# The SIMPLE library has a timing group on an output pin, harmless here
suppress_msg 1212

foreach lib $::env(EU_SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EU_SYNTH_NETLIST)
link_design $top
read_sdc $::env(EU_SYNTH_SDC)

# Unit of a pin, from its top-level instance. A unit synthesized alone is
# flat, so every cell pin belongs to it.
proc pin_unit {pin} {
  global top units
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  if {$top ne "eu_top"} {
    return $top
  }
  set instance [string range $name 0 [expr {$slash - 1}]]
  if {[lsearch -exact $units $instance] < 0} {
    return glue
  }
  return $instance
}

# =============================================================================
# Summary
# =============================================================================

set period [get_property [get_clocks clk_i] period]
set margin [expr {round($margin_share * $period)}]
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set hold_wns [worst_slack -min]
puts [format "Setup margin %.0f ps (%.0f%% of the %.0f ps period, for wires and clock skew)" \
        $margin [expr {100 * $margin_share}] $period]
puts [format "Setup WNS %.1f ps, TNS %.1f ps" $wns $tns]
puts [format "Hold WNS %.1f ps (ideal clock, repaired in layout)" $hold_wns]

# =============================================================================
# Worst endpoint by unit
# =============================================================================

set worst [dict create]
set short [dict create]
set failing [dict create]
set under {}
foreach path [find_timing_paths -path_delay max -group_path_count 100000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set unit [pin_unit [get_property $path endpoint]]
  set slack [get_property $path slack]
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
  }
  foreach counter {short failing} {
    if {![dict exists [set $counter] $unit]} {
      dict set $counter $unit 0
    }
  }
  if {$slack < $margin} {
    dict incr short $unit
    lappend under [list $slack $unit [get_full_name [get_property $path startpoint]] \
                     [get_full_name [get_property $path endpoint]]]
  }
  if {$slack < 0} {
    dict incr failing $unit
  }
}

puts ""
puts [format "%-10s %12s %14s %10s" "End unit" "Slack (ps)" "Under margin" "Negative"]
foreach unit [lsort [dict keys $worst]] {
  puts [format "%-10s %12.1f %14d %10d" $unit [dict get $worst $unit] \
          [dict get $short $unit] [dict get $failing $unit]]
}

# =============================================================================
# Endpoints under the margin
# =============================================================================

puts ""
puts "Endpoints under the [format %.0f $margin] ps margin: [llength $under]"
if {[llength $under] > 0} {
  puts [format "%10s  %-8s %s" "Slack (ps)" "End unit" "Start point -> end point"]
}
foreach entry [lsort -real -index 0 $under] {
  lassign $entry slack unit start end
  puts [format "%10.1f  %-8s %s -> %s" $slack $unit $start $end]
}

# =============================================================================
# Worst paths
# =============================================================================

puts ""
puts "Worst $path_count paths"
puts [format "%10s  %-8s %-8s %s" "Slack (ps)" "From" "To" "Start point -> end point"]
foreach path [find_timing_paths -path_delay max -group_path_count $path_count \
                -endpoint_path_count 1 -sort_by_slack] {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts [format "%10.1f  %-8s %-8s %s -> %s" [get_property $path slack] \
          [pin_unit $start] [pin_unit $end] [get_full_name $start] [get_full_name $end]]
}

puts ""
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1

set failed 0
foreach unit $units {
  if {![dict exists $worst $unit]} {
    puts "FAIL: no timed endpoint in $unit"
    set failed 1
  }
}
if {$wns < $margin} {
  puts [format "FAIL: setup WNS %.1f ps is under the %.0f ps margin at a %.0f ps period" \
          $wns $margin $period]
  set failed 1
}
if {$failed} {
  exit 1
}
puts "PASS"
exit 0
