// =============================================================================
// eu_ang_bfly.sv : pipelined radix-2 butterfly of the angle FFTs
// =============================================================================

`include "eu_assert.svh"

module eu_ang_bfly
  import eu_pkg::*;
  import eu_math_pkg::*;
  import eu_fft_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    halve_i,
    input  twiddle_t                twiddle_i,
    input  cplx_t                   in0_i,
    input  cplx_t                   in1_i,
    output cplx_t                   out0_o,
    output cplx_t                   out1_o,
    output logic     [LaneSatW-1:0] sat_o
);

  // The pipeline never stalls. Inputs are taken every cycle and the outputs
  // follow four cycles later. The arithmetic is that of eu_fft_bfly.

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  // Baugh-Wooley form: one row of partial products per multiplier bit, the
  // products with one sign bit complemented, and one constant for their
  // weights. The rows and the constant are summed modulo 2^32 as one tree.
  localparam int unsigned LowW = IqW - 1;  // multiplicand bits below the sign
  localparam int unsigned RowsW = IqW + 1;  // multiplier bits

  function automatic logic [SumW-1:0] weight_constant();
    logic [SumW-1:0] total;
    total = '0;
    for (int i = 0; i < RowsW - 1; i++) begin
      total = total - (SumW'(1) << (i + IqW - 1));
    end
    for (int j = 0; j < IqW - 1; j++) begin
      total = total - (SumW'(1) << (j + RowsW - 1));
    end
    return total;
  endfunction

  localparam logic [SumW-1:0] WeightConstant = weight_constant();

  function automatic logic signed [SumW-1:0] multiply(input logic signed [IqW-1:0] multiplicand,
                                                      input logic signed [RowsW-1:0] multiplier);
    logic [LowW-1:0] low;
    logic            top;
    logic [SumW-1:0] row;
    logic [SumW-1:0] total;
    low   = multiplicand[LowW-1:0];
    top   = multiplicand[IqW-1];
    total = WeightConstant;
    for (int i = 0; i < RowsW - 1; i++) begin
      row   = SumW'({~(top & multiplier[i]), low & {LowW{multiplier[i]}}});
      total = total + (row << i);
    end
    row   = SumW'({top & multiplier[RowsW-1], ~(low &{LowW{multiplier[RowsW-1]}})});
    total = total + (row << (RowsW - 1));
    return total;
  endfunction

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  twiddle_t            twiddle_q;
  cplx_t               upper_q;
  cplx_t               lower_q;
  logic signed [IqW:0] lower_sum_q;
  logic        [  2:0] halve_q;

  always_ff @(posedge clk_i) begin
    twiddle_q   <= twiddle_i;
    upper_q     <= in0_i;
    lower_q     <= in1_i;
    lower_sum_q <= (IqW + 1)'(in1_i.i) + (IqW + 1)'(in1_i.q);
    halve_q     <= {halve_q[1:0], halve_i};
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  // k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d) give re = k1 - k3 and
  // im = k1 + k2.

  logic signed [SumW-1:0] product_re_sum;
  logic signed [SumW-1:0] product_a;
  logic signed [SumW-1:0] product_b;
  logic signed [SumW-1:0] k1_q;
  logic signed [SumW-1:0] k2_q;
  logic signed [SumW-1:0] k3_q;
  cplx_t                  upper_delay_q;

  // Every product fits in 31 bits, so they are formed modulo 2^32.
  assign product_re_sum = multiply(twiddle_q.re, lower_sum_q);
  assign product_a      = multiply(twiddle_q.diff, (IqW + 1)'(lower_q.i));
  assign product_b      = multiply(twiddle_q.sum, (IqW + 1)'(lower_q.q));

  always_ff @(posedge clk_i) begin
    k1_q          <= product_re_sum;
    k2_q          <= product_a;
    k3_q          <= product_b;
    upper_delay_q <= upper_q;
  end

  // ===========================================================================
  // Butterfly sums
  // ===========================================================================

  logic signed [SumW-1:0] upper_re;
  logic signed [SumW-1:0] upper_im;
  pre_round_t             pre_d    [LaneSatW];
  pre_round_t             pre_q    [LaneSatW];

  assign upper_re = {{(SumW - IqW - FracW) {upper_delay_q.i[IqW-1]}}, upper_delay_q.i, FracW'(0)};
  assign upper_im = {{(SumW - IqW - FracW) {upper_delay_q.q[IqW-1]}}, upper_delay_q.q, FracW'(0)};

  logic signed [SumW-1:0] product_re;
  logic signed [SumW-1:0] product_im;

  assign product_re = k1_q - k3_q;
  assign product_im = k1_q + k2_q;

  // parts in the order re0, im0, re1, im1
  assign pre_d[0]   = pre_round(upper_re + product_re);
  assign pre_d[1]   = pre_round(upper_im + product_im);
  assign pre_d[2]   = pre_round(upper_re - product_re);
  assign pre_d[3]   = pre_round(upper_im - product_im);

  always_ff @(posedge clk_i) begin
    pre_q <= pre_d;
  end

  // ===========================================================================
  // Rounding, saturation and output register
  // ===========================================================================

  rounded_t              rounded[LaneSatW];
  logic signed [IqW-1:0] part_q [LaneSatW];

  for (genvar part = 0; part < LaneSatW; part++) begin : gen_round
    assign rounded[part] = round_sat(pre_q[part], halve_q[2]);
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < LaneSatW; part++) begin
      part_q[part] <= rounded[part].value;
      sat_o[part]  <= rounded[part].sat;
    end
  end

  assign out0_o = '{q: part_q[1], i: part_q[0]};
  assign out1_o = '{q: part_q[3], i: part_q[2]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar part = 0; part < LaneSatW; part++) begin : gen_check
    `EU_ASSERT_CLK(sat_on_rail,
                   rounded[part].sat |-> rounded[part].value inside {16'sh7fff, -16'sh8000}, clk_i,
                   1'b1)
  end

endmodule
