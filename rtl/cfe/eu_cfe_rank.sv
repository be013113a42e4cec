// =============================================================================
// eu_cfe_rank.sv : censored sums and ordered statistic of the lists
// =============================================================================

`include "eu_assert.svh"

// Every phase list keeps the sum of its entries ranked below bound_i (base
// plus k), and each list step adds the change instead of summing the list
// again. With r of the two removed entries and c of the two inserted entries
// below the bound, the change is the inserted and removed entries below it
// plus |r - c| staying entries that cross it. Those are the staying entries at
// positions k-1 and k-2 among the staying ones, so two selects suffice. Empty
// entries weigh zero, and the arithmetic wraps at ZW bits, which is exact
// because the sum at every CUT fits.
//
// OS mode has no sum and reuses the first select for the entry of rank k-1
// once the CUT's step is written.

module eu_cfe_rank
  import eu_pkg::*;
#(
    localparam int unsigned EntryW = GroupW + 1,
    localparam int unsigned IndexW = $clog2(ListMax),
    localparam int unsigned CountW = IndexW + 1,
    localparam int unsigned Phases = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  single_i,           // OS: rank k alone
    // List step
    input  logic                                  step_i,
    input  logic                                  refill_i,
    input  logic [$clog2(Phases)-1:0]             phase_i,
    input  logic [        IndexW-1:0]             base_i,
    input  logic [        CountW-1:0]             bound_i,
    input  logic [       ListMax-1:0]             staying_i,
    input  logic [       ListMax-1:0][IndexW-1:0] stay_rank_i,
    input  logic [        IndexW-1:0]             leave_lag_rank_i,
    input  logic [        IndexW-1:0]             leave_lead_rank_i,
    input  logic [        CountW-1:0]             enter_lag_rank_i,
    input  logic [        CountW-1:0]             enter_lead_rank_i,
    input  logic [        EntryW-1:0]             enter_lag_i,
    input  logic [        EntryW-1:0]             enter_lead_i,
    input  logic [        EntryW-1:0]             leave_lag_i,
    input  logic [        EntryW-1:0]             leave_lead_i,
    // CUT after its step
    input  logic                                  valid_i,
    input  logic [        CountW-1:0]             os_rank_i,
    input  logic [       ListMax-1:0][EntryW-1:0] value_i,
    input  logic [       ListMax-1:0]             filled_i,
    input  logic [       ListMax-1:0][IndexW-1:0] rank_i,
    output logic                                  valid_o,
    output logic [            ZW-1:0]             sum_o
);

  localparam int unsigned PhaseW = $clog2(Phases);

  function automatic logic [ZW-1:0] weight(input logic [GroupW-1:0] group_sum);
    return ZW'(group_sum);
  endfunction

  // ===========================================================================
  // Selects
  // ===========================================================================

  logic [ListMax-1:0] select_high;
  logic [ListMax-1:0] select_low;
  logic [ListMax-1:0] select_os;
  logic [ListMax-1:0] select_first;
  logic [ GroupW-1:0] pick_first;
  logic [ GroupW-1:0] pick_second;

  always_comb begin
    for (int unsigned j = 0; j < ListMax; j++) begin
      select_high[j] = staying_i[j] && filled_i[j] && !refill_i
                     && ({1'b0, stay_rank_i[j]} == bound_i - CountW'(1));
      select_low[j] = staying_i[j] && filled_i[j] && !refill_i
                    && ({1'b0, stay_rank_i[j]} == bound_i - CountW'(2));
      select_os[j] = filled_i[j] && ({1'b0, rank_i[j]} == os_rank_i);
    end
    select_first = single_i ? select_os : select_high;
  end

  always_comb begin
    pick_first  = '0;
    pick_second = '0;
    for (int unsigned j = 0; j < ListMax; j++) begin
      pick_first  = pick_first | (select_first[j] ? value_i[j][GroupW-1:0] : '0);
      pick_second = pick_second | (select_low[j] ? value_i[j][GroupW-1:0] : '0);
    end
  end

  // ===========================================================================
  // Stage 1: step terms
  // ===========================================================================

  logic              s1_step_q;
  logic              s1_cut_q;
  logic              s1_refill_q;
  logic [PhaseW-1:0] s1_phase_q;
  logic [GroupW-1:0] s1_first_q;
  logic [GroupW-1:0] s1_second_q;
  logic [    ZW-1:0] s1_removed_q;
  logic [GroupW-1:0] s1_enter_lag_q;
  logic [GroupW-1:0] s1_enter_lead_q;
  logic [CountW-1:0] s1_enter_lag_rank_q;
  logic [CountW-1:0] s1_enter_lead_rank_q;
  logic [CountW-1:0] s1_bound_q;
  logic [       1:0] s1_removed_below_q;

  logic              leave_lag_below;
  logic              leave_lead_below;
  logic [    ZW-1:0] removed;

  assign leave_lag_below = ({1'b0, leave_lag_rank_i} < bound_i);
  assign leave_lead_below = ({1'b0, leave_lead_rank_i} < bound_i);
  assign removed = (leave_lag_below ? weight(
      leave_lag_i[GroupW-1:0]
  ) : '0) + (leave_lead_below ? weight(
      leave_lead_i[GroupW-1:0]
  ) : '0);

  always_ff @(posedge clk_i) begin
    if (single_i ? valid_i : step_i) begin
      s1_first_q <= pick_first;
    end
    if (step_i) begin
      s1_refill_q          <= refill_i;
      s1_phase_q           <= phase_i;
      s1_second_q          <= pick_second;
      s1_removed_q         <= removed;
      s1_enter_lag_q       <= enter_lag_i[GroupW-1:0];
      s1_enter_lead_q      <= enter_lead_i[GroupW-1:0];
      s1_bound_q           <= bound_i;
      s1_enter_lag_rank_q  <= enter_lag_rank_i;
      s1_enter_lead_rank_q <= enter_lead_rank_i;
      s1_removed_below_q   <= 2'(leave_lag_below) + 2'(leave_lead_below);
    end
  end

  // ===========================================================================
  // Stage 2: change of the censored sum
  // ===========================================================================

  // r removed and c inserted below the bound: the staying entries at k-1 and
  // k-2 cross it, upwards when r > c and downwards when c > r. The entering
  // ranks end the list update path, so they are compared here.
  logic              lag_in;
  logic              lead_in;
  logic [       1:0] inserted_below;
  logic [       1:0] removed_below;
  logic              use_first;
  logic              use_second;
  logic [    ZW-1:0] crossing;
  logic [    ZW-1:0] delta;

  logic              s2_step_q;
  logic              s2_refill_q;
  logic [PhaseW-1:0] s2_phase_q;
  logic [    ZW-1:0] s2_delta_q;

  always_comb begin
    lag_in = (s1_enter_lag_rank_q < s1_bound_q);
    lead_in = (s1_enter_lead_rank_q < s1_bound_q);
    inserted_below = 2'(lag_in) + 2'(lead_in);
    removed_below = s1_removed_below_q;
    use_first = (removed_below != inserted_below)
              && ((removed_below == 2'd0) || (inserted_below == 2'd0));
    use_second = (removed_below != inserted_below)
               && ((removed_below == 2'd2) || (inserted_below == 2'd2));
    crossing = (use_first ? ZW'(s1_first_q) : '0) + (use_second ? ZW'(s1_second_q) : '0);
    if (inserted_below > removed_below) begin
      crossing = -crossing;
    end
    delta = (lag_in ? ZW'(s1_enter_lag_q) : '0) + (lead_in ? ZW'(s1_enter_lead_q) : '0)
          - s1_removed_q + crossing;
  end

  always_ff @(posedge clk_i) begin
    if (s1_step_q) begin
      s2_refill_q <= s1_refill_q;
      s2_phase_q  <= s1_phase_q;
      s2_delta_q  <= delta;
    end
  end

  // ===========================================================================
  // Stage 3: phase sums
  // ===========================================================================

  // A refill empties every list, so every phase sum restarts at zero. The CUT
  // reaches this stage one cycle after its step, together with that step's
  // change, and an OS pick is one stage younger still.
  logic [Phases-1:0][ZW-1:0] phase_sum_q;
  logic [    ZW-1:0]         updated;
  logic [    ZW-1:0]         sum_q;
  logic                      sum_valid_q;

  assign updated = (s2_refill_q ? '0 : phase_sum_q[s2_phase_q]) + s2_delta_q;

  always_ff @(posedge clk_i) begin
    if (s2_step_q) begin
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        if (PhaseW'(phase) == s2_phase_q) begin
          phase_sum_q[phase] <= updated;
        end else if (s2_refill_q) begin
          phase_sum_q[phase] <= '0;
        end
      end
    end
    if (s1_cut_q) begin
      sum_q <= single_i ? ZW'(s1_first_q) : updated;
    end
  end

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_step_q   <= 1'b0;
      s1_cut_q    <= 1'b0;
      s2_step_q   <= 1'b0;
      sum_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_step_q   <= 1'b0;
      s1_cut_q    <= 1'b0;
      s2_step_q   <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      s1_step_q   <= step_i && !single_i;
      s1_cut_q    <= valid_i;
      s2_step_q   <= s1_step_q;
      sum_valid_q <= s1_cut_q;
    end
  end

  assign valid_o = sum_valid_q;
  assign sum_o   = sum_q;

  // Empty flags and ranks above the list are only checked by the assertions
  logic [ListMax-1:0] unused_empty_flag;
  logic               unused_flags;

  for (genvar index = 0; index < ListMax; index++) begin : gen_unused
    assign unused_empty_flag[index] = value_i[index][GroupW];
  end
  assign unused_flags = ^{enter_lag_i[GroupW], enter_lead_i[GroupW], leave_lag_i[GroupW],
                          leave_lead_i[GroupW]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Refill steps and unfilled slots select nothing, as they weigh zero, so
  // the crossing checks count candidates before those masks.
  // Reference censored sum of the list after the step in stage 1: the
  // segment's entries below the bound, summed afresh
  logic        [CountW-1:0] s1_base_q;
  logic                     s1_had_first_q;
  logic                     s1_had_second_q;
  logic        [    ZW-1:0] s2_reference_q;
  logic                     s2_empty_q;
  logic        [    ZW-1:0] reference;
  logic                     reference_empty;
  int unsigned              count_first;
  int unsigned              count_second;
  int unsigned              count_os;

  always_comb begin
    reference       = '0;
    reference_empty = 1'b0;
    count_first     = 0;
    count_second    = 0;
    count_os        = 0;
    for (int unsigned j = 0; j < ListMax; j++) begin
      if (({1'b0, rank_i[j]} >= s1_base_q) && ({1'b0, rank_i[j]} < s1_bound_q)) begin
        if (filled_i[j]) reference = reference + weight(value_i[j][GroupW-1:0]);
        if (!filled_i[j] || value_i[j][GroupW]) reference_empty = 1'b1;
      end
      if (staying_i[j] && ({1'b0, stay_rank_i[j]} == bound_i - CountW'(1))) count_first++;
      if (staying_i[j] && ({1'b0, stay_rank_i[j]} == bound_i - CountW'(2))) count_second++;
      if (select_os[j]) count_os++;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      s1_base_q       <= CountW'(base_i);
      s1_had_first_q  <= (count_first != 0);
      s1_had_second_q <= (count_second != 0);
    end
    if (s1_step_q) begin
      s2_reference_q <= reference;
      s2_empty_q     <= reference_empty;
    end
  end

  // The counts are only taken in a step that is not a refill, because the
  // ranks of a list being refilled, or of one never filled, are stale
  `EU_ASSERT(selects_one_hot, step_i && !refill_i |-> (count_first <= 1) && (count_second <= 1))
  `EU_ASSERT(os_rank_present, valid_i && single_i |-> (count_os == 1))
  `EU_ASSERT(first_crossing_present, s1_step_q && !s1_refill_q && use_first |-> s1_had_first_q)
  `EU_ASSERT(second_crossing_present, s1_step_q && !s1_refill_q && use_second |-> s1_had_second_q)
  `EU_ASSERT(incremental_sum_matches, s2_step_q && !flush_i |-> (updated == s2_reference_q))
  `EU_ASSERT(censored_entries_filled, s1_cut_q && !single_i && !flush_i |-> !s2_empty_q)
  `EU_ASSERT(cut_after_step, valid_i && !single_i |-> s1_step_q)
  `EU_ASSERT_KNOWN(step_known, step_i)
`else
  logic unused_base;
  assign unused_base = ^base_i;
`endif

endmodule
