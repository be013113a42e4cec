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
  // Block word
  // ===========================================================================

  assign word_valid_o = take_i && odd_i;
  assign word_o       = bfp_encode(even_q, sample_i);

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
  `EU_ASSERT(expo_in_range, word_valid_o |-> word_o.expo <= BfpExpW'(BfpExpMax))
  `EU_ASSERT_KNOWN(word_known, word_valid_o ? word_o : '0)
`endif

endmodule
