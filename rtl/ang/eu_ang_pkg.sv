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

endpackage
