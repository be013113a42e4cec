# =============================================================================
# eu_unit.sdc : layout constraints of one unit at 425 MHz
# =============================================================================

# Time unit is ps, capacitance unit is fF. The period is 425 MHz, written as
# a number because the flow reads it from this line for synthesis.
set clk_period      2352.94
set clk_uncertainty 20
set clk_port        clk_i
set rst_port        rst_ni

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk_i -period $clk_period [get_ports $clk_port]
set_clock_uncertainty $clk_uncertainty [get_clocks clk_i]

# =============================================================================
# Port budgets
# =============================================================================

# eu_top is never laid out, so a path between two units is bounded only by
# these budgets. A sender's output is due at the period less the clock
# uncertainty and its output delay. With 5 percent of the period for eu_top's
# wires and the delay of any glue between the units, it must arrive no later
# than the receiver's input delay (make port_budget checks every
# connection). in_feed is 2.5 percent later than that so that readies can
# pass the window client's glue. Outputs need not hold past the clock edge,
# and inputs take that minimum, so hold padding falls on the receiver.
# out_next is for a part of eu_fft whose output is the next state of one of
# eu_fft's own registers. The delays count from the clock port until the
# unit's clock tree exists, and from then on from the clock pin of its median
# register (io_latency.tcl), because in eu_top the registers on both sides of
# a connection get the clock at the block's one insertion delay.
#   class      max     min
set unit_classes {
  in_reg    {0.30   0.0}
  in_late   {0.50   0.0}
  in_feed   {0.725  0.0}
  out_reg   {0.75   0.0}
  out_late  {0.55   0.0}
  out_feed  {0.35   0.0}
  out_next  {0.05   0.0}
}
set unit_wire_share 0.05

# The reset has no budget, because eu_top.sdc leaves it untimed until the
# reset tree exists. Each unit times its recovery from 30 percent.
set rst_max 0.30
set rst_min 0.05

# =============================================================================
# Port classes
# =============================================================================

