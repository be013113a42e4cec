// =============================================================================
// eu_dar.sv : Doppler ambiguity resolution against job A's power map
// =============================================================================

`include "eu_assert.svh"

module eu_dar
  import eu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  logic     start_i,
    input  logic     flush_i,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  dar_req_t req_i,
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output dar_cmd_t cmd_o,
    input  logic     data_valid_i,
    input  rd_beat_t data_i,
    output logic     res_valid_o,
    input  logic     res_ready_i,
    output dar_res_t res_o,
    output logic     busy_o
);

  localparam int unsigned ReqDepth = 2;
  localparam int unsigned ResDepth = 4;
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned ResCountW = $clog2(ResDepth + 1);

  // ===========================================================================
  // Record queue
  // ===========================================================================

  logic                     queue_valid;
  logic                     queue_ready;
  dar_req_t                 queue_req;
  logic     [ReqCountW-1:0] queue_count;

  eu_fifo #(
      .Width($bits(dar_req_t)),
      .Depth(ReqDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_req),
      .count_o    (queue_count)
  );

  // ===========================================================================
  // Result credits
  // ===========================================================================

  // A record starts only with a free result slot, because its beats cannot
  // be held back and its result must always find room. The credits also
  // bound the read-ahead to ResDepth records.

  logic [ResCountW-1:0] credits_q;
  logic                 credit_free;
  logic                 start_record;
  logic                 cmd_req_ready;
  logic                 res_push;
  logic                 res_pop;
  logic                 res_room;
  logic [ResCountW-1:0] res_count;

  assign credit_free  = (credits_q != ResCountW'(ResDepth));
  assign queue_ready  = cmd_req_ready && credit_free;
  assign start_record = queue_valid && queue_ready;
  assign res_pop      = res_valid_o && res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (flush_i) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + ResCountW'(start_record) - ResCountW'(res_pop);
    end
  end

  // ===========================================================================
  // Hypotheses and read commands
  // ===========================================================================

  logic cmd_busy;

  eu_dar_cmd u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .cfg_i      (cfg_i),
      .req_valid_i(queue_valid && credit_free),
      .req_ready_o(cmd_req_ready),
      .req_i      (queue_req),
      .cmd_valid_o(cmd_valid_o),
      .cmd_ready_i(cmd_ready_i),
      .cmd_o      (cmd_o),
      .busy_o     (cmd_busy)
  );

  // ===========================================================================
  // Scoring and results
  // ===========================================================================

  dar_res_t score_res;
  logic     score_busy;

  eu_dar_score u_score (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .folds_i     (cfg_i.dar_folds),
      .data_valid_i(data_valid_i),
      .data_i      (data_i),
      .res_valid_o (res_push),
      .res_o       (score_res),
      .busy_o      (score_busy)
  );

  eu_fifo #(
      .Width($bits(dar_res_t)),
      .Depth(ResDepth)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (res_push),
      .in_ready_o (res_room),
      .in_data_i  (score_res),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (res_count)
  );

  assign busy_o = (queue_count != '0) || (credits_q != '0);

  // Read only by the assertions
  logic unused_status;
  assign unused_status = start_i ^ cmd_busy ^ score_busy ^ res_room ^ (^res_count);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(start_known, start_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT_KNOWN(res_ready_known, res_ready_i)
  `EU_ASSERT_STABLE_HS(req_stable, req_valid_i, req_ready_o || flush_i, req_i)
  `EU_ASSERT_STABLE_HS(res_stable, res_valid_o, res_ready_i || flush_i, res_o)
  `EU_ASSERT(req_only_with_dar, req_valid_i |-> cfg_i.dar_en)
  `EU_ASSERT(idle_at_start, start_i && !flush_i |-> !busy_o)
  `EU_ASSERT(credits_bounded, credits_q <= ResCountW'(ResDepth))
  `EU_ASSERT(results_within_credits, res_count <= credits_q)
  `EU_ASSERT(result_has_room, res_push |-> res_room)
  `EU_ASSERT(beat_has_record, data_valid_i && !flush_i |-> (res_count < credits_q))
  `EU_ASSERT(result_has_record, res_push |-> (res_count < credits_q))
  `EU_ASSERT(work_is_busy, cmd_busy || score_busy |-> busy_o)
  `EU_COVER(read_ahead_full, credits_q == ResCountW'(ResDepth))
  `EU_COVER(result_stalled, res_valid_o && !res_ready_i)

endmodule
