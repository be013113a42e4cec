// =============================================================================
// eu_nci_wout.sv : Doppler-major power-map write-out
// =============================================================================

`include "eu_assert.svh"

module eu_nci_wout
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       row_start_i,
    input  logic        [HalfBinW-1:0] half_mask_i,
    input  logic        [  LinesW-1:0] lines_i,
    input  logic        [HalfBinW-1:0] base_i,
    input  logic        [         1:0] offset_i,
    input  logic        [AxiAddrW-1:0] row_addr_i,
    input  logic        [ StrideW-1:0] stride_i,
    input  logic                       final_i,
    input  logic        [      BinW:0] flag_bins_i,
    input  bank_mask_t                 busy_i,
    input  bank_words_t                bank_rdata_i,
    output bank_mask_t                 rd_mask_o,
    output group_rows_t                rd_row_o,
    output logic                       row_done_o,
    output logic                       pm_cmd_valid_o,
    input  logic                       pm_cmd_ready_i,
    output wr_cmd_t                    pm_cmd_o,
    output logic                       pm_beat_valid_o,
    input  logic                       pm_beat_ready_i,
    output wr_beat_t                   pm_beat_o,
    output logic                       done_o,
    output logic                       busy_o
);

  // A beat carries bin k of four consecutive slots. Those slots differ in
  // slot[1:0], so the four reads always fall in four banks and a beat is read
  // in one cycle, or retried whole. The reads are chosen a cycle ahead
  // against busy_i and go to the banks from registers.

  localparam int unsigned BeatDepth = 3;
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned BeatW = 3;
  localparam int unsigned PosW = BeatW + 3;

  typedef struct packed {
    logic     final_beat;
    wr_beat_t beat;
  } out_beat_t;

  typedef struct packed {
    logic                 half;
    logic [1:0]           pair;
    logic [BeatElems-1:0] lanes;
    logic                 last;
    logic                 final_beat;
  } beat_read_t;

  logic [BinW-1:0] bin_mask;

  assign bin_mask = {half_mask_i, 1'b1};

  // ===========================================================================
  // Row state
  // ===========================================================================

  logic                active_q;
  logic [    BinW-1:0] bin_q;
  logic [   BeatW-1:0] beat_q;
  logic [   BeatW-1:0] beats_q;
  logic [AxiAddrW-1:0] bin_addr_q;
  logic                read_go;
  logic                last_beat;
  logic                last_bin;
  logic [   BeatW-1:0] row_beats;

  assign row_beats = BeatW'((LinesW'(offset_i) + lines_i + LinesW'(3)) >> 2);
  assign last_beat = (beat_q == beats_q - 1'b1);
  assign last_bin  = (bin_q == bin_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      bin_q      <= '0;
      beat_q     <= '0;
      beats_q    <= '0;
      bin_addr_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      bin_q    <= '0;
      beat_q   <= '0;
    end else if (row_start_i) begin
      active_q   <= 1'b1;
      bin_q      <= '0;
      beat_q     <= '0;
      beats_q    <= row_beats;
      bin_addr_q <= row_addr_i;
    end else if (read_go) begin
      if (last_beat) begin
        active_q   <= !last_bin;
        bin_q      <= bin_q + 1'b1;
        beat_q     <= '0;
        bin_addr_q <= bin_addr_q + AxiAddrW'(stride_i);
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  assign row_done_o = read_go && last_beat && last_bin;

  // ===========================================================================
  // Lanes of the beat
  // ===========================================================================

  logic        [BeatElems-1:0]               lane_valid;
  logic        [BeatElems-1:0][TileBinW-1:0] lane_slot;
  logic                                      bin_half;
  logic        [ HalfBinW-1:0]               bin_pair;
  bank_mask_t                                read_mask;
  group_rows_t                               read_rows;
  logic        [     PosW-1:0]               position;
  word_loc_t                                 lane_loc;

  assign bin_half = half_of(bin_q, half_mask_i);
  assign bin_pair = pair_of(bin_q[HalfBinW-1:0], half_mask_i, base_i);

  always_comb begin
    read_mask = '0;
    read_rows = '0;
    for (int lane = 0; lane < BeatElems; lane++) begin
      position                 = {1'b0, beat_q, 2'(lane)} - PosW'(offset_i);
      lane_valid[lane]         = !position[PosW-1] && (LinesW'(position) < lines_i);
      lane_slot[lane]          = position[TileBinW-1:0];
      lane_loc                 = locate(lane_slot[lane], bin_half, bin_pair);
      read_rows[position[1:0]] = lane_loc.row;
      if (lane_valid[lane]) begin
        read_mask |= bank_bit(lane_loc.bank);
      end
    end
  end

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                                  beat_fire;
  logic                                  issued_q;
  beat_read_t                            issued_read_q;
  logic                                  sent_q;
  beat_read_t                            sent_read_q;
  bank_mask_t                            rd_mask_q;
  group_rows_t                           rd_row_q;
  logic        [$clog2(BeatDepth+1)-1:0] beat_count;
  logic                                  beat_push_ready;
  logic                                  cmd_push_ready;
  logic                                  read_want;
  wr_cmd_t                               cmd_entry;

  // A beat leaving the queue this cycle frees its entry in time for the read
  // chosen now, so three entries keep the port at full rate.
  assign read_want = active_q && (flag_bins_i > {1'b0, bin_q})
                   && (32'(beat_count) + 32'(issued_q) + 32'(sent_q) < BeatDepth + 32'(beat_fire))
                   && (beat_q != '0 || cmd_push_ready);
  assign read_go = read_want && ((read_mask & busy_i) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_mask_q <= '0;
      issued_q  <= 1'b0;
      sent_q    <= 1'b0;
    end else begin
      rd_mask_q <= (read_go && !flush_i) ? read_mask : '0;
      issued_q  <= read_go && !flush_i;
      sent_q    <= issued_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      rd_row_q                 <= read_rows;
      issued_read_q.half       <= bin_half;
      issued_read_q.pair       <= bin_pair[1:0];
      issued_read_q.lanes      <= lane_valid;
      issued_read_q.last       <= last_beat;
      issued_read_q.final_beat <= final_i && last_beat && last_bin;
    end
    if (issued_q) begin
      sent_read_q <= issued_read_q;
    end
  end

  assign rd_mask_o = rd_mask_q;
  assign rd_row_o = rd_row_q;

  assign cmd_entry.addr = {bin_addr_q[AxiAddrW-1:4], 4'b0000};
  assign cmd_entry.beats = WrBeatsW'(beats_q);

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  out_beat_t beat_entry;
  out_beat_t beat_head;
  logic      beat_head_valid;
  logic      beat_pop;

  always_comb begin
    beat_entry            = '0;
    beat_entry.final_beat = sent_read_q.final_beat;
    beat_entry.beat.last  = sent_read_q.last;
    for (int lane = 0; lane < BeatElems; lane++) begin
      if (sent_read_q.lanes[lane]) begin
        beat_entry.beat.data[lane*WordW+:WordW] = bank_rdata_i[{
          2'(lane)-offset_i, sent_read_q.half, sent_read_q.pair
        }];
        beat_entry.beat.strb[lane*4+:4] = 4'hF;
      end
    end
  end

  eu_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (sent_q),
      .in_ready_o (beat_push_ready),
      .in_data_i  (beat_entry),
      .out_valid_o(beat_head_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  // ===========================================================================
  // Command and beat ports
  // ===========================================================================

  logic                          cmd_valid;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;
  logic                          cmd_open_q;
  logic                          cmd_fire;

  eu_fifo #(
      .Width($bits(wr_cmd_t)),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_go && beat_q == '0),
      .in_ready_o (cmd_push_ready),
      .in_data_i  (cmd_entry),
      .out_valid_o(cmd_valid),
      .out_ready_i(pm_cmd_ready_i && !cmd_open_q),
      .out_data_o (pm_cmd_o),
      .count_o    (cmd_count)
  );

  // A command's beats follow its handshake, and the next command waits for
  // the last beat of the one before.
  assign pm_cmd_valid_o  = cmd_valid && !cmd_open_q;
  assign cmd_fire        = pm_cmd_valid_o && pm_cmd_ready_i;
  assign pm_beat_valid_o = beat_head_valid && cmd_open_q;
  assign pm_beat_o       = beat_head.beat;
  assign beat_pop        = pm_beat_ready_i && cmd_open_q;
  assign beat_fire       = pm_beat_valid_o && pm_beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
    end else if (flush_i) begin
      cmd_open_q <= 1'b0;
    end else if (cmd_fire) begin
      cmd_open_q <= 1'b1;
    end else if (beat_fire && beat_head.beat.last) begin
      cmd_open_q <= 1'b0;
    end
  end

  // Checked by assertions only
  logic unused_checks;

  assign unused_checks = beat_push_ready;

  assign done_o = beat_fire && beat_head.final_beat && !flush_i;
  assign busy_o = active_q || issued_q || sent_q || beat_head_valid || (cmd_count != '0)
                || cmd_open_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_STABLE_HS(cmd_stable, pm_cmd_valid_o, pm_cmd_ready_i || flush_i, pm_cmd_o)
  `EU_ASSERT_STABLE_HS(beat_stable, pm_beat_valid_o, pm_beat_ready_i || flush_i, pm_beat_o)
  `EU_ASSERT(beat_push_has_room, sent_q |-> beat_push_ready)
  `EU_ASSERT(read_lanes_split, read_go |-> $countones(read_mask) == $countones(lane_valid))
  `EU_ASSERT(read_avoids_busy_banks, read_go |-> (read_mask & busy_i) == '0)
  `EU_ASSERT(read_request_in_flight, (rd_mask_q != '0) == issued_q)
  `EU_ASSERT(read_after_flags, read_go |-> flag_bins_i > {1'b0, bin_q})
  `EU_ASSERT(beats_per_bin_bounded, active_q |-> beats_q >= 1 && beats_q <= 5)
  `EU_ASSERT(row_start_when_idle, row_start_i |-> !active_q)
  `EU_ASSERT(beat_has_strobes, beat_head_valid |-> beat_head.beat.strb != '0)
  `EU_ASSERT(cmd_beats_in_range, cmd_valid |-> pm_cmd_o.beats >= 1 && pm_cmd_o.beats <= 5)

endmodule