# Every data port, by name without bit index, in exactly one class per
# module. Outputs behind logic or with a path from an input take out_late or
# out_feed, and their receivers an input class at least as late. The parts of
# eu_fft take eu_fft's class at its ports and the register classes at its own
# logic, which is laid out only in the reduced build.
set unit_ports {
  eu_job {
    in_reg    {ang_sat_i cpl_ack_err_i cpl_ack_valid_i cpl_beat_ready_i
               desc_cmd_ready_i desc_data_i desc_data_valid_i desc_rsv_i
               desc_rsv_valid_i dropped_i fft_in_fire_i fft_sat_i nci_sat_i
               overflow_i rd_err_i rd_err_valid_i rd_idle_i rec_count_i
               rng_done_i win_done_i wr_err_i wr_err_valid_i}
    in_late   {ang_busy_i cpl_cmd_ready_i dcfar_stall_i paddr_i penable_i
               pprot_i psel_i pstrb_i pwdata_i pwrite_i wr_idle_i}
    in_feed   {dop_done_i units_idle_i}
    out_reg   {ang_start_o cfg_o cpl_beat_valid_o cpl_cmd_o cpl_cmd_valid_o
               desc_cmd_o desc_cmd_valid_o desc_rsv_ready_o dop_start_o flush_o
               irq_o job_start_o loan_o prdata_o pready_o pslverr_o
               range_pass_o rng_start_o win_start_o}
    out_late  {cpl_beat_o}
  }
  eu_rd {
    in_reg    {flush_i}
    in_late   {arready_i rdata_i rid_i rlast_i rresp_i rvalid_i}
    in_feed   {cmd_i cmd_valid_i rsv_ready_i}
    out_reg   {araddr_o arburst_o arcache_o arid_o arlen_o arlock_o arprot_o
               arqos_o arregion_o arsize_o arvalid_o cmd_ready_o data_o
               data_valid_o err_o err_valid_o idle_o rready_o rsv_o rsv_valid_o}
  }
  eu_wr {
    in_reg    {flush_i}
    in_late   {awready_i beat_valid_i bid_i bresp_i bvalid_i cmd_i cmd_valid_i
               wready_i}
    in_feed   {beat_i}
    out_reg   {ack_err_o ack_valid_o awaddr_o awburst_o awcache_o awid_o
               awlen_o awlock_o awprot_o awqos_o awregion_o awsize_o awvalid_o
               beat_ready_o bready_o err_o err_valid_o idle_o wdata_o wlast_o
               wstrb_o wvalid_o}
    out_late  {cmd_ready_o}
  }
  eu_ct {
    in_reg    {cfg_i cmd_ready_i data_i data_valid_i flush_i rsv_i rsv_valid_i
               start_i}
    in_late   {out_ready_i}
    out_reg   {busy_o cmd_valid_o out_o out_valid_o}
    out_late  {cmd_o}
    out_feed  {rsv_ready_o}
  }
  eu_fft {
    in_reg    {cfg_i dc_ack_err_i dc_ack_valid_i dc_beat_ready_i flush_i in_i
               in_valid_i job_start_i win_data_i win_rsv_i win_start_i}
    in_late   {dc_cmd_ready_i out_ready_i win_cmd_ready_i win_data_valid_i
               win_rsv_valid_i}
    out_reg   {busy_o dc_beat_o dc_beat_valid_o dc_cmd_o dc_cmd_valid_o
               in_fire_o out_o out_valid_o sat_count_o win_cmd_o
               win_cmd_valid_o win_done_o}
    out_late  {in_ready_o win_rsv_ready_o}
  }
  eu_nci {
    in_reg    {cfg_i dec_valid_i flush_i in_i in_valid_i job_start_i loan_i
               loan_req_i pm_ack_err_i start_i}
    in_late   {dec_i pm_ack_valid_i pm_beat_ready_i}
    in_feed   {cfe_ready_i pm_cmd_ready_i}
    out_reg   {busy_o cfe_o cfe_valid_o dec_ready_o loan_rdata_o pm_beat_o
               pm_beat_valid_o pm_cmd_o pm_cmd_valid_o sat_count_o}
    out_late  {in_ready_o stall_o}
    out_feed  {done_o}
  }
  eu_cfe {
    in_reg    {cfg_i flush_i range_pass_i}
    in_late   {in_i in_valid_i out_ready_i}
    out_reg   {busy_o out_o out_valid_o}
    out_late  {in_ready_o}
  }
  eu_cm {
    in_reg    {bank_rdata_i cell_i cell_ready_i cell_valid_i cfg_i flush_i
               range_pass_i rd_data_i rd_rsv_i start_i wr_ack_err_i
               wr_bank_rdata_i}
    in_late   {rd_cmd_ready_i rd_data_valid_i rd_grant_i rd_rsv_valid_i
               wr_ack_valid_i wr_beat_ready_i}
    in_feed   {wr_cmd_ready_i}
    out_reg   {bank_req_o busy_o cell_o cell_valid_o wr_bank_req_o wr_beat_o
               wr_beat_valid_o wr_cmd_o wr_cmd_valid_o}
    out_late  {cell_ready_o rd_cmd_o}
    out_feed  {rd_cmd_valid_o rd_rsv_ready_o}
  }
  eu_thr {
    in_reg    {cand_ready_i cfg_i dec_ready_i flush_i in_i in_valid_i
               range_pass_i}
    out_reg   {busy_o cand_valid_o dec_valid_o in_ready_o}
    out_late  {cand_o dec_o}
  }
  eu_pk {
    in_reg    {cand_valid_i cfg_i cmd_ready_i data_i data_valid_i det_ready_i
               flush_i rsv_i rsv_valid_i start_i}
    in_late   {cand_i}
    in_feed   {cfe_ready_i}
    out_reg   {busy_o cand_ready_o cfe_o cfe_valid_o det_o det_valid_o
               rsv_ready_o}
    out_late  {cmd_o cmd_valid_o}
  }
  eu_det {
    in_reg    {cfg_i cmd_ready_i dar_cmd_valid_i dar_req_ready_i dar_res_i
               dar_res_valid_i data_i data_valid_i det_i det_valid_i flush_i
               hold_rdata_i job_start_i loan_i res_i res_valid_i rsv_i
               rsv_valid_i start_i wr_ack_err_i wr_ack_valid_i wr_beat_ready_i}
    in_late   {dar_cmd_i smp_ready_i wr_cmd_ready_i}
    out_reg   {busy_o dar_req_o dar_req_valid_o det_ready_o done_o dropped_o
               hold_req_o overflow_o rec_count_o wr_cmd_o}
    out_late  {dar_cmd_ready_o dar_data_o dar_data_valid_o dar_res_ready_o
               res_ready_o smp_valid_o wr_beat_valid_o wr_cmd_valid_o}
    out_feed  {cmd_o cmd_valid_o rsv_ready_o smp_o wr_beat_o}
  }
  eu_ang {
    in_reg    {bank_rdata_i cfg_i flush_i job_start_i loan_i start_i tbl_data_i
               tbl_rsv_i}
    in_late   {res_ready_i smp_valid_i tbl_cmd_ready_i tbl_data_valid_i
               tbl_rsv_valid_i}
    in_feed   {smp_i}
    out_reg   {bank_req_o res_o res_valid_o sat_count_o tbl_cmd_valid_o}
    out_late  {busy_o smp_ready_o tbl_cmd_o tbl_rsv_ready_o}
  }
  eu_dar {
    in_reg    {cfg_i flush_i req_i req_valid_i start_i}
    in_late   {cmd_ready_i data_i data_valid_i res_ready_i}
    out_reg   {busy_o cmd_valid_o req_ready_o res_o res_valid_o}
    out_late  {cmd_o}
  }
  eu_fft_window {
    in_reg    {cmd_ready_i data_i en_i fft_log2_i flush_i in0_i in1_i rsv_i
               time_i win_base_i win_start_i}
    in_late   {data_valid_i rsv_valid_i}
    out_reg   {busy_o cmd_valid_o out0_o out1_o sat_o win_done_o}
    out_late  {cmd_o rsv_ready_o}
  }
  eu_fft_bfly {
    in_reg    {en_i halve_i in0_i time_i}
    in_late   {in1_i}
    out_reg   {out0_o out1_o sat_o}
  }
  eu_fft_commutator {
    in_reg    {en_i in0_i in1_i swap_i}
    out_reg   {out0_o}
    out_late  {out1_o}
  }
  eu_fft_dcw {
    in_reg    {ack_valid_i beat_ready_i dc_base_i dc_bfp_i dc_chan_stride_i
               dc_range_stride_i fft_log2_i flush_i job_start_i k_i next_k_i
               range_start_i tag_i take_i x0_i x1_i}
    in_late   {cmd_ready_i}
    out_reg   {beat_o beat_valid_o busy_o cmd_o cmd_valid_o room_o}
    out_next  {busy_next_o}
  }
  eu_cfe_list {
    in_reg    {base_i enter_lag_i enter_lead_i last_i pair_i refill_i update_i}
    out_reg   {filled_o rank_o value_o}
    out_feed  {enter_lag_rank_o enter_lead_rank_o leave_lag_rank_o
               leave_lead_rank_o stay_rank_o staying_o}
  }
}

