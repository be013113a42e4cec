// =============================================================================
// eu_cm_upd.sv : clutter-map update and decision
// =============================================================================

`include "eu_assert.svh"

// The map word is prepared before its cell arrives: the normalized mantissa,
// the product M*mt with its alignment, and the rounding of m / 2^W. The cell
// then needs the threshold from the product, one compare and one add.
//
// A word is offered only in the cycle it leaves its bank, and one that is
// not taken is read again.

module eu_cm_upd
  import eu_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  start_i,
    input  logic   [CmWlog2W-1:0] wlog2_i,
    input  scale_t                scale_i,
    input  logic                  init_i,
    input  logic                  word_valid_i,
    output logic                  word_ready_o,
    input  logic   [   CmMuW-1:0] word_i,
    output logic                  entry_valid_o,
    input  logic                  entry_take_i,
    input  logic   [  PowerW-1:0] power_i,
    output logic                  flag_o,
    output logic   [   CmMuW-1:0] mu_o,
    output logic                  busy_o
);

  localparam int unsigned NormW = 64;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ProdW = 2 * MantW;
  localparam int unsigned WideW = CmMuW;
  localparam int unsigned UpZeros = 20;  // d is at most 31 + 47 - 58
  localparam int unsigned UpW = ProdW + UpZeros;
  localparam int unsigned UpBias = 58 + UpZeros;
  localparam int unsigned ScaleShiftW = 6;  // 0 to 52
  localparam int unsigned ProdLeadW = 5;
  localparam int unsigned RoundW = 8;

  logic       advance2;
  logic       advance3;
  logic [2:0] wlog2_less;
  logic       valid2_q;
  logic       valid3_q;

  assign advance3     = !valid3_q || entry_take_i;
  assign advance2     = !valid2_q || advance3;
  assign word_ready_o = advance2 && !flush_i;

  // ===========================================================================
  // Stage 2: normalized mantissa
  // ===========================================================================

  // L = floor(log2 m) is found by six left shifts of the word. mt is the
  // 16 bits from L down, or m itself below 2^15, and sh = max(L - 15, 0).

  logic [ NormW-1:0] norm;
  logic [ShiftW-1:0] lead;
  logic [ MantW-1:0] mant;
  logic [ShiftW-1:0] mant_shift;

  always_comb begin
    norm = {1'b0, word_i};
    lead = '0;
    for (int step = ShiftW - 1; step >= 0; step--) begin
      if ((norm >> (NormW - (1 << step))) == '0) begin
        norm = norm << (1 << step);
        lead = lead | ShiftW'(1 << step);
      end
    end
    if (lead <= ShiftW'(NormW - MantW)) begin
      mant       = norm[NormW-1-:MantW];
      mant_shift = ShiftW'(NormW - MantW) - lead;
    end else begin
      mant       = word_i[MantW-1:0];
      mant_shift = '0;
    end
  end

  logic [ WideW-1:0] mu2_q;
  logic [ MantW-1:0] mant2_q;
  logic [ShiftW-1:0] shift2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else if (flush_i || start_i) begin
      valid2_q <= 1'b0;
    end else if (advance2) begin
      valid2_q <= word_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance2 && word_valid_i) begin
      mu2_q    <= word_i;
      mant2_q  <= mant;
      shift2_q <= mant_shift;
    end
  end

  // ===========================================================================
  // Stage 3: product and alignment
  // ===========================================================================

  // prod * 2^d with d = E + sh - 58 is formed as (prod * 2^20) >> s, where
  // s = 78 - E - sh lies from 0 to 78. Every s from 52 up leaves 0.

  logic [      ProdW-1:0] prod;
  logic [  ScaleShiftW:0] scale_shift_full;
  logic [ScaleShiftW-1:0] scale_shift;
  logic [     RoundW-1:0] round_mask;
  logic                   round_up;

  assign prod = ProdW'(scale_i.mant) * ProdW'(mant2_q);
  assign scale_shift_full = (ScaleShiftW + 1)'(UpBias) - (ScaleShiftW + 1)'(scale_i.expo)
                          - (ScaleShiftW + 1)'(shift2_q);
  assign scale_shift = (scale_shift_full > (ScaleShiftW + 1)'(UpW)) ? ScaleShiftW'(UpW)
                                                                   : ScaleShiftW'(scale_shift_full);

  // W is 1 to 8, so only the low byte of m can round
  assign wlog2_less = 3'(wlog2_i - 1'b1);
  assign round_mask = ~(RoundW'('1) << 1 << wlog2_less);
  assign round_up = (mu2_q[RoundW-1:0] & round_mask) != '0;

  logic [      ProdW-1:0] prod3_q;
  logic [ScaleShiftW-1:0] scale_shift3_q;
  logic [      WideW-1:0] mu3_q;
  logic                   round_up3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else if (flush_i || start_i) begin
      valid3_q <= 1'b0;
    end else if (advance3) begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance3 && valid2_q) begin
      prod3_q        <= prod;
      scale_shift3_q <= scale_shift;
      mu3_q          <= mu2_q;
      round_up3_q    <= round_up;
    end
  end

  assign entry_valid_o = valid3_q;

  // ===========================================================================
  // Cell: decision and new estimate
  // ===========================================================================

  // The cell passes when x > T, with T = floor(prod * 2^d) held at 2^31 - 1
  // when it is larger, which no x exceeds. T is that large exactly when the
  // leading one of prod lies at 31 - d or above.

  logic [   PowerW-1:0] prod_scaled;
  logic [ProdLeadW-1:0] prod_lead;
  logic                 over;
  logic [   PowerW-1:0] threshold;

  assign prod_scaled = PowerW'({prod3_q, UpZeros'(0)} >> scale_shift3_q);

  always_comb begin
    prod_lead = '0;
    for (int bit_index = 0; bit_index < ProdW; bit_index++) begin
      if (prod3_q[bit_index]) begin
        prod_lead = ProdLeadW'(bit_index);
      end
    end
  end

  assign over = ScaleShiftW'(prod_lead) >= ScaleShiftW'(PowerW - UpZeros) + scale_shift3_q;
  assign threshold = over ? '1 : prod_scaled;
  assign flag_o = (power_i > threshold);

  // m' = m - ceil(m / 2^W) + x * 2^(32-W), which is m + floor((x * 2^32 - m)
  // / 2^W) because x * 2^32 is a multiple of 2^W. The three terms and the
  // carry-in of the negation go to one adder.

  logic [WideW-1:0] power_up;
  logic [NormW-1:0] mu_scaled;
  logic [NormW-1:0] power_scaled;
  logic [NormW-1:0] update;

  assign power_up     = {power_i, CmFracW'(0)};
  assign mu_scaled    = NormW'(mu3_q >> 1) >> wlog2_less;
  assign power_scaled = NormW'(power_up >> 1) >> wlog2_less;
  assign update       = {1'b0, mu3_q} + ~mu_scaled + power_scaled + NormW'(!round_up3_q);
  assign mu_o         = init_i ? power_up : update[WideW-1:0];

  assign busy_o       = valid2_q || valid3_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_bits;
  assign unused_bits = update[NormW-1];

  `EU_ASSERT(take_has_entry, entry_take_i |-> valid3_q)
  `EU_ASSERT(wlog2_range, valid3_q && !init_i |-> 32'(wlog2_i) inside {[CmWlog2Min : CmWlog2Max]})
  `EU_ASSERT(update_fits, entry_take_i && !init_i |-> !update[NormW-1])
  `EU_ASSERT(scale_shift_range, valid2_q |-> 32'(scale_i.expo) + 32'(shift2_q) <= UpBias)
  `EU_ASSERT(mantissa_normalized, valid2_q && (shift2_q != '0) |-> mant2_q[MantW-1])

endmodule
