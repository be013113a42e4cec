# =============================================================================
# port_budget.tcl : unit port budgets across eu_top
# =============================================================================

suppress_msg 1212

set unit_sdc $::env(EU_UNIT_SDC)
set top_sdc  $::env(EU_TOP_SDC)
set netlist  $::env(EU_BUDGET_NETLIST)
set work_dir $::env(EU_BUDGET_DIR)
set failures {}

foreach lib $::env(EU_SYNTH_LIBS) {
  read_liberty $lib
}

proc fail {text} {
  global failures
  lappend failures $text
  puts "FAIL: $text"
}

proc bus_of {name} {
  return [regsub {\[[0-9]+\]$} $name {}]
}

# Gates on a path, buffers and inverters left out as in output_depth.tcl
proc path_levels {path} {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      set cell [get_property [get_cells -of_objects $pin] ref_name]
      if {![regexp {^(BUF|INV|HB)} $cell]} {
        incr levels
      }
    }
  }
  return $levels
}

proc path_arrival {path} {
  return [get_property [lindex [get_property $path points] end] arrival]
}

# =============================================================================
# Unit SDC on every layout leaf
# =============================================================================

# Each leaf is read with its ports only, as the flow elaborates it. The SDC
# must load, and the constraints it leaves must give every data port a
# maximum and a minimum delay.
puts "Unit SDC on the layout leaves"
puts [format "%-20s %-18s %6s  %s" Leaf Module Ports Result]
set leaf_count 0
foreach entry $::env(EU_BUDGET_LEAVES) {
  lassign [split $entry :] leaf module
  incr leaf_count
  read_verilog $work_dir/$leaf.v
  link_design $module
  if {[catch {read_sdc $unit_sdc} message]} {
    puts [format "%-20s %-18s %6s  %s" $leaf $module - FAIL]
    fail "$leaf: $message"
    continue
  }
  write_sdc $work_dir/$leaf.sdc
  set delays [dict create]
  set written [open $work_dir/$leaf.sdc]
  foreach line [split [read $written] "\n"] {
    if {[regexp {^set_(input|output)_delay .* -(max|min) .*\[get_ports \{(.*)\}\]} $line \
           -> direction kind names]} {
      foreach name $names {
        dict set delays $name $direction-$kind 1
      }
    }
  }
  close $written
  set ports 0
  set missing {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {$name eq "clk_i"} {
      continue
    }
    incr ports
    set direction [get_property $port direction]
    foreach kind {max min} {
      if {![dict exists $delays $name $direction-$kind]} {
        lappend missing "$name ($kind)"
      }
    }
  }
  if {[llength $missing] > 0} {
    puts [format "%-20s %-18s %6d  %s" $leaf $module $ports FAIL]
    fail "$leaf: no delay on [join [lrange $missing 0 9] {, }]"
  } else {
    puts [format "%-20s %-18s %6d  %s" $leaf $module $ports PASS]
  }
}
if {$leaf_count == 0} {
  fail "no layout leaves given"
}

# =============================================================================
# Unit budgets and outputs past them
# =============================================================================

# Units are the hierarchical instances of eu_top in the make synth netlist
read_verilog $netlist
link_design eu_top
set units [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    dict set units [get_full_name $cell] [get_property $cell ref_name]
  }
}
if {[dict size $units] == 0} {
  fail "no unit instances in $netlist"
}

