// =============================================================================
// eu_nci_sweep.sv : Doppler CFAR line stream and flag write-back
// =============================================================================

`include "eu_assert.svh"

module eu_nci_sweep
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       row_start_i,
    input  logic        [HalfBinW-1:0] half_mask_i,
    input  logic        [   SpanW-1:0] span_i,
    input  logic        [  LinesW-1:0] lines_i,
    input  logic        [HalfBinW-1:0] base_i,
    input  bank_mask_t                 busy_i,
    input  bank_words_t                bank_rdata_i,
    output bank_mask_t                 next_mask_o,
    output logic                       cfe_valid_o,
    input  logic                       cfe_ready_i,
    output cfe_in_t                    cfe_o,
    input  logic                       dec_valid_i,
    output logic                       dec_ready_o,
    input  dop_dec_t                   dec_i,
    output bank_mask_t                 flag_rd_mask_o,
    output logic        [ NciRowW-1:0] flag_rd_row_o,
    output bank_mask_t                 flag_wr_mask_o,
    output logic        [ NciRowW-1:0] flag_wr_row_o,
    output logic        [   WordW-1:0] flag_wr_data_o,
    output bank_mask_t                 stream_mask_o,
    output logic        [ NciRowW-1:0] stream_row_o,
    output logic        [      BinW:0] flag_bins_o,
    output logic                       busy_o
);

  // A decision needs the cell's power again, so the sweep reads the word back
  // when the decision arrives instead of holding up to W + latency cells in
  // flops. Flag writes go first, then flag reads, then the stream. Each
  // request is chosen a cycle ahead against busy_i, the banks of the next
  // cycle, and goes to the banks from registers, so its data returns two
  // cycles after the choice.

  localparam int unsigned StreamDepth = 5;
  localparam int unsigned FlagDepth = 3;

  typedef struct packed {
    logic [NciBankW-1:0] bank;
    logic [BinW-1:0]     bin;
    logic                last;
  } stream_read_t;

  typedef struct packed {
    logic [NciBankW-1:0] bank;
    logic [NciRowW-1:0]  row;
    logic                flag;
    logic                last_line;
  } flag_read_t;

  typedef struct packed {
    logic [NciBankW-1:0] bank;
    logic [NciRowW-1:0]  row;
    logic                flag;
    logic                last_line;
    logic [PowerW-1:0]   power;
  } flag_write_t;

  logic [    BinW-1:0] bin_mask;
  logic [    BinW-1:0] first_bin;
  logic [   LineW-1:0] line_cells;
  logic [TileBinW-1:0] last_slot;

  assign bin_mask   = {half_mask_i, 1'b1};
  assign first_bin  = (BinW'(0) - BinW'(span_i)) & bin_mask;
  assign line_cells = LineW'(bin_mask) + LineW'(1) + LineW'({span_i, 1'b0});
  assign last_slot  = TileBinW'(lines_i - LinesW'(1));

  // ===========================================================================
  // Line stream
  // ===========================================================================

  logic                                     stream_active_q;
  logic         [             TileBinW-1:0] stream_slot_q;
  logic         [                 BinW-1:0] stream_bin_q;
  logic         [                LineW-1:0] stream_left_q;
  logic                                     stream_want;
  logic                                     stream_go;
  logic         [             NciBankW-1:0] stream_bank;
  logic         [              NciRowW-1:0] stream_row;
  logic                                     stream_issued_q;
  stream_read_t                             stream_issued_read_q;
  logic                                     stream_sent_q;
  stream_read_t                             stream_sent_read_q;
  cfe_in_t                                  stream_cell;
  logic         [$clog2(StreamDepth+1)-1:0] stream_count;
  logic                                     stream_push_ready;
  logic                                     stream_half;
  logic         [             HalfBinW-1:0] stream_pair;
  word_loc_t                                stream_loc;

  assign stream_half = half_of(stream_bin_q, half_mask_i);
  assign stream_pair = pair_of(stream_bin_q[HalfBinW-1:0], half_mask_i, base_i);
  assign stream_loc = locate(stream_slot_q, stream_half, stream_pair);
  assign stream_bank = stream_loc.bank;
  assign stream_row = stream_loc.row;
  assign stream_want = stream_active_q
                     && (32'(stream_count) + 32'(stream_issued_q) + 32'(stream_sent_q) < StreamDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_slot_q   <= '0;
      stream_bin_q    <= '0;
      stream_left_q   <= '0;
    end else if (flush_i) begin
      stream_active_q <= 1'b0;
      stream_slot_q   <= '0;
      stream_bin_q    <= '0;
      stream_left_q   <= '0;
    end else if (row_start_i) begin
      stream_active_q <= 1'b1;
      stream_slot_q   <= '0;
      stream_bin_q    <= first_bin;
      stream_left_q   <= line_cells;
    end else if (stream_go) begin
      if (stream_left_q == LineW'(1)) begin
        stream_active_q <= (stream_slot_q != last_slot);
        stream_slot_q   <= stream_slot_q + 1'b1;
        stream_bin_q    <= first_bin;
        stream_left_q   <= line_cells;
      end else begin
        stream_bin_q  <= (stream_bin_q + 1'b1) & bin_mask;
        stream_left_q <= stream_left_q - 1'b1;
      end
    end
  end

  // Reads in flight, at the bank and returning
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_issued_q <= 1'b0;
      stream_sent_q   <= 1'b0;
    end else begin
      stream_issued_q <= stream_go && !flush_i;
      stream_sent_q   <= stream_issued_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_go) begin
      stream_issued_read_q.bank <= stream_bank;
      stream_issued_read_q.bin  <= stream_bin_q;
      stream_issued_read_q.last <= (stream_left_q == LineW'(1));
    end
    if (stream_issued_q) begin
      stream_sent_read_q <= stream_issued_read_q;
    end
  end

  // Cell, dflag, idx, side, seg_last, line_last
  assign stream_cell = '{
          bank_rdata_i[stream_sent_read_q.bank][PowerW-1:0],
          1'b0,
          RangeW'(stream_sent_read_q.bin),
          SIDE_BOTH,
          stream_sent_read_q.last,
          stream_sent_read_q.last
      };

  eu_fifo #(
      .Width($bits(cfe_in_t)),
      .Depth(StreamDepth)
  ) u_stream_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (stream_sent_q),
      .in_ready_o (stream_push_ready),
      .in_data_i  (stream_cell),
      .out_valid_o(cfe_valid_o),
      .out_ready_i(cfe_ready_i),
      .out_data_o (cfe_o),
      .count_o    (stream_count)
  );

  // ===========================================================================
  // Decision read-back
  // ===========================================================================

  logic                                  dec_valid;
  dop_dec_t                              dec;
  logic        [           TileBinW-1:0] dec_slot_q;
  logic        [               BinW-1:0] dec_bin_q;
  logic                                  flag_rd_want;
  logic                                  flag_rd_go;
  logic        [           NciBankW-1:0] flag_rd_bank;
  logic        [            NciRowW-1:0] flag_rd_row;
  logic                                  flag_issued_q;
  flag_read_t                            flag_issued_read_q;
  logic                                  flag_sent_q;
  flag_read_t                            flag_sent_read_q;
  flag_write_t                           flag_entry;
  flag_write_t                           flag_head;
  logic                                  flag_head_valid;
  logic                                  flag_push_ready;
  logic        [$clog2(FlagDepth+1)-1:0] flag_count;
  logic                                  flag_wr_go;
  logic                                  flag_rd_half;
  logic        [           HalfBinW-1:0] flag_rd_pair;
  word_loc_t                             flag_rd_loc;

  eu_skid #(
      .Width($bits(dop_dec_t))
  ) u_dec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (dec_valid_i),
      .in_ready_o (dec_ready_o),
      .in_data_i  (dec_i),
      .out_valid_o(dec_valid),
      .out_ready_i(flag_rd_go),
      .out_data_o (dec)
  );

  assign flag_rd_half = half_of(dec_bin_q, half_mask_i);
  assign flag_rd_pair = pair_of(dec_bin_q[HalfBinW-1:0], half_mask_i, base_i);
  assign flag_rd_loc = locate(dec_slot_q, flag_rd_half, flag_rd_pair);
  assign flag_rd_bank = flag_rd_loc.bank;
  assign flag_rd_row = flag_rd_loc.row;

  // The word chosen now lands in the write queue two cycles later, so the
  // queue must have room for everything in flight even if no flag write goes.
  assign flag_rd_want = dec_valid
                      && (32'(flag_issued_q) + 32'(flag_sent_q) + 32'(flag_count)
                          <= (flag_wr_go ? 32'd3 : 32'd2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_slot_q <= '0;
      dec_bin_q  <= '0;
    end else if (flush_i || row_start_i) begin
      dec_slot_q <= '0;
      dec_bin_q  <= '0;
    end else if (flag_rd_go) begin
      if (dec_bin_q == bin_mask) begin
        dec_slot_q <= dec_slot_q + 1'b1;
        dec_bin_q  <= '0;
      end else begin
        dec_bin_q <= dec_bin_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_issued_q <= 1'b0;
      flag_sent_q   <= 1'b0;
    end else begin
      flag_issued_q <= flag_rd_go && !flush_i;
      flag_sent_q   <= flag_issued_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flag_rd_go) begin
      flag_issued_read_q.bank      <= flag_rd_bank;
      flag_issued_read_q.row       <= flag_rd_row;
      flag_issued_read_q.flag      <= dec.flag;
      flag_issued_read_q.last_line <= (dec_slot_q == last_slot);
    end
    if (flag_issued_q) begin
      flag_sent_read_q <= flag_issued_read_q;
    end
  end

  always_comb begin
    flag_entry.bank      = flag_sent_read_q.bank;
    flag_entry.row       = flag_sent_read_q.row;
    flag_entry.flag      = flag_sent_read_q.flag;
    flag_entry.last_line = flag_sent_read_q.last_line;
    flag_entry.power     = bank_rdata_i[flag_sent_read_q.bank][PowerW-1:0];
  end

  eu_fifo #(
      .Width($bits(flag_write_t)),
      .Depth(FlagDepth)
  ) u_flag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (flag_sent_q),
      .in_ready_o (flag_push_ready),
      .in_data_i  (flag_entry),
      .out_valid_o(flag_head_valid),
      .out_ready_i(flag_wr_go),
      .out_data_o (flag_head),
      .count_o    (flag_count)
  );

  // ===========================================================================
  // Bank requests, by priority
  // ===========================================================================

  bank_mask_t flag_wr_mask;
  bank_mask_t flag_rd_mask;
  bank_mask_t stream_mask;
  bank_mask_t busy_flag_wr;
  bank_mask_t busy_flag_rd;

  assign flag_wr_go   = flag_head_valid && ((bank_bit(flag_head.bank) & busy_i) == '0);
  assign flag_wr_mask = flag_wr_go ? bank_bit(flag_head.bank) : '0;
  assign busy_flag_wr = busy_i | flag_wr_mask;

  assign flag_rd_go   = flag_rd_want && ((bank_bit(flag_rd_bank) & busy_flag_wr) == '0);
  assign flag_rd_mask = flag_rd_go ? bank_bit(flag_rd_bank) : '0;
  assign busy_flag_rd = busy_flag_wr | flag_rd_mask;

  assign stream_go    = stream_want && ((bank_bit(stream_bank) & busy_flag_rd) == '0);
  assign stream_mask  = stream_go ? bank_bit(stream_bank) : '0;

  assign next_mask_o  = flag_wr_mask | flag_rd_mask | stream_mask;

  // Request registers
  bank_mask_t               flag_wr_mask_q;
  logic       [NciRowW-1:0] flag_wr_row_q;
  logic       [  WordW-1:0] flag_wr_data_q;
  bank_mask_t               flag_rd_mask_q;
  logic       [NciRowW-1:0] flag_rd_row_q;
  bank_mask_t               stream_mask_q;
  logic       [NciRowW-1:0] stream_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_wr_mask_q <= '0;
      flag_rd_mask_q <= '0;
      stream_mask_q  <= '0;
    end else if (flush_i) begin
      flag_wr_mask_q <= '0;
      flag_rd_mask_q <= '0;
      stream_mask_q  <= '0;
    end else begin
      flag_wr_mask_q <= flag_wr_mask;
      flag_rd_mask_q <= flag_rd_mask;
      stream_mask_q  <= stream_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flag_wr_go) begin
      flag_wr_row_q  <= flag_head.row;
      flag_wr_data_q <= {flag_head.flag, flag_head.power};
    end
    if (flag_rd_go) begin
      flag_rd_row_q <= flag_rd_row;
    end
    if (stream_go) begin
      stream_row_q <= stream_row;
    end
  end

  assign flag_wr_mask_o = flag_wr_mask_q;
  assign flag_wr_row_o  = flag_wr_row_q;
  assign flag_wr_data_o = flag_wr_data_q;
  assign flag_rd_mask_o = flag_rd_mask_q;
  assign flag_rd_row_o  = flag_rd_row_q;
  assign stream_mask_o  = stream_mask_q;
  assign stream_row_o   = stream_row_q;

  // ===========================================================================
  // Flags of the last line
  // ===========================================================================

  logic [BinW:0] flag_bins_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_bins_q <= '0;
    end else if (flush_i || row_start_i) begin
      flag_bins_q <= '0;
    end else if (flag_wr_go && flag_head.last_line) begin
      flag_bins_q <= flag_bins_q + 1'b1;
    end
  end

  assign flag_bins_o = flag_bins_q;
  assign busy_o      = stream_active_q || stream_issued_q || stream_sent_q || cfe_valid_o
                     || dec_valid || flag_issued_q || flag_sent_q || flag_head_valid
                     || flag_wr_mask_q != '0;

  // Checked by assertions only
  logic unused_checks;

  assign unused_checks = ^{stream_push_ready, flag_push_ready, dec.idx, dec.line_last};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_STABLE_HS(cfe_stable, cfe_valid_o, cfe_ready_i || flush_i, cfe_o)
  `EU_ASSERT(stream_push_has_room, stream_sent_q |-> stream_push_ready)
  `EU_ASSERT(flag_push_has_room, flag_sent_q |-> flag_push_ready)
  `EU_ASSERT(row_start_when_idle, row_start_i |-> !busy_o)
  `EU_ASSERT(dec_bin_in_order, dec_valid |-> dec.idx == dec_bin_q)
  `EU_ASSERT(dec_line_last_on_last_bin, dec_valid |-> dec.line_last == (dec_bin_q == bin_mask))
  `EU_ASSERT(dec_within_row, dec_valid |-> 32'(dec_slot_q) < 32'(lines_i))
  `EU_ASSERT(flag_bins_bounded,
             flag_wr_go && flag_head.last_line |-> flag_bins_q <= {1'b0, bin_mask})
  `EU_ASSERT(stream_slot_bounded, stream_active_q |-> 32'(stream_slot_q) < 32'(lines_i))
  `EU_ASSERT(flag_write_read_disjoint, (flag_wr_mask_q & flag_rd_mask_q) == '0)
  `EU_ASSERT(flag_write_stream_disjoint, (flag_wr_mask_q & stream_mask_q) == '0)
  `EU_ASSERT(flag_read_stream_disjoint, (flag_rd_mask_q & stream_mask_q) == '0)
  `EU_ASSERT(sweep_avoids_busy_banks, (next_mask_o & busy_i) == '0)
  `EU_ASSERT(stream_request_in_flight, (stream_mask_q != '0) == stream_issued_q)
  `EU_ASSERT(flag_read_request_in_flight, (flag_rd_mask_q != '0) == flag_issued_q)

endmodule
