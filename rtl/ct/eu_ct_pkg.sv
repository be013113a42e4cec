// =============================================================================
// eu_ct_pkg.sv : corner-turn buffer geometry and bank mapping
// =============================================================================

package eu_ct_pkg;

  import eu_pkg::*;

  // ===========================================================================
  // Buffer geometry
  // ===========================================================================

  localparam int unsigned Slots = 8192;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CreditW = SlotW + 1;
  localparam int unsigned IndexBitW = 4;  // numbers one bit of a slot index
  localparam int unsigned RegionW = 4;  // 512/D regions, 16 at D = 32
  localparam int unsigned RowW = 6;  // tile rows of one job, up to 64
  localparam int unsigned TileCntW = 6;
  localparam int unsigned ChirpW = DopplerW;
  localparam int unsigned BeatW = 2;  // beat within the run of a chirp
  localparam int unsigned ElemW = 32;

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Sixteen banks of 512 words are the fewest for which the thirteen slot
  // address bits can have distinct non-zero bank columns. With such columns
  // the four samples of a beat (two address bits apart) and the two samples
  // of an FFT read (one bit apart) fall in distinct banks under every
  // rotation. Bits 3:0 pick the bank directly and bits 12:4 the word, so the
  // mapping is one to one. The bin bits of a rotation sit at address bits 3:0
  // or L+3:L, and every four adjacent columns from bit 5 up are independent,
  // so a full run of sixteen bins covers all sixteen banks.

  localparam int unsigned Banks = 16;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned OffsetW = SlotW - BankW;
  localparam int unsigned BankDepth = Slots / Banks;

  localparam logic [OffsetW-1:0][BankW-1:0] BankColumns = {
    4'hc, 4'he, 4'hf, 4'ha, 4'h9, 4'h7, 4'h6, 4'h5, 4'h3
  };

  typedef struct packed {
    logic [BankW-1:0]   bank;
    logic [OffsetW-1:0] offset;
  } bank_addr_t;

  function automatic bank_addr_t bank_of(input logic [SlotW-1:0] addr);
    bank_addr_t result;
    result.offset = addr[SlotW-1:BankW];
    result.bank   = addr[BankW-1:0];
    for (int unsigned bit_index = 0; bit_index < OffsetW; bit_index++) begin
      if (result.offset[bit_index]) begin
        result.bank = result.bank ^ BankColumns[bit_index];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Rotation
  // ===========================================================================

  // Slot index bits: bin 3:0, chirp bits L-2:0 at L+2:4, chirp bit L-1 at
  // L+3, region above. Reading a tile visits write index rotate(r) at read
  // index r, so the next tile of a region takes the address of write index
  // rotate(k) for its write index k.
  function automatic logic [IndexBitW-1:0] rotate_source(input logic [IndexBitW-1:0] position,
                                                         input logic [FftLog2W-1:0] log2);
    logic [IndexBitW-1:0] result;
    if (position < IndexBitW'(TileBinW)) begin
      result = IndexBitW'(log2) + position;
    end else if (position < IndexBitW'(log2) + IndexBitW'(3)) begin
      result = IndexBitW'(log2) + IndexBitW'(3) - position;
    end else if (position == IndexBitW'(log2) + IndexBitW'(3)) begin
      result = '0;
    end else begin
      result = position;
    end
    return result;
  endfunction

endpackage
