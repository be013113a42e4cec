// =============================================================================
// eu_fft.sv : window and 2-parallel Doppler FFT
// =============================================================================

`include "eu_assert.svh"

module eu_fft
  import eu_pkg::*;
  import eu_fft_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  cfg_t cfg_i,
    input  logic job_start_i,
    input  logic win_start_i,
    output logic win_done_o,
    input  logic flush_i,

    // Window read client
    output logic     win_cmd_valid_o,
    input  logic     win_cmd_ready_i,
    output rd_cmd_t  win_cmd_o,
    input  logic     win_rsv_valid_i,
    output logic     win_rsv_ready_o,
    input  rd_rsv_t  win_rsv_i,
    input  logic     win_data_valid_i,
    input  rd_beat_t win_data_i,

    // Lines from the corner turn
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  fft_in_t in_i,

    // Spectra to channel integration
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output fft_out_t out_o,

    // Doppler-cube write client
    output logic     dc_cmd_valid_o,
    input  logic     dc_cmd_ready_i,
    output wr_cmd_t  dc_cmd_o,
    output logic     dc_beat_valid_o,
    input  logic     dc_beat_ready_i,
    output wr_beat_t dc_beat_o,
    input  logic     dc_ack_valid_i,
    input  logic     dc_ack_err_i,

    output logic               in_fire_o,
    output logic [SatCntW-1:0] sat_count_o,
    output logic               busy_o
);

  localparam int unsigned TagSlots = 4;
  localparam int unsigned TagCountW = $clog2(TagSlots + 1);
  localparam int unsigned SourceSatW = $clog2(LaneSatW + 1);
  localparam int unsigned SatSumW = $clog2(SatSources * LaneSatW + 1);
  localparam logic [DepthW-1:0] FillMax = '1;

  typedef struct packed {
    cplx_t     x0;
    cplx_t     x1;
    line_tag_t tag;
    logic      last;
  } out_pair_t;

  // ===========================================================================
  // Input register and advance
  // ===========================================================================

  // The pipeline advances as a whole. Within a pass it only moves with a new
  // pair, so lines stay back to back and every position's time within its line
  // follows from the advance count. After the last pair of the pass it moves
  // with bubbles until the last line is out.

  logic               in_valid_q;
  logic               in_valid_d;
  cplx_t              in_s0_q;
  cplx_t              in_s1_q;
  logic  [ TimeW-1:0] in_time_q;
  logic               end_seen_q;
  logic               end_seen_d;
  logic               in_fire;
  logic               in_fire_q;
  logic               in_end;
  logic               draining;
  logic               en;
  logic               skid_ready;
  logic  [DepthW-1:0] fill_q;
  logic  [DepthW-1:0] fill_d;
  logic  [DepthW-1:0] drain_q;
  logic  [DepthW-1:0] drain_d;
  logic  [ TimeW-1:0] time_q;
  logic  [ TimeW-1:0] time_d;
  logic  [DepthW-1:0] out_depth;
  logic  [ TimeW-1:0] half_mask;
  logic               pass_end;

  assign in_ready_o = !flush_i && !end_seen_q && (!in_valid_q || skid_ready);
  assign in_fire    = in_valid_i && in_ready_o;
  assign in_end     = in_i.last && in_i.tag.last_job;
  assign draining   = end_seen_q && !in_valid_q;
  assign en         = skid_ready && (in_valid_q || draining) && !flush_i;
  assign pass_end   = en && draining && (drain_q == out_depth - 1'b1);
  assign half_mask  = TimeW'((1 << (cfg_i.fft_log2 - 1)) - 1);

  always_comb begin
    out_depth = DepthW'(stage_depth(FftStages - 1));
    for (int unsigned stage = 0; stage < FftStages; stage++) begin
      if (32'(cfg_i.fft_log2) == stage + 1) begin
        out_depth = DepthW'(stage_depth(stage));
      end
    end
  end

  always_comb begin
    in_valid_d = in_valid_q;
    end_seen_d = end_seen_q;
    fill_d     = fill_q;
    drain_d    = drain_q;
    time_d     = time_q;
    if (flush_i || pass_end) begin
      in_valid_d = 1'b0;
      end_seen_d = 1'b0;
      fill_d     = '0;
      drain_d    = '0;
      time_d     = '0;
    end else begin
      if (in_fire) begin
        in_valid_d = 1'b1;
      end else if (en) begin
        in_valid_d = 1'b0;
      end
      if (in_fire && in_end) begin
        end_seen_d = 1'b1;
      end
      if (en) begin
        fill_d = (fill_q == FillMax) ? fill_q : fill_q + 1'b1;
        time_d = time_q + 1'b1;
      end
      if (en && draining) begin
        drain_d = drain_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      end_seen_q <= 1'b0;
      fill_q     <= '0;
      drain_q    <= '0;
      time_q     <= '0;
      in_fire_q  <= 1'b0;
    end else begin
      in_valid_q <= in_valid_d;
      end_seen_q <= end_seen_d;
      fill_q     <= fill_d;
      drain_q    <= drain_d;
      time_q     <= time_d;
      in_fire_q  <= in_fire;
    end
  end

  // Registered, so in_fire_o trails the handshake by one cycle. eu_job only
  // counts the pulses.
  assign in_fire_o = in_fire_q;

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      in_s0_q   <= in_i.s0;
      in_s1_q   <= in_i.s1;
      in_time_q <= TimeW'(in_i.t);
    end
  end

  // the pair at a depth entered the pipeline in this pass
  function automatic logic at_depth(input logic [DepthW-1:0] fill, input logic [DepthW-1:0] drain,
                                    input logic [DepthW-1:0] depth);
    return (fill >= depth) && (drain < depth);
  endfunction

  // ===========================================================================
  // Window
  // ===========================================================================

  cplx_t                  stage_in0        [ FftStages];
  cplx_t                  stage_in1        [ FftStages];
  cplx_t                  stage_out0       [ FftStages];
  cplx_t                  stage_out1       [ FftStages];
  logic    [LaneSatW-1:0] sat_flags        [SatSources];
  logic                   window_busy;
  logic                   window_cmd_valid;
  rd_cmd_t                window_cmd;
  logic                   win_cmd_valid_q;
  rd_cmd_t                win_cmd_q;

  eu_fft_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fft_log2_i  (cfg_i.fft_log2),
      .win_base_i  (cfg_i.win_base),
      .flush_i     (flush_i),
      .win_start_i (win_start_i),
      .win_done_o  (win_done_o),
      .cmd_valid_o (window_cmd_valid),
      .cmd_ready_i (!win_cmd_valid_q),
      .cmd_o       (window_cmd),
      .rsv_valid_i (win_rsv_valid_i),
      .rsv_ready_o (win_rsv_ready_o),
      .rsv_i       (win_rsv_i),
      .data_valid_i(win_data_valid_i),
      .data_i      (win_data_i),
      .en_i        (en),
      .time_i      (in_time_q),
      .in0_i       (in_s0_q),
      .in1_i       (in_s1_q),
      .out0_o      (stage_in0[0]),
      .out1_o      (stage_in1[0]),
      .sat_o       (sat_flags[0]),
      .busy_o      (window_busy)
  );

  // Window command register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_cmd_valid_q <= 1'b0;
    end else if (flush_i) begin
      win_cmd_valid_q <= 1'b0;
    end else if (window_cmd_valid && !win_cmd_valid_q) begin
      win_cmd_valid_q <= 1'b1;
    end else if (win_cmd_ready_i) begin
      win_cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_cmd_valid && !win_cmd_valid_q) begin
      win_cmd_q <= window_cmd;
    end
  end

  assign win_cmd_valid_o = win_cmd_valid_q;
  assign win_cmd_o       = win_cmd_q;

  // ===========================================================================
  // Stages
  // ===========================================================================

  for (genvar stage = 0; stage < FftStages; stage++) begin : gen_stage

    eu_fft_bfly #(
        .Stage(stage)
    ) u_bfly (
        .clk_i  (clk_i),
        .en_i   (en),
        .halve_i(cfg_i.stage_scale[stage]),
        .time_i (time_q - TimeW'(stage_input_depth(stage))),
        .in0_i  (stage_in0[stage]),
        .in1_i  (stage_in1[stage]),
        .out0_o (stage_out0[stage]),
        .out1_o (stage_out1[stage]),
        .sat_o  (sat_flags[stage+1])
    );

    if (stage < FftStages - 1) begin : gen_commutator
      logic swap;

      // time bit s of the pair entering the commutator
      assign swap = 1'((time_q - TimeW'(stage_depth(stage))) >> stage);

      eu_fft_commutator #(
          .Delay(1 << stage)
      ) u_commutator (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (en),
          .swap_i(swap),
          .in0_i (stage_out0[stage]),
          .in1_i (stage_out1[stage]),
          .out0_o(stage_in0[stage+1]),
          .out1_o(stage_in1[stage+1])
      );
    end

  end

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  // Three steps: count the flags of each source, add the sources, accumulate.
  // Stages past L-1 run on whatever reaches them and are not counted.

  logic [SourceSatW-1:0] source_sat  [SatSources];
  logic [SourceSatW-1:0] source_sat_q[SatSources];
  logic [   SatSumW-1:0] sat_sum;
  logic [   SatSumW-1:0] sat_sum_q;
  logic [   SatCntW-1:0] sat_count_q;
  logic [     SatCntW:0] sat_total;
  logic                  sat_pending;

  function automatic logic [SourceSatW-1:0] flag_count(input logic [LaneSatW-1:0] flags);
    logic [SourceSatW-1:0] count;
    count = '0;
    for (int part = 0; part < LaneSatW; part++) begin
      count += SourceSatW'(flags[part]);
    end
    return count;
  endfunction

  always_comb begin
    source_sat[0] = '0;
    if (en && at_depth(fill_q, drain_q, DepthW'(WindowDepth))) begin
      source_sat[0] = flag_count(sat_flags[0]);
    end
    for (int unsigned stage = 0; stage < FftStages; stage++) begin
      source_sat[stage+1] = '0;
      if (en && (stage < 32'(cfg_i.fft_log2)) && at_depth(
              fill_q, drain_q, DepthW'(stage_depth(stage))
          )) begin
        source_sat[stage+1] = flag_count(sat_flags[stage+1]);
      end
    end
  end

  always_comb begin
    sat_sum = '0;
    for (int source = 0; source < SatSources; source++) begin
      sat_sum += SatSumW'(source_sat_q[source]);
    end
  end

  always_comb begin
    sat_pending = (sat_sum_q != '0);
    for (int source = 0; source < SatSources; source++) begin
      sat_pending |= (source_sat_q[source] != '0);
    end
  end

  assign sat_total = {1'b0, sat_count_q} + (SatCntW + 1)'(sat_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_sat_q <= '{default: '0};
      sat_sum_q    <= '0;
      sat_count_q  <= '0;
    end else if (job_start_i) begin
      source_sat_q <= '{default: '0};
      sat_sum_q    <= '0;
      sat_count_q  <= '0;
    end else begin
      source_sat_q <= source_sat;
      sat_sum_q    <= sat_sum;
      sat_count_q  <= sat_total[SatCntW] ? '1 : sat_total[SatCntW-1:0];
    end
  end

  assign sat_count_o = sat_count_q;

  // ===========================================================================
  // Output
  // ===========================================================================

  out_pair_t                 tap;
  logic      [    TimeW-1:0] tap_k;
  logic                      tap_valid;
  logic                      skid_valid;
  logic                      skid_accept;
  out_pair_t                 skid_pair;
  logic      [    TimeW-1:0] head_k_q;
  logic      [    TimeW-1:0] head_k_d;
  logic                      dcw_room;
  logic                      out_fire;
  logic                      tag_push;
  logic                      tag_pop;
  logic                      tag_ready;
  logic                      tag_valid;
  line_tag_t                 tag_head;
  logic      [TagCountW-1:0] tag_count;

  // Line tags wait here while their pairs are in the pipeline, and travel
  // with the pairs from the output register on
  assign tag_push = in_fire && (in_i.t == '0);
  assign tag_pop  = skid_accept && tap.last;

  eu_fifo #(
      .Width($bits(line_tag_t)),
      .Depth(TagSlots)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (tag_push),
      .in_ready_o (tag_ready),
      .in_data_i  (in_i.tag),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  always_comb begin
    tap.x0 = stage_out0[FftStages-1];
    tap.x1 = stage_out1[FftStages-1];
    for (int unsigned stage = 0; stage < FftStages; stage++) begin
      if (32'(cfg_i.fft_log2) == stage + 1) begin
        tap.x0 = stage_out0[stage];
        tap.x1 = stage_out1[stage];
      end
    end
  end

  assign tap_k       = (time_q - TimeW'(out_depth)) & half_mask;
  assign tap.tag     = tag_head;
  assign tap.last    = (tap_k == half_mask);
  assign tap_valid   = at_depth(fill_q, drain_q, out_depth);
  assign skid_accept = en && tap_valid;

  eu_skid #(
      .Width($bits(out_pair_t))
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (skid_accept),
      .in_ready_o (skid_ready),
      .in_data_i  (tap),
      .out_valid_o(skid_valid),
      .out_ready_i(out_ready_i && dcw_room),
      .out_data_o (skid_pair)
  );

  // Pairs leave in bin order, so the bin of the head pair is a counter. The
  // writer decides its room from it a cycle ahead.
  always_comb begin
    head_k_d = out_fire ? (head_k_q + 1'b1) & half_mask : head_k_q;
    if (flush_i) begin
      head_k_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_k_q <= '0;
    end else begin
      head_k_q <= head_k_d;
    end
  end

  assign out_valid_o = skid_valid && dcw_room;
  assign out_fire    = out_valid_o && out_ready_i;
  assign out_o.x0    = skid_pair.x0;
  assign out_o.x1    = skid_pair.x1;
  assign out_o.k     = head_k_q;
  assign out_o.tag   = skid_pair.tag;
  assign out_o.last  = skid_pair.last;

  // ===========================================================================
  // Doppler-cube writer
  // ===========================================================================

  logic dcw_busy;
  logic dcw_busy_next;

  eu_fft_dcw u_dcw (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fft_log2_i       (cfg_i.fft_log2),
      .range_start_i    (cfg_i.range_start),
      .dc_base_i        (cfg_i.dc_base),
      .dc_range_stride_i(cfg_i.dc_range_stride),
      .dc_chan_stride_i (cfg_i.dc_chan_stride),
      .dc_bfp_i         (cfg_i.dc_bfp),
      .job_start_i      (job_start_i),
      .flush_i          (flush_i),
      .next_k_i         (head_k_d),
      .room_o           (dcw_room),
      .take_i           (out_fire),
      .x0_i             (skid_pair.x0),
      .x1_i             (skid_pair.x1),
      .k_i              (head_k_q),
      .tag_i            (skid_pair.tag),
      .cmd_valid_o      (dc_cmd_valid_o),
      .cmd_ready_i      (dc_cmd_ready_i),
      .cmd_o            (dc_cmd_o),
      .beat_valid_o     (dc_beat_valid_o),
      .beat_ready_i     (dc_beat_ready_i),
      .beat_o           (dc_beat_o),
      .ack_valid_i      (dc_ack_valid_i),
      .busy_o           (dcw_busy),
      .busy_next_o      (dcw_busy_next)
  );

  // Write errors reach the job controller from the write engine
  logic unused_ack_err;
  assign unused_ack_err = dc_ack_err_i;

  // ===========================================================================
  // Busy
  // ===========================================================================

  // busy_o is registered from the next state of every term, so it is high in
  // exactly the cycles in which eu_fft holds work or an uncounted saturation.
  // The window load ends on the table beat that eu_rd marks last, which the
  // window checks against its own beat count.

  logic busy_now;
  logic busy_d;
  logic busy_q;
  logic window_end;
  logic skid_next;
  logic tags_next;
  logic sat_next;

  assign window_end = win_data_valid_i && win_data_i.last && win_rsv_ready_o;
  assign skid_next  = skid_accept || !skid_ready || (skid_valid && !out_fire);
  assign tags_next  = tag_push || (tag_count > 1) || (tag_valid && !tag_pop);

  always_comb begin
    sat_next = (sat_sum != '0);
    for (int source = 0; source < SatSources; source++) begin
      sat_next |= (source_sat[source] != '0);
    end
  end

  assign busy_now = in_valid_q || end_seen_q || (fill_q != '0) || skid_valid || tag_valid ||
                    sat_pending || window_busy || dcw_busy;

  assign busy_d = in_valid_d || end_seen_d || (fill_d != '0) ||
                  (!flush_i && (skid_next || tags_next)) || (!job_start_i && sat_next) ||
                  (!flush_i && (win_start_i || window_busy) && !window_end) || dcw_busy_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // read only by the assertions below
  logic unused_checked;
  assign unused_checked = ^{tag_ready, busy_now};

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  `EU_ASSERT_STABLE_HS(out_stable, out_valid_o, out_ready_i || flush_i, out_o)
  `EU_ASSERT_STABLE_HS(in_stable, in_valid_i, in_ready_o || flush_i, in_i)
  `EU_ASSERT_STABLE_HS(win_cmd_stable, win_cmd_valid_o, win_cmd_ready_i || flush_i, win_cmd_o)
  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `EU_ASSERT(in_time_in_order, in_valid_q |-> in_time_q == (time_q & half_mask))
  `EU_ASSERT(in_time_in_line, in_valid_i |-> (TimeW'(in_i.t) & ~half_mask) == '0)
  `EU_ASSERT(in_last_at_end, in_valid_i |-> in_i.last == (TimeW'(in_i.t) == half_mask))
  `EU_ASSERT(tag_slot_free, tag_push |-> tag_ready)
  `EU_ASSERT(pair_has_tag, skid_accept |-> tag_valid)
  `EU_ASSERT(head_bin_in_order,
             skid_accept |-> tap_k == ((head_k_q + TimeW'(skid_valid)) & half_mask))
  `EU_ASSERT(drain_bounded, drain_q < out_depth)
  `EU_ASSERT(sat_count_grows, !job_start_i |=> sat_count_q >= $past(sat_count_q))
  `EU_ASSERT(no_input_while_loading, in_valid_i |-> !window_busy)
  `EU_ASSERT(win_cmd_while_loading, win_cmd_valid_q |-> window_busy)
  `EU_ASSERT(busy_exact, busy_o == busy_now)
  `EU_ASSERT(size_known, in_valid_i |-> 32'(cfg_i.fft_log2) inside {[FftLog2Min : FftLog2Max]})
  `EU_ASSERT_KNOWN(out_known, out_valid_o ? out_o : '0)

endmodule
