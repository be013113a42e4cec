// =============================================================================
// eu_fft_bfp.sv : block-floating-point encoder of one half-line
// =============================================================================

`include "eu_assert.svh"

module eu_fft_bfp
  import eu_pkg::*;
  import eu_bfp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // One bin of the half-line per take
    input logic  take_i,
    input logic  odd_i,
    input cplx_t sample_i,

    // Block word, in the cycle of its odd bin
    output logic      word_valid_o,
    output bfp_word_t word_o
);

  // ===========================================================================
  // Even bin
  // ===========================================================================

  cplx_t even_q;

  always_ff @(posedge clk_i) begin
    if (take_i && !odd_i) begin
      even_q <= sample_i;
    end
  end

  // ===========================================================================
  // Exponent and mantissas
  // ===========================================================================

  logic [    IqW-2:0] magnitude;
  logic [BfpExpW-1:0] expo;

  // v / 2^e rounded half to even and saturated at 63. The value must fit the
  // exponent, so the mantissa is bits e+6 to e and only bits 7:0 can be sticky.
  function automatic bfp_mant_t round_value(input logic signed [IqW-1:0] value,
                                            input logic [BfpExpW-1:0] shift);
    logic [BfpMantW:0] shifted;
    logic [       7:0] sticky_mask;
    logic              sticky;
    logic              round_up;
    shifted = (BfpMantW + 1)'({value, 1'b0} >> shift);
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      sticky_mask[bit_index] = (shift > BfpExpW'(bit_index + 1));
    end
    sticky   = |(value[7:0] & sticky_mask);
    round_up = shifted[0] && (sticky || shifted[1]) && (shifted[BfpMantW:1] != BfpMantW'(63));
    return bfp_mant_t'(shifted[BfpMantW:1] + BfpMantW'(round_up));
  endfunction

  assign magnitude = bfp_magnitude(
      even_q.i
  ) | bfp_magnitude(
      even_q.q
  ) | bfp_magnitude(
      sample_i.i
  ) | bfp_magnitude(
      sample_i.q
  );
  assign expo = bfp_exponent(magnitude);

  assign word_valid_o = take_i && odd_i;
  assign word_o.expo = expo;
  assign word_o.even_i = round_value(even_q.i, expo);
  assign word_o.even_q = round_value(even_q.q, expo);
  assign word_o.odd_i = round_value(sample_i.i, expo);
  assign word_o.odd_q = round_value(sample_i.q, expo);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // read only by the assertions below
  logic unused_checked;
  assign unused_checked = ^{rst_ni, flush_i};

`ifndef SYNTHESIS
  logic even_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_held_q <= 1'b0;
    end else if (flush_i) begin
      even_held_q <= 1'b0;
    end else if (take_i) begin
      even_held_q <= !odd_i;
    end
  end

  `EU_ASSERT(odd_after_even, word_valid_o && !flush_i |-> even_held_q)
  `EU_ASSERT(even_after_odd, take_i && !odd_i && !flush_i |-> !even_held_q)
  `EU_ASSERT(word_as_package, word_valid_o |-> word_o == bfp_encode(even_q, sample_i))
  `EU_ASSERT(expo_in_range, word_valid_o |-> expo <= BfpExpW'(BfpExpMax))
  `EU_ASSERT_KNOWN(word_known, word_valid_o ? word_o : '0)
`endif

endmodule
