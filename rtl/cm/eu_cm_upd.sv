// =============================================================================
// eu_cm_upd.sv : clutter-map update and decision
// =============================================================================

`include "eu_assert.svh"

// The map word is prepared before its cell arrives: the normalized mantissa,
// the product M*mt with its alignment, and the part of m' that does not
// depend on x. The cell then needs one shift-and-compare and one add.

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
  localparam int unsigned XShiftW = 6;  // 0 to 32
  localparam int unsigned PShiftW = 5;  // 0 to 21
  localparam int signed DBias = 58;

  logic advance2;
  logic advance3;
  logic valid2_q;
  logic valid3_q;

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
  // Stage 3: product, alignment and update base
  // ===========================================================================

  // d = E + sh - 58 aligns prod against x. x is shifted up by -d (capped at
  // 32, past which any x > 0 wins) or prod by d. The base is
  // m - ceil(m / 2^W), so that m' = base + x * 2^(32-W).

  logic signed [        7:0] align;
  logic        [  ProdW-1:0] prod;
  logic        [XShiftW-1:0] x_shift;
  logic        [PShiftW-1:0] prod_shift;
  logic        [  NormW-1:0] mu_wide;
  logic        [  NormW-1:0] mu_scaled;
  logic        [  NormW-1:0] low_mask;
  logic                      round_up;
  logic        [  NormW-1:0] base;

  assign prod  = ProdW'(scale_i.mant) * ProdW'(mant2_q);
  assign align = 8'(scale_i.expo) + 8'(shift2_q) - 8'(DBias);

  always_comb begin
    x_shift    = '0;
    prod_shift = '0;
    if (align < 0) begin
      x_shift = (align < -8'sd32) ? XShiftW'(32) : XShiftW'(-align);
    end else begin
      prod_shift = PShiftW'(align);
    end
  end

  assign mu_wide   = {1'b0, mu2_q};
  assign mu_scaled = mu_wide >> wlog2_i;
  assign low_mask  = (NormW'(1) << wlog2_i) - 1'b1;
  assign round_up  = (mu_wide & low_mask) != '0;
  assign base      = mu_wide + ~mu_scaled + NormW'(!round_up);

  logic [  ProdW-1:0] prod3_q;
  logic [XShiftW-1:0] x_shift3_q;
  logic [PShiftW-1:0] prod_shift3_q;
  logic [  WideW-1:0] base3_q;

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
      prod3_q       <= prod;
      x_shift3_q    <= x_shift;
      prod_shift3_q <= prod_shift;
      base3_q       <= base[WideW-1:0];
    end
  end

  assign entry_valid_o = valid3_q;

  // ===========================================================================
  // Cell: decision and new estimate
  // ===========================================================================

  logic [WideW-1:0] power_up;
  logic [WideW-1:0] power_cmp;
  logic [WideW-1:0] prod_cmp;

  assign power_up  = {power_i, CmFracW'(0)};
  assign power_cmp = WideW'(power_i) << x_shift3_q;
  assign prod_cmp  = WideW'(prod3_q) << prod_shift3_q;
  assign flag_o    = (power_cmp > prod_cmp);
  assign mu_o      = init_i ? power_up : base3_q + (power_up >> wlog2_i);

  assign busy_o    = valid2_q || valid3_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_bits;
  assign unused_bits = base[NormW-1];

  `EU_ASSERT(take_has_entry, entry_take_i |-> valid3_q)
  `EU_ASSERT(wlog2_range, valid3_q && !init_i |-> 32'(wlog2_i) inside {[CmWlog2Min : CmWlog2Max]})
  `EU_ASSERT(base_not_above_mu, valid2_q |-> base[WideW-1:0] <= mu2_q)
  `EU_ASSERT(base_fits, valid2_q |-> !base[NormW-1])
  `EU_ASSERT(mantissa_normalized, valid2_q && (shift2_q != '0) |-> mant2_q[MantW-1])

endmodule
