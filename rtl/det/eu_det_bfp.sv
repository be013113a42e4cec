// =============================================================================
// eu_det_bfp.sv : gather decode of the compressed Doppler cube
// =============================================================================

`include "eu_assert.svh"

module eu_det_bfp
  import eu_pkg::*;
  import eu_bfp_pkg::*;
#(
    parameter int unsigned Depth = 5
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           bfp_i,
    input  logic                           gather_valid_i,
    input  logic                           gather_odd_i,
    input  logic                           beat_valid_i,
    input  rd_beat_t                       beat_i,
    output rd_beat_t                       beat_o,
    output logic                           odd_o,
    output logic     [$clog2(Depth+1)-1:0] pending_o
);

  localparam int unsigned ElemW = 32;

  // ===========================================================================
  // Bin parity per gather
  // ===========================================================================

  // One entry per gather command, in issue order, freed by the command's last
  // beat. Every gather job fills it, so the order is checked without DC_BFP.

  logic parity_ready;
  logic parity_valid;
  logic parity_pop;

  assign parity_pop = beat_valid_i && beat_i.last && !flush_i;

  eu_fifo #(
      .Width(1),
      .Depth(Depth)
  ) u_parity (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (gather_valid_i && !flush_i),
      .in_ready_o (parity_ready),
      .in_data_i  (gather_odd_i),
      .out_valid_o(parity_valid),
      .out_ready_i(parity_pop),
      .out_data_o (odd_o),
      .count_o    (pending_o)
  );

  // ===========================================================================
  // Lane decode
  // ===========================================================================

  always_comb begin
    beat_o = beat_i;
    if (bfp_i) begin
      for (int lane = 0; lane < BeatElems; lane++) begin
        beat_o.data[ElemW*lane+:ElemW] =
            bfp_decode(bfp_word_t'(beat_i.data[ElemW*lane+:ElemW]), odd_o);
      end
    end
  end

  // Read only by the assertions
  logic unused_checks;
  assign unused_checks = parity_ready ^ parity_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(gather_valid_known, gather_valid_i)
  `EU_ASSERT_KNOWN(beat_valid_known, beat_valid_i)
  `EU_ASSERT(parity_no_overflow, gather_valid_i && !flush_i |-> parity_ready)
  `EU_ASSERT(parity_no_underflow, beat_valid_i && !flush_i |-> parity_valid)
  `EU_ASSERT(raw_without_bfp, !bfp_i |-> beat_o == beat_i)
  `EU_COVER(decoded_even, beat_valid_i && bfp_i && !odd_o && !beat_i.err)
  `EU_COVER(decoded_odd, beat_valid_i && bfp_i && odd_o && !beat_i.err)
  `EU_COVER(parity_queued_behind, beat_valid_i && 32'(pending_o) >= 2)

endmodule