# Each unit is timed alone with the unit SDC, as in its layout. An output or
# input with negative slack here would fail the layout, which only adds
# wires and the clock tree, so it fails the check.
set budget [dict create]
set late_ports {}
foreach instance [lsort [dict keys $units]] {
  set module [dict get $units $instance]
  read_verilog $netlist
  link_design $module
  if {[catch {read_sdc $unit_sdc} message]} {
    fail "$instance: $message"
    continue
  }
  set period $clk_period
  set uncertainty $clk_uncertainty
  set wire [expr {$unit_wire_share * $clk_period}]
  dict for {name class} $unit_port_class {
    lassign [dict get $unit_classes $class] max_share min_share
    dict set budget $instance $name [list $class [expr {$max_share * $period}] \
                                       [expr {$min_share * $period}]]
  }

  set worst [dict create]
  foreach port [all_outputs] {
    set path [lindex [find_timing_paths -to $port -path_delay max] 0]
    if {$path eq "" || [get_property $path slack] >= 0} {
      continue
    }
    set name [bus_of [get_full_name $port]]
    set arrival [path_arrival $path]
    if {![dict exists $worst out $name] || $arrival > [lindex [dict get $worst out $name] 0]} {
      dict set worst out $name [list $arrival [path_levels $path] \
                                  [get_full_name [get_property $path startpoint]]]
    }
  }
  foreach port [all_inputs] {
    if {[get_full_name $port] in {clk_i rst_ni}} {
      continue
    }
    # Paths to outputs are reported with the outputs
    set path ""
    foreach candidate [find_timing_paths -from $port -path_delay max -slack_max 0 \
                         -group_path_count 20 -endpoint_path_count 1] {
      if {![get_property [get_property $candidate endpoint] is_port]} {
        set path $candidate
        break
      }
    }
    if {$path eq ""} {
      continue
    }
    set name [bus_of [get_full_name $port]]
    set slack [get_property $path slack]
    if {![dict exists $worst in $name] || $slack < [lindex [dict get $worst in $name] 0]} {
      dict set worst in $name [list $slack [path_levels $path] \
                                 [get_full_name [get_property $path endpoint]]]
    }
  }
  foreach direction {out in} {
    if {![dict exists $worst $direction]} {
      continue
    }
    dict for {name entry} [dict get $worst $direction] {
      lappend late_ports [list $instance $direction $name {*}$entry]
    }
  }
}

puts ""
puts "Unit outputs later than their budget in the make synth netlist"
puts [format "%-7s %-18s %-9s %11s %12s %7s  %s" Unit Output Class "Budget (ps)" \
        "Arrival (ps)" Levels "Start point"]
set late_outputs 0
foreach entry $late_ports {
  lassign $entry instance direction name arrival levels start
  if {$direction ne "out"} {
    continue
  }
  incr late_outputs
  lassign [dict get $budget $instance $name] class max_delay
  puts [format "%-7s %-18s %-9s %11.1f %12.1f %7d  %s" $instance $name $class \
          [expr {$period - $uncertainty - $max_delay}] $arrival $levels $start]
}
puts "Outputs later than their budget: $late_outputs"
if {$late_outputs > 0} {
  fail "$late_outputs unit outputs are later than their budget"
}

puts ""
puts "Unit inputs whose paths to registers do not fit after their budget"
puts [format "%-7s %-18s %-9s %11s %11s %7s  %s" Unit Input Class "Budget (ps)" \
        "Slack (ps)" Levels "End point"]
set late_inputs 0
foreach entry $late_ports {
  lassign $entry instance direction name slack levels end
  if {$direction ne "in"} {
    continue
  }
  incr late_inputs
  lassign [dict get $budget $instance $name] class max_delay
  puts [format "%-7s %-18s %-9s %11.1f %11.1f %7d  %s" $instance $name $class $max_delay \
          $slack $levels $end]
}
puts "Inputs past their budget: $late_inputs"
if {$late_inputs > 0} {
  fail "$late_inputs unit inputs do not reach their registers within their budget"
}

# =============================================================================
# Connections in eu_top
# =============================================================================

read_verilog $netlist
link_design eu_top
read_sdc $top_sdc
set top_input_max  $input_max
set top_input_min  $input_min
set top_output_max $output_max
set top_period     [get_property [get_clocks clk_i] period]

# A net's drivers: unit output pins, glue cell outputs and eu_top's inputs
proc net_drivers {net} {
  set drivers {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      lappend drivers [list unit $pin]
    } else {
      lappend drivers [list glue $pin]
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "input"} {
      lappend drivers [list port $port]
    }
  }
  return $drivers
}

proc is_register {cell} {
  return [regexp {^(DFF|SDF|ASYNC|DHL|DLL|ICG)} [get_property $cell ref_name]]
}

