// =============================================================================
// eu_fft_bfly.sv : radix-2 butterfly of one FFT stage
// =============================================================================

`include "eu_assert.svh"

module eu_fft_bfly
  import eu_pkg::*;
  import eu_math_pkg::*;
  import eu_fft_pkg::*;
#(
    parameter int unsigned Stage = 0
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 halve_i,
    input  logic  [   TimeW-1:0] time_i,
    input  cplx_t                in0_i,
    input  cplx_t                in1_i,
    output cplx_t                out0_o,
    output cplx_t                out1_o,
    output logic  [LaneSatW-1:0] sat_o
);

  localparam int unsigned WideW = IqW + 2;

  // parts in the order re0, im0, re1, im1
  pre_round_t            pre_d  [LaneSatW];
  rounded_t              rounded[LaneSatW];
  logic signed [IqW-1:0] part_q [LaneSatW];

  assign out0_o = '{q: part_q[1], i: part_q[0]};
  assign out1_o = '{q: part_q[3], i: part_q[2]};

  if (Stage < PlainStages) begin : gen_plain

    // =========================================================================
    // Twiddle 1 or -j, one cycle
    // =========================================================================

    logic                    rotate;
    logic signed [  IqW-1:0] operand_re;
    logic signed [  IqW-1:0] operand_im;
    logic signed [WideW-1:0] sum_re;
    logic signed [WideW-1:0] diff_re;
    logic signed [WideW-1:0] sum_im;
    logic signed [WideW-1:0] diff_im;

    // Stage 1 multiplies by -j at odd times, which swaps the parts of the
    // lower input and moves the sign into the imaginary add.
    if (Stage == 0) begin : gen_one
      assign rotate = 1'b0;
      logic unused_time;
      assign unused_time = ^time_i;
    end else begin : gen_minus_j
      assign rotate = time_i[0];
      logic unused_time;
      assign unused_time = ^time_i[TimeW-1:1];
    end

    assign operand_re = rotate ? in1_i.q : in1_i.i;
    assign operand_im = rotate ? in1_i.i : in1_i.q;
    assign sum_re     = WideW'(in0_i.i) + WideW'(operand_re);
    assign diff_re    = WideW'(in0_i.i) - WideW'(operand_re);
    assign sum_im     = WideW'(in0_i.q) + WideW'(operand_im);
    assign diff_im    = WideW'(in0_i.q) - WideW'(operand_im);

    assign pre_d[0]   = pre_round_whole(sum_re);
    assign pre_d[1]   = pre_round_whole(rotate ? diff_im : sum_im);
    assign pre_d[2]   = pre_round_whole(diff_re);
    assign pre_d[3]   = pre_round_whole(rotate ? sum_im : diff_im);

    for (genvar part = 0; part < LaneSatW; part++) begin : gen_round
      assign rounded[part] = round_sat(pre_d[part], halve_i);
    end

  end else begin : gen_mult

    // =========================================================================
    // Twiddle lookup and pre-add
    // =========================================================================

    // The product uses three multipliers: k1 = c(a + b), k2 = a(d - c) and
    // k3 = b(c + d) give re = k1 - k3 and im = k1 + k2.

    logic        [TwiddleIdxW-1:0] twiddle_index;
    twiddle_t                      twiddle;
    twiddle_t                      twiddle_q;
    cplx_t                         upper_q;
    cplx_t                         lower_q;
    logic signed [          IqW:0] lower_sum_q;

    assign twiddle_index = TwiddleIdxW'(time_i[Stage-1:0]) << (TwiddleIdxW - Stage);

    eu_fft_twiddle u_twiddle (
        .index_i  (twiddle_index),
        .twiddle_o(twiddle)
    );

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        twiddle_q   <= twiddle;
        upper_q     <= in0_i;
        lower_q     <= in1_i;
        lower_sum_q <= (IqW + 1)'(in1_i.i) + (IqW + 1)'(in1_i.q);
      end
    end

    if (Stage < TimeW) begin : gen_unused_time
      logic unused_time;
      assign unused_time = ^time_i[TimeW-1:Stage];
    end

    // =========================================================================
    // Products
    // =========================================================================

    logic signed [  SumW:0] product_re_sum;
    logic signed [SumW-1:0] product_a;
    logic signed [SumW-1:0] product_b;
    logic signed [SumW-1:0] k1_q;
    logic signed [SumW-1:0] k2_q;
    logic signed [SumW-1:0] k3_q;
    cplx_t                  upper_delay_q;

    // Every product fits in 31 bits, so the top bit of the wide one is a copy.
    assign product_re_sum = twiddle_q.re * lower_sum_q;
    assign product_a      = lower_q.i * twiddle_q.diff;
    assign product_b      = lower_q.q * twiddle_q.sum;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        k1_q          <= product_re_sum[SumW-1:0];
        k2_q          <= product_a;
        k3_q          <= product_b;
        upper_delay_q <= upper_q;
      end
    end

    logic unused_product;
    assign unused_product = product_re_sum[SumW];

    // =========================================================================
    // Butterfly sums
    // =========================================================================

    logic signed [SumW-1:0] upper_re;
    logic signed [SumW-1:0] upper_im;

    assign upper_re = {{(SumW - IqW - FracW) {upper_delay_q.i[IqW-1]}}, upper_delay_q.i, FracW'(0)};
    assign upper_im = {{(SumW - IqW - FracW) {upper_delay_q.q[IqW-1]}}, upper_delay_q.q, FracW'(0)};

    assign pre_d[0] = pre_round(upper_re + k1_q - k3_q);
    assign pre_d[1] = pre_round(upper_im + k1_q + k2_q);
    assign pre_d[2] = pre_round(upper_re - k1_q + k3_q);
    assign pre_d[3] = pre_round(upper_im - k1_q - k2_q);

    pre_round_t pre_q[LaneSatW];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        pre_q <= pre_d;
      end
    end

    // =========================================================================
    // Rounding and saturation
    // =========================================================================

    for (genvar part = 0; part < LaneSatW; part++) begin : gen_round
      assign rounded[part] = round_sat(pre_q[part], halve_i);
    end


  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int part = 0; part < LaneSatW; part++) begin
        part_q[part] <= rounded[part].value;
        sat_o[part]  <= rounded[part].sat;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar part = 0; part < LaneSatW; part++) begin : gen_check
    `EU_ASSERT_CLK(sat_on_rail, sat_o[part] |-> part_q[part] inside {16'sh7fff, -16'sh8000}, clk_i,
                   1'b1)
  end

endmodule
