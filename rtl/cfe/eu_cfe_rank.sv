// =============================================================================
// eu_cfe_rank.sv : masked adder tree over the ranked lists
// =============================================================================

`include "eu_assert.svh"

// The censored sum is summed afresh for every CUT rather than maintained
// incrementally. An incremental sum would need the entries around rank k of
// the active list, that is four 128-way selects, which cost more than this
// tree. The entries summed are those with a rank in [rank_lo_i, rank_hi_i),
// which is one entry for OS.

module eu_cfe_rank
  import eu_pkg::*;
#(
    localparam int unsigned EntryW = GroupW + 1,
    localparam int unsigned IndexW = $clog2(ListMax)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           valid_i,
    input  logic [ListMax-1:0][EntryW-1:0] value_i,
    input  logic [ListMax-1:0][IndexW-1:0] rank_i,
    input  logic [   IndexW:0]             rank_lo_i,
    input  logic [   IndexW:0]             rank_hi_i,
    output logic                           valid_o,
    output logic [     ZW-1:0]             sum_o
);

  localparam int unsigned GroupLeaves = 8;
  localparam int unsigned Partials = ListMax / GroupLeaves;
  localparam int unsigned PartialW = GroupW + $clog2(GroupLeaves);

  // ===========================================================================
  // Stage 1: eight-leaf partial sums
  // ===========================================================================

  logic [ListMax-1:0] mask;

  always_comb begin
    for (int unsigned index = 0; index < ListMax; index++) begin
      mask[index] = ({1'b0, rank_i[index]} >= rank_lo_i) && ({1'b0, rank_i[index]} < rank_hi_i);
    end
  end

  logic                              partial_valid_q;
  logic [Partials-1:0][PartialW-1:0] partial_d;
  logic [Partials-1:0][PartialW-1:0] partial_q;

  always_comb begin
    for (int unsigned group = 0; group < Partials; group++) begin
      logic [PartialW-1:0] leaf[GroupLeaves];
      for (int unsigned index = 0; index < GroupLeaves; index++) begin
        leaf[index] = mask[group*GroupLeaves+index]
                    ? PartialW'(value_i[group*GroupLeaves+index][GroupW-1:0]) : '0;
      end
      for (int unsigned width = GroupLeaves / 2; width >= 1; width = width / 2) begin
        for (int unsigned index = 0; index < width; index++) begin
          leaf[index] = leaf[2*index] + leaf[2*index+1];
        end
      end
      partial_d[group] = leaf[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      partial_q <= partial_d;
    end
  end

  // ===========================================================================
  // Stage 2: total
  // ===========================================================================

  // The sum of 2P cells always fits ZW bits, so the carries above are dropped.
  logic          total_valid_q;
  logic [ZW-1:0] total_d;
  logic [ZW-1:0] total_q;

  always_comb begin
    logic [ZW-1:0] node[Partials];
    for (int unsigned group = 0; group < Partials; group++) begin
      node[group] = ZW'(partial_q[group]);
    end
    for (int unsigned width = Partials / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        node[index] = node[2*index] + node[2*index+1];
      end
    end
    total_d = node[0];
  end

  always_ff @(posedge clk_i) begin
    if (partial_valid_q) begin
      total_q <= total_d;
    end
  end

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
      total_valid_q   <= 1'b0;
    end else if (flush_i) begin
      partial_valid_q <= 1'b0;
      total_valid_q   <= 1'b0;
    end else begin
      partial_valid_q <= valid_i;
      total_valid_q   <= partial_valid_q;
    end
  end

  assign valid_o = total_valid_q;
  assign sum_o   = total_q;

  // Empty flags are only checked by the assertions
  logic [ListMax-1:0] unused_empty_flag;

  for (genvar index = 0; index < ListMax; index++) begin : gen_unused
    assign unused_empty_flag[index] = value_i[index][GroupW];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned WideW = PartialW + $clog2(Partials);

  logic                    masked_empty;
  int unsigned             masked_count;
  logic        [WideW-1:0] wide_total;

  always_comb begin
    masked_empty = 1'b0;
    masked_count = 0;
    for (int unsigned index = 0; index < ListMax; index++) begin
      if (mask[index] && value_i[index][GroupW]) masked_empty = 1'b1;
      if (mask[index]) masked_count++;
    end
    wide_total = '0;
    for (int unsigned group = 0; group < Partials; group++) begin
      wide_total = wide_total + WideW'(partial_q[group]);
    end
  end

  `EU_ASSERT(no_empty_in_mask, valid_i |-> !masked_empty)
  `EU_ASSERT(mask_complete, valid_i |-> (masked_count == 32'(rank_hi_i - rank_lo_i)))
  `EU_ASSERT(rank_range_ordered, valid_i |-> (rank_lo_i < rank_hi_i))
  `EU_ASSERT(sum_fits, partial_valid_q |-> (wide_total[WideW-1:ZW] == '0))
`endif

endmodule
