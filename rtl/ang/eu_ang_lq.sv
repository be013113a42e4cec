// =============================================================================
// eu_ang_lq.sv : fixed-point log of an angle power
// =============================================================================

`include "eu_assert.svh"

module eu_ang_lq
  import eu_pkg::*;
(
    input  logic [AngPowW-1:0] value_i,
    output logic [    LqW-1:0] lq_o
);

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
