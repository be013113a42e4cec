// =============================================================================
// eu_cfe_list.sv : ranked group-sum lists for ordered CFAR
// =============================================================================

`include "eu_assert.svh"

// Every phase of the CUT stream owns a segment [base_i, last_i] of the array.
// Entries stay in the slots they were written to and each carries its rank in
// the sorted order of its segment, so a step rewrites two slots and adjusts
// ranks by at most two instead of shifting values. Ranks are array indices
// (base_i + position), which lets a refill set rank j in slot j.
//
// A step writes the entering lag and lead group sums over the pair of slots
// that received the group sums leaving now. Empty slots hold EmptyEntry, which
// sorts above every group sum, so invalid taps need no special case. New
// entries rank after equal entries already held, and the lag entry before the
// lead entry when they are equal.

module eu_cfe_list
  import eu_pkg::*;
#(
    localparam int unsigned EntryW = GroupW + 1,
    localparam int unsigned IndexW = $clog2(ListMax)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           update_i,
    input  logic                           refill_i,
    input  logic [ IndexW-1:0]             base_i,
    input  logic [ IndexW-1:0]             last_i,
    input  logic [ IndexW-1:0]             slot_i,        // lag slot, lead slot is next
    input  logic [ EntryW-1:0]             enter_lag_i,
    input  logic [ EntryW-1:0]             enter_lead_i,
    output logic [ListMax-1:0][EntryW-1:0] value_o,
    output logic [ListMax-1:0][IndexW-1:0] rank_o
);

  localparam logic [EntryW-1:0] EmptyEntry = {1'b1, {GroupW{1'b0}}};
  localparam int unsigned CountW = IndexW + 1;

  logic [ListMax-1:0][EntryW-1:0] value_q;
  logic [ListMax-1:0][IndexW-1:0] rank_q;

  // ===========================================================================
  // Current contents
  // ===========================================================================

  logic [ListMax-1:0][EntryW-1:0] value;
  logic [ListMax-1:0][IndexW-1:0] rank;
  logic [ListMax-1:0]             in_seg;
  logic [ListMax-1:0]             lag_slot;
  logic [ListMax-1:0]             lead_slot;
  logic [ListMax-1:0]             staying;

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      value[j]     = refill_i ? EmptyEntry : value_q[j];
      rank[j]      = refill_i ? IndexW'(j) : rank_q[j];
      in_seg[j]    = (j >= 32'(base_i)) && (j <= 32'(last_i));
      lag_slot[j]  = (j == 32'(slot_i));
      lead_slot[j] = (j == 32'(slot_i) + 1);
      staying[j]   = in_seg[j] && !lag_slot[j] && !lead_slot[j];
    end
  end

  // Ranks of the leaving pair
  logic [IndexW-1:0] leave_lag_rank;
  logic [IndexW-1:0] leave_lead_rank;

  always_comb begin
    leave_lag_rank  = '0;
    leave_lead_rank = '0;
    for (int unsigned j = 0; j < ListMax; j++) begin
      leave_lag_rank  = leave_lag_rank | (lag_slot[j] ? rank[j] : '0);
      leave_lead_rank = leave_lead_rank | (lead_slot[j] ? rank[j] : '0);
    end
  end

  // ===========================================================================
  // Compares
  // ===========================================================================

  logic [ListMax-1:0] upto_lag;  // value <= entering lag
  logic [ListMax-1:0] upto_lead;  // value <= entering lead
  logic [ListMax-1:0] above_lag;  // rank above the leaving lag
  logic [ListMax-1:0] above_lead;  // rank above the leaving lead

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      upto_lag[j]   = (value[j] <= enter_lag_i);
      upto_lead[j]  = (value[j] <= enter_lead_i);
      above_lag[j]  = (rank[j] > leave_lag_rank);
      above_lead[j] = (rank[j] > leave_lead_rank);
    end
  end

  // ===========================================================================
  // Ranks of the entering pair
  // ===========================================================================

  // Balanced tree, so the count adds log2(128) adder levels to the step
  function automatic logic [CountW-1:0] count_ones(input logic [ListMax-1:0] bits);
    logic [CountW-1:0] partial[ListMax];
    for (int unsigned j = 0; j < ListMax; j++) begin
      partial[j] = CountW'(bits[j]);
    end
    for (int unsigned width = ListMax / 2; width >= 1; width = width / 2) begin
      for (int unsigned j = 0; j < width; j++) begin
        partial[j] = partial[2*j] + partial[2*j+1];
      end
    end
    return partial[0];
  endfunction

  logic [CountW-1:0] lag_rank_wide;
  logic [CountW-1:0] lead_rank_wide;

  assign lag_rank_wide = CountW'(base_i) + count_ones(
      staying & upto_lag
  ) + CountW'(enter_lead_i < enter_lag_i);
  assign lead_rank_wide = CountW'(base_i) + count_ones(
      staying & upto_lead
  ) + CountW'(enter_lag_i <= enter_lead_i);

  // ===========================================================================
  // Update
  // ===========================================================================

  logic [ListMax-1:0][EntryW-1:0] value_d;
  logic [ListMax-1:0][IndexW-1:0] rank_d;

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      value_d[j] = value[j];
      rank_d[j]  = rank[j];
      if (lag_slot[j]) begin
        value_d[j] = enter_lag_i;
        rank_d[j]  = lag_rank_wide[IndexW-1:0];
      end else if (lead_slot[j]) begin
        value_d[j] = enter_lead_i;
        rank_d[j]  = lead_rank_wide[IndexW-1:0];
      end else if (staying[j]) begin
        rank_d[j] = rank[j] - IndexW'(above_lag[j]) - IndexW'(above_lead[j])
                  + IndexW'(!upto_lag[j]) + IndexW'(!upto_lead[j]);
      end
    end
  end

  // List storage needs no reset: the first step of every segment rewrites the
  // whole array.
  always_ff @(posedge clk_i) begin
    if (update_i) begin
      value_q <= value_d;
      rank_q  <= rank_d;
    end
  end

  assign value_o = value_q;
  assign rank_o  = rank_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // After a step the active ranks are a permutation of the segment, and the
  // values taken in rank order never decrease.
  logic [ListMax-1:0]             seen;
  logic [ListMax-1:0][EntryW-1:0] by_rank;
  logic                           permutation;
  logic                           ordered;

  always_comb begin
    seen        = '0;
    by_rank     = '0;
    permutation = 1'b1;
    ordered     = 1'b1;
    for (int unsigned j = 0; j < ListMax; j++) begin
      if (in_seg[j]) begin
        if ((rank_d[j] < base_i) || (rank_d[j] > last_i) || seen[rank_d[j]]) permutation = 1'b0;
        seen[rank_d[j]]    = 1'b1;
        by_rank[rank_d[j]] = value_d[j];
      end
    end
    for (int unsigned j = 0; j + 1 < ListMax; j++) begin
      if (in_seg[j] && in_seg[j+1] && (by_rank[j] > by_rank[j+1])) ordered = 1'b0;
    end
  end

  `EU_ASSERT(segment_ordered, update_i |-> (base_i < last_i))
  `EU_ASSERT(slots_in_segment, update_i |-> (slot_i >= base_i) && (slot_i < last_i))
  `EU_ASSERT(ranks_permutation, update_i |-> permutation)
  `EU_ASSERT(ranks_ordered, update_i |-> ordered)
  `EU_ASSERT(entering_ranks_fit, update_i |-> !lag_rank_wide[IndexW] && !lead_rank_wide[IndexW])
  `EU_ASSERT_KNOWN(update_known, update_i)
`else
  logic unused_reset;
  logic unused_count;
  assign unused_reset = rst_ni;
  assign unused_count = lag_rank_wide[IndexW] ^ lead_rank_wide[IndexW];
`endif

endmodule
