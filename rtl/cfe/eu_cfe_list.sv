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
// that received the group sums leaving now. Segments start on even slots, so
// the lag entry always lands in the even slot of its pair. Empty slots sort
// above every group sum, so invalid taps need no special case. A refill
// clears the fill flags rather than the values, and an unfilled slot reads as
// empty. New entries rank after equal entries already held, and the lag entry
// before the lead entry when they are equal.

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
    input  logic [ IndexW-2:0]             pair_i,             // slots 2*pair_i (lag) and +1 (lead)
    input  logic [ EntryW-1:0]             enter_lag_i,
    input  logic [ EntryW-1:0]             enter_lead_i,
    output logic [ListMax-1:0][EntryW-1:0] value_o,
    output logic [ListMax-1:0]             filled_o,
    output logic [ListMax-1:0][IndexW-1:0] rank_o,
    // Step detail for the censored sums
    output logic [ListMax-1:0]             staying_o,
    output logic [ListMax-1:0][IndexW-1:0] stay_rank_o,        // rank among the staying
    output logic [ IndexW-1:0]             leave_lag_rank_o,
    output logic [ IndexW-1:0]             leave_lead_rank_o,
    output logic [   IndexW:0]             enter_lag_rank_o,
    output logic [   IndexW:0]             enter_lead_rank_o
);

  localparam int unsigned CountW = IndexW + 1;

  logic [ListMax-1:0][EntryW-1:0] value_q;
  logic [ListMax-1:0]             filled_q;
  logic [ListMax-1:0][IndexW-1:0] rank_q;

  // ===========================================================================
  // Current contents
  // ===========================================================================

  logic [ListMax-1:0]             filled;
  logic [ListMax-1:0][IndexW-1:0] rank;
  logic [ListMax-1:0]             in_seg;
  logic [ListMax-1:0]             lag_slot;
  logic [ListMax-1:0]             lead_slot;
  logic [ListMax-1:0]             staying;

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      filled[j]    = !refill_i && filled_q[j];
      rank[j]      = refill_i ? IndexW'(j) : rank_q[j];
      in_seg[j]    = (j >= 32'(base_i)) && (j <= 32'(last_i));
      lag_slot[j]  = (j % 2 == 0) && (j / 2 == 32'(pair_i));
      lead_slot[j] = (j % 2 == 1) && (j / 2 == 32'(pair_i));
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

  // value <= limit when limit - value does not borrow. The borrow ripples
  // through chains of majority gates, which are a third of the size of a
  // prefix tree. The upper half is evaluated for either borrow from the lower
  // half and then selected, so the count behind the compare fits the cycle.
  localparam int unsigned LowW = EntryW / 2;

  function automatic logic majority(input logic a, input logic b, input logic c);
    return (a && b) || (a && c) || (b && c);
  endfunction

  function automatic logic at_most(input logic [EntryW-1:0] value, input logic [EntryW-1:0] limit);
    logic carry_low;
    logic carry_zero;
    logic carry_one;
    carry_low = 1'b1;
    for (int unsigned index = 0; index < LowW; index++) begin
      carry_low = majority(limit[index], !value[index], carry_low);
    end
    carry_zero = 1'b0;
    carry_one  = 1'b1;
    for (int unsigned index = LowW; index < EntryW; index++) begin
      carry_zero = majority(limit[index], !value[index], carry_zero);
      carry_one  = majority(limit[index], !value[index], carry_one);
    end
    return carry_low ? carry_one : carry_zero;
  endfunction

  logic [ListMax-1:0] upto_lag;  // value <= entering lag
  logic [ListMax-1:0] upto_lead;  // value <= entering lead
  logic [ListMax-1:0] above_lag;  // rank above the leaving lag
  logic [ListMax-1:0] above_lead;  // rank above the leaving lead

  for (genvar j = 0; j < ListMax; j++) begin : gen_compare
    assign upto_lag[j]   = filled[j] ? at_most(value_q[j], enter_lag_i) : enter_lag_i[GroupW];
    assign upto_lead[j]  = filled[j] ? at_most(value_q[j], enter_lead_i) : enter_lead_i[GroupW];
    assign above_lag[j]  = (rank[j] > leave_lag_rank);
    assign above_lead[j] = (rank[j] > leave_lead_rank);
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

  logic lag_first;

  assign lag_first = at_most(enter_lag_i, enter_lead_i);
  assign lag_rank_wide = CountW'(base_i) + count_ones(staying & upto_lag) + CountW'(!lag_first);
  assign lead_rank_wide = CountW'(base_i) + count_ones(staying & upto_lead) + CountW'(lag_first);

  // ===========================================================================
  // Update
  // ===========================================================================

  logic [ListMax-1:0][IndexW-1:0] rank_d;
  logic [ListMax-1:0][IndexW-1:0] stay_rank;

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      stay_rank[j] = rank[j] - IndexW'(above_lag[j]) - IndexW'(above_lead[j]);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      rank_d[j] = rank[j];
      if (lag_slot[j]) begin
        rank_d[j] = lag_rank_wide[IndexW-1:0];
      end else if (lead_slot[j]) begin
        rank_d[j] = lead_rank_wide[IndexW-1:0];
      end else if (staying[j]) begin
        rank_d[j] = stay_rank[j] + IndexW'(!upto_lag[j]) + IndexW'(!upto_lead[j]);
      end
    end
  end

  // List storage needs no reset: the first step of every segment refills the
  // whole array.
  always_ff @(posedge clk_i) begin
    if (update_i) begin
      rank_q   <= rank_d;
      filled_q <= filled | lag_slot | lead_slot;
      for (int unsigned j = 0; j < ListMax; j++) begin
        if (lag_slot[j]) begin
          value_q[j] <= enter_lag_i;
        end else if (lead_slot[j]) begin
          value_q[j] <= enter_lead_i;
        end
      end
    end
  end

  assign value_o           = value_q;
  assign filled_o          = filled_q;
  assign rank_o            = rank_q;
  assign staying_o         = staying;
  assign stay_rank_o       = stay_rank;
  assign leave_lag_rank_o  = leave_lag_rank;
  assign leave_lead_rank_o = leave_lead_rank;
  assign enter_lag_rank_o  = lag_rank_wide;
  assign enter_lead_rank_o = lead_rank_wide;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic [EntryW-1:0] EmptyEntry = {1'b1, {GroupW{1'b0}}};

  // After a step the active ranks are a permutation of the segment, and the
  // values taken in rank order never decrease.
  logic [ListMax-1:0]             seen;
  logic [ListMax-1:0][EntryW-1:0] by_rank;
  logic [ListMax-1:0][EntryW-1:0] value_d;
  logic                           permutation;
  logic                           ordered;

  always_comb begin
    seen        = '0;
    by_rank     = '0;
    permutation = 1'b1;
    ordered     = 1'b1;
    for (int unsigned j = 0; j < ListMax; j++) begin
      value_d[j] = lag_slot[j] ? enter_lag_i : lead_slot[j] ? enter_lead_i
                 : filled[j] ? value_q[j] : EmptyEntry;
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
  `EU_ASSERT(slots_in_segment,
             update_i |-> ({pair_i, 1'b0} >= base_i) && ({pair_i, 1'b1} <= last_i))
  `EU_ASSERT(segment_even, update_i |-> !base_i[0] && last_i[0])
  `EU_ASSERT(ranks_permutation, update_i |-> permutation)
  `EU_ASSERT(ranks_ordered, update_i |-> ordered)
  `EU_ASSERT(entering_ranks_fit, update_i |-> !lag_rank_wide[IndexW] && !lead_rank_wide[IndexW])
  `EU_ASSERT_KNOWN(update_known, update_i)
`else
  logic unused_reset;
  assign unused_reset = rst_ni;
`endif

endmodule
