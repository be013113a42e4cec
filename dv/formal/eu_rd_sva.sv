// =============================================================================
// eu_rd_sva.sv : outstanding, routing and flush checks of eu_rd
// =============================================================================

// One burst at a time is followed from its issue to its last R beat, by
// counting the bursts ahead of it, and then to its client's data port. The
// issue vector (gen_issue) is the one internal signal used: it names the
// client a burst was issued for. Formal picks the burst freely; simulation
// takes the next one once the last has been checked.

module eu_rd_sva
  import eu_pkg::*;
#(
    parameter int unsigned Outstanding = RdOutstand
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input logic                          arvalid_o,
    input logic                          arready_i,
    input logic                          rlast_i,
    input logic                          rvalid_i,
    input logic                          rready_o,
    input logic     [     RdClients-1:0] rsv_valid_o,
    input logic     [     RdClients-1:0] rsv_ready_i,
    input rd_rsv_t  [     RdClients-1:0] rsv_o,
    input logic     [     RdClients-1:0] data_valid_o,
    input logic     [     BeatElems-1:0] data_mask_i,
    input logic                          idle_o,
    input logic     [     RdClients-1:0] issue_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned ElemW = 16;
  localparam int unsigned DrainGap = 4;
  localparam logic [CountW-1:0] MaxOutstanding = CountW'(Outstanding);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic ar_wait_q;
  logic ar_new;
  logic r_take;
  logic r_end;
  logic issue;
  logic live_q;
  logic flush_seen_q;

  assign ar_new = arvalid_o && !ar_wait_q;
  assign r_take = rvalid_i && rready_o;
  assign r_end  = r_take && rlast_i;
  assign issue  = (issue_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q    <= 1'b0;
      live_q       <= 1'b0;
      flush_seen_q <= 1'b0;
    end else begin
      ar_wait_q    <= arvalid_o && !arready_i;
      live_q       <= 1'b1;
      flush_seen_q <= flush_i;
    end
  end

  // ===========================================================================
  // Bursts in flight
  // ===========================================================================

  // ar_owed: address presented, last R beat not yet taken
  // r_owed: issued, last R beat not yet taken

  logic [CountW-1:0] ar_owed_q;
  logic [CountW-1:0] r_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_owed_q <= '0;
      r_owed_q  <= '0;
    end else begin
      ar_owed_q <= ar_owed_q + CountW'(ar_new) - CountW'(r_end);
      r_owed_q  <= r_owed_q + CountW'(issue) - CountW'(r_end);
    end
  end

  // ===========================================================================
  // Reservations and elements per client
  // ===========================================================================

  // owed: elements of the bursts issued for the client not yet delivered

  logic [RdClients-1:0]               rsv_held_q;
  logic [RdClients-1:0][RsvElemW-1:0] rsv_elems_q;
  logic [RdClients-1:0][   ElemW-1:0] owed_q;
  logic [            2:0]             beat_elems;

  always_comb begin
    beat_elems = '0;
    for (int lane = 0; lane < BeatElems; lane++) begin
      beat_elems = beat_elems + 3'(data_mask_i[lane]);
    end
  end

  for (genvar client = 0; client < RdClients; client++) begin : gen_client
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsv_held_q[client]  <= 1'b0;
        owed_q[client]     <= '0;
      end else begin
        if (flush_i) begin
          rsv_held_q[client] <= 1'b0;
        end else if (rsv_valid_o[client] && rsv_ready_i[client]) begin
          rsv_held_q[client] <= 1'b1;
        end else if (issue_i[client]) begin
          rsv_held_q[client] <= 1'b0;
        end

        // A flush discards data, so the count restarts once it has drained.
        // The flush may end in the cycle that idle_o rises.
        if (idle_o && (flush_i || flush_seen_q)) begin
          owed_q[client] <= '0;
        end else begin
          owed_q[client] <= owed_q[client]
                          + (issue_i[client] ? ElemW'(rsv_elems_q[client]) : '0)
                          - (data_valid_o[client] ? ElemW'(beat_elems) : '0);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rsv_valid_o[client] && rsv_ready_i[client]) begin
        rsv_elems_q[client] <= rsv_o[client].elems;
      end
    end
  end

  // ===========================================================================
  // Tracked burst
  // ===========================================================================

  // After the last beat of the tracked burst, its client must have received
  // all its elements within Latency cycles, less the at most HeldMax that the
  // packer may keep for the next burst of the same run. A flush discards data,
  // so it ends the check.

`ifdef FORMAL
  (* anyseq *) logic arm;
`else
  logic arm;
  assign arm = 1'b1;
