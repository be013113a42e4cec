// =============================================================================
// eu_thr.sv : threshold compare, pass combination and margin
// =============================================================================

`include "eu_assert.svh"

module eu_thr
  import eu_pkg::*;
  import eu_math_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  logic     range_pass_i,
    input  logic     flush_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  thr_in_t  in_i,
    output logic     dec_valid_o,
    input  logic     dec_ready_i,
    output dop_dec_t dec_o,
    output logic     cand_valid_o,
    input  logic     cand_ready_i,
    output cand_t    cand_o,
    output logic     busy_o
);

  localparam int unsigned SplitW = ZW / 2;  // Z bits per partial product
  localparam int unsigned PartW = MantW + SplitW;
  localparam int unsigned ProductW = MantW + ZW;  // M*Z
  localparam int unsigned LhsW = PowerW + ScaleBias;  // x shifted up
  localparam int unsigned UpShiftW = 3;  // E-26, 0 to 5
  localparam int unsigned RhsW = ProductW + (2 ** ExpW) - 1 - ScaleBias;
  localparam int unsigned CmpW = (LhsW > RhsW) ? LhsW : RhsW;
  localparam int unsigned LogW = 14;  // 256*e + LT[f], e up to 53
  localparam int unsigned QueueDepth = 6;  // accept-to-pop round trip
  localparam int unsigned PendingW = $clog2(QueueDepth + 1);

  // ===========================================================================
  // Leading-one log
  // ===========================================================================

  // Lq(v) = 256*e + LT[f], with e the leading-one position and f the five
  // bits below it. The value is normalized in six shift steps rather than
  // searched bit by bit. Zero gives 0 and is caught by the caller.
  function automatic logic [LogW-1:0] log_fixed(input logic [ProductW-1:0] v);
    logic [63:0] norm;
    logic [ 5:0] lead;
    norm = 64'(v) << (64 - ProductW);
    lead = 6'(ProductW - 1);
    for (int step = 5; step >= 0; step--) begin
      if ((norm >> (64 - (1 << step))) == '0) begin
        norm = norm << (1 << step);
        lead = lead - 6'(1 << step);
      end
    end
    return {lead, LogTable[norm[62:58]]};
  endfunction

  // ===========================================================================
  // Credits
  // ===========================================================================

  // The pipeline never stalls. Every accepted CUT holds one queue slot until
  // its entry leaves the queue or turns out to produce nothing.

  logic                live_q;
  logic [PendingW-1:0] pending_q;
  logic                accept;
  logic                queue_pop;
  logic                queue_push;
  logic                queue_skip;

  // in_ready_o is due early, so flush_i stays out of it. In the first cycle
  // of a flush eu_cm takes no cell and clears its output whatever ready is,
  // and from the second cycle pending_q is clear and ready high.
  assign in_ready_o = live_q && (pending_q < PendingW'(QueueDepth));
  assign accept     = in_valid_i && in_ready_o && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      pending_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (flush_i) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q + PendingW'(accept) - PendingW'(queue_pop) - PendingW'(queue_skip);
      end
    end
  end

  // ===========================================================================
  // Stage 1: scale selection
  // ===========================================================================

  logic     s1_valid_q;
  cfe_out_t s1_q;
  logic     s1_range_q;
  logic     s1_cmflag_q;
  scale_t   s1_scale_q;
  scale_t   scale_in;

  always_comb begin
    if (!range_pass_i) begin
      scale_in = cfg_i.dcfar.scale;
    end else if (in_i.cut.side == SIDE_BOTH) begin
      scale_in = cfg_i.rcfar.scale;
    end else begin
      scale_in = cfg_i.rcfar.edge_scale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_q        <= in_i.cut;
      s1_range_q  <= range_pass_i;
      s1_cmflag_q <= in_i.cmflag;
      s1_scale_q  <= scale_in;
    end
  end

  // ===========================================================================
  // Stage 2: partial products and log of the cell
  // ===========================================================================

  logic                 s2_valid_q;
  cfe_out_t             s2_q;
  logic                 s2_range_q;
  logic                 s2_cmflag_q;
  logic     [ ExpW-1:0] s2_expo_q;
  logic     [PartW-1:0] s2_part_lo_q;
  logic     [PartW-1:0] s2_part_hi_q;
  logic     [ LogW-1:0] s2_log_cell_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q          <= s1_q;
      s2_range_q    <= s1_range_q;
      s2_cmflag_q   <= s1_cmflag_q;
      s2_expo_q     <= s1_scale_q.expo;
      s2_part_lo_q  <= s1_scale_q.mant * s1_q.z[SplitW-1:0];
      s2_part_hi_q  <= s1_scale_q.mant * s1_q.z[ZW-1:SplitW];
      s2_log_cell_q <= log_fixed(ProductW'(s1_q.power));
    end
  end

  // ===========================================================================
  // Stage 3: product and aligned cell
  // ===========================================================================

  // x*2^26 > M*Z*2^E is tested as (x << (26-E)) > M*Z below the bias and as
  // x > (M*Z << (E-26)) from it, so no bit is dropped on either side.

  logic                    s3_valid_q;
  cfe_out_t                s3_q;
  logic                    s3_range_q;
  logic                    s3_cmflag_q;
  logic     [    ExpW-1:0] s3_expo_q;
  logic     [ProductW-1:0] s3_product_q;
  logic     [    LhsW-1:0] s3_lhs_q;
  logic     [UpShiftW-1:0] s3_up_shift_q;
  logic     [    LogW-1:0] s3_log_cell_q;
  logic                    below_bias;

  assign below_bias = (s2_expo_q < ExpW'(ScaleBias));

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q <= s2_q;
      s3_range_q <= s2_range_q;
      s3_cmflag_q <= s2_cmflag_q;
      s3_expo_q <= s2_expo_q;
      s3_product_q <= ProductW'(s2_part_lo_q) + (ProductW'(s2_part_hi_q) << SplitW);
      s3_lhs_q      <= below_bias ? (LhsW'(s2_q.power) << (ExpW'(ScaleBias) - s2_expo_q))
                                  : LhsW'(s2_q.power);
      s3_up_shift_q <= below_bias ? '0 : UpShiftW'(s2_expo_q - ExpW'(ScaleBias));
      s3_log_cell_q <= s2_log_cell_q;
    end
  end

  // ===========================================================================
  // Stage 4: compare and log of the threshold
  // ===========================================================================

  logic                s4_valid_q;
  cfe_out_t            s4_q;
  logic                s4_range_q;
  logic                s4_cmflag_q;
  logic     [ExpW-1:0] s4_expo_q;
  logic                s4_detect_q;
  logic                s4_product_zero_q;
  logic     [LogW-1:0] s4_log_cell_q;
  logic     [LogW-1:0] s4_log_product_q;
  logic     [CmpW-1:0] rhs;

  assign rhs = CmpW'(s3_product_q) << s3_up_shift_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q              <= s3_q;
      s4_range_q        <= s3_range_q;
      s4_cmflag_q       <= s3_cmflag_q;
      s4_expo_q         <= s3_expo_q;
      s4_detect_q       <= (CmpW'(s3_lhs_q) > rhs);
      s4_product_zero_q <= (s3_product_q == '0);
      s4_log_cell_q     <= s3_log_cell_q;
      s4_log_product_q  <= log_fixed(s3_product_q);
    end
  end

  // ===========================================================================
  // Margin, combination and queue entry
  // ===========================================================================

  typedef struct packed {
    logic  range;      // range-pass entry (candidate and/or row end)
    logic  item;       // decision or candidate present
    logic  row_end;    // row-end marker follows the item
    logic  line_last;
    cand_t cand;
  } entry_t;

  localparam int unsigned MarginCalcW = LogW + 3;

  // The margin is not clipped because the difference cannot leave 16 bits.
  // Lq(x) is at most 256*(PowerW-1)+250 and Lq(M*Z) at most
  // 256*(ProductW-1)+250, so with E from 0 to 31 the difference lies in
  // [-15098, 14586] (margin_in_bound below).

  logic signed [MarginCalcW-1:0] diff;
  logic        [    MarginW-1:0] margin;
  logic                          combined;
  logic                          cm_used;
  logic                          candidate;
  entry_t                        entry;

  always_comb begin
    diff = $signed({3'b0, s4_log_cell_q}) - $signed({3'b0, s4_log_product_q}) -
        ($signed(MarginCalcW'(s4_expo_q)) <<< 8) + $signed(MarginCalcW'(ScaleBias * 256));
    if (s4_q.power == '0) begin
      margin = 16'h8000;
    end else if (s4_product_zero_q) begin
      margin = 16'h7FFF;
    end else begin
      margin = diff[MarginW-1:0];
    end
  end

  always_comb begin
    case (cfg_i.combine)
      COMBINE_AND:     combined = s4_q.dflag && s4_detect_q;
      COMBINE_OR:      combined = s4_q.dflag || s4_detect_q;
      COMBINE_DOPPLER: combined = s4_q.dflag;
      default:         combined = s4_detect_q;
    endcase
  end

  // Clutter-map term
  assign cm_used = s4_range_q && cfg_i.cm_en && !cfg_i.cm_init;

  always_comb begin
    if (!cm_used) begin
      candidate = combined;
    end else begin
      case (cm_comb_e'(cfg_i.cm_comb))
        CM_COMB_AND: candidate = combined && s4_cmflag_q;
        CM_COMB_OR:  candidate = combined || s4_cmflag_q;
        default:     candidate = s4_cmflag_q;
      endcase
    end
  end

  always_comb begin
    entry.range          = s4_range_q;
    entry.item           = !s4_range_q || candidate;
    entry.row_end        = s4_range_q && s4_q.line_last;
    entry.line_last      = s4_q.line_last;
    entry.cand.cand      = 1'b1;
    entry.cand.idx       = s4_q.idx;
    entry.cand.power     = s4_q.power;
    entry.cand.z         = s4_q.z;
    entry.cand.margin    = margin;
    entry.cand.dflag     = s4_q.dflag;
    entry.cand.rflag     = s4_detect_q;
    entry.cand.one_sided = (s4_q.side != SIDE_BOTH);
  end

  assign queue_push = s4_valid_q && !flush_i && (entry.item || entry.row_end);
  assign queue_skip = s4_valid_q && !flush_i && !(entry.item || entry.row_end);

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // A range-pass entry can carry a candidate and the row-end marker after it.
  // The candidate goes first and the entry leaves with the marker.

  logic                  queue_valid;
  logic                  queue_ready;
  entry_t                head;
  logic   [PendingW-1:0] queue_count;
  logic                  item_sent_q;
  logic                  send_item;
  logic                  fire;
  logic                  last_part;

  eu_fifo #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (entry),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  assign send_item = head.item && !item_sent_q;
  assign last_part = !(send_item && head.row_end);

  assign dec_valid_o = queue_valid && !head.range;
  assign dec_o.flag = head.cand.rflag;
  assign dec_o.idx = head.cand.idx[DopplerW-1:0];
  assign dec_o.line_last = head.line_last;

  assign cand_valid_o = queue_valid && head.range;
  assign cand_o = send_item ? head.cand : '0;

  assign fire = head.range ? (cand_valid_o && cand_ready_i) : (dec_valid_o && dec_ready_i);
  assign queue_pop = fire && last_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_sent_q <= 1'b0;
    end else if (flush_i || queue_pop) begin
      item_sent_q <= 1'b0;
    end else if (fire) begin
      item_sent_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || (pending_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Only the CFAR, scale, combine and clutter-map mode fields of the configuration are used
  cfg_t unused_cfg;
  logic unused_idx_high;

  assign unused_cfg      = cfg_i;
  assign unused_idx_high = ^head.cand.idx[RangeW-1:DopplerW];

`ifdef SYNTHESIS
  logic unused_checks;
  assign unused_checks = ^{queue_ready, queue_count, diff[MarginCalcW-1:MarginW]};
