// =============================================================================
// eu_ang_pkg.sv : angle estimation internal types and helpers
// =============================================================================

package eu_ang_pkg;

  import eu_pkg::*;
  import eu_fft_pkg::*;

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  localparam int unsigned TableBanks = 4;
  localparam int unsigned GridPairs  = 2;
  localparam int unsigned GridBanks  = 2 * GridPairs;

  // table banks by content, each addressed by channel >> 1
  localparam int unsigned BankGainEven = BankTable + 0;
  localparam int unsigned BankGainOdd  = BankTable + 1;
  localparam int unsigned BankPosEven  = BankTable + 2;
  localparam int unsigned BankPosOdd   = BankTable + 3;

  // word index w = row * A + column within a grid or scratch pair
  localparam int unsigned GridWordW = 9;

  // Word w of a pair sits in bank parity(w) of the pair, at address w >> 1.
  function automatic logic word_bank(input logic [GridWordW-1:0] word);
    return ^word;
  endfunction

  function automatic logic [LoanRowW-1:0] word_addr(input logic [GridWordW-1:0] word);
    return LoanRowW'(word >> 1);
  endfunction

  // grid and scratch words hold a sample as in memory, I in bits 15:0
  typedef cplx_t grid_word_t;

  // ===========================================================================
  // Channel table entry
  // ===========================================================================

  typedef struct packed {
    logic [3:0]          reserved_high;
    logic [AngFracW-1:0] frac;           // F_c
    logic                en;
    logic [2:0]          reserved_mid;
    logic [AngRowW-1:0]  row;
    logic                reserved_low;
    logic [AngColW-1:0]  col;
  } ang_pos_t;

  // ===========================================================================
  // Twiddles
  // ===========================================================================

  // rotation phase theta, a full turn of 512 steps
  localparam int unsigned ThetaW = TwiddleIdxW + 1;

  // ===========================================================================
  // Saturation counts
  // ===========================================================================

  // clips per cycle reported by the input path and by the engine
  localparam int unsigned AngSatW = 3;

  // ===========================================================================
  // Rounding of the input path
  // ===========================================================================

  // The calibration product of two Q1.15 values reaches 2^31, one bit more
  // than eu_fft_pkg's sums hold, so the input path rounds from a wider sum
  // with the same rule.
  localparam int unsigned ProdW     = SumW + 2;
  localparam int unsigned WideHighW = ProdW - FracW;

  typedef struct packed {
    logic signed [WideHighW-1:0] high;        // bits ProdW-1:14
    logic                        above_half;
    logic                        at_half;
    logic                        zero;        // bits 13:0 are zero
  } wide_pre_round_t;

  function automatic wide_pre_round_t wide_pre_round(input logic signed [ProdW-1:0] value);
    wide_pre_round_t result;
    result.high       = value[ProdW-1:FracW];
    result.above_half = value[FracW-1:0] > HalfLsb;
    result.at_half    = value[FracW-1:0] == HalfLsb;
    result.zero       = value[FracW-1:0] == '0;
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