`endif

  localparam int unsigned Latency = 3;
  localparam int unsigned HeldMax = BeatElems - 1;

  typedef enum logic [1:0] {
    TrackIdle,
    TrackBeats,
    TrackDeliver
  } track_e;

  track_e                   track_q;
  logic [   CountW-1:0]     track_ahead_q;
  logic [RdClientW-1:0]     track_client_q;
  logic [    ElemW-1:0]     track_owed_q;
  logic [    ElemW-1:0]     track_taken;
  logic [          1:0]     track_wait_q;
  logic [RdClientW-1:0]     issue_client;
  logic                     track_start;
  logic                     track_in_r;
  logic                     track_due;

  always_comb begin
    issue_client = '0;
    for (int client = 0; client < RdClients; client++) begin
      if (issue_i[client]) begin
        issue_client = RdClientW'(client);
      end
    end
  end

  assign track_start = arm && issue && !flush_i && (track_q == TrackIdle);
  assign track_in_r  = (track_q == TrackBeats) && (track_ahead_q == '0);
  assign track_taken = data_valid_o[track_client_q] ? ElemW'(beat_elems) : '0;
  assign track_due   = (track_q == TrackDeliver) && (track_wait_q == 2'(Latency));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackIdle;
    end else begin
      unique case (track_q)
        TrackIdle: begin
          if (track_start) begin
            track_q <= TrackBeats;
          end
        end
        TrackBeats: begin
          if (track_in_r && r_end) begin
            track_q <= flush_i ? TrackIdle : TrackDeliver;
          end
        end
        TrackDeliver: begin
          if (flush_i || track_due) begin
            track_q <= TrackIdle;
          end
        end
        default: track_q <= TrackIdle;
      endcase
    end
  end

  // The tracked burst keeps counting its own beats after a flush, as the
  // bursts ahead of it still drain
  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_ahead_q  <= r_owed_q - CountW'(r_end);
      track_client_q <= issue_client;
    end else if (r_end) begin
      track_ahead_q <= track_ahead_q - 1'b1;
    end

    // Elements of the client up to and including the tracked burst
    if (track_start) begin
      track_owed_q <= owed_q[issue_client] + ElemW'(rsv_elems_q[issue_client])
                    - (data_valid_o[issue_client] ? ElemW'(beat_elems) : '0);
    end else if (track_owed_q > track_taken) begin
      track_owed_q <= track_owed_q - track_taken;
    end else begin
      track_owed_q <= '0;
    end

    if (track_q != TrackDeliver) begin
      track_wait_q <= '0;
    end else begin
      track_wait_q <= track_wait_q + 1'b1;
    end
  end

  logic track_flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_flushed_q <= 1'b0;
    end else if (track_start) begin
      track_flushed_q <= 1'b0;
    end else if (flush_i) begin
      track_flushed_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Waits
  // ===========================================================================

  logic [CountW-1:0] drain_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
    end else begin
      drain_wait_q <= (flush_i && (r_owed_q == '0) && !idle_o && (drain_wait_q != '1)) ?
          drain_wait_q + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // rd_outstanding: at most Outstanding bursts between address and last beat
  // rd_route: a burst is issued only for a client holding a reservation, no
  //   client receives more elements than were issued for it, and the
  //   elements of the tracked burst reach its client
  // rd_flush_stop: no new address and no client data once a flush is seen
  // rd_flush_drain: R beats are taken at least every other cycle, and the
  //   engine is idle only with no burst in flight, and within DrainGap cycles
  //   of that under a flush

  logic [RdClients-1:0] element_ok;

  for (genvar client = 0; client < RdClients; client++) begin : gen_element
    assign element_ok[client] = !data_valid_o[client] || (ElemW'(beat_elems) <= owed_q[client]);
  end

`ifdef FORMAL

  // Previous-cycle value for the check that looks one cycle back
  logic r_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_gap_q <= 1'b0;
    end else begin
      r_gap_q <= live_q && !rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      rd_outstanding: assert (ar_owed_q <= MaxOutstanding);
      rd_route: assert ((!(track_due && !track_flushed_q) || (track_owed_q <= ElemW'(HeldMax)))
                        && ((issue_i & ~rsv_held_q) == '0) && (element_ok == '1));
      rd_flush_stop: assert (!(flush_seen_q && (ar_new || (data_valid_o != '0))));
      rd_flush_drain: assert ((!idle_o || ((r_owed_q == '0) && (ar_owed_q == '0)))
                              && (drain_wait_q <= CountW'(DrainGap))
                              && !(r_gap_q && !rready_o));
    end
  end

`else

  rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_owed_q <= MaxOutstanding)
  else $error("%m: rd_outstanding");

  rd_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_due && !track_flushed_q |-> track_owed_q <= ElemW'(HeldMax))
  else $error("%m: rd_route, client %0d short of %0d elements", track_client_q, track_owed_q);

  rd_route_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_i & ~rsv_held_q) == '0)
  else $error("%m: rd_route_reserved");

  rd_route_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni) element_ok == '1)
  else $error("%m: rd_route_elements");

  rd_flush_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |=> !ar_new && data_valid_o == '0)
  else $error("%m: rd_flush_stop");

  rd_flush_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> r_owed_q == '0 && ar_owed_q == '0)
  else $error("%m: rd_flush_drain");

  rd_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (flush_i && r_owed_q == '0 && !idle_o) [* DrainGap + 1] |-> 1'b0)
  else $error("%m: rd_flush_idle");

  rd_r_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && !rready_o |=> rready_o)
  else $error("%m: rd_r_flow");

`endif

endmodule

bind eu_rd eu_rd_sva #(
    .Outstanding(MaxOutstanding)
) u_rd_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .arvalid_o   (arvalid_o),
    .arready_i   (arready_i),
    .rlast_i     (rlast_i),
    .rvalid_i    (rvalid_i),
    .rready_o    (rready_o),
    .rsv_valid_o (rsv_valid_o),
    .rsv_ready_i (rsv_ready_i),
    .rsv_o       (rsv_o),
    .data_valid_o(data_valid_o),
    .data_mask_i (data_o.mask),
    .idle_o      (idle_o),
    .issue_i     (gen_issue)
);
