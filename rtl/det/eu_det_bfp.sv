// =============================================================================
// eu_det_bfp.sv : gather decode of the compressed Doppler cube
// =============================================================================

`include "eu_assert.svh"

module eu_det_bfp
  import eu_pkg::*;
  import eu_bfp_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                bfp_i,
    input  logic                odd_i,
    input  logic                valid_i,
    input  logic [AxiDataW-1:0] data_i,
    output logic [AxiDataW-1:0] data_o
);

  localparam int unsigned ElemW = 32;

  always_comb begin
    data_o = data_i;
    if (bfp_i) begin
      for (int lane = 0; lane < BeatElems; lane++) begin
        data_o[ElemW*lane+:ElemW] = bfp_decode(bfp_word_t'(data_i[ElemW*lane+:ElemW]), odd_i);
      end
    end
  end

  // Read only by the assertions
  logic unused_checks;
  assign unused_checks = valid_i ^ clk_i ^ rst_ni;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(bfp_known, bfp_i)
  `EU_ASSERT(odd_known, valid_i && bfp_i |-> !$isunknown(odd_i))
  `EU_ASSERT(raw_without_bfp, !bfp_i |-> data_o == data_i)
  `EU_COVER(decoded_even, valid_i && bfp_i && !odd_i)
  `EU_COVER(decoded_odd, valid_i && bfp_i && odd_i)

endmodule
