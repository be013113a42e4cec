// =============================================================================
// eu_cfe.sv : CFAR estimator shared by both passes
// =============================================================================

`include "eu_assert.svh"

module eu_cfe
  import eu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  logic     range_pass_i,
    input  logic     flush_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  cfe_in_t  in_i,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output cfe_out_t out_o,
    output logic     busy_o
);

  localparam int unsigned EntryW = GroupW + 1;
  localparam int unsigned IndexW = $clog2(ListMax);
  localparam int unsigned PosW = $clog2(MaxRange + 2 * (RefMax + GuardMax) + 1);
  localparam int unsigned SideSumW = PowerW + $clog2(RefMax);
  localparam int unsigned DelayDepth = RefMax;
  localparam int unsigned DelayAddrW = $clog2(DelayDepth);
  localparam int unsigned GuardTaps = 2 * GuardMax + 1;
  localparam int unsigned HistDepth = 8;  // largest group
  localparam int unsigned OutDepth = 8;  // accept-to-pop round trip
  localparam int unsigned PendingW = $clog2(OutDepth + 1);

  localparam logic [EntryW-1:0] EmptyEntry = {1'b1, {GroupW{1'b0}}};

  typedef struct packed {
    logic [PowerW-1:0] power;
    logic              dflag;
    logic [RangeW-1:0] idx;
  } cut_t;

  typedef struct packed {
    cut_t              cut;
    logic [GroupW-1:0] lead;
    logic [GroupW-1:0] lag;
  } delay_word_t;

  typedef struct packed {
    cfar_mode_e         mode;
    logic               ordered;
    logic [RefW-1:0]    ref_cells;
    logic [GuardW-1:0]  guard;
    logic [1:0]         group_log2;
    logic [RankW-1:0]   rank;
    logic [EdgeRkW-1:0] edge_rank;
    logic [IndexW:0]    list_len;    // p = 2P/n
    logic [PosW-1:0]    lag_start;   // n-1
    logic [PosW-1:0]    lag_end;     // P+n-1
    logic [PosW-1:0]    lead_start;  // P+2G+n
    logic [PosW-1:0]    lead_end;    // 2P+2G+n
    logic [PosW-1:0]    first_cut;   // 2P+2G
  } prm_t;

  // ===========================================================================
  // Pass parameters
  // ===========================================================================

  cfar_cfg_t pass_cfg;
  prm_t      prm_d;
  prm_t      prm_q;

  always_comb begin
    logic [PosW-1:0] ref_cells;
    logic [PosW-1:0] guard;
    logic [PosW-1:0] group_size;

    pass_cfg = range_pass_i ? cfg_i.rcfar : cfg_i.dcfar;
    prm_d.mode = pass_cfg.mode;
    prm_d.ordered    = (pass_cfg.mode == MODE_OS) || (pass_cfg.mode == MODE_CM)
                     || (pass_cfg.mode == MODE_SUM);
    prm_d.ref_cells = pass_cfg.ref_cells;
    prm_d.guard = pass_cfg.guard;
    prm_d.group_log2 = (pass_cfg.mode == MODE_SUM) ? pass_cfg.group_log2 : 2'd0;
    prm_d.rank = pass_cfg.rank;
    prm_d.edge_rank = pass_cfg.edge_rank;
    prm_d.list_len = (IndexW + 1)'({pass_cfg.ref_cells, 1'b0} >> prm_d.group_log2);

    ref_cells = PosW'(pass_cfg.ref_cells);
    guard = PosW'(pass_cfg.guard);
    group_size = PosW'(1) << prm_d.group_log2;
    prm_d.lag_start = group_size - 1'b1;
    prm_d.lag_end = ref_cells + group_size - 1'b1;
    prm_d.lead_start = ref_cells + 2 * guard + group_size;
    prm_d.lead_end = 2 * ref_cells + 2 * guard + group_size;
    prm_d.first_cut = 2 * ref_cells + 2 * guard;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_q <= '0;
    end else begin
      prm_q <= prm_d;
    end
  end

  // ===========================================================================
  // Input and output credits
  // ===========================================================================

  // Nothing after the input register stalls. An element that will be a CUT is
  // accepted only while the output FIFO has a free slot for it.

  logic                live_q;
  logic [    PosW-1:0] pos_q;
  logic [PendingW-1:0] pending_q;
  logic                next_is_cut;
  logic                accept;
  logic                out_pop;

  assign next_is_cut = (pos_q >= prm_q.first_cut);
  assign in_ready_o  = flush_i || (live_q && (!next_is_cut || (pending_q < PendingW'(OutDepth))));
  assign accept      = in_valid_i && in_ready_o && !flush_i;
  assign out_pop     = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      pos_q     <= '0;
      pending_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (flush_i) begin
        pos_q     <= '0;
        pending_q <= '0;
      end else begin
        if (accept) begin
          pos_q <= in_i.seg_last ? '0 : pos_q + 1'b1;
        end
        pending_q <= pending_q + PendingW'(accept && next_is_cut) - PendingW'(out_pop);
      end
    end
  end

  // ===========================================================================
  // Stage A: input register
  // ===========================================================================

  logic               a_valid_q;
  cfe_in_t            a_q;
  logic    [PosW-1:0] a_pos_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_q     <= in_i;
      a_pos_q <= pos_q;
    end
  end

  // ===========================================================================
  // Stage B: group sum
  // ===========================================================================

  // s(t) is the sum of the n cells ending at position t, built as a running
  // sum that adds the new cell and drops the cell n positions back.

  logic                 b_valid_q;
  cfe_in_t              b_q;
  logic    [  PosW-1:0] b_pos_q;
  logic    [GroupW-1:0] b_sum_q;
  logic    [PowerW-1:0] hist_q    [HistDepth];
  logic    [PowerW-1:0] drop_cell;
  logic    [  GroupW:0] sum_wide;

  always_comb begin
    case (prm_q.group_log2)
      2'd0:    drop_cell = hist_q[0];
      2'd1:    drop_cell = hist_q[1];
      2'd2:    drop_cell = hist_q[3];
      default: drop_cell = hist_q[7];
    endcase
    if (a_pos_q <= prm_q.lag_start) begin
      drop_cell = '0;
    end
    sum_wide = ((a_pos_q == '0) ? '0 : {1'b0, b_sum_q}) + (GroupW + 1)'(a_q.power)
             - (GroupW + 1)'(drop_cell);
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_q       <= a_q;
      b_pos_q   <= a_pos_q;
      b_sum_q   <= sum_wide[GroupW-1:0];
      hist_q[0] <= a_q.power;
      for (int unsigned index = 1; index < HistDepth; index++) begin
        hist_q[index] <= hist_q[index-1];
      end
    end
  end

  // ===========================================================================
  // Delay line
  // ===========================================================================

  // Segments P, G, CUT, G, P of group sums. Both P segments share one RAM
  // word, written at position t and read back at t-P, and the guard segment
  // and CUT tap are shift registers behind it. The RAM is read one step ahead
  // because of its read latency.

  logic        [DelayAddrW-1:0] write_ptr_q;
  logic        [DelayAddrW-1:0] read_ptr;
  logic                         delay_re;
  delay_word_t                  delay_wdata;
  delay_word_t                  delay_rdata;
  logic        [    GroupW-1:0] guard_q     [GuardTaps];
  cut_t                         cut_q       [ GuardMax];
  logic        [    GroupW-1:0] tap_lead_in;
  cut_t                         tap_cut;
  logic                         b_step;

  assign b_step = b_valid_q && !flush_i;
  assign read_ptr = write_ptr_q + 1'b1 - DelayAddrW'(prm_q.ref_cells);
  assign delay_re = b_step && !b_q.seg_last && ((b_pos_q + 1'b1) >= PosW'(prm_q.ref_cells));

  assign tap_lead_in = guard_q[2*prm_q.guard];
  assign tap_cut = (prm_q.guard == '0) ? delay_rdata.cut : cut_q[prm_q.guard-1];

  assign delay_wdata.cut.power = b_q.power;
  assign delay_wdata.cut.dflag = b_q.dflag;
  assign delay_wdata.cut.idx = b_q.idx;
  assign delay_wdata.lead = tap_lead_in;
  assign delay_wdata.lag = b_sum_q;

  eu_ram_1r1w #(
      .Width($bits(delay_word_t)),
      .Depth(DelayDepth)
  ) u_delay (
      .clk_i  (clk_i),
      .we_i   (b_step),
      .waddr_i(write_ptr_q),
      .wdata_i(delay_wdata),
      .re_i   (delay_re),
      .raddr_i(read_ptr),
      .rdata_o(delay_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (b_step) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_step) begin
      guard_q[0] <= delay_rdata.lag;
      for (int unsigned index = 1; index < GuardTaps; index++) begin
        guard_q[index] <= guard_q[index-1];
      end
      cut_q[0] <= delay_rdata.cut;
      for (int unsigned index = 1; index < GuardMax; index++) begin
        cut_q[index] <= cut_q[index-1];
      end
    end
  end

  // ===========================================================================
  // Taps and list segment of the step
  // ===========================================================================

  logic              use_lag;
  logic              use_lead;
  logic [EntryW-1:0] enter_lag;
  logic [EntryW-1:0] enter_lead;
  logic [EntryW-1:0] leave_lag;
  logic [EntryW-1:0] leave_lead;
  logic [       2:0] phase;
  logic [       2:0] last_phase;
  logic [IndexW-1:0] seg_base;
  logic [IndexW-1:0] seg_last;
  logic [IndexW-1:0] pairs;
  logic [IndexW-1:0] pair_q;
  logic [IndexW-1:0] pair;
  logic [IndexW-2:0] slot_pair;

  assign use_lag = (b_q.side != SIDE_LEAD);
  assign use_lead = (b_q.side != SIDE_LAG);

  assign enter_lag = (use_lag && (b_pos_q >= prm_q.lag_start)) ? {1'b0, b_sum_q} : EmptyEntry;
  assign leave_lag = (use_lag && (b_pos_q >= prm_q.lag_end)) ? {1'b0, delay_rdata.lag} : EmptyEntry;
  assign enter_lead = (use_lead && (b_pos_q >= prm_q.lead_start))
                    ? {1'b0, tap_lead_in} : EmptyEntry;
  assign leave_lead = (use_lead && (b_pos_q >= prm_q.lead_end))
                    ? {1'b0, delay_rdata.lead} : EmptyEntry;

  // The list of phase t mod n sits at phase * p. Its slot pair advances once
  // per round of n steps and wraps after P/n pairs, so the pair written now
  // holds the group sums that leave now.
  assign last_phase = (3'd1 << prm_q.group_log2) - 1'b1;
  assign phase = b_pos_q[2:0] & last_phase;
  assign seg_base = IndexW'(phase * prm_q.list_len);
  assign seg_last = seg_base + IndexW'(prm_q.list_len - 1'b1);
  assign pairs = IndexW'(prm_q.list_len >> 1);
  assign pair = (b_pos_q == '0) ? '0 : pair_q;
  assign slot_pair = seg_base[IndexW-1:1] + pair[IndexW-2:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else if (b_step) begin
      if (phase != last_phase) begin
        pair_q <= pair;
      end else if (pair == pairs - 1'b1) begin
        pair_q <= '0;
      end else begin
        pair_q <= pair + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage C: list update and side sums
  // ===========================================================================

  logic               c_valid_q;
  logic               c_first_q;
  logic               c_cut_q;
  logic               c_line_last_q;
  side_e              c_side_q;
  cut_t               c_tap_q;
  logic  [       2:0] c_phase_q;
  logic  [IndexW-1:0] c_base_q;
  logic  [IndexW-1:0] c_last_q;
  logic  [IndexW-2:0] c_pair_q;
  logic  [EntryW-1:0] c_enter_lag_q;
  logic  [EntryW-1:0] c_enter_lead_q;
  logic  [EntryW-1:0] c_leave_lag_q;
  logic  [EntryW-1:0] c_leave_lead_q;

  always_ff @(posedge clk_i) begin
    if (b_step) begin
      c_first_q      <= (b_pos_q == '0);
      c_cut_q        <= (b_pos_q >= prm_q.first_cut);
      c_line_last_q  <= b_q.seg_last && b_q.line_last;
      c_side_q       <= b_q.side;
      c_tap_q        <= tap_cut;
      c_phase_q      <= phase;
      c_base_q       <= seg_base;
      c_last_q       <= seg_last;
      c_pair_q       <= slot_pair;
      c_enter_lag_q  <= enter_lag;
      c_enter_lead_q <= enter_lead;
      c_leave_lag_q  <= leave_lag;
      c_leave_lead_q <= leave_lead;
    end
  end

  logic                           c_step;
  logic [ListMax-1:0][EntryW-1:0] list_value;
  logic [ListMax-1:0]             list_filled;
  logic [ListMax-1:0][IndexW-1:0] list_rank;
  logic [ListMax-1:0]             list_staying;
  logic [ListMax-1:0][IndexW-1:0] list_stay_rank;
  logic [ IndexW-1:0]             leave_lag_rank;
  logic [ IndexW-1:0]             leave_lead_rank;
  logic [   IndexW:0]             enter_lag_rank;
  logic [   IndexW:0]             enter_lead_rank;

  assign c_step = c_valid_q && !flush_i;

  eu_cfe_list u_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .update_i         (c_step && prm_q.ordered),
      .refill_i         (c_first_q),
      .base_i           (c_base_q),
      .last_i           (c_last_q),
      .pair_i           (c_pair_q),
      .enter_lag_i      (c_enter_lag_q),
      .enter_lead_i     (c_enter_lead_q),
      .value_o          (list_value),
      .filled_o         (list_filled),
      .rank_o           (list_rank),
      .staying_o        (list_staying),
      .stay_rank_o      (list_stay_rank),
      .leave_lag_rank_o (leave_lag_rank),
      .leave_lead_rank_o(leave_lead_rank),
      .enter_lag_rank_o (enter_lag_rank),
      .enter_lead_rank_o(enter_lead_rank)
  );

  // Side sums of single cells, used by CA, GO and SO. Empty taps count as 0.
  logic [SideSumW-1:0] lag_sum_q;
  logic [SideSumW-1:0] lead_sum_q;

  function automatic logic [SideSumW-1:0] tap_cell(input logic [EntryW-1:0] entry);
    return entry[GroupW] ? '0 : SideSumW'(entry[PowerW-1:0]);
  endfunction

  logic [SideSumW-1:0] lag_base;
  logic [SideSumW-1:0] lead_base;

  assign lag_base  = c_first_q ? '0 : lag_sum_q;
  assign lead_base = c_first_q ? '0 : lead_sum_q;

  always_ff @(posedge clk_i) begin
    if (c_step) begin
      lag_sum_q  <= lag_base + tap_cell(c_enter_lag_q) - tap_cell(c_leave_lag_q);
      lead_sum_q <= lead_base + tap_cell(c_enter_lead_q) - tap_cell(c_leave_lead_q);
    end
  end

  // Ranks below base + k are censored in; OS takes rank base + k - 1 alone
  logic [IndexW:0] rank_bound;

  assign rank_bound = {1'b0, c_base_q} + ((c_side_q == SIDE_BOTH) ? prm_q.rank[IndexW:0]
                                                                   : (IndexW + 1)'(prm_q.edge_rank));

  // ===========================================================================
  // Stage D: CUT with its list and side sums
  // ===========================================================================

  logic             d_valid_q;
  logic             d_line_last_q;
  side_e            d_side_q;
  cut_t             d_tap_q;
  logic  [IndexW:0] d_os_rank_q;

  always_ff @(posedge clk_i) begin
    if (c_step && c_cut_q) begin
      d_line_last_q <= c_line_last_q;
      d_side_q      <= c_side_q;
      d_tap_q       <= c_tap_q;
      d_os_rank_q   <= rank_bound - 1'b1;
    end
  end

  logic [ZW-1:0] side_z;

  always_comb begin
    logic [ZW-1:0] lag_z;
    logic [ZW-1:0] lead_z;
    lag_z  = ZW'(lag_sum_q);
    lead_z = ZW'(lead_sum_q);
    if (d_side_q == SIDE_LAG) begin
      side_z = lag_z;
    end else if (d_side_q == SIDE_LEAD) begin
      side_z = lead_z;
    end else begin
      case (prm_q.mode)
        MODE_GO: side_z = (lag_z >= lead_z) ? lag_z : lead_z;
        MODE_SO: side_z = (lag_z <= lead_z) ? lag_z : lead_z;
        default: side_z = lag_z + lead_z;
      endcase
    end
  end

  // ===========================================================================
  // Stages T1 and T2: ordered statistic
  // ===========================================================================

  logic          rank_valid;
  logic [ZW-1:0] rank_sum;

  eu_cfe_rank u_rank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .single_i         (prm_q.mode == MODE_OS),
      .step_i           (c_step && prm_q.ordered),
      .refill_i         (c_first_q),
      .phase_i          (c_phase_q),
      .base_i           (c_base_q),
      .bound_i          (rank_bound),
      .staying_i        (list_staying),
      .stay_rank_i      (list_stay_rank),
      .leave_lag_rank_i (leave_lag_rank),
      .leave_lead_rank_i(leave_lead_rank),
      .enter_lag_rank_i (enter_lag_rank),
      .enter_lead_rank_i(enter_lead_rank),
      .enter_lag_i      (c_enter_lag_q),
      .enter_lead_i     (c_enter_lead_q),
      .leave_lag_i      (c_leave_lag_q),
      .leave_lead_i     (c_leave_lead_q),
      .valid_i          (d_valid_q && prm_q.ordered),
      .os_rank_i        (d_os_rank_q),
      .value_i          (list_value),
      .filled_i         (list_filled),
      .rank_i           (list_rank),
      .valid_o          (rank_valid),
      .sum_o            (rank_sum)
  );

  logic     t1_valid_q;
  logic     t2_valid_q;
  cfe_out_t t1_q;
  cfe_out_t t2_q;

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      t1_q.power     <= d_tap_q.power;
      t1_q.dflag     <= d_tap_q.dflag;
      t1_q.z         <= side_z;
      t1_q.side      <= d_side_q;
      t1_q.idx       <= d_tap_q.idx;
      t1_q.line_last <= d_line_last_q;
    end
    if (t1_valid_q) begin
      t2_q <= t1_q;
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  cfe_out_t                result;
  logic                    fifo_in_ready;
  logic     [PendingW-1:0] fifo_count;

  always_comb begin
    result = t2_q;
    if (prm_q.ordered) begin
      result.z = rank_sum;
    end
  end

  eu_fifo #(
      .Width($bits(cfe_out_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (t2_valid_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (result),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (fifo_count)
  );

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      d_valid_q  <= 1'b0;
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
    end else if (flush_i) begin
      a_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      d_valid_q  <= 1'b0;
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
    end else begin
      a_valid_q  <= accept;
      b_valid_q  <= a_valid_q;
      c_valid_q  <= b_valid_q;
      d_valid_q  <= c_valid_q && c_cut_q;
      t1_valid_q <= d_valid_q;
      t2_valid_q <= t1_valid_q;
    end
  end

  assign busy_o = (pos_q != '0) || a_valid_q || b_valid_q || c_valid_q || d_valid_q
                || t1_valid_q || t2_valid_q || (pending_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic params_legal;

  always_comb begin
    logic [RankW:0] list_len;
    list_len = (RankW + 1)'(prm_q.list_len);
    params_legal = (prm_q.ref_cells >= RefW'(2)) && (prm_q.ref_cells <= RefW'(RefMax))
                 && (prm_q.guard <= GuardW'(GuardMax))
                 && (prm_q.mode inside {MODE_CA, MODE_GO, MODE_SO, MODE_OS, MODE_CM, MODE_SUM})
                 && ((prm_q.ref_cells & ((RefW'(1) << prm_q.group_log2) - 1'b1)) == '0);
    if (prm_q.ordered) begin
      params_legal = params_legal && (prm_q.rank != '0) && ({1'b0, prm_q.rank} <= list_len);
    end
    if (prm_q.ordered && (in_i.side != SIDE_BOTH)) begin
      params_legal = params_legal && (prm_q.edge_rank != '0)
                   && ((RankW + 1)'(prm_q.edge_rank) <= (list_len >> 1));
    end
  end

  // Only the CFAR fields of the configuration are used, without the scales
  cfg_t   unused_cfg;
  scale_t unused_scale;
  scale_t unused_edge_scale;

  assign unused_cfg        = cfg_i;
  assign unused_scale      = pass_cfg.scale;
  assign unused_edge_scale = pass_cfg.edge_scale;

`ifdef SYNTHESIS
  logic unused_checks;
  assign unused_checks = ^{sum_wide[GroupW], rank_valid, fifo_in_ready, fifo_count};
