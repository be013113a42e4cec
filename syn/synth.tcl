# =============================================================================
# synth.tcl : eu_top synthesis on ASAP7 with unit hierarchy kept
# =============================================================================

yosys -import

set out_dir  $::env(EU_SYNTH_DIR)
set libs     $::env(EU_SYNTH_LIBS)
set platform $::env(FLOW_HOME)/platforms/asap7

set top      [expr {[info exists ::env(EU_SYNTH_TOP)] ? $::env(EU_SYNTH_TOP) : "eu_top"}]
set units {job rd wr ct fft nci cfe cm thr pk det ang dar}

# Cells kept out, shared with the layout flow
set dont_use {}
set list [open syn/dont_use.txt]
foreach line [split [read $list] "\n"] {
  set pattern [string trim [lindex [split $line #] 0]]
  if {$pattern ne ""} {
    lappend dont_use $pattern
  }
}
close $list
if {$dont_use eq {}} {
  error "syn/dont_use.txt lists no cells"
}

# Clock period from the constraints
set sdc [open $::env(EU_SYNTH_SDC)]
regexp {set clk_period\s+([0-9.]+)} [read $sdc] -> period
close $sdc

set cell_libs [lsearch -all -inline -not -glob $libs */fake*]
set seq_lib [lsearch -inline -glob $cell_libs *_SEQ_*]
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# =============================================================================
# Read
# =============================================================================

read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS -D EU_ASAP7_MACROS --keep-hierarchy --ignore-assertions \
  -f rtl/eu.f --top $top
hierarchy -check -top $top

if {$top eq "eu_top"} {
  foreach unit $units {
    setattr -mod -set keep_hierarchy 1 "eu_${unit}\$eu_top.u_${unit}"
  }
}

# =============================================================================
# Generic synthesis
# =============================================================================

synth -top $top -flatten -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

# =============================================================================
# Mapping
# =============================================================================

techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero

# One mapping pass with sizing is used, because the stock flow's five
# resynthesis rounds take over 40 minutes on this design.
set script [open $out_dir/abc.script w]
puts $script "&get -n\n&st\n&dch\n&nf\n&put\nbuffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898"
close $constr

abc -script $out_dir/abc.script {*}$lib_args {*}$dont_use_args \
  -constr $out_dir/abc.constr -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Pass-through and constant ports stay assign statements, which OpenSTA reads.
# No buffers are inserted for them, because layout would remove them again.

# =============================================================================
# Checks and results
# =============================================================================

check -assert -mapped
tee -q -o $out_dir/stat.json stat -json
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