# Sources behind a glue cell output, through combinational glue only
proc glue_sources {pin} {
  set cell [get_cells -of_objects $pin]
  if {[is_register $cell]} {
    return [list [list reg $pin]]
  }
  if {[regexp {^TIE} [get_property $cell ref_name]]} {
    return {}
  }
  set sources {}
  foreach input [get_pins -of_objects $cell -filter "direction==input"] {
    foreach driver [net_drivers [get_nets -of_objects $input]] {
      lassign $driver kind object
      if {$kind eq "glue"} {
        lappend sources {*}[glue_sources $object]
      } else {
        lappend sources $driver
      }
    }
  }
  return $sources
}

# Sinks: unit input pins, eu_top's outputs and the data pins of glue registers
set connections {}
set skipped 0
set glue_drivers [dict create]
foreach net [get_nets *] {
  set sinks {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      if {[bus_of [get_name $pin]] in {clk_i rst_ni}} {
        incr skipped
        continue
      }
      lappend sinks [list unit $pin]
    } elseif {[is_register [get_cells -of_objects $pin]] && [get_name $pin] eq "D"} {
      lappend sinks [list reg $pin]
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "output"} {
      lappend sinks [list port $port]
    }
  }
  if {[llength $sinks] == 0} {
    continue
  }
  foreach driver [net_drivers $net] {
    lassign $driver kind object
    if {$kind eq "glue"} {
      set sources [glue_sources $object]
      dict set glue_drivers [get_full_name $object] 1
    } else {
      set sources [list $driver]
      set object ""
    }
    foreach source $sources {
      foreach sink $sinks {
        lappend connections [list $sink $source $object]
      }
    }
  }
}

set connections [lsort -unique $connections]

# Glue drivers become end points, so that the delay through the glue can be
# read from the path into them.
foreach name [dict keys $glue_drivers] {
  set_output_delay 0 -clock clk_i [get_pins $name]
}

proc glue_delay {source driver} {
  lassign $source kind object
  set name [get_full_name $object]
  if {$kind eq "port"} {
    set path [lindex [find_timing_paths -from $object -to [get_pins $driver] -path_delay max] 0]
  } else {
    set path [lindex [find_timing_paths -through $object -to [get_pins $driver] \
                        -path_delay max] 0]
  }
  if {$path eq ""} {
    return ""
  }
  set start 0.0
  set prefix "[lindex [split $name /] 0]/"
  foreach point [get_property $path points] {
    set point_name [get_full_name [get_property $point pin]]
    if {($kind eq "unit" && [string first $prefix $point_name] == 0) || $point_name eq $name} {
      set start [get_property $point arrival]
    }
  }
  if {$kind eq "reg"} {
    set start 0.0
  }
  return [expr {[path_arrival $path] - $start}]
}

# Budget of a unit pin: class, maximum and minimum delay
proc pin_budget {pin} {
  global budget
  set name [get_full_name $pin]
  set instance [lindex [split $name /] 0]
  set port [bus_of [join [lrange [split $name /] 1 end] /]]
  if {![dict exists $budget $instance $port]} {
    return ""
  }
  return [dict get $budget $instance $port]
}

