// =============================================================================
// eu_fifo_sva.sv : order, loss and occupancy checks of eu_fifo
// =============================================================================

// One word at a time is followed from its push to its pop, together with the
// number of words ahead of it. Formal picks the word freely, so every word is
// covered; simulation follows the next word pushed once the last one has left.

module eu_fifo_sva #(
    parameter int unsigned Width     = 32,
    parameter int unsigned Depth     = 4,
    parameter int unsigned FlopLimit = 4096
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          Width-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          Width-1:0] out_data_o,
    input logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  // Cycles from a push to the word at the output, and the age that reaches it
  localparam int unsigned Latency = (Width * Depth <= FlopLimit) ? 1 : 3;
  localparam int unsigned AgeWidth = 2;
  localparam logic [AgeWidth-1:0] AgeDone = AgeWidth'(Latency - 1);

  // ===========================================================================
  // Occupancy model
  // ===========================================================================

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] occupancy_q;

  assign push = in_valid_i && in_ready_o && !flush_i;
  assign pop  = out_valid_o && out_ready_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (flush_i) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================

`ifdef FORMAL
  (* anyseq *) logic arm;
`else
  logic arm;
  assign arm = 1'b1;
`endif

  logic                  track_q;
  logic [CountWidth-1:0] track_ahead_q;
  logic [     Width-1:0] track_data_q;
  logic [  AgeWidth-1:0] track_age_q;
  logic                  track_start;
  logic                  track_head;

  assign track_start = arm && push && !track_q;
  assign track_head  = track_q && (track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
      track_age_q   <= '0;
    end else if (flush_i) begin
      track_q <= 1'b0;
    end else if (track_start) begin
      track_q       <= 1'b1;
      track_ahead_q <= occupancy_q - CountWidth'(pop);
      track_age_q   <= '0;
    end else if (track_q) begin
      if (pop) begin
        track_q       <= !track_head;
        track_ahead_q <= track_ahead_q - 1'b1;
      end
      if (track_age_q != AgeDone) begin
        track_age_q <= track_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_data_q <= in_data_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // order: the tracked word leaves intact, after exactly the words ahead of it
  // count: no word is lost or made up
  // full, empty: handshakes follow the occupancy
  // reach: a word is at the output once it has waited out the latency

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      fifo_order: assert (!(track_head && pop) || (out_data_o == track_data_q));
      fifo_count: assert (count_o == occupancy_q);
      fifo_full: assert (in_ready_o == (occupancy_q != Full));
      fifo_empty: assert (!out_valid_o || (occupancy_q != '0));
      fifo_reach: assert (!(track_head && (track_age_q == AgeDone)) || out_valid_o);
    end
  end

`else

  fifo_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_head && pop |-> out_data_o == track_data_q)
  else $error("%m: fifo_order");

  fifo_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == occupancy_q)
  else $error("%m: fifo_count");

  fifo_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (occupancy_q != Full))
  else $error("%m: fifo_full");

  fifo_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> occupancy_q != '0)
  else $error("%m: fifo_empty");

  fifo_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_head && track_age_q == AgeDone |-> out_valid_o)
  else $error("%m: fifo_reach");

`endif

endmodule

bind eu_fifo eu_fifo_sva #(
    .Width    (Width),
    .Depth    (Depth),
    .FlopLimit(FlopLimit)
) u_fifo_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);
