// =============================================================================
// eu_bfp_pkg.sv : block-floating-point Doppler-cube word
// =============================================================================

package eu_bfp_pkg;

  import eu_pkg::*;

  // ===========================================================================
  // Word format
  // ===========================================================================

  localparam int unsigned BfpExpW  = 4;
  localparam int unsigned BfpMantW = 7;
  localparam int unsigned BfpExpMax = 9;

  typedef logic signed [BfpMantW-1:0] bfp_mant_t;

  // Bits 3:0 exponent, then I and Q of the even bin, then of the odd bin
  typedef struct packed {
    bfp_mant_t            odd_q;
    bfp_mant_t            odd_i;
    bfp_mant_t            even_q;
    bfp_mant_t            even_i;
    logic [BfpExpW-1:0]   expo;
  } bfp_word_t;

  // ===========================================================================
  // Encode
  // ===========================================================================

  // Magnitude bits of one value: v for v >= 0 and ~v below zero, so that
  // -64*2^e <= v < 64*2^e holds exactly when bits 15:6+e are clear
  function automatic logic [IqW-2:0] bfp_magnitude(input logic signed [IqW-1:0] value);
    return value[IqW-2:0] ^ {(IqW - 1) {value[IqW-1]}};
  endfunction

  function automatic logic [BfpExpW-1:0] bfp_exponent(input logic [IqW-2:0] bits);
    logic [BfpExpW-1:0] expo;
    expo = '0;
    for (int unsigned e = BfpExpMax; e >= 1; e--) begin
      if (expo == '0 && bits[e+BfpMantW-2]) begin
        expo = BfpExpW'(e);
      end
    end
    return expo;
  endfunction

  // v / 2^e rounded half to even and saturated at 63. The value fits the
  // exponent, so the mantissa is bits e+6 to e and only bits 7:0 can be sticky.
  function automatic bfp_mant_t bfp_round(input logic signed [IqW-1:0] value,
                                          input logic [BfpExpW-1:0] expo);
    logic [BfpMantW:0] shifted;
    logic [       7:0] sticky_mask;
    logic              sticky;
    logic              round_up;
    shifted = (BfpMantW + 1)'({value, 1'b0} >> expo);
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      sticky_mask[bit_index] = (expo > BfpExpW'(bit_index + 1));
    end
    sticky   = |(value[7:0] & sticky_mask);
    round_up = shifted[0] && (sticky || shifted[1]) && (shifted[BfpMantW:1] != BfpMantW'(63));
    return bfp_mant_t'(shifted[BfpMantW:1] + BfpMantW'(round_up));
  endfunction

  function automatic bfp_word_t bfp_encode(input cplx_t even, input cplx_t odd);
    bfp_word_t          word;
    logic [IqW-2:0]     bits;
    bits        = bfp_magnitude(even.i) | bfp_magnitude(even.q) |
                  bfp_magnitude(odd.i) | bfp_magnitude(odd.q);
    word.expo   = bfp_exponent(bits);
    word.even_i = bfp_round(even.i, word.expo);
    word.even_q = bfp_round(even.q, word.expo);
    word.odd_i  = bfp_round(odd.i, word.expo);
    word.odd_q  = bfp_round(odd.q, word.expo);
    return word;
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  // Codes 10 to 15 are never written and decode as 9
  function automatic cplx_t bfp_decode(input bfp_word_t word, input logic odd);
    logic [BfpExpW-1:0]    expo;
    logic signed [IqW-1:0] mant_i;
    logic signed [IqW-1:0] mant_q;
    cplx_t                 sample;
    expo   = (word.expo > BfpExpW'(BfpExpMax)) ? BfpExpW'(BfpExpMax) : word.expo;
    mant_i = IqW'(odd ? word.odd_i : word.even_i);
    mant_q = IqW'(odd ? word.odd_q : word.even_q);
    sample.i = mant_i <<< expo;
    sample.q = mant_q <<< expo;
    return sample;
  endfunction

endpackage
