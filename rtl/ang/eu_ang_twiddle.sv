// =============================================================================
// eu_ang_twiddle.sv : two-port twiddle ROM from quarter-wave tables
// =============================================================================

module eu_ang_twiddle
  import eu_pkg::*;
  import eu_fft_pkg::*;
  import eu_ang_pkg::*;
(
    // Rotation port, T'(theta) over the full circle
    input  logic     [ThetaW-1:0] rot_index_i,
    output twiddle_t              rot_twiddle_o,

    // Butterfly port, T[j] over the half circle
    input  logic     [TwiddleIdxW-1:0] bfly_index_i,
    output twiddle_t                   bfly_twiddle_o
);

  localparam int unsigned QuarterW = TwiddleIdxW - 1;

  // ===========================================================================
  // Quarter turns
  // ===========================================================================

  // A quarter turn multiplies by -j, so T[j + 128] = (d, -c) for T[j] = (c, d)
  // and every table entry follows from the first 128. No entry is a tie, so
  // rounding commutes with the sign and the result is exact.
  function automatic twiddle_t turn(input twiddle_t base, input logic [1:0] quarter);
    logic signed [TwiddleW-1:0] base_im;
    logic signed [TwiddleW-1:0] re_pick;
    logic signed [TwiddleW-1:0] sum_pick;
    logic signed [TwiddleW-1:0] diff_pick;
    twiddle_t                   result;
    base_im     = base.sum - base.re;
    re_pick     = quarter[0] ? base_im : base.re;
    sum_pick    = quarter[0] ? base.diff : base.sum;
    diff_pick   = quarter[0] ? base.sum : base.diff;
    result.re   = quarter[1] ? -re_pick : re_pick;
    result.sum  = quarter[1] ? -sum_pick : sum_pick;
    result.diff = (quarter[0] ^ quarter[1]) ? -diff_pick : diff_pick;
    return result;
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  twiddle_t rot_base;
  twiddle_t bfly_base;

  eu_fft_twiddle u_rot_table (
      .index_i  ({1'b0, rot_index_i[QuarterW-1:0]}),
      .twiddle_o(rot_base)
  );

  eu_fft_twiddle u_bfly_table (
      .index_i  ({1'b0, bfly_index_i[QuarterW-1:0]}),
      .twiddle_o(bfly_base)
  );

  assign rot_twiddle_o  = turn(rot_base, rot_index_i[ThetaW-1:QuarterW]);
  assign bfly_twiddle_o = turn(bfly_base, {1'b0, bfly_index_i[TwiddleIdxW-1]});

endmodule