`else
  side_e seg_side_q;

  // The censored sums take the leaving group sums from the taps, so the
  // slots they overwrite must hold exactly those values
  logic  leave_matches_slots;

  always_comb begin
    if (c_first_q) begin
      leave_matches_slots = (c_leave_lag_q == EmptyEntry) && (c_leave_lead_q == EmptyEntry);
    end else begin
      leave_matches_slots = (list_filled[{c_pair_q, 1'b0}] ? list_value[{c_pair_q, 1'b0}]
                                                           : EmptyEntry) == c_leave_lag_q;
      leave_matches_slots = leave_matches_slots
                          && ((list_filled[{c_pair_q, 1'b1}] ? list_value[{c_pair_q, 1'b1}]
                                                             : EmptyEntry) == c_leave_lead_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      seg_side_q <= in_i.side;
    end
  end
`endif

  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT_STABLE_HS(out_stable, out_valid_o, out_ready_i || flush_i, out_o)
  `EU_ASSERT(mode_supported, accept |-> params_legal)
  `EU_ASSERT(params_stable_while_busy, busy_o |-> (prm_d == prm_q))
  `EU_ASSERT(side_fixed_in_segment, accept && (pos_q != '0) |-> (in_i.side == seg_side_q))
  `EU_ASSERT(line_last_ends_segment, accept && in_i.line_last |-> in_i.seg_last)
  `EU_ASSERT(segment_has_cut, accept && in_i.seg_last |-> next_is_cut)
  `EU_ASSERT(position_in_range, accept |-> (pos_q != '1))
  `EU_ASSERT(pending_bounded, pending_q <= PendingW'(OutDepth))
  `EU_ASSERT(pending_covers_fifo, fifo_count <= pending_q)
  `EU_ASSERT(no_pop_without_pending, out_pop |-> (pending_q != '0))
  `EU_ASSERT(fifo_never_full_on_push, t2_valid_q && !flush_i |-> fifo_in_ready)
  `EU_ASSERT(group_sum_in_range, a_valid_q |-> !sum_wide[GroupW])
  `EU_ASSERT(leave_taps_match_slots, c_step && prm_q.ordered |-> leave_matches_slots)
  `EU_ASSERT(rank_aligned, !flush_i |-> (rank_valid == (t2_valid_q && prm_q.ordered)))

endmodule
