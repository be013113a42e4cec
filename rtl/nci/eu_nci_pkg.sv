// =============================================================================
// eu_nci_pkg.sv : tile accumulator banking and shared helpers
// =============================================================================

package eu_nci_pkg;

  import eu_pkg::*;

  // ===========================================================================
  // Accumulator geometry
  // ===========================================================================

  // 32 banks of 256 x 32 bits. A word (slot, pair, half) sits in bank
  // {slot[1:0], half, pair[1:0]} at row {slot[3:2], pair[7:2]}, where pair is
  // the region base plus the bin within its half line.
  localparam int unsigned NciBanks = 32;
  localparam int unsigned NciBankW = 5;
  localparam int unsigned NciDepth = 256;
  localparam int unsigned NciRowW = 8;
  localparam int unsigned WordW = PowerW + 1;
  localparam int unsigned BinW = DopplerW;
  localparam int unsigned SpanW = RefW + 1;
  localparam int unsigned LineW = 10;
  localparam int unsigned LinesW = TileBinW + 1;
  localparam int unsigned Groups = 4;

  typedef logic [NciBanks-1:0] bank_mask_t;
  typedef logic [NciBanks-1:0][WordW-1:0] bank_words_t;
  typedef logic [Groups-1:0][NciRowW-1:0] group_rows_t;

  // ===========================================================================
  // Address mapping
  // ===========================================================================

  typedef struct packed {
    logic [NciBankW-1:0] bank;
    logic [NciRowW-1:0]  row;
  } word_loc_t;

  function automatic word_loc_t locate(input logic [TileBinW-1:0] slot, input logic half,
                                       input logic [HalfBinW-1:0] pair);
    word_loc_t loc;
    loc.bank = {slot[1:0], half, pair[1:0]};
    loc.row  = {slot[3:2], pair[7:2]};
    return loc;
  endfunction

  function automatic bank_mask_t bank_bit(input logic [NciBankW-1:0] bank);
    return bank_mask_t'(1) << bank;
  endfunction

  // Half of a Doppler bin; half_mask is D/2 - 1
  function automatic logic half_of(input logic [BinW-1:0] bin,
                                   input logic [HalfBinW-1:0] half_mask);
    return |(bin & ({half_mask, 1'b1} ^{1'b0, half_mask}));
  endfunction

  function automatic logic [HalfBinW-1:0] pair_of(input logic [HalfBinW-1:0] bin_low,
                                                  input logic [HalfBinW-1:0] half_mask,
                                                  input logic [HalfBinW-1:0] base);
    return base | (bin_low & half_mask);
  endfunction

endpackage
