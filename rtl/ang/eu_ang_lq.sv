// =============================================================================
// eu_ang_lq.sv : fixed-point log of an angle power
// =============================================================================

`include "eu_assert.svh"

module eu_ang_lq
  import eu_pkg::*;
  import eu_math_pkg::*;
(
    input  logic [AngPowW-1:0] value_i,
    output logic [    LqW-1:0] lq_o
);

  localparam int unsigned NormW = AngPowW;
  localparam int unsigned LeadW = 6;

  // ===========================================================================
  // Normalization
  // ===========================================================================

  // The value is normalized in six shift steps rather than searched bit by
  // bit. Zero takes the reserved code.
  function automatic logic [LqW-1:0] log_fixed(input logic [AngPowW-1:0] value);
    logic [NormW-1:0] norm;
    logic [LeadW-1:0] lead;
    norm = NormW'(value) << (NormW - AngPowW);
    lead = LeadW'(AngPowW - 1);
    for (int step = LeadW - 1; step >= 0; step--) begin
      if ((norm >> (NormW - (1 << step))) == '0) begin
        norm = norm << (1 << step);
        lead = lead - LeadW'(1 << step);
      end
    end
    if (value == '0) begin
      return LqOfZero;
    end
    return {2'b00, lead, LogTable[norm[NormW-2:NormW-6]]};
  endfunction

  assign lq_o = log_fixed(value_i);

endmodule
