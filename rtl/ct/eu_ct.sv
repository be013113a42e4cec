// =============================================================================
// eu_ct.sv : single-buffered corner turn from the cube to the FFT
// =============================================================================

`include "eu_assert.svh"

module eu_ct
  import eu_pkg::*;
  import eu_ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic start_i,
    input logic flush_i,

    // Tile read client
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output rd_cmd_t  cmd_o,
    input  logic     rsv_valid_i,
    output logic     rsv_ready_o,
    input  rd_rsv_t  rsv_i,
    input  logic     data_valid_i,
    input  rd_beat_t data_i,

    // Lines to the FFT
    output logic    out_valid_o,
    input  logic    out_ready_i,
    output fft_in_t out_o,

    output logic busy_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned ReadPorts = 2;
  localparam int unsigned RowBytes = TileBins * 4;
  localparam int unsigned BufferRows = Slots / TileBins;
  localparam logic [TileBinW-1:0] FullBin = TileBinW'(TileBins - 1);

  logic clear;
  logic finish;
  logic access;

  assign clear = start_i || flush_i;

  // ===========================================================================
  // Job geometry
  // ===========================================================================

  logic                 active_q;
  logic [ FftLog2W-1:0] log2_q;
  logic [     RowW-1:0] last_row_q;
  logic [ TileBinW-1:0] last_bin_q;
  logic [    ChanW-1:0] last_chan_q;
  logic [  RegionW-1:0] last_region_q;
  logic [   ChirpW-1:0] last_chirp_q;
  logic [ HalfBinW-1:0] last_pair_q;
  logic [RangeCntW-1:0] range_last;
  logic [ ChanCntW-1:0] chan_last;

  assign range_last = cfg_i.range_count - 1'b1;
  assign chan_last  = cfg_i.channels - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log2_q        <= FftLog2W'(FftLog2Max);
      last_row_q    <= '0;
      last_bin_q    <= '0;
      last_chan_q   <= '0;
      last_region_q <= '0;
      last_chirp_q  <= '0;
      last_pair_q   <= '0;
    end else if (start_i) begin
      log2_q        <= cfg_i.fft_log2;
      last_row_q    <= range_last[RangeW-1:TileBinW];
      last_bin_q    <= range_last[TileBinW-1:0];
      last_chan_q   <= chan_last[ChanW-1:0];
      last_region_q <= RegionW'((BufferRows >> cfg_i.fft_log2) - 1);
      last_chirp_q  <= ChirpW'((1 << cfg_i.fft_log2) - 1);
      last_pair_q   <= HalfBinW'((1 << (cfg_i.fft_log2 - 1'b1)) - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  assign busy_o = active_q;

  // Buffer row of a chirp in a region
  function automatic logic [ChirpW-1:0] buffer_row(input logic [RegionW-1:0] region,
                                                   input logic [ChirpW-1:0] chirp,
                                                   input logic [FftLog2W-1:0] log2);
    return (ChirpW'(region) << log2) | chirp;
  endfunction

  // ===========================================================================
  // Read commands, one per tile row
  // ===========================================================================

  logic                cmd_valid_q;
  logic [    RowW-1:0] cmd_row_q;
  logic [AxiAddrW-1:0] cmd_addr_q;
  logic [TileBinW-1:0] cmd_last_bin;
  logic                cmd_fire;

  assign cmd_fire     = cmd_valid_q && cmd_ready_i;
  assign cmd_last_bin = (cmd_row_q == last_row_q) ? last_bin_q : FullBin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_row_q   <= '0;
      cmd_addr_q  <= '0;
    end else if (flush_i) begin
      cmd_valid_q <= 1'b0;
    end else if (start_i) begin
      cmd_valid_q <= 1'b1;
      cmd_row_q   <= '0;
      cmd_addr_q  <= cfg_i.cube_base + AxiAddrW'({cfg_i.range_start, 2'b00});
    end else if (cmd_fire) begin
      cmd_valid_q <= (cmd_row_q != last_row_q);
      cmd_row_q   <= cmd_row_q + 1'b1;
      cmd_addr_q  <= cmd_addr_q + AxiAddrW'(RowBytes);
    end
  end

  always_comb begin
    cmd_o           = '0;
    cmd_o.addr      = cmd_addr_q;
    cmd_o.run_elems = RunElemW'(cmd_last_bin) + 1'b1;
    cmd_o.runs1     = 10'(1) << log2_q;
    cmd_o.stride1   = cfg_i.cube_chirp_stride;
    cmd_o.runs2     = cfg_i.channels;
    cmd_o.stride2   = cfg_i.cube_chan_stride;
    cmd_o.gather    = 1'b0;
  end

  assign cmd_valid_o = cmd_valid_q;

  // ===========================================================================
  // Slot credits
  // ===========================================================================

  // free_q counts slot positions, absent bins included, between the end of
  // the last reserved run and one buffer ahead of the reader. A burst is
  // reserved only when its last slot is within that window, which is exactly
  // when the reader has freed the slot in the tile before it in the same
  // region. The burst that ends a run also takes the absent bins after it, so
  // its cost is the rest of the run and does not depend on its size.

  logic [TileBinW-1:0] res_bin_q;
  logic [  ChirpW-1:0] res_chirp_q;
  logic [   ChanW-1:0] res_chan_q;
  logic [    RowW-1:0] res_row_q;
  logic [TileBinW-1:0] res_last_bin;
  logic [  RsvElemW:0] res_run_left;
  logic [ CreditW-1:0] res_rest;
  logic                res_run_end;
  logic [ CreditW-1:0] res_need;
  logic                rsv_fire;
  logic [ CreditW-1:0] free_q;
  logic [ CreditW-1:0] free_add;
  logic [ CreditW-1:0] free_sub;
  logic [ CreditW-1:0] release_q;

  assign res_last_bin = (res_row_q == last_row_q) ? last_bin_q : FullBin;
  assign res_run_left = (RsvElemW + 1)'(res_last_bin) + 1'b1 - (RsvElemW + 1)'(res_bin_q);
  assign res_rest = CreditW'(TileBins) - CreditW'(res_bin_q);
  assign res_run_end = ((RsvElemW + 1)'(rsv_i.elems) == res_run_left);
  assign res_need = res_run_end ? res_rest : CreditW'(rsv_i.elems);
  assign rsv_ready_o  = active_q && !flush_i &&
                        (res_run_end ? (res_rest <= free_q) : (CreditW'(rsv_i.elems) <= free_q));
  assign rsv_fire = rsv_valid_i && rsv_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_bin_q   <= '0;
      res_chirp_q <= '0;
      res_chan_q  <= '0;
      res_row_q   <= '0;
    end else if (clear) begin
      res_bin_q   <= '0;
      res_chirp_q <= '0;
      res_chan_q  <= '0;
      res_row_q   <= '0;
    end else if (rsv_fire) begin
      if (res_run_end) begin
        res_bin_q <= '0;
        if (res_chirp_q == last_chirp_q) begin
          res_chirp_q <= '0;
          if (res_chan_q == last_chan_q) begin
            res_chan_q <= '0;
            res_row_q  <= res_row_q + 1'b1;
          end else begin
            res_chan_q <= res_chan_q + 1'b1;
          end
        end else begin
          res_chirp_q <= res_chirp_q + 1'b1;
        end
      end else begin
        res_bin_q <= res_bin_q + TileBinW'(rsv_i.elems);
      end
    end
  end

  assign free_sub = rsv_fire ? res_need : '0;
  assign free_add = access ? release_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= CreditW'(Slots);
    end else if (clear) begin
      free_q <= CreditW'(Slots);
    end else begin
      free_q <= free_q + free_add - free_sub;
    end
  end

  // ===========================================================================
  // Write position
  // ===========================================================================

  logic [   BeatW-1:0] wr_beat_q;
  logic [  ChirpW-1:0] wr_chirp_q;
  logic [   ChanW-1:0] wr_chan_q;
  logic [    RowW-1:0] wr_row_q;
  logic [ RegionW-1:0] wr_region_q;
  logic                wr_take;
  logic [TileBinW-1:0] wr_last_bin;
  logic                wr_run_last;
  logic                wr_chirp_last;
  logic                wr_tile_last;
  logic                wr_chan_last;

  assign wr_take       = data_valid_i && active_q && !flush_i;
  assign wr_last_bin   = (wr_row_q == last_row_q) ? last_bin_q : FullBin;
  assign wr_run_last   = (wr_beat_q == wr_last_bin[TileBinW-1:BeatW]);
  assign wr_chirp_last = (wr_chirp_q == last_chirp_q);
  assign wr_tile_last  = wr_run_last && wr_chirp_last;
  assign wr_chan_last  = (wr_chan_q == last_chan_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_beat_q   <= '0;
      wr_chirp_q  <= '0;
      wr_chan_q   <= '0;
      wr_row_q    <= '0;
      wr_region_q <= '0;
    end else if (clear) begin
      wr_beat_q   <= '0;
      wr_chirp_q  <= '0;
      wr_chan_q   <= '0;
      wr_row_q    <= '0;
      wr_region_q <= '0;
    end else if (wr_take) begin
      wr_beat_q <= wr_run_last ? '0 : wr_beat_q + 1'b1;
      if (wr_run_last) begin
        wr_chirp_q <= wr_chirp_last ? '0 : wr_chirp_q + 1'b1;
      end
      if (wr_tile_last) begin
        wr_region_q <= (wr_region_q == last_region_q) ? '0 : wr_region_q + 1'b1;
        wr_chan_q   <= wr_chan_last ? '0 : wr_chan_q + 1'b1;
        if (wr_chan_last) begin
          wr_row_q <= wr_row_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Write addresses
  // ===========================================================================

  logic       [SlotW-1:0]                wr_index;
  logic       [SlotW-1:0]                wr_addr;
  logic       [      1:0][    SlotW-1:0] wr_flip_mask;
  logic       [      1:0][IndexBitW-1:0] wr_flip_bit;
  bank_addr_t                            wr_lane_addr [BeatElems];

  assign wr_index    = {buffer_row(wr_region_q, wr_chirp_q, log2_q), wr_beat_q, 2'b00};
  assign wr_flip_bit = {IndexBitW'(1), IndexBitW'(0)};

  eu_ct_perm #(
      .Flips(2)
  ) u_wr_perm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .log2_i     (log2_q),
      .clear_i    (clear),
      .advance_i  (wr_take && wr_tile_last && (wr_region_q == last_region_q)),
      .index_i    (wr_index),
      .flip_bit_i (wr_flip_bit),
      .addr_o     (wr_addr),
      .flip_mask_o(wr_flip_mask)
  );

  for (genvar lane = 0; lane < BeatElems; lane++) begin : gen_lane_addr
    assign wr_lane_addr[lane] = bank_of(
        wr_addr ^ (lane[0] ? wr_flip_mask[0] : '0) ^ (lane[1] ? wr_flip_mask[1] : '0)
    );
  end

  // Lane register
  logic [BeatElems-1:0]              lane_valid_q;
  logic [BeatElems-1:0][  BankW-1:0] lane_bank_q;
  logic [BeatElems-1:0][OffsetW-1:0] lane_offset_q;
  logic [BeatElems-1:0][  ElemW-1:0] lane_data_q;
  logic                              lane_tile_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q    <= '0;
      lane_tile_end_q <= 1'b0;
    end else if (clear) begin
      lane_valid_q    <= '0;
      lane_tile_end_q <= 1'b0;
    end else begin
      lane_valid_q    <= wr_take ? data_i.mask : '0;
      lane_tile_end_q <= wr_take && wr_tile_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      for (int unsigned lane = 0; lane < BeatElems; lane++) begin
        lane_bank_q[lane]   <= wr_lane_addr[lane].bank;
        lane_offset_q[lane] <= wr_lane_addr[lane].offset;
        lane_data_q[lane]   <= data_i.data[lane*ElemW+:ElemW];
      end
    end
  end

  // ===========================================================================
  // Tile hand-over
  // ===========================================================================

  logic [TileCntW-1:0] tiles_in_q;
  logic [TileCntW-1:0] tiles_ready_q;
  logic [TileCntW-1:0] tiles_read_q;
  logic                settle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_in_q    <= '0;
      tiles_ready_q <= '0;
    end else if (clear) begin
      tiles_in_q    <= '0;
      tiles_ready_q <= '0;
    end else begin
      if (lane_tile_end_q) begin
        tiles_in_q <= tiles_in_q + 1'b1;
      end
      if (settle) begin
        tiles_ready_q <= tiles_in_q;
      end
    end
  end

  // ===========================================================================
  // Read position
  // ===========================================================================

  logic [TileBinW-1:0] rd_bin_q;
  logic [HalfBinW-1:0] rd_pair_q;
  logic [   ChanW-1:0] rd_chan_q;
  logic [    RowW-1:0] rd_row_q;
  logic [  RangeW-1:0] rd_row_start_q;
  logic [ RegionW-1:0] rd_region_q;
  logic                rd_done_q;
  logic                rd_load;
  logic [TileBinW-1:0] rd_last_bin;
  logic                rd_pair_last;
  logic                rd_bin_last;
  logic                rd_tile_last;
  logic                rd_chan_last;
  logic                rd_row_last;
  logic                req_valid_q;

  assign rd_last_bin = (rd_row_q == last_row_q) ? last_bin_q : FullBin;
  assign rd_pair_last = (rd_pair_q == last_pair_q);
  assign rd_bin_last = (rd_bin_q == rd_last_bin);
  assign rd_tile_last = rd_pair_last && rd_bin_last;
  assign rd_chan_last = (rd_chan_q == last_chan_q);
  assign rd_row_last = (rd_row_q == last_row_q);
  assign rd_load      = active_q && !flush_i && !rd_done_q && (tiles_ready_q != tiles_read_q) &&
                        (!req_valid_q || access);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bin_q       <= '0;
      rd_pair_q      <= '0;
      rd_chan_q      <= '0;
      rd_row_q       <= '0;
      rd_row_start_q <= '0;
      rd_region_q    <= '0;
      rd_done_q      <= 1'b0;
      tiles_read_q   <= '0;
    end else if (clear) begin
      rd_bin_q       <= '0;
      rd_pair_q      <= '0;
      rd_chan_q      <= '0;
      rd_row_q       <= '0;
      rd_row_start_q <= cfg_i.range_start;
      rd_region_q    <= '0;
      rd_done_q      <= 1'b0;
      tiles_read_q   <= '0;
    end else if (rd_load) begin
      rd_pair_q <= rd_pair_last ? '0 : rd_pair_q + 1'b1;
      if (rd_pair_last) begin
        rd_bin_q <= rd_bin_last ? '0 : rd_bin_q + 1'b1;
      end
      if (rd_tile_last) begin
        tiles_read_q <= tiles_read_q + 1'b1;
        rd_region_q  <= (rd_region_q == last_region_q) ? '0 : rd_region_q + 1'b1;
        rd_chan_q    <= rd_chan_last ? '0 : rd_chan_q + 1'b1;
        if (rd_chan_last) begin
          rd_row_q       <= rd_row_q + 1'b1;
          rd_row_start_q <= rd_row_start_q + RangeW'(TileBins);
          rd_done_q      <= rd_row_last;
        end
      end
    end
  end

  // ===========================================================================
  // Read addresses
  // ===========================================================================

  // Pair t reads chirps bitrev(t) and bitrev(t) + D/2, where bitrev reverses
  // the L-1 low bits. The second chirp differs in index bit L+3 only.

  logic       [HalfBinW-1:0]                pair_reversed;
  logic       [  ChirpW-1:0]                rd_chirp;
  logic       [   SlotW-1:0]                rd_index;
  logic       [   SlotW-1:0]                rd_addr;
  logic       [         0:0][    SlotW-1:0] rd_flip_mask;
  logic       [         0:0][IndexBitW-1:0] rd_flip_bit;
  bank_addr_t                               rd_port_addr  [ReadPorts];

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HalfBinW; bit_index++) begin
      pair_reversed[bit_index] = rd_pair_q[HalfBinW-1-bit_index];
    end
  end

  assign rd_chirp       = ChirpW'(pair_reversed) >> (FftLog2W'(HalfBinW + 1) - log2_q);
  assign rd_index       = {buffer_row(rd_region_q, rd_chirp, log2_q), rd_bin_q};
  assign rd_flip_bit[0] = IndexBitW'(log2_q) + IndexBitW'(3);

  eu_ct_perm #(
      .Flips(1)
  ) u_rd_perm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .log2_i     (log2_q),
      .clear_i    (clear),
      .advance_i  (rd_load && rd_tile_last && (rd_region_q == last_region_q)),
      .index_i    (rd_index),
      .flip_bit_i (rd_flip_bit),
      .addr_o     (rd_addr),
      .flip_mask_o(rd_flip_mask)
  );

  assign rd_port_addr[0] = bank_of(rd_addr);
  assign rd_port_addr[1] = bank_of(rd_addr ^ rd_flip_mask[0]);

  // ===========================================================================
  // Read request and return
  // ===========================================================================

  logic      [ReadPorts-1:0][  BankW-1:0] req_bank_q;
  logic      [ReadPorts-1:0][OffsetW-1:0] req_offset_q;
  line_tag_t                              req_tag_q;
  logic      [ HalfBinW-1:0]              req_pair_q;
  logic                                   req_last_q;
  line_tag_t                              rd_tag;
  logic                                   store_full;
  logic                                   inflight_q;
  line_tag_t                              inflight_tag_q;
  logic      [ HalfBinW-1:0]              inflight_pair_q;
  logic                                   inflight_last_q;
  logic      [ReadPorts-1:0][  ElemW-1:0] store_rdata;
  logic      [OutCountW-1:0]              out_count;
  logic                                   out_push_ready;
  fft_in_t                                out_push;

  always_comb begin
    rd_tag            = '0;
    rd_tag.range_bin  = rd_row_start_q + RangeW'(rd_bin_q);
    rd_tag.slot       = rd_bin_q;
    rd_tag.chan       = rd_chan_q;
    rd_tag.first_chan = (rd_chan_q == '0);
    rd_tag.last_chan  = rd_chan_last;
    rd_tag.last_bin   = rd_bin_last;
    rd_tag.last_job   = rd_row_last && rd_chan_last && rd_bin_last;
  end

  // The FIFO takes what is queued, in flight and read this cycle
  assign access = req_valid_q && !store_full &&
                  ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(inflight_q) <
                   (OutCountW + 1)'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      inflight_q  <= 1'b0;
    end else if (clear) begin
      req_valid_q <= 1'b0;
      inflight_q  <= 1'b0;
    end else begin
      if (rd_load) begin
        req_valid_q <= 1'b1;
      end else if (access) begin
        req_valid_q <= 1'b0;
      end
      inflight_q <= access;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      req_bank_q[0] <= rd_port_addr[0].bank;
      req_bank_q[1] <= rd_port_addr[1].bank;
      req_offset_q[0] <= rd_port_addr[0].offset;
      req_offset_q[1] <= rd_port_addr[1].offset;
      req_tag_q <= rd_tag;
      req_pair_q <= rd_pair_q;
      req_last_q <= rd_pair_last;
      release_q       <= CreditW'(ReadPorts) +
                         (rd_tile_last ? (CreditW'(FullBin - rd_last_bin) << log2_q) : '0);
    end
    if (access) begin
      inflight_tag_q  <= req_tag_q;
      inflight_pair_q <= req_pair_q;
      inflight_last_q <= req_last_q;
    end
  end

  eu_ct_store #(
      .QueueDepth(QueueDepth),
      .Lanes     (BeatElems),
      .Ports     (ReadPorts)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .wr_valid_i   (lane_valid_q),
      .wr_bank_i    (lane_bank_q),
      .wr_offset_i  (lane_offset_q),
      .wr_data_i    (lane_data_q),
      .wr_tile_end_i(lane_tile_end_q),
      .settle_o     (settle),
      .full_o       (store_full),
      .rd_valid_i   (access),
      .rd_bank_i    (req_bank_q),
      .rd_offset_i  (req_offset_q),
      .rd_data_o    (store_rdata)
  );

  always_comb begin
    out_push      = '0;
    out_push.s0   = cplx_t'(store_rdata[0]);
    out_push.s1   = cplx_t'(store_rdata[1]);
    out_push.t    = inflight_pair_q;
    out_push.tag  = inflight_tag_q;
    out_push.last = inflight_last_q;
  end

  eu_fifo #(
      .Width($bits(fft_in_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (inflight_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_push),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  assign finish = rd_done_q && !req_valid_q && !inflight_q && (out_count == '0);

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, data_i.err, data_i.last, out_push_ready, wr_last_bin[BeatW-1:0],
                           chan_last[ChanCntW-1],
                           range_last[RangeCntW-1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [BeatElems-1:0] wr_mask_expected;

  always_comb begin
    wr_mask_expected = '1;
    if (wr_run_last) begin
      wr_mask_expected = BeatElems'((2 << wr_last_bin[BeatW-1:0]) - 1);
    end
  end
`endif

  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT_STABLE_HS(out_stable, out_valid_o, out_ready_i || flush_i, out_o)

  // eu_rd withdraws a waiting reservation from the second cycle of a flush,
  // which is legal because none is accepted while flush is high
  `EU_ASSERT(rsv_stable,
             rsv_valid_i && !rsv_ready_o && !flush_i |=> flush_i || (rsv_valid_i && $stable(rsv_i)))
  `EU_ASSERT(rsv_none_in_flush, flush_i |-> !rsv_ready_o)
  `EU_ASSERT(flush_leaves_idle,
             flush_i |=> !busy_o && !cmd_valid_o && !out_valid_o && (free_q == CreditW'(Slots)))
  `EU_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)
  `EU_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `EU_ASSERT_KNOWN(rsv_ready_known, rsv_ready_o)
  `EU_ASSERT_KNOWN(busy_known, busy_o)

  `EU_ASSERT(start_when_idle, start_i |-> !active_q)
  `EU_ASSERT(credits_no_overflow, free_q + free_add <= CreditW'(Slots) + free_sub)
  `EU_ASSERT(credits_no_underflow, free_q + free_add >= free_sub)
  `EU_ASSERT(credits_all_back_at_finish, active_q && finish |-> (free_q == CreditW'(Slots)))
  `EU_ASSERT(burst_inside_run, rsv_fire |-> ((RsvElemW + 1)'(rsv_i.elems) <= res_run_left))
  `EU_ASSERT(burst_not_empty, rsv_fire |-> (rsv_i.elems != '0))
  `EU_ASSERT(data_lanes_expected, wr_take |-> (data_i.mask == wr_mask_expected))
  `EU_ASSERT(data_last_expected, wr_take |-> (data_i.last == (wr_tile_last && wr_chan_last)))
  `EU_ASSERT(data_only_reserved, wr_take |-> (wr_row_q <= last_row_q))
  `EU_ASSERT(read_ports_distinct_banks, req_valid_q |-> (req_bank_q[0] != req_bank_q[1]))
  `EU_ASSERT(ready_not_ahead_of_input, (tiles_in_q - tiles_ready_q) <= TileCntW'(Banks + 1))
  `EU_ASSERT(read_not_ahead_of_ready, (tiles_ready_q - tiles_read_q) <= TileCntW'(Banks + 1))
  `EU_ASSERT(out_push_has_room, inflight_q |-> out_push_ready)
  `EU_ASSERT(cmd_only_when_active, cmd_valid_o |-> active_q)

endmodule
