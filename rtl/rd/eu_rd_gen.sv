// =============================================================================
// eu_rd_gen.sv : read burst generator for one client
// =============================================================================

`include "eu_assert.svh"

module eu_rd_gen
  import eu_pkg::*;
#(
    parameter int unsigned Dims = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   live_i,
    input  logic                   flush_i,
    input  logic                   cmd_valid_i,
    output logic                   cmd_ready_o,
    input  rd_cmd_t                cmd_i,
    output logic                   rsv_valid_o,
    input  logic                   rsv_ready_i,
    output rd_rsv_t                rsv_o,
    output logic                   req_o,
    input  logic                   issue_i,
    output logic    [AxiAddrW-1:4] beat_addr_o,
    output logic    [         3:0] len_o,
    output logic    [         1:0] lane_o,
    output logic    [RsvElemW-1:0] elems_o,
    output logic                   run_last_o,
    output logic                   cmd_last_o,
    output logic                   gather_o,
    output logic                   busy_o
);

  localparam int unsigned BurstW = 5;  // 1 to 16 beats
  localparam int unsigned SpanW = RunElemW + 1;
  localparam int unsigned Runs1W = 10;
  localparam int unsigned WindowElems = MaxBurst * BeatElems;

  // ===========================================================================
  // Command and walk state
  // ===========================================================================

  logic                active_q;
  logic                reserved_q;
  logic                accept;
  logic                reserve;

  logic [AxiAddrW-1:0] addr_q;
  logic [AxiAddrW-1:0] run_addr_q;
  logic [AxiAddrW-1:0] row_addr_q;
  logic [RunElemW-1:0] left_q;
  logic [  Runs1W-1:0] inner_left_q;
  logic [ChanCntW-1:0] outer_left_q;
  logic [RunElemW-1:0] run_elems_q;
  logic [  Runs1W-1:0] runs1_q;
  logic [ StrideW-1:0] stride1_q;
  logic [ StrideW-1:0] stride2_q;
  logic                gather_q;

  // flush_i is kept out of both ports so that they come from flops. A
  // handshake in a flush is void, because the flush clears active_q and
  // reserved_q first and every client clears its own side.
  assign cmd_ready_o = live_i && !active_q;
  assign accept      = cmd_valid_i && cmd_ready_o;
  assign rsv_valid_o = active_q && !reserved_q;
  assign reserve     = rsv_valid_o && rsv_ready_i;
  assign req_o       = reserved_q && !flush_i;
  assign busy_o      = active_q;

  // ===========================================================================
  // Next burst
  // ===========================================================================

  // A burst starts at the beat holding the next element and stops at the end
  // of the run, after 16 beats or at the 4-KB page end, whichever is first.
  // Its shape is registered, so rsv_o and the issue path start at a flop.

  typedef struct packed {
    logic                fits;
    logic [RsvElemW-1:0] room;
  } shape_t;

  // room counts the elements from the first one to the limit, 16 beats on
  // from its beat or the page end if that is nearer
  function automatic shape_t burst_shape(input logic [11:2] word, input logic [RunElemW-1:0] left);
    logic   [       5:0] offset;
    logic   [RsvElemW:0] reach;
    shape_t              shape;

    offset     = (word[11:8] == 4'hF) ? word[7:2] : {4'b0000, word[3:2]};
    reach      = (RsvElemW + 1)'(left[RsvElemW-1:0]) + (RsvElemW + 1)'(offset);
    shape.fits = (left[RunElemW-1:RsvElemW] == '0) && (reach <= (RsvElemW + 1)'(WindowElems));
    shape.room = RsvElemW'(WindowElems) - RsvElemW'(offset);
    return shape;
  endfunction

  shape_t                shape_q;
  logic   [         1:0] lane;
  logic                  fits;
  logic   [  BurstW-1:0] beats;
  logic   [RsvElemW-1:0] elems;
  logic                  more_inner;
  logic                  more_outer;

  // A burst cut short by 16 beats or the page end fills its last beat, so
  // the beat count of every burst follows from its elements and first lane.
  assign lane        = addr_q[3:2];
  assign fits        = shape_q.fits;
  assign elems       = fits ? RsvElemW'(left_q) : shape_q.room;
  assign beats       = BurstW'((SpanW'(elems) + SpanW'(lane) + SpanW'(3)) >> 2);
  assign more_inner  = (Dims > 1) && (inner_left_q != '0);
  assign more_outer  = (Dims > 2) && (outer_left_q != '0);

  assign rsv_o.elems = elems;
  assign beat_addr_o = addr_q[AxiAddrW-1:4];
  assign len_o       = 4'(beats - 1'b1);
  assign lane_o      = lane;
  assign elems_o     = elems;
  assign run_last_o  = fits;
  assign cmd_last_o  = fits && !more_inner && !more_outer;
  assign gather_o    = gather_q;

  // ===========================================================================
  // Address step
  // ===========================================================================

  // One adder per client: the page or 16-beat step inside a run, the inner
  // stride or the outer stride. The walk registers of a dimension the client
  // does not use have no fanout and are removed in synthesis.

  logic [AxiAddrW-1:0] step_base;
  logic [AxiAddrW-1:0] step;
  logic [AxiAddrW-1:0] step_sum;

  always_comb begin
    step_base = {addr_q[AxiAddrW-1:4], 4'b0000};
    step      = AxiAddrW'({beats, 4'b0000});
    if (fits && more_inner) begin
      step_base = run_addr_q;
      step      = AxiAddrW'(stride1_q);
    end else if (fits && more_outer) begin
      step_base = row_addr_q;
      step      = AxiAddrW'(stride2_q);
    end
  end

  assign step_sum = step_base + step;

  // ===========================================================================
  // Burst shape register
  // ===========================================================================

  // The command arrives late in the cycle, so it has a copy of the shape
  // logic of its own, away from the step adder.

  logic [RunElemW-1:0] left_rest;
  logic [RunElemW-1:0] next_left;

  assign left_rest = left_q - RunElemW'(elems);
  assign next_left = (fits && (more_inner || more_outer)) ? run_elems_q : left_rest;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      shape_q <= burst_shape(cmd_i.addr[11:2], cmd_i.run_elems);
    end else if (issue_i) begin
      shape_q <= burst_shape(step_sum[11:2], next_left);
    end
  end

  // ===========================================================================
  // Control state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      reserved_q <= 1'b0;
    end else if (flush_i) begin
      active_q   <= 1'b0;
      reserved_q <= 1'b0;
    end else begin
      if (accept) begin
        active_q <= 1'b1;
      end else if (issue_i && cmd_last_o) begin
        active_q <= 1'b0;
      end

      if (reserve) begin
        reserved_q <= 1'b1;
      end else if (issue_i) begin
        reserved_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Walk registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (accept) begin
      addr_q       <= cmd_i.addr;
      run_addr_q   <= cmd_i.addr;
      row_addr_q   <= cmd_i.addr;
      left_q       <= cmd_i.run_elems;
      inner_left_q <= cmd_i.runs1 - 1'b1;
      outer_left_q <= cmd_i.runs2 - 1'b1;
      run_elems_q  <= cmd_i.run_elems;
      runs1_q      <= cmd_i.runs1;
      stride1_q    <= cmd_i.stride1;
      stride2_q    <= cmd_i.stride2;
      gather_q     <= cmd_i.gather;
    end else if (issue_i) begin
      if (!fits) begin
        addr_q <= step_sum;
        left_q <= left_rest;
      end else if (more_inner) begin
        addr_q       <= step_sum;
        run_addr_q   <= step_sum;
        left_q       <= run_elems_q;
        inner_left_q <= inner_left_q - 1'b1;
      end else if (more_outer) begin
        addr_q       <= step_sum;
        run_addr_q   <= step_sum;
        row_addr_q   <= step_sum;
        left_q       <= run_elems_q;
        inner_left_q <= runs1_q - 1'b1;
        outer_left_q <= outer_left_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_word_offset;
  assign unused_word_offset = ^addr_q[1:0];

  `EU_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `EU_ASSERT_KNOWN(rsv_ready_known, rsv_ready_i)
  // A flush may withdraw a request, so the rule holds only outside one
  `EU_ASSERT(cmd_stable,
             cmd_valid_i && !cmd_ready_o && !flush_i |=> flush_i || (cmd_valid_i && $stable(cmd_i)))
  `EU_ASSERT(rsv_stable, rsv_valid_o && !rsv_ready_i && !flush_i |=> rsv_valid_o && $stable(rsv_o))
  `EU_ASSERT(rsv_flush_end, flush_i |=> !rsv_valid_o && !req_o)
  `EU_ASSERT(cmd_elements,
             accept |-> (cmd_i.run_elems != '0) && (cmd_i.runs1 != '0) && (cmd_i.runs2 != '0))
  `EU_ASSERT(cmd_run_size, accept |-> (32'(cmd_i.run_elems) <= 2 * MaxRange))
  `EU_ASSERT(cmd_dims,
             accept |-> ((Dims > 1) || (cmd_i.runs1 == 10'd1)) && ((Dims > 2) || (cmd_i.runs2 == 1)))
  `EU_ASSERT(cmd_word_aligned, accept |-> (cmd_i.addr[1:0] == 2'b00))
  `EU_ASSERT(issue_reserved, issue_i |-> reserved_q)
  `EU_ASSERT(reserved_active, reserved_q |-> active_q)
  `EU_ASSERT(burst_elements, active_q |-> (elems != '0) && (32'(elems) <= MaxBurst * BeatElems))
  `EU_ASSERT(burst_in_page, active_q |-> (32'(addr_q[11:4]) + 32'(beats) <= PageBytes / BeatBytes))
  `EU_ASSERT(burst_beats, active_q |-> (beats != '0) && (32'(beats) <= MaxBurst))
  `EU_ASSERT(run_left_nonzero, active_q |-> (left_q != '0))
  `EU_ASSERT(gather_single_beat, active_q && (run_elems_q == RunElemW'(1)) |-> (beats == 1))
  `EU_ASSERT(shape_of_walk, active_q |-> (shape_q == burst_shape(addr_q[11:2], left_q)))

endmodule
