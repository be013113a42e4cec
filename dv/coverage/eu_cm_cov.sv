// =============================================================================
// eu_cm_cov.sv : clutter-map queue, writer, error and abort cover points
// =============================================================================

// Covergroups declare members that Verilator reports as unused
/* verilator lint_off UNUSEDSIGNAL */
module eu_cm_cov
  import eu_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       start_i,
    input logic [1:0] comb_i,
    input logic       init_i,
    input logic [4:0] phase_i,
    input logic       queue_busy_i,
    input logic       upd_busy_i,
    input logic       writer_busy_i,
    input logic       rd_err_i,
    input logic       rd_data_i,
    input logic       wr_err_i,
    input logic       wr_ack_i,
    input logic       wr_ack_expected_i,
    input logic       queue_refused_i,
    input logic       queue_nearly_full_i,
    input logic       queue_dry_i,
    input logic       queue_meet_first_i,
    input logic       queue_meet_second_i,
    input logic       queue_meet_half_i,
    input logic       queue_held_with_beat_i,
    input logic       wr_read_wanted_i,
    input logic       wr_read_two_i,
    input logic       wr_clash_first_i,
    input logic       wr_clash_second_i,
    input logic       wr_cmd_held_i,
    input logic       wr_beat_held_i,
    input logic       wr_words_held_i,
    input logic       cell_waits_room_i,
    input logic       fill_first_high_i,
    input logic       fill_last_low_i,
    input logic       odd_start_i,
    input logic       row_shares_beat_i,
    input logic       read_half_beat_i
);

  // Map job phases, in the order of the bind's phase vector
  localparam int unsigned PhIdle = 0;
  localparam int unsigned PhFirst = 1;
  localparam int unsigned PhUpdate = 2;
  localparam int unsigned PhHold = 3;
  localparam int unsigned PhWait = 4;

  logic wr_yield;

  assign wr_yield = wr_read_wanted_i && (wr_clash_first_i || wr_clash_second_i);

  `define EU_CM_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================

  // Full counts a reservation refused while the banks have less than one
  // burst of words free, so credits reserved for data in flight do not count
  `EU_CM_COVER(cov_queue_full, queue_refused_i && queue_nearly_full_i)
  `EU_CM_COVER(cov_queue_empty, queue_dry_i && phase_i[PhUpdate])

  // A bank read and an arriving word on one pair. Two words of one beat are
  // never on one pair, and eu_cm_queue asserts that a held word and a new one
  // never are.
  `EU_CM_COVER(cov_queue_meet_first, queue_meet_first_i)
  `EU_CM_COVER(cov_queue_meet_second, queue_meet_second_i)
  `EU_CM_COVER(cov_queue_meet_half, queue_meet_half_i)
  `EU_CM_COVER(cov_queue_held_with_beat, queue_held_with_beat_i)

  // ===========================================================================
  // Writer banks and eu_wr back-pressure
  // ===========================================================================

  `EU_CM_COVER(cov_wr_meet_first, wr_read_wanted_i && wr_read_two_i && wr_clash_first_i)
  `EU_CM_COVER(cov_wr_meet_second, wr_read_wanted_i && wr_read_two_i && wr_clash_second_i)
  `EU_CM_COVER(cov_wr_meet_half, wr_read_wanted_i && !wr_read_two_i && wr_clash_first_i)
  `EU_CM_COVER(cov_wr_yield_twice, wr_yield && $past(wr_yield))

  `EU_CM_COVER(cov_wr_cmd_held, wr_cmd_held_i && wr_words_held_i)
  `EU_CM_COVER(cov_wr_beat_held, wr_beat_held_i && wr_words_held_i)
  `EU_CM_COVER(cov_wr_cells_held, cell_waits_room_i && (wr_cmd_held_i || wr_beat_held_i))
  `EU_CM_COVER(cov_wr_held_after_last, phase_i[PhHold] && (wr_cmd_held_i || wr_beat_held_i))

  // ===========================================================================
  // Row ends inside a beat
  // ===========================================================================

  `EU_CM_COVER(cov_row_odd_start, fill_first_high_i)
  `EU_CM_COVER(cov_row_odd_end, fill_last_low_i)
  `EU_CM_COVER(cov_row_odd_both, fill_last_low_i && odd_start_i)
  `EU_CM_COVER(cov_row_shares_beat, row_shares_beat_i)
  `EU_CM_COVER(cov_row_half_beat_read, read_half_beat_i)

  // ===========================================================================
  // Map errors and flushes by phase
  // ===========================================================================

  // A flush counts in its first cycle, as it empties eu_cm at once and lasts
  // until the whole block is idle. An error counts only outside a flush,
  // because later errors of a flushed job change nothing.
  `EU_CM_COVER(cov_err_read_first, rd_err_i && !flush_i && phase_i[PhFirst])
  `EU_CM_COVER(cov_err_read_update, rd_err_i && !flush_i && phase_i[PhUpdate])
  `EU_CM_COVER(cov_err_write_update, wr_err_i && !flush_i && phase_i[PhUpdate])
  `EU_CM_COVER(cov_err_write_hold, wr_err_i && !flush_i && phase_i[PhHold])
  `EU_CM_COVER(cov_err_write_wait, wr_err_i && !flush_i && phase_i[PhWait])
  `EU_CM_COVER(cov_flush_idle, $rose(flush_i) && phase_i[PhIdle])
  `EU_CM_COVER(cov_flush_first, $rose(flush_i) && phase_i[PhFirst])
  `EU_CM_COVER(cov_flush_update, $rose(flush_i) && phase_i[PhUpdate])
  `EU_CM_COVER(cov_flush_hold, $rose(flush_i) && phase_i[PhHold])
  `EU_CM_COVER(cov_flush_wait, $rose(flush_i) && phase_i[PhWait])

  // The other pairs of phase and error cannot occur, so they are asserted.
  // Every map word arrives before the cell that takes it, so no read data
  // comes when idle or after the last cell. No write is issued before the
  // first cell, and every acknowledgement outside a flush answers a command
  // of the job.
  a_read_data_in_pass: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_data_i && !flush_i |-> phase_i[PhFirst] || phase_i[PhUpdate])
    else $error("%m: map read data outside the cells of a map job");
  a_ack_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_ack_i && !flush_i |-> wr_ack_expected_i)
    else $error("%m: map write acknowledged with none outstanding");

  // The phases cover every state that holds a map job
  a_phase_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(phase_i))
    else $error("%m: phase vector %b", phase_i);
  a_idle_phase: assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_i[PhIdle] && !flush_i |-> !queue_busy_i && !upd_busy_i && !writer_busy_i)
    else $error("%m: map state held in the idle phase");

  `undef EU_CM_COVER

  // ===========================================================================
  // Combination of the decisions
  // ===========================================================================

  // eu_cm carries CM_COMB without using it, so the points count only where
  // eu_thr applies it. The unit testbench leaves them out.
`ifndef EU_CM_COV_UNIT
  covergroup cg_cm_comb @(posedge clk_i iff (rst_ni && start_i));
    cp_comb: coverpoint comb_i {
      bins and_ = {CM_COMB_AND}; bins or_ = {CM_COMB_OR}; bins alone = {CM_COMB_ALONE};
    }
    cp_init: coverpoint init_i {bins map = {1'b0}; bins init = {1'b1};}
    x_comb_init: cross cp_comb, cp_init;
  endgroup

  cg_cm_comb u_cg_cm_comb = new();
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind eu_cm eu_cm_cov u_cm_cov (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .flush_i               (flush_i),
    .start_i               (start),
    .comb_i                (cfg_i.cm_comb),
    .init_i                (cfg_i.cm_init),
    .phase_i               ({
      (u_wr.fill_rows_q == '0) && !(u_wr.partial_q || (u_wr.complete_q != '0)
          || (u_wr.cmd_rows_q != '0) || u_wr.cmd_valid_q || (u_wr.owed_q != '0))
          && (u_wr.acks_q != '0),
      (u_wr.fill_rows_q == '0) && (u_wr.partial_q || (u_wr.complete_q != '0)
          || (u_wr.cmd_rows_q != '0) || u_wr.cmd_valid_q || (u_wr.owed_q != '0)),
      (u_wr.fill_rows_q != '0)
          && !((u_wr.fill_rows_q == rows) && (u_wr.fill_left_q == cfg_i.range_count)),
      (u_wr.fill_rows_q != '0)
          && (u_wr.fill_rows_q == rows) && (u_wr.fill_left_q == cfg_i.range_count),
      (u_wr.fill_rows_q == '0) && !(u_wr.partial_q || (u_wr.complete_q != '0)
          || (u_wr.cmd_rows_q != '0) || u_wr.cmd_valid_q || (u_wr.owed_q != '0))
          && (u_wr.acks_q == '0)
    }),
    .queue_busy_i          (queue_busy),
    .upd_busy_i            (upd_busy),
    .writer_busy_i         (writer_busy),
    .rd_err_i              (rd_data_valid_i && rd_data_i.err),
    .rd_data_i             (rd_data_valid_i),
    .wr_err_i              (wr_ack_valid_i && wr_ack_err_i),
    .wr_ack_i              (wr_ack_valid_i),
    .wr_ack_expected_i     (u_wr.acks_q != '0),
    .queue_refused_i       (rd_rsv_valid_i && u_queue.fetch_q && range_pass_i && !flush_i
                            && !rd_rsv_ready_o),
    .queue_nearly_full_i   (32'(u_queue.held_words) + 2 * MaxBurst > u_queue.QueueWords),
    .queue_dry_i           (cell_valid_i && map_word && !entry_valid && !flush_i
                            && (u_queue.held_words == '0) && !u_queue.due_q),
    .queue_meet_first_i    (u_queue.staged[u_queue.cap_pair] && u_queue.meet[u_queue.cap_pair]),
    .queue_meet_second_i   (u_queue.capture_two && u_queue.staged[u_queue.cap_pair+1'b1]
                            && u_queue.meet[u_queue.cap_pair+1'b1]),
    .queue_meet_half_i     (u_queue.capture && !u_queue.capture_two
                            && u_queue.meet[u_queue.cap_pair]),
    .queue_held_with_beat_i((u_queue.held_q != '0) && u_queue.capture && u_queue.capture_two),
    .wr_read_wanted_i      (!flush_i && (32'(u_wr.complete_q) > 32'(u_wr.staged))
                            && (32'(u_wr.staged) < u_wr.OutDepth + 32'(u_wr.beat_fire))),
    .wr_read_two_i         (u_wr.read_two),
    .wr_clash_first_i      ((u_wr.first_mask & u_wr.arrive) != '0),
    .wr_clash_second_i     ((u_wr.second_mask & u_wr.arrive) != '0),
    .wr_cmd_held_i         (wr_cmd_valid_o && !wr_cmd_ready_i),
    .wr_beat_held_i        (wr_beat_valid_o && !wr_beat_ready_i),
    .wr_words_held_i       (u_wr.complete_q != '0),
    .cell_waits_room_i     (cell_valid_i && map_cell && out_free && !room && !flush_i),
    .fill_first_high_i     (u_wr.fill_fire && u_wr.fill_high_q
                            && (u_wr.fill_left_q == cfg_i.range_count)),
    .fill_last_low_i       (u_wr.fill_fire && u_wr.row_last && !u_wr.fill_high_q),
    .odd_start_i           (u_wr.odd_start_q),
    .row_shares_beat_i     (u_wr.cmd_fire && u_wr.cmd_row_end_q
                            && (32'(cfg_i.cm_row_stride[StrideW-1:4]) < 32'(u_wr.row_beats))),
    .read_half_beat_i      (u_queue.capture && !u_queue.capture_two)
);
