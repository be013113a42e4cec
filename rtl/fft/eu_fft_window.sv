// =============================================================================
// eu_fft_window.sv : window table load and window multiply
// =============================================================================

`include "eu_assert.svh"

module eu_fft_window
  import eu_pkg::*;
  import eu_fft_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [FftLog2W-1:0] fft_log2_i,
    input  logic [AxiAddrW-1:0] win_base_i,
    input  logic                flush_i,
    input  logic                win_start_i,
    output logic                win_done_o,

    // Window read client
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output rd_cmd_t  cmd_o,
    input  logic     rsv_valid_i,
    output logic     rsv_ready_o,
    input  rd_rsv_t  rsv_i,
    input  logic     data_valid_i,
    input  rd_beat_t data_i,

    // Samples, entering at depth 1 and leaving at depth 3
    input  logic                 en_i,
    input  logic  [   TimeW-1:0] time_i,
    input  cplx_t                in0_i,
    input  cplx_t                in1_i,
    output cplx_t                out0_o,
    output cplx_t                out1_o,
    output logic  [LaneSatW-1:0] sat_o,

    output logic busy_o
);

  localparam int unsigned TableDepth = MaxChirps / 2;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned CoefPerBeat = AxiDataW / WindowW;
  localparam int unsigned WordW = $clog2(CoefPerBeat);
  localparam int unsigned PairW = TableAddrW - WordW;
  localparam int unsigned PairBeats = 2;
  localparam logic [RunElemW-1:0] RunElems = RunElemW'(BeatElems);

  // ===========================================================================
  // Table load
  // ===========================================================================

  // Each table word holds w[a] in its low half and w[a + D/2] in its high half.
  // The fetch alternates one beat from each half of the table, and every such
  // pair of beats is stored as eight words. Only one pair is reserved at a time
  // because the RAM has no write mask.

  typedef enum logic [1:0] {
    LoadIdle,
    LoadCmd,
    LoadData
  } load_state_e;

  load_state_e                state_q;
  logic        [         1:0] reserved_q;
  logic                       second_q;
  logic                       store_q;
  logic        [   WordW-1:0] word_q;
  logic        [   PairW-1:0] pair_q;
  logic        [   PairW-1:0] last_pair;
  logic        [AxiDataW-1:0] lower_beat_q;
  logic        [AxiDataW-1:0] upper_beat_q;
  logic                       rsv_fire;
  logic                       store_end;
  logic                       done_q;

  assign last_pair       = PairW'((1 << (fft_log2_i - 4)) - 1);
  assign rsv_ready_o     = (state_q == LoadData) && (reserved_q < 2'(PairBeats)) && !flush_i;
  assign rsv_fire        = rsv_valid_i && rsv_ready_o;
  assign store_end       = store_q && (word_q == '1);

  assign cmd_valid_o     = (state_q == LoadCmd);
  assign cmd_o.addr      = win_base_i;
  assign cmd_o.run_elems = RunElems;
  assign cmd_o.runs1     = 10'(PairBeats);
  assign cmd_o.stride1   = StrideW'(1) << fft_log2_i;
  assign cmd_o.runs2     = ChanCntW'(1) << (fft_log2_i - 4);
  assign cmd_o.stride2   = StrideW'(BeatBytes);
  assign cmd_o.gather    = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= LoadIdle;
      reserved_q <= '0;
      second_q   <= 1'b0;
      store_q    <= 1'b0;
      word_q     <= '0;
      pair_q     <= '0;
      done_q     <= 1'b0;
    end else if (flush_i) begin
      state_q    <= LoadIdle;
      reserved_q <= '0;
      second_q   <= 1'b0;
      store_q    <= 1'b0;
      word_q     <= '0;
      pair_q     <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;

      unique case (state_q)
        LoadIdle: begin
          if (win_start_i) begin
            state_q <= LoadCmd;
          end
        end
        LoadCmd: begin
          if (cmd_ready_i) begin
            state_q <= LoadData;
          end
        end
        default: begin
          if (store_end && (pair_q == last_pair)) begin
            state_q <= LoadIdle;
            done_q  <= 1'b1;
          end
        end
      endcase

      reserved_q <= reserved_q + 2'(rsv_fire) - (store_end ? 2'(PairBeats) : 2'd0);

      if (data_valid_i) begin
        second_q <= !second_q;
        store_q  <= second_q;
      end else if (store_end) begin
        store_q <= 1'b0;
      end

      if (store_q) begin
        word_q <= word_q + 1'b1;
      end

      if (store_end) begin
        pair_q <= (pair_q == last_pair) ? '0 : pair_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_i && !second_q) begin
      lower_beat_q <= data_i.data;
    end
    if (data_valid_i && second_q) begin
      upper_beat_q <= data_i.data;
    end
  end

  assign win_done_o = done_q;
  assign busy_o     = (state_q != LoadIdle);

  // ===========================================================================
  // Table
  // ===========================================================================

  logic [     TimeW-1:0] time_reversed;
  logic [TableAddrW-1:0] read_addr;
  logic [TableAddrW-1:0] table_addr;
  logic [ 2*WindowW-1:0] store_word;
  logic [ 2*WindowW-1:0] coefficients;

  // bitrev over L-1 bits is the 8-bit reversal shifted down
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < TimeW; bit_index++) begin
      time_reversed[bit_index] = time_i[TimeW-1-bit_index];
    end
  end

  assign read_addr = time_reversed >> (FftLog2W'(FftLog2Max) - fft_log2_i);
  assign table_addr = store_q ? {pair_q, word_q} : read_addr;
  assign store_word = {
    upper_beat_q[word_q*WindowW+:WindowW], lower_beat_q[word_q*WindowW+:WindowW]
  };

  eu_ram_1rw #(
      .Width(2 * WindowW),
      .Depth(TableDepth)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (store_q || en_i),
      .we_i   (store_q),
      .addr_i (table_addr),
      .wdata_i(store_word),
      .rdata_o(coefficients)
  );

  // ===========================================================================
  // Multiply
  // ===========================================================================

  cplx_t                     sample_q   [       2];
  logic        [WindowW-1:0] coefficient[       2];
  logic signed [     SumW:0] product    [LaneSatW];
  pre_round_t                pre_q      [LaneSatW];
  rounded_t                  rounded    [LaneSatW];
  logic signed [    IqW-1:0] part_q     [LaneSatW];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sample_q[0] <= in0_i;
      sample_q[1] <= in1_i;
    end
  end

  assign coefficient[0] = coefficients[WindowW-1:0];
  assign coefficient[1] = coefficients[2*WindowW-1:WindowW];

  // The coefficient is unsigned and the product fits in 32 bits.
  for (genvar lane = 0; lane < 2; lane++) begin : gen_product
    assign product[2*lane]   = sample_q[lane].i * $signed({1'b0, coefficient[lane]});
    assign product[2*lane+1] = sample_q[lane].q * $signed({1'b0, coefficient[lane]});
  end

  for (genvar part = 0; part < LaneSatW; part++) begin : gen_round
    assign rounded[part] = round_sat(pre_q[part], 1'b1);
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int part = 0; part < LaneSatW; part++) begin
        pre_q[part]  <= pre_round(product[part][SumW-1:0]);
        part_q[part] <= rounded[part].value;
        sat_o[part]  <= rounded[part].sat;
      end
    end
  end

  assign out0_o = '{q: part_q[1], i: part_q[0]};
  assign out1_o = '{q: part_q[3], i: part_q[2]};

  logic unused_product;
  assign unused_product = ^{product[0][SumW], product[1][SumW], product[2][SumW], product[3][SumW]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_data;
  assign unused_data = ^{rsv_i, data_i.mask, data_i.last, data_i.err};

  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT(rsv_one_beat, rsv_fire |-> rsv_i.elems == RsvElemW'(BeatElems))
  `EU_ASSERT(data_full_beat, data_valid_i && !flush_i |-> data_i.mask == '1)
  `EU_ASSERT(data_reserved, data_valid_i && !flush_i |-> state_q == LoadData && !store_q)
  `EU_ASSERT(reserved_bounded, reserved_q <= 2'(PairBeats))
  `EU_ASSERT(no_read_while_loading, en_i |-> !store_q)
  `EU_ASSERT(size_known, busy_o |-> 32'(fft_log2_i) inside {[FftLog2Min : FftLog2Max]})

endmodule
