# =============================================================================
# output_depth.tcl : logic levels in front of each output port
# =============================================================================

# Paths searched per output bit. The deepest of them is reported, which is
# the deepest path overall unless a deeper one is faster than all of these.
set path_count 100
set level_limit 4
set top $::env(EU_SYNTH_TOP)

suppress_msg 1212

foreach lib $::env(EU_SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(EU_SYNTH_NETLIST)
link_design $top
read_sdc $::env(EU_SYNTH_SDC)

# =============================================================================
# Deepest and slowest path of every output bit
# =============================================================================

# Levels count the gates on the path and cells count every cell output,
# buffers and inverters included. Mapping builds buffer chains on high fanout
# nets that layout rebuilds as trees, so only gates are held to the limit.
# Delay runs from the clock edge for a flop or macro start and from the input
# delay for an input port.
set ports [dict create]
foreach port [all_outputs] {
  set bit [get_full_name $port]
  regsub {\[[0-9]+\]$} $bit {} name
  set paths [find_timing_paths -to $port -path_delay max -group_path_count $path_count \
               -endpoint_path_count $path_count -unique_paths_to_endpoint]
  foreach path $paths {
    set points [get_property $path points]
    set first [get_property [lindex $points 0] pin]
    set launch 0.0
    set kind flop
    if {[get_property $first is_port]} {
      set launch [get_property [lindex $points 0] arrival]
      set kind input
    }
    set levels 0
    set cells 0
    foreach point [lrange $points 1 end] {
      set pin [get_property $point pin]
      if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
        incr cells
        set cell [get_property [get_cells -of_objects $pin] ref_name]
        if {![regexp {^(BUF|INV|HB)} $cell]} {
          incr levels
        }
      }
    }
    set delay [expr {[get_property [lindex $points end] arrival] - $launch}]
    set start "$kind [get_full_name $first]"
    if {![dict exists $ports $name]} {
      dict set ports $name [list -1 0 0.0 "" 0.0]
    }
    lassign [dict get $ports $name] best_levels best_cells best_delay best_start slowest
    if {$levels > $best_levels || ($levels == $best_levels && $delay > $best_delay)} {
      set best_levels $levels
      set best_cells $cells
      set best_delay $delay
      set best_start $start
    }
    if {$delay > $slowest} {
      set slowest $delay
    }
    dict set ports $name [list $best_levels $best_cells $best_delay $best_start $slowest]
  }
  if {![dict exists $ports $name]} {
    dict set ports $name [list -1 0 0.0 "constant or unconnected" 0.0]
  }
}

# =============================================================================
# Table
# =============================================================================

puts [format "%-8s %-20s %6s %5s %10s %10s  %s" Unit "Output port" Levels Cells "Delay (ps)" \
        "Worst (ps)" "Start of the deepest path"]
set flagged 0
foreach name [lsort [dict keys $ports]] {
  lassign [dict get $ports $name] levels cells delay start slowest
  set mark ""
  if {$levels > $level_limit && ![string match *ready* $name]} {
    set mark " *"
    incr flagged
  }
  puts [format "%-8s %-20s %6s %5s %10.1f %10.1f  %s%s" $top $name \
          [expr {$levels < 0 ? "-" : $levels}] [expr {$levels < 0 ? "-" : $cells}] $delay \
          $slowest $start $mark]
}
puts ""
puts "Outputs other than readies past $level_limit levels: $flagged"
exit 0