# =============================================================================
# Port delays
# =============================================================================

# A module synthesized inside eu_top is named like eu_rd$eu_top.u_rd
set unit_design [regsub {\$.*} [current_design] {}]
if {![dict exists $unit_ports $unit_design]} {
  error "eu_unit.sdc: no port classes for $unit_design"
}

# Data ports by name, bits gathered
set unit_port_bits [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$name ne $clk_port && $name ne $rst_port} {
    dict lappend unit_port_bits $name $port
  }
}

# A listed port that does not exist, a port listed twice or in a class of
# the other direction, and a port left out are all errors.
set unit_port_class [dict create]
dict for {class names} [dict get $unit_ports $unit_design] {
  if {![dict exists $unit_classes $class]} {
    error "eu_unit.sdc: unknown class $class for $unit_design"
  }
  set direction [expr {[string match in_* $class] ? "input" : "output"}]
  foreach name $names {
    if {![dict exists $unit_port_bits $name]} {
      error "eu_unit.sdc: $unit_design has no port $name (class $class)"
    }
    if {[dict exists $unit_port_class $name]} {
      error "eu_unit.sdc: $name of $unit_design is listed twice"
    }
    foreach port [dict get $unit_port_bits $name] {
      if {[get_property $port direction] ne $direction} {
        error "eu_unit.sdc: $name of $unit_design is not an $direction (class $class)"
      }
    }
    dict set unit_port_class $name $class
  }
}
set unlisted {}
foreach name [dict keys $unit_port_bits] {
  if {![dict exists $unit_port_class $name]} {
    lappend unlisted $name
  }
}
if {[llength $unlisted] > 0} {
  error "eu_unit.sdc: no class for [join [lsort $unlisted] {, }] of $unit_design"
}

dict for {name class} $unit_port_class {
  lassign [dict get $unit_classes $class] max_share min_share
  set ports [dict get $unit_port_bits $name]
  if {[string match in_* $class]} {
    set_input_delay -max [expr {$max_share * $clk_period}] -clock clk_i $ports
    set_input_delay -min [expr {$min_share * $clk_period}] -clock clk_i $ports
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
  } else {
    set_output_delay -max [expr {$max_share * $clk_period}] -clock clk_i $ports
    set_output_delay -min [expr {$min_share * $clk_period}] -clock clk_i $ports
    set_load 4 $ports
  }
}

set rst_ports [get_ports -quiet $rst_port]
if {[llength $rst_ports] > 0} {
  set_input_delay -max [expr {$rst_max * $clk_period}] -clock clk_i $rst_ports
  set_input_delay -min [expr {$rst_min * $clk_period}] -clock clk_i $rst_ports
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $rst_ports
}
