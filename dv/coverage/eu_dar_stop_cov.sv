// =============================================================================
// eu_dar_stop_cov.sv : abort and read error by eu_dar state
// =============================================================================

module eu_dar_stop_cov #(
    parameter int unsigned States = 14
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              dar_pass_i,
    input logic              take_abort_i,
    input logic              rd_err_i,
    input logic              wr_err_i,
    input logic              dar_err_i,
    input logic [States-1:0] state_i
);

  // States of eu_dar, in the order of the bind's state vector. They overlap,
  // as the queue, the walk, the row offset and the scoring run side by side.
  localparam int unsigned StIdle = 0;  // nothing queued, no credit taken
  localparam int unsigned StQueued = 1;  // a record in the record queue
  localparam int unsigned StQueueFull = 2;  // both queue entries held
  localparam int unsigned StCreditsFull = 3;  // every result credit taken
  localparam int unsigned StWalkSetup = 4;  // k_s*rho being formed
  localparam int unsigned StWalkHyp = 5;  // hypotheses being stepped
  localparam int unsigned StEngMul = 6;  // row offset being formed
  localparam int unsigned StEngReady = 7;  // first command waiting to load
  localparam int unsigned StSecond = 8;  // wrapped second command pending
  localparam int unsigned StCommand = 9;  // command offered to eu_det
  localparam int unsigned StReads = 10;  // every command out, beats owed
  localparam int unsigned StScoreCells = 11;  // first beat of a split hypothesis in
  localparam int unsigned StScoreFold = 12;  // hypotheses after n = 0 scored
  localparam int unsigned StResults = 13;  // results waiting for eu_det

  // ===========================================================================
  // Cause of the flush
  // ===========================================================================

  // eu_job raises flush in the cycle after the event that stops the job, so
  // the event is kept for one cycle. An abort and an error response in the
  // same cycle count as neither.
  logic flush_q;
  logic abort_q;
  logic rd_err_q;
  logic stop_q;
  logic flush_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q  <= 1'b0;
      abort_q  <= 1'b0;
      rd_err_q <= 1'b0;
      stop_q   <= 1'b0;
    end else begin
      flush_q  <= flush_i;
      abort_q  <= take_abort_i && !rd_err_i && !wr_err_i && !flush_i;
      rd_err_q <= rd_err_i && !take_abort_i && !wr_err_i && !flush_i;
      stop_q   <= (take_abort_i || rd_err_i || wr_err_i) && !flush_i;
    end
  end

  assign flush_start = flush_i && !flush_q;

  a_flush_has_cause: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_start |-> stop_q)
    else $error("%m: flush without an abort or error response before it");

  // ===========================================================================
  // Abort and read error by state
  // ===========================================================================

  logic abort_stop;
  logic err_stop;

  assign abort_stop = flush_start && abort_q && dar_pass_i;
  assign err_stop   = flush_start && rd_err_q && dar_pass_i;

  `define EU_DAR_STOP_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `EU_DAR_STOP_COVER(cov_abort_idle, abort_stop && state_i[StIdle])
  `EU_DAR_STOP_COVER(cov_abort_queued, abort_stop && state_i[StQueued])
  `EU_DAR_STOP_COVER(cov_abort_queue_full, abort_stop && state_i[StQueueFull])
  `EU_DAR_STOP_COVER(cov_abort_credits_full, abort_stop && state_i[StCreditsFull])
  `EU_DAR_STOP_COVER(cov_abort_walk_setup, abort_stop && state_i[StWalkSetup])
  `EU_DAR_STOP_COVER(cov_abort_walk_hyp, abort_stop && state_i[StWalkHyp])
  `EU_DAR_STOP_COVER(cov_abort_eng_mul, abort_stop && state_i[StEngMul])
  `EU_DAR_STOP_COVER(cov_abort_eng_ready, abort_stop && state_i[StEngReady])
  `EU_DAR_STOP_COVER(cov_abort_second, abort_stop && state_i[StSecond])
  `EU_DAR_STOP_COVER(cov_abort_command, abort_stop && state_i[StCommand])
  `EU_DAR_STOP_COVER(cov_abort_reads, abort_stop && state_i[StReads])
  `EU_DAR_STOP_COVER(cov_abort_score_cells, abort_stop && state_i[StScoreCells])
  `EU_DAR_STOP_COVER(cov_abort_score_fold, abort_stop && state_i[StScoreFold])
  `EU_DAR_STOP_COVER(cov_abort_results, abort_stop && state_i[StResults])

  `EU_DAR_STOP_COVER(cov_err_idle, err_stop && state_i[StIdle])
  `EU_DAR_STOP_COVER(cov_err_queued, err_stop && state_i[StQueued])
  `EU_DAR_STOP_COVER(cov_err_queue_full, err_stop && state_i[StQueueFull])
  `EU_DAR_STOP_COVER(cov_err_credits_full, err_stop && state_i[StCreditsFull])
  `EU_DAR_STOP_COVER(cov_err_walk_setup, err_stop && state_i[StWalkSetup])
  `EU_DAR_STOP_COVER(cov_err_walk_hyp, err_stop && state_i[StWalkHyp])
  `EU_DAR_STOP_COVER(cov_err_eng_mul, err_stop && state_i[StEngMul])
  `EU_DAR_STOP_COVER(cov_err_eng_ready, err_stop && state_i[StEngReady])
  `EU_DAR_STOP_COVER(cov_err_second, err_stop && state_i[StSecond])
  `EU_DAR_STOP_COVER(cov_err_command, err_stop && state_i[StCommand])
  `EU_DAR_STOP_COVER(cov_err_reads, err_stop && state_i[StReads])
  `EU_DAR_STOP_COVER(cov_err_score_cells, err_stop && state_i[StScoreCells])
  `EU_DAR_STOP_COVER(cov_err_score_fold, err_stop && state_i[StScoreFold])
  `EU_DAR_STOP_COVER(cov_err_results, err_stop && state_i[StResults])

  // The failing beat is one of eu_dar's own cell reads
  `EU_DAR_STOP_COVER(cov_err_dar_cell, rd_err_i && dar_err_i && !flush_i)

  `undef EU_DAR_STOP_COVER

endmodule

// eu_dar_cmd's walk and row-offset states are compared by their encodings,
// WalkSetup = 1, WalkHyp = 2, EngMul = 1 and EngReady = 2, because their
// enums are local to that module
bind eu_top eu_dar_stop_cov u_dar_stop_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush),
    .dar_pass_i  (cfg.dar_en && range_pass),
    .take_abort_i(u_job.take_abort),
    .rd_err_i    (u_job.rd_data_err),
    .wr_err_i    (u_job.wr_data_err),
    .dar_err_i   (u_det.dar_err),
    .state_i     ({
      u_dar.res_count != '0,
      u_dar.u_score.fold_q != '0,
      u_dar.u_score.cells_q != '0,
      (u_dar.credits_q != u_dar.res_count) && !u_dar.cmd_busy,
      u_dar.u_cmd.cmd_valid_q,
      u_dar.u_cmd.second_q,
      2'(u_dar.u_cmd.eng_q) == 2'd2,
      2'(u_dar.u_cmd.eng_q) == 2'd1,
      2'(u_dar.u_cmd.walk_q) == 2'd2,
      2'(u_dar.u_cmd.walk_q) == 2'd1,
      u_dar.credits_q == 3'd4,
      u_dar.queue_count == 2'd2,
      u_dar.queue_count != '0,
      !u_dar.busy_o
    })
);
