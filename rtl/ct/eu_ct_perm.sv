// =============================================================================
// eu_ct_perm.sv : slot address rotation of one buffer side
// =============================================================================

`include "eu_assert.svh"

module eu_ct_perm
  import eu_pkg::*;
  import eu_ct_pkg::*;
#(
    parameter int unsigned Flips = 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [FftLog2W-1:0]                log2_i,
    input  logic                               clear_i,
    input  logic                               advance_i,
    input  logic [   SlotW-1:0]                index_i,
    input  logic [   Flips-1:0][IndexBitW-1:0] flip_bit_i,
    output logic [   SlotW-1:0]                addr_o,
    output logic [   Flips-1:0][    SlotW-1:0] flip_mask_o
);

  // Address bit i carries index bit source_q[i]
  logic [SlotW-1:0][IndexBitW-1:0] source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 0; position < SlotW; position++) begin
        source_q[position] <= IndexBitW'(position);
      end
    end else if (clear_i) begin
      for (int unsigned position = 0; position < SlotW; position++) begin
        source_q[position] <= IndexBitW'(position);
      end
    end else if (advance_i) begin
      for (int unsigned position = 0; position < SlotW; position++) begin
        source_q[position] <= rotate_source(source_q[position], log2_i);
      end
    end
  end

  // ===========================================================================
  // Address of an index
  // ===========================================================================

  always_comb begin
    for (int unsigned position = 0; position < SlotW; position++) begin
      addr_o[position] = index_i[source_q[position]];
    end
  end

  // Address bits that move with one index bit
  always_comb begin
    for (int unsigned flip = 0; flip < Flips; flip++) begin
      for (int unsigned position = 0; position < SlotW; position++) begin
        flip_mask_o[flip][position] = (source_q[position] == flip_bit_i[flip]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SlotW-1:0] source_seen;

  always_comb begin
    source_seen = '0;
    for (int unsigned position = 0; position < SlotW; position++) begin
      if (32'(source_q[position]) < SlotW) begin
        source_seen[source_q[position]] = 1'b1;
      end
    end
  end

`endif

  `EU_ASSERT(rotation_is_permutation, &source_seen)

  for (genvar flip = 0; flip < Flips; flip++) begin : gen_flip_check
    `EU_ASSERT(flip_one_hot, $onehot(flip_mask_o[flip]))
  end

endmodule
