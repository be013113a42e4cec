// =============================================================================
// eu_det_fold.sv : ambiguity results of the queued records
// =============================================================================

`include "eu_assert.svh"

module eu_det_fold
  import eu_pkg::*;
#(
    parameter int unsigned Depth = 6
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    ang_en_i,
    input  logic                    res_valid_i,
    output logic                    res_ready_o,
    input  dar_res_t                res_i,
    output logic                    stream_valid_o,
    output logic     [DarFoldW-1:0] stream_o,
    input  logic                    stream_done_i,
    output logic                    merge_valid_o,
    output dar_res_t                merge_o,
    input  logic                    merge_pop_i,
    output logic                    busy_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  // Every result is read twice, in record order: by the angle sample stream
  // when the record is split, and by the write of its record, which always
  // comes later. The entry is freed by the record write. Without ANG_EN a
  // result counts as streamed when it arrives, so the pointers stay together
  // from one job to the next.

  dar_res_t              mem_q          [Depth];
  logic     [  PtrW-1:0] write_q;
  logic     [  PtrW-1:0] stream_q;
  logic     [  PtrW-1:0] merge_q;
  logic     [CountW-1:0] count_q;
  logic     [CountW-1:0] stream_count_q;
  logic                  push;
  logic                  stream_pop;
  logic                  stream_step;
  logic                  merge_pop;

  assign res_ready_o    = (count_q != CountW'(Depth)) && !flush_i;
  assign push           = res_valid_i && res_ready_o;
  assign stream_valid_o = (stream_count_q != '0);
  assign stream_o       = mem_q[stream_q].fold;
  assign stream_pop     = stream_done_i && stream_valid_o;
  assign stream_step    = stream_pop || (push && !ang_en_i);
  assign merge_valid_o  = (count_q != '0);
  assign merge_o        = mem_q[merge_q];
  assign merge_pop      = merge_pop_i && merge_valid_o;

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_q] <= res_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= '0;
      stream_q       <= '0;
      merge_q        <= '0;
      count_q        <= '0;
      stream_count_q <= '0;
    end else if (flush_i) begin
      write_q        <= '0;
      stream_q       <= '0;
      merge_q        <= '0;
      count_q        <= '0;
      stream_count_q <= '0;
    end else begin
      if (push) begin
        write_q <= (write_q == LastSlot) ? '0 : write_q + 1'b1;
      end
      if (stream_step) begin
        stream_q <= (stream_q == LastSlot) ? '0 : stream_q + 1'b1;
      end
      if (merge_pop) begin
        merge_q <= (merge_q == LastSlot) ? '0 : merge_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(merge_pop);
      stream_count_q <= stream_count_q + CountW'(push && ang_en_i) - CountW'(stream_pop);
    end
  end

  assign busy_o = (count_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(res_valid_known, res_valid_i)
  `EU_ASSERT_KNOWN(merge_pop_known, merge_pop_i)
  `EU_ASSERT(stream_has_result, stream_done_i |-> stream_valid_o)
  `EU_ASSERT(merge_has_result, merge_pop_i |-> merge_valid_o)
  `EU_ASSERT(stream_only_angle, stream_done_i |-> ang_en_i)
  `EU_ASSERT(stream_behind_write, stream_count_q <= count_q)
  `EU_ASSERT(merge_after_stream, merge_pop && ang_en_i |-> stream_count_q < count_q)
  `EU_ASSERT(count_bounded, 32'(count_q) <= Depth)
  `EU_ASSERT(stream_with_write, !ang_en_i |-> stream_q == write_q && stream_count_q == '0)
  `EU_ASSERT_STABLE_HS(stream_stable, stream_valid_o, stream_done_i || flush_i, stream_o)
  `EU_ASSERT_STABLE_HS(merge_stable, merge_valid_o, merge_pop_i || flush_i, merge_o)

endmodule
