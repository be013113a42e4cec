// =============================================================================
// eu_ct_store.sv : banked corner-turn RAM with per-bank write queues
// =============================================================================

`include "eu_assert.svh"

module eu_ct_store
  import eu_pkg::*;
  import eu_ct_pkg::*;
#(
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned Lanes      = BeatElems,
    parameter int unsigned Ports      = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Write lanes of one beat
    input  logic [Lanes-1:0]              wr_valid_i,
    input  logic [Lanes-1:0][  BankW-1:0] wr_bank_i,
    input  logic [Lanes-1:0][OffsetW-1:0] wr_offset_i,
    input  logic [Lanes-1:0][  ElemW-1:0] wr_data_i,
    input  logic                          wr_tile_end_i,
    output logic                          settle_o,
    output logic                          full_o,

    // Read pair, data one cycle later
    input  logic                          rd_valid_i,
    input  logic [Ports-1:0][  BankW-1:0] rd_bank_i,
    input  logic [Ports-1:0][OffsetW-1:0] rd_offset_i,
    output logic [Ports-1:0][  ElemW-1:0] rd_data_o
);

  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;

  typedef struct packed {
    logic [OffsetW-1:0] offset;
    logic [ElemW-1:0]   data;
  } entry_t;

  logic   [  Banks-1:0]            push;
  entry_t                          push_entry  [Banks];
  logic   [  Banks-1:0]            queue_valid;
  entry_t                          queue_head  [Banks];
  logic   [ CountW-1:0]            queue_count [Banks];
  logic   [  Banks-1:0]            pop;
  logic   [  Banks-1:0]            read_hit;
  logic   [  Banks-1:0][Ports-1:0] read_port;
  logic   [  Banks-1:0]            ram_req;
  logic   [OffsetW-1:0]            ram_addr    [Banks];
  logic   [  ElemW-1:0]            ram_rdata   [Banks];
  logic   [  Banks-1:0]            bank_full;

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Reads win every bank they touch. A queued write goes in whenever its bank
  // is not read in that cycle.

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank

    // Lane routing
    always_comb begin
      push[bank]       = 1'b0;
      push_entry[bank] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (wr_valid_i[lane] && (wr_bank_i[lane] == BankW'(bank))) begin
          push[bank]              = 1'b1;
          push_entry[bank].offset = wr_offset_i[lane];
          push_entry[bank].data   = wr_data_i[lane];
        end
      end
    end

    // Write queue
    // A full queue still takes a push in a cycle in which it pops, which is
    // guaranteed because reads are held back while any queue is full.
    entry_t              entry_q  [QueueDepth];
    logic   [  PtrW-1:0] head_q;
    logic   [  PtrW-1:0] tail;
    logic   [  CountW:0] tail_sum;
    logic   [CountW-1:0] count_q;

    assign tail_sum = (CountW + 1)'(head_q) + (CountW + 1)'(count_q);
    assign tail               = (tail_sum >= (CountW + 1)'(QueueDepth)) ?
                                PtrW'(tail_sum - (CountW + 1)'(QueueDepth)) : PtrW'(tail_sum);
    assign queue_valid[bank] = (count_q != '0);
    assign queue_head[bank] = entry_q[head_q];
    assign queue_count[bank] = count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q  <= '0;
        count_q <= '0;
      end else if (clear_i) begin
        head_q  <= '0;
        count_q <= '0;
      end else begin
        if (pop[bank]) begin
          head_q <= (head_q == PtrW'(QueueDepth - 1)) ? '0 : head_q + 1'b1;
        end
        count_q <= count_q + CountW'(push[bank]) - CountW'(pop[bank]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[bank]) begin
        entry_q[tail] <= push_entry[bank];
      end
    end

    `EU_ASSERT(queue_bounded, count_q <= CountW'(QueueDepth))
    `EU_ASSERT(queue_no_overflow, push[bank] && (count_q == CountW'(QueueDepth)) |-> pop[bank])

    // Port arbitration
    for (genvar port = 0; port < Ports; port++) begin : gen_port
      assign read_port[bank][port] = rd_valid_i && (rd_bank_i[port] == BankW'(bank));
    end

    assign read_hit[bank]  = |read_port[bank];
    assign pop[bank]       = queue_valid[bank] && !read_hit[bank] && !clear_i;
    assign ram_req[bank]   = read_hit[bank] || pop[bank];
    assign bank_full[bank] = (queue_count[bank] == CountW'(QueueDepth));

    always_comb begin
      ram_addr[bank] = queue_head[bank].offset;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (read_port[bank][port]) begin
          ram_addr[bank] = rd_offset_i[port];
        end
      end
    end

    eu_ram_1rw #(
        .Width(ElemW),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[bank]),
        .we_i   (!read_hit[bank]),
        .addr_i (ram_addr[bank]),
        .wdata_i(queue_head[bank].data),
        .rdata_o(ram_rdata[bank])
    );

  end

  // Any full queue holds the reads back for a cycle, so a bank never receives
  // more writes than its queue can take.
  assign full_o = |bank_full;


  // ===========================================================================
  // Read return
  // ===========================================================================

  logic [Ports-1:0][BankW-1:0] read_bank_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      read_bank_q <= rd_bank_i;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_return
    assign rd_data_o[port] = ram_rdata[read_bank_q[port]];
  end

  // ===========================================================================
  // Tile settling
  // ===========================================================================

  // When the last beat of a tile enters the queues, every bank counts the
  // entries it holds at that point. The tile is in the RAM once every count
  // has run down. A later tile end restarts the counts, which only delays the
  // earlier tile until the later one is in as well.

  logic              pending_q;
  logic [CountW-1:0] drain_q   [Banks];
  logic [ Banks-1:0] drained;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_drain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_q[bank] <= '0;
      end else if (clear_i) begin
        drain_q[bank] <= '0;
      end else if (wr_tile_end_i) begin
        drain_q[bank] <= queue_count[bank] + CountW'(push[bank]) - CountW'(pop[bank]);
      end else if (pop[bank] && (drain_q[bank] != '0)) begin
        drain_q[bank] <= drain_q[bank] - 1'b1;
      end
    end

    assign drained[bank] = (drain_q[bank] == '0);
  end

  assign settle_o = pending_q && (&drained) && !wr_tile_end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
    end else if (wr_tile_end_i) begin
      pending_q <= 1'b1;
    end else if (settle_o) begin
      pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Lanes-1:0] lane_clash;

  always_comb begin
    lane_clash = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned other = 0; other < lane; other++) begin
        if (wr_valid_i[lane] && wr_valid_i[other] && (wr_bank_i[lane] == wr_bank_i[other])) begin
          lane_clash[lane] = 1'b1;
        end
      end
    end
  end

`endif

  `EU_ASSERT(write_lanes_distinct_banks, lane_clash == '0)
  `EU_ASSERT(read_ports_distinct_banks, rd_valid_i |-> (rd_bank_i[0] != rd_bank_i[Ports-1]))
  `EU_ASSERT(read_never_while_full, rd_valid_i |-> !full_o)
  `EU_ASSERT(tile_end_with_data, wr_tile_end_i |-> (wr_valid_i != '0))

`ifndef SYNTHESIS

  // Slot occupancy model: a slot is written only after its previous sample
  // was read, and read only after it was written.
  logic [Banks-1:0][BankDepth-1:0] occupied_q;
  logic [Banks-1:0]                write_over;
  logic [Banks-1:0]                read_empty;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_occupancy
    assign write_over[bank] = pop[bank] && occupied_q[bank][ram_addr[bank]];
    assign read_empty[bank] = read_hit[bank] && !occupied_q[bank][ram_addr[bank]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occupied_q[bank] <= '0;
      end else if (clear_i) begin
        occupied_q[bank] <= '0;
      end else if (pop[bank]) begin
        occupied_q[bank][ram_addr[bank]] <= 1'b1;
      end else if (read_hit[bank]) begin
        occupied_q[bank][ram_addr[bank]] <= 1'b0;
      end
    end
  end

  `EU_ASSERT(slot_freed_before_write, write_over == '0)
  `EU_ASSERT(slot_written_before_read, read_empty == '0)

`endif

endmodule