`else
  localparam int MarginHigh = 256 * (PowerW - 1) + 250 + 256 * ScaleBias;
  localparam int MarginLow = -(256 * (ProductW - 1) + 250) - 256 * ((2 ** ExpW) - 1 - ScaleBias);
`endif

  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT_KNOWN(dec_ready_known, dec_ready_i)
  `EU_ASSERT_KNOWN(cand_ready_known, cand_ready_i)
  `EU_ASSERT_STABLE_HS(dec_stable, dec_valid_o, dec_ready_i || flush_i, dec_o)
  `EU_ASSERT_STABLE_HS(cand_stable, cand_valid_o, cand_ready_i || flush_i, cand_o)
  `EU_ASSERT(pending_bounded, pending_q <= PendingW'(QueueDepth))
  `EU_ASSERT(ready_after_flush, flush_i |=> in_ready_o)
  `EU_ASSERT(queue_within_pending, queue_count <= pending_q)
  `EU_ASSERT(push_has_room, queue_push |-> queue_ready)
  `EU_ASSERT(pop_has_credit, (queue_pop || queue_skip) |-> (pending_q != '0))
  `EU_ASSERT(doppler_idx_in_range, accept && !range_pass_i |-> (in_i.cut.idx < RangeW'(MaxChirps)))
  `EU_ASSERT(doppler_two_sided, accept && !range_pass_i |-> (in_i.cut.side == SIDE_BOTH))
  `EU_ASSERT(cmflag_clear_outside_range, accept && !range_pass_i |-> !in_i.cmflag)
  `EU_ASSERT(cmflag_clear_without_map, accept && !cfg_i.cm_en |-> !in_i.cmflag)
  // Stage 4 keeps its last range cell after the pass, and the next
  // descriptor's configuration may then carry a CM_COMB that rule 20 rejects
  `EU_ASSERT(cm_comb_known, s4_valid_q && cm_used |-> (cfg_i.cm_comb <= 2'(CM_COMB_ALONE)))
  `EU_ASSERT_INIT(margin_bound_fits,
                  (MarginHigh < 2 ** (MarginW - 1)) && (MarginLow >= -(2 ** (MarginW - 1))))
  `EU_ASSERT(
      margin_in_bound,
      s4_valid_q && (s4_q.power != '0) && !s4_product_zero_q |-> (int'(diff) <= MarginHigh) && (int'(diff) >= MarginLow))

endmodule
