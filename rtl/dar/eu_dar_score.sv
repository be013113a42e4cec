// =============================================================================
// eu_dar_score.sv : hypothesis scoring of the returned cells
// =============================================================================

`include "eu_assert.svh"

module eu_dar_score
  import eu_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic     [DarFoldsW-1:0] folds_i,
    input  logic                     data_valid_i,
    input  rd_beat_t                 data_i,
    output logic                     res_valid_o,
    output dar_res_t                 res_o,
    output logic                     busy_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned Lanes = DarCells;
  localparam int unsigned CellsW = 2;
  localparam logic [CellsW-1:0] HypCells = CellsW'(DarCells);

  // ===========================================================================
  // Beat maximum
  // ===========================================================================

  // A cell that does not hit counts as 0. A hit keeps bit 31 set, so one
  // unsigned compare of whole words orders hits by power above every miss,
  // and bit 31 of the maximum says whether the beat hit at all.

  logic [ WordW-1:0] cand       [Lanes];
  logic              ge01;
  logic              ge02;
  logic              ge12;
  logic [ WordW-1:0] beat_max;
  logic [CellsW-1:0] beat_cells;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_cand
    logic [WordW-1:0] word;
    assign word       = data_i.data[WordW*lane+:WordW];
    assign cand[lane] = (data_i.mask[lane] && word[WordW-1]) ? word : '0;
  end

  assign ge01 = (cand[0] >= cand[1]);
  assign ge02 = (cand[0] >= cand[2]);
  assign ge12 = (cand[1] >= cand[2]);

  always_comb begin
    if (ge01 && ge02) begin
      beat_max = cand[0];
    end else if (!ge01 && ge12) begin
      beat_max = cand[1];
    end else begin
      beat_max = cand[2];
    end
  end

  assign beat_cells = data_i.mask[2] ? CellsW'(3) : data_i.mask[1] ? CellsW'(2) : CellsW'(1);

  logic              beat_valid_q;
  logic [ WordW-1:0] beat_max_q;
  logic [CellsW-1:0] beat_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= data_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_i) begin
      beat_max_q   <= beat_max;
      beat_cells_q <= beat_cells;
    end
  end

  // ===========================================================================
  // Best hypothesis
  // ===========================================================================

  // Hypotheses come back in visiting order, n = 0, -1, +1, ... -H/2. A beat
  // replaces the best only when strictly greater, which gives the earlier
  // hypothesis every tie, and a hypothesis split over two beats still ends
  // with the larger of its two maxima.

  logic signed [DarFoldW-1:0] fold_end;
  logic                       step;
  logic                       better;
  logic        [  CellsW-1:0] cells_sum;
  logic                       hyp_done;
  logic                       hyp_hit;
  logic                       record_done;
  logic        [   WordW-1:0] best;
  logic signed [DarFoldW-1:0] best_fold;
  logic                       multi;

  logic        [   WordW-1:0] best_q;
  logic signed [DarFoldW-1:0] best_fold_q;
  logic signed [DarFoldW-1:0] fold_q;
  logic        [  CellsW-1:0] cells_q;
  logic                       hyp_hit_q;
  logic                       prior_hit_q;
  logic                       multi_q;

  assign fold_end    = DarFoldW'(0) - (DarFoldW'(1) << (folds_i - 1'b1));
  assign step        = beat_valid_q && !flush_i;
  assign better      = (beat_max_q > best_q);
  assign best        = better ? beat_max_q : best_q;
  assign best_fold   = better ? fold_q : best_fold_q;
  assign cells_sum   = cells_q + beat_cells_q;
  assign hyp_done    = (cells_sum == HypCells);
  assign hyp_hit     = hyp_hit_q || beat_max_q[WordW-1];
  assign record_done = hyp_done && (fold_q == fold_end);
  assign multi       = multi_q || (hyp_done && hyp_hit && prior_hit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q      <= '0;
      best_fold_q <= '0;
      fold_q      <= '0;
      cells_q     <= '0;
      hyp_hit_q   <= 1'b0;
      prior_hit_q <= 1'b0;
      multi_q     <= 1'b0;
    end else if (flush_i) begin
      best_q      <= '0;
      best_fold_q <= '0;
      fold_q      <= '0;
      cells_q     <= '0;
      hyp_hit_q   <= 1'b0;
      prior_hit_q <= 1'b0;
      multi_q     <= 1'b0;
    end else if (step) begin
      if (record_done) begin
        best_q      <= '0;
        best_fold_q <= '0;
        fold_q      <= '0;
        cells_q     <= '0;
        hyp_hit_q   <= 1'b0;
        prior_hit_q <= 1'b0;
        multi_q     <= 1'b0;
      end else begin
        best_q      <= best;
        best_fold_q <= best_fold;
        multi_q     <= multi;
        if (hyp_done) begin
          fold_q      <= fold_q[DarFoldW-1] ? -fold_q : ~fold_q;
          cells_q     <= '0;
          hyp_hit_q   <= 1'b0;
          prior_hit_q <= prior_hit_q || hyp_hit;
        end else begin
          cells_q   <= cells_sum;
          hyp_hit_q <= hyp_hit;
        end
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  assign res_valid_o = step && record_done;
  assign res_o.multi = multi;
  assign res_o.hit   = best[WordW-1];
  assign res_o.fold  = best_fold;

  assign busy_o      = beat_valid_q || (cells_q != '0) || (fold_q != '0);

  // Read only by the assertions
  logic unused_beat;
  assign unused_beat = data_i.last ^ data_i.err ^ data_i.mask[BeatElems-1] ^
      (^data_i.data[AxiDataW-1:WordW*Lanes]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(data_valid_known, data_valid_i)
  `EU_ASSERT(beat_is_command_end, data_valid_i |-> data_i.last)
  `EU_ASSERT(beat_lanes, data_valid_i |-> data_i.mask inside {4'b0001, 4'b0011, 4'b0111})
  `EU_ASSERT(beat_within_hypothesis, step |-> (32'(cells_q) + 32'(beat_cells_q) <= DarCells))
  `EU_ASSERT(fold_without_hit_is_zero, best_q[WordW-1] == 1'b0 |-> best_fold_q == '0)
  `EU_ASSERT(multi_needs_hit, multi_q |-> prior_hit_q)
  `EU_COVER(split_hypothesis, step && !hyp_done)
  `EU_COVER(beats_back_to_back, beat_valid_q && data_valid_i)
  `EU_COVER(multi_result, res_valid_o && res_o.multi)
  `EU_COVER(tie_kept, step && beat_max_q[WordW-1] && (beat_max_q == best_q))

endmodule