# A sender's output is due at the period less the clock uncertainty and its
# output delay. With the wire allowance and any glue delay it must arrive no
# later than the receiver assumes, and it must not change before the
# receiver's minimum input delay. eu_top's own register is left out of the
# minimum check, because its hold would be repaired where eu_top is laid out.
set checked 0
set margins {}
set untimed {}
set violations {}
set delays [dict create]
foreach connection $connections {
  lassign $connection sink source driver
  lassign $sink sink_kind sink_object
  lassign $source source_kind source_object
  set sink_name [get_full_name $sink_object]
  set source_name [get_full_name $source_object]

  set glue 0.0
  if {$driver ne ""} {
    set key "$source_name $driver"
    if {![dict exists $delays $key]} {
      dict set delays $key [glue_delay $source $driver]
    }
    set glue [dict get $delays $key]
    if {$glue eq ""} {
      lappend untimed "$source_name -> $sink_name"
      continue
    }
  }

  switch $source_kind {
    unit {
      set entry [pin_budget $source_object]
      if {$entry eq ""} {
        fail "no class for $source_name"
        continue
      }
      lassign $entry source_class max_delay min_delay
      set due [expr {$period - $uncertainty - $max_delay}]
      set earliest [expr {-$min_delay}]
    }
    port {
      set source_class "eu_top"
      set due $top_input_max
      set earliest $top_input_min
    }
    reg {
      set source_class "glue"
      set due 0.0
      set earliest ""
    }
  }

  switch $sink_kind {
    unit {
      set entry [pin_budget $sink_object]
      if {$entry eq ""} {
        fail "no class for $sink_name"
        continue
      }
      lassign $entry sink_class arrival assumed_min
    }
    port {
      set sink_class "eu_top"
      set arrival [expr {$top_period - $top_output_max}]
      set assumed_min ""
    }
    reg {
      set sink_class "glue"
      set path [lindex [find_timing_paths -to $sink_object -path_delay max] 0]
      set arrival [expr {[path_arrival $path] + [get_property $path slack] - $uncertainty}]
      set assumed_min ""
    }
  }

  incr checked
  set margin [expr {$arrival - ($due + $wire + $glue)}]
  if {$driver ne ""} {
    lappend margins [list $margin $sink_name $source_name]
  }
  if {$margin < 0} {
    lappend violations [list $margin $sink_name $sink_class $source_name $source_class \
                          $due $glue $arrival "maximum"]
  }
  if {$assumed_min ne "" && $earliest ne "" && $earliest < $assumed_min - 0.01} {
    lappend violations [list [expr {$earliest - $assumed_min}] $sink_name $sink_class \
                          $source_name $source_class $earliest 0.0 $assumed_min "minimum"]
  }
}

# Tightest connections through glue, one line per port pair
set tightest [dict create]
foreach entry [lsort -real -index 0 $margins] {
  lassign $entry margin sink source
  set key "[bus_of $sink] [bus_of $source]"
  if {![dict exists $tightest $key] && [dict size $tightest] < 10} {
    dict set tightest $key $margin
  }
}
puts ""
puts "Tightest connections through eu_top's glue"
puts [format "%-26s %-26s %9s" Receiver Sender "Margin (ps)"]
dict for {key margin} $tightest {
  lassign $key sink source
  puts [format "%-26s %-26s %9.1f" $sink $source $margin]
}

puts ""
puts [format "Connections checked: %d, wire allowance %.1f ps, clock and reset pins left out: %d" \
        $checked $wire $skipped]
if {$checked == 0} {
  fail "no connection between units found in $netlist"
}
if {[llength $untimed] > 0} {
  puts "Glue paths disabled by constants, not checked: [llength $untimed]"
  foreach entry [lrange [lsort $untimed] 0 9] {
    puts "  $entry"
  }
}

# One line per receiving port and sending port
set reported [dict create]
foreach entry [lsort -real -index 0 $violations] {
  lassign $entry margin sink sink_class source source_class due glue arrival kind
  set key "[bus_of $sink] [bus_of $source] $kind"
  if {[dict exists $reported $key]} {
    continue
  }
  dict set reported $key 1
  if {[dict size $reported] == 1} {
    puts [format "%-26s %-9s %-26s %-9s %9s %8s %9s %9s %s" Receiver Class Sender Class \
            "Due (ps)" "Glue" "Assumed" "Margin" Check]
  }
  puts [format "%-26s %-9s %-26s %-9s %9.1f %8.1f %9.1f %9.1f %s" [bus_of $sink] $sink_class \
          [bus_of $source] $source_class $due $glue $arrival $margin $kind]
}
if {[llength $violations] > 0} {
  fail "[dict size $reported] port pairs do not add up within the period"
}

puts ""
if {[llength $failures] > 0} {
  puts "FAIL: [llength $failures] problems"
  exit 1
}
puts "PASS"
exit 0
