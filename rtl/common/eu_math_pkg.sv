// =============================================================================
// eu_math_pkg.sv : log table and rounding shared by the datapaths
// =============================================================================

package eu_math_pkg;

  import eu_pkg::*;

  // ===========================================================================
  // Leading-one log table
  // ===========================================================================

  // round(256 * log2(1 + f/32))
  localparam logic [7:0] LogTable[32] = '{
      8'd0,
      8'd11,
      8'd22,
      8'd33,
      8'd44,
      8'd54,
      8'd63,
      8'd73,
      8'd82,
      8'd92,
      8'd100,
      8'd109,
      8'd118,
      8'd126,
      8'd134,
      8'd142,
      8'd150,
      8'd157,
      8'd165,
      8'd172,
      8'd179,
      8'd186,
      8'd193,
      8'd200,
      8'd207,
      8'd213,
      8'd220,
      8'd226,
      8'd232,
      8'd238,
      8'd244,
      8'd250
  };

  // ===========================================================================
  // Rounding widths
  // ===========================================================================

  // The calibration product of two Q1.15 values reaches 2^31, so the rounder
  // takes sums two bits wider than the FFT's. Narrower sums are sign-extended.
  localparam int unsigned RoundFracW = TwiddleQ;
  localparam int unsigned WideSumW   = 34;
  localparam int unsigned WideHighW  = WideSumW - RoundFracW;

  localparam logic [RoundFracW-1:0] RoundHalf = RoundFracW'(1) << (RoundFracW - 1);

  // ===========================================================================
  // Rounding types
  // ===========================================================================

  // exact sum reduced to what the rounding needs
  typedef struct packed {
    logic signed [WideHighW-1:0] high;        // bits 33:14
    logic                        above_half;
    logic                        at_half;
    logic                        zero;        // bits 13:0 are zero
  } wide_pre_round_t;

  typedef struct packed {
    logic                  sat;
    logic signed [IqW-1:0] value;
  } rounded_t;

  // ===========================================================================
  // Round half to even
  // ===========================================================================

  function automatic wide_pre_round_t wide_pre_round(input logic signed [WideSumW-1:0] value);
    wide_pre_round_t result;
    result.high       = value[WideSumW-1:RoundFracW];
    result.above_half = value[RoundFracW-1:0] > RoundHalf;
    result.at_half    = value[RoundFracW-1:0] == RoundHalf;
    result.zero       = value[RoundFracW-1:0] == '0;
    return result;
  endfunction

  // Round half to even by 14 bits, or by 15 bits when halve is set, then clip
  // to 16 bits.
  function automatic rounded_t wide_round_sat(input wide_pre_round_t pre, input logic halve);
    logic signed [WideHighW:0] quotient;
    logic                      increment;
    logic signed [WideHighW:0] total;
    rounded_t                  result;
    if (halve) begin
      quotient  = {{2{pre.high[WideHighW-1]}}, pre.high[WideHighW-1:1]};
      increment = pre.high[0] && (!pre.zero || pre.high[1]);
    end else begin
      quotient  = {pre.high[WideHighW-1], pre.high};
      increment = pre.above_half || (pre.at_half && pre.high[0]);
    end
    total = quotient + {{WideHighW{1'b0}}, increment};
    result.sat = (total[WideHighW:IqW-1] != '0) && (total[WideHighW:IqW-1] != '1);
    if (!result.sat) begin
      result.value = total[IqW-1:0];
    end else if (total[WideHighW]) begin
      result.value = {1'b1, {(IqW - 1) {1'b0}}};
    end else begin
      result.value = {1'b0, {(IqW - 1) {1'b1}}};
    end
    return result;
  endfunction

endpackage
