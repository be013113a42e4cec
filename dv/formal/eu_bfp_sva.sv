// =============================================================================
// eu_bfp_sva.sv : encode and decode checks of the block word
// =============================================================================

// The reference is written from the word format, not from eu_bfp_pkg, which
// supplies only the results under test.

module eu_bfp_sva
  import eu_pkg::*;
  import eu_bfp_pkg::*;
#(
    parameter bit CheckExponent = 1'b1,
    parameter bit CheckRound    = 1'b1,
    parameter bit CheckExact    = 1'b1,
    parameter bit CheckDecode   = 1'b1
) (
    input logic      clk_i,
    input cplx_t     even_i,
    input cplx_t     odd_i,
    input bfp_word_t word_i
);

  localparam int Lanes = 4;
  localparam int MantMax = 63;
  localparam int MantRange = 64;

  // ===========================================================================
  // Encode and decode under test
  // ===========================================================================

  bfp_word_t word;
  cplx_t     even_back;
  cplx_t     odd_back;
  cplx_t     raw_even;
  cplx_t     raw_odd;

  assign word      = bfp_encode(even_i, odd_i);
  assign even_back = bfp_decode(word, 1'b0);
  assign odd_back  = bfp_decode(word, 1'b1);
  assign raw_even  = bfp_decode(word_i, 1'b0);
  assign raw_odd   = bfp_decode(word_i, 1'b1);

  // Lanes in word order: I and Q of the even bin, then of the odd bin
  int value   [Lanes];
  int mant    [Lanes];
  int back    [Lanes];
  int raw_mant[Lanes];
  int raw_back[Lanes];

  always_comb begin
    value    = '{int'(even_i.i), int'(even_i.q), int'(odd_i.i), int'(odd_i.q)};
    mant     = '{int'(word.even_i), int'(word.even_q), int'(word.odd_i), int'(word.odd_q)};
    back     = '{int'(even_back.i), int'(even_back.q), int'(odd_back.i), int'(odd_back.q)};
    raw_mant = '{int'(word_i.even_i), int'(word_i.even_q), int'(word_i.odd_i), int'(word_i.odd_q)};
    raw_back = '{int'(raw_even.i), int'(raw_even.q), int'(raw_odd.i), int'(raw_odd.q)};
  end

  // ===========================================================================
  // Exponent reference
  // ===========================================================================

  int   expo;
  int   step;
  logic expo_legal;
  logic fits_all;
  logic fits_lower;
  logic small_all;

  always_comb begin
    expo       = int'(word.expo);
    expo_legal = (expo <= BfpExpMax);
    step       = 1 <<< (expo_legal ? expo : 0);
    fits_all   = 1'b1;
    fits_lower = 1'b1;
    small_all  = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (value[lane] < -MantRange * step || value[lane] > MantRange * step - 1) fits_all = 1'b0;

      // range of e - 1, doubled to stay in integers
      if (2 * value[lane] < -MantRange * step || 2 * value[lane] > MantRange * step - 2) begin
        fits_lower = 1'b0;
      end

      if (value[lane] < -MantRange || value[lane] > MantMax) small_all = 1'b0;
    end
  end

  // ===========================================================================
  // Rounding reference
  // ===========================================================================

  // rhe(v, e) from q = floor(v / 2^e) and rem = v - q·2^e, then the clip at 63
  int   quotient    [Lanes];
  int   remainder   [Lanes];
  int   expected    [Lanes];
  int   error       [Lanes];
  logic round_even;
  logic round_error;
  logic exact_back;

  always_comb begin
    round_even  = 1'b1;
    round_error = 1'b1;
    exact_back  = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      quotient[lane]  = value[lane] >>> (expo_legal ? expo : 0);
      remainder[lane] = value[lane] - quotient[lane] * step;
      expected[lane]  = quotient[lane];
      if (step > 1 && (2 * remainder[lane] > step ||
                       (2 * remainder[lane] == step && quotient[lane][0]))) begin
        expected[lane] = quotient[lane] + 1;
      end
      if (expected[lane] > MantMax) expected[lane] = MantMax;
      if (mant[lane] != expected[lane]) round_even = 1'b0;

      error[lane] = back[lane] - value[lane];
      if (error[lane] < 0) error[lane] = -error[lane];
      if (2 * error[lane] > step && !(mant[lane] == MantMax && error[lane] < step)) begin
        round_error = 1'b0;
      end
      if (back[lane] != value[lane]) exact_back = 1'b0;
    end
  end

  // ===========================================================================
  // Decode reference
  // ===========================================================================

  // Codes 10 to 15 decode with the exponent 9
  int   raw_step;
  logic raw_value;

  always_comb begin
    raw_step  = (int'(word_i.expo) > BfpExpMax) ? (1 <<< BfpExpMax) : (1 <<< int'(word_i.expo));
    raw_value = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (raw_back[lane] != raw_mant[lane] * raw_step) raw_value = 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // bfp_expo_fits:    e is 0 to 9 and all four values lie in [-64·2^e, 64·2^e - 1]
  // bfp_expo_least:   for e > 0, some value lies outside the range of e - 1
  // bfp_round_error:  each decoded value is within 2^(e-1) of its input, or
  //                   its mantissa is 63 and it is within 2^e - 1
  // bfp_round_even:   each mantissa is min(rhe(v, e), 63)
  // bfp_exact:        values of -64 to 63 decode to themselves
  // bfp_decode_value: every word decodes to its mantissas times 2^min(code, 9)

`ifdef FORMAL

  always_comb begin
    if (CheckExponent) begin
      bfp_expo_fits : assert (expo_legal && fits_all);
      bfp_expo_least : assert (expo == 0 || !fits_lower);
    end
    if (CheckRound) begin
      bfp_round_error : assert (round_error);
      bfp_round_even : assert (round_even);
    end
    if (CheckExact) begin
      bfp_exact : assert (!small_all || exact_back);
    end
    if (CheckDecode) begin
      bfp_decode_value : assert (raw_value);
    end
  end

`else

  logic unused_checks;
  assign unused_checks = CheckExponent ^ CheckRound ^ CheckExact ^ CheckDecode;

  bfp_expo_fits :
  assert property (@(posedge clk_i) expo_legal && fits_all)
  else $error("%m: bfp_expo_fits");

  bfp_expo_least :
  assert property (@(posedge clk_i) expo == 0 || !fits_lower)
  else $error("%m: bfp_expo_least");

  bfp_round_error :
  assert property (@(posedge clk_i) round_error)
  else $error("%m: bfp_round_error");

  bfp_round_even :
  assert property (@(posedge clk_i) round_even)
  else $error("%m: bfp_round_even");

  bfp_exact :
  assert property (@(posedge clk_i) !small_all || exact_back)
  else $error("%m: bfp_exact");

  bfp_decode_value :
  assert property (@(posedge clk_i) raw_value && !$isunknown({raw_even, raw_odd}))
  else $error("%m: bfp_decode_value");

`endif

endmodule
