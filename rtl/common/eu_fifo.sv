// =============================================================================
// eu_fifo.sv : synchronous FIFO with first-word fall-through
// =============================================================================

`include "eu_assert.svh"

module eu_fifo #(
    parameter int unsigned Width     = 32,
    parameter int unsigned Depth     = 4,
    parameter int unsigned FlopLimit = 4096
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          Width-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          Width-1:0] out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (Width < 1 || Depth < 2) begin : gen_bad_shape
    $fatal(1, "eu_fifo: unsupported shape %0d x %0d", Depth, Width);
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // A flush discards every word, including one accepted in the same cycle.

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;

  assign in_ready_o = (count_q != Full);
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Write pointer
  // ===========================================================================

  logic [PtrWidth-1:0] write_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
    end
  end

  if (Width * Depth <= FlopLimit) begin : gen_flops

    // =========================================================================
    // Flop storage
    // =========================================================================

    logic [   Width-1:0] mem_q      [Depth];
    logic [PtrWidth-1:0] read_ptr_q;

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[write_ptr_q] <= in_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q <= '0;
      end else if (flush_i) begin
        read_ptr_q <= '0;
      end else if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
    end

    assign out_valid_o = (count_q != '0);
    assign out_data_o  = mem_q[read_ptr_q];

  end else begin : gen_ram

    // =========================================================================
    // RAM storage
    // =========================================================================

    // Words move from the RAM into a two-entry prefetch buffer, which covers
    // the read latency at full rate. A word reaches the output three cycles
    // after it is pushed.

    localparam int unsigned PrefetchDepth = 2;

    logic [  PtrWidth-1:0] read_ptr_q;
    logic [CountWidth-1:0] stored_q;
    logic                  read_pending_q;
    logic                  read;
    logic [     Width-1:0] ram_rdata;
    logic [           1:0] prefetch_count_q;
    logic [           1:0] prefetch_next;
    logic [     Width-1:0] prefetch_q       [PrefetchDepth];
    logic                  prefetch_head_q;
    logic                  prefetch_tail;

    // Read when the word can land in the prefetch buffer next cycle
    assign prefetch_next = prefetch_count_q + 2'(read_pending_q) - 2'(pop);
    assign read = (stored_q != '0) && (prefetch_next < 2'(PrefetchDepth));

    eu_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (push && !flush_i),
        .waddr_i(write_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (read && !flush_i),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q     <= '0;
        stored_q       <= '0;
        read_pending_q <= 1'b0;
      end else if (flush_i) begin
        read_ptr_q     <= '0;
        stored_q       <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (read) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
        if (push && !read) begin
          stored_q <= stored_q + 1'b1;
        end else if (read && !push) begin
          stored_q <= stored_q - 1'b1;
        end
        read_pending_q <= read;
      end
    end

    // Prefetch buffer
    assign prefetch_tail = prefetch_head_q ^ prefetch_count_q[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prefetch_count_q <= '0;
        prefetch_head_q  <= 1'b0;
      end else if (flush_i) begin
        prefetch_count_q <= '0;
        prefetch_head_q  <= 1'b0;
      end else begin
        prefetch_count_q <= prefetch_count_q + 2'(read_pending_q) - 2'(pop);
        if (pop) begin
          prefetch_head_q <= !prefetch_head_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_pending_q) begin
        prefetch_q[prefetch_tail] <= ram_rdata;
      end
    end

    assign out_valid_o = (prefetch_count_q != '0);
    assign out_data_o  = prefetch_q[prefetch_head_q];

    `EU_ASSERT(prefetch_bounded, prefetch_count_q <= 2'(PrefetchDepth))
    `EU_ASSERT(count_consistent,
               32'(count_q) == 32'(stored_q) + 32'(read_pending_q) + 32'(prefetch_count_q))

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT(count_bounded, 32'(count_q) <= Depth)
  `EU_ASSERT(no_push_when_full, in_valid_i && (count_q == Full) |-> !push)
  `EU_ASSERT(no_pop_when_empty, (count_q == '0) |-> !pop)
  `EU_ASSERT_STABLE_HS(in_stable, in_valid_i, in_ready_o || flush_i, in_data_i)
  `EU_ASSERT_STABLE_HS(out_stable, out_valid_o, out_ready_i || flush_i, out_data_o)

endmodule
