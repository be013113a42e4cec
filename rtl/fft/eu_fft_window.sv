// =============================================================================
// eu_fft_window.sv : window table load and window multiply
// =============================================================================

`include "eu_assert.svh"

module eu_fft_window
  import eu_pkg::*;
  import eu_math_pkg::*;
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

  localparam int unsigned CoefPerBeat = AxiDataW / WindowW;
  localparam int unsigned LaneW = $clog2(CoefPerBeat);
  localparam int unsigned TableDepth = MaxChirps / 2 / CoefPerBeat;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned BeatW = TableAddrW + 1;
  localparam int unsigned PointW = FftLog2Max - 1;

  // ===========================================================================
  // Table load
  // ===========================================================================

  // The lower and upper halves of the window sit in two tables of one beat
  // per word, read at the same address, so the two coefficients of a pair
  // come from one read cycle. The window is fetched as one run of D/2
  // elements and every beat is written on arrival, so every reservation is
  // accepted at once and the whole window can be in flight.

  typedef enum logic [1:0] {
    LoadIdle,
    LoadCmd,
    LoadData
  } load_state_e;

  load_state_e                  state_q;
  logic        [     BeatW-1:0] beat_q;
  logic        [     BeatW-1:0] last_beat;
  logic        [TableAddrW-1:0] half_mask;
  logic                         upper_half;
  logic                         store;
  logic                         store_end;
  logic                         done_q;

  assign last_beat       = BeatW'((1 << (fft_log2_i - 3)) - 1);
  assign half_mask       = TableAddrW'((1 << (fft_log2_i - 4)) - 1);
  assign upper_half      = (beat_q > BeatW'(half_mask));
  assign store           = data_valid_i && (state_q == LoadData) && !flush_i;
  assign store_end       = store && (beat_q == last_beat);
  assign rsv_ready_o     = (state_q == LoadData) && !flush_i;

  assign cmd_valid_o     = (state_q == LoadCmd);
  assign cmd_o.addr      = win_base_i;
  assign cmd_o.run_elems = RunElemW'(1) << (fft_log2_i - 1);
  assign cmd_o.runs1     = 10'd1;
  assign cmd_o.stride1   = '0;
  assign cmd_o.runs2     = ChanCntW'(1);
  assign cmd_o.stride2   = '0;
  assign cmd_o.gather    = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoadIdle;
      beat_q  <= '0;
      done_q  <= 1'b0;
    end else if (flush_i) begin
      state_q <= LoadIdle;
      beat_q  <= '0;
      done_q  <= 1'b0;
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
          if (store_end) begin
            state_q <= LoadIdle;
            done_q  <= 1'b1;
          end
        end
      endcase

      if (store) begin
        beat_q <= store_end ? '0 : beat_q + 1'b1;
      end
    end
  end

  assign win_done_o = done_q;
  assign busy_o     = (state_q != LoadIdle);

  // ===========================================================================
  // Table
  // ===========================================================================

  logic [  PointW-1:0] time_reversed;
  logic [  PointW-1:0] point;
  logic [   LaneW-1:0] lane_q;
  logic [AxiDataW-1:0] table_word    [2];

  // Point m of the pair at time t is bitrev over L-1 bits, the reversal over
  // all point bits shifted down.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < PointW; bit_index++) begin
      time_reversed[bit_index] = time_i[PointW-1-bit_index];
    end
  end

  assign point = time_reversed >> (FftLog2W'(FftLog2Max) - fft_log2_i);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      lane_q <= point[LaneW-1:0];
    end
  end

  // The tables go on macros even at the wrapper's flop limit.
  for (genvar half = 0; half < 2; half++) begin : gen_table
    eu_ram_1r1w #(
        .Width    (AxiDataW),
        .Depth    (TableDepth),
        .FlopLimit(0)
    ) u_table (
        .clk_i  (clk_i),
        .we_i   (store && (upper_half == 1'(half))),
        .waddr_i(TableAddrW'(beat_q) & half_mask),
        .wdata_i(data_i.data),
        .re_i   (en_i),
        .raddr_i(point[PointW-1:LaneW]),
        .rdata_o(table_word[half])
    );
  end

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

  assign coefficient[0] = table_word[0][lane_q*WindowW+:WindowW];
  assign coefficient[1] = table_word[1][lane_q*WindowW+:WindowW];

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
  assign unused_data = ^{rsv_valid_i, rsv_i, data_i.mask, data_i.last, data_i.err};

  if (TimeW > PointW) begin : gen_unused_time
    logic unused_time;
    assign unused_time = ^time_i[TimeW-1:PointW];
  end

  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT(rsv_while_loading, rsv_valid_i && !flush_i |-> state_q == LoadData)
  `EU_ASSERT(data_full_beat, data_valid_i && !flush_i |-> data_i.mask == '1)
  `EU_ASSERT(data_while_loading, data_valid_i && !flush_i |-> state_q == LoadData)
  `EU_ASSERT(data_last_at_end, store |-> data_i.last == (beat_q == last_beat))
  `EU_ASSERT(beat_bounded, beat_q <= last_beat || state_q != LoadData)
  `EU_ASSERT(no_read_while_loading, en_i |-> state_q == LoadIdle)
  `EU_ASSERT(size_known, busy_o |-> 32'(fft_log2_i) inside {[FftLog2Min : FftLog2Max]})

endmodule
