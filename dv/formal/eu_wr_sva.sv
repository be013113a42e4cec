// =============================================================================
// eu_wr_sva.sv : burst, ordering, acknowledgement and flush checks of eu_wr
// =============================================================================

// Commands are split into bursts here from the client ports alone: at most
// 16 beats, never across 4 KB. One burst at a time is followed from its last
// client beat through its address, its W beats and its response, by counting
// the bursts ahead of it at each step, which needs no copy of the queues.
// Formal picks the burst freely; simulation takes the next one once the last
// has its response.

module eu_wr_sva
  import eu_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input logic     [      AxiAddrW-1:0] awaddr_o,
    input logic     [       AxiLenW-1:0] awlen_o,
    input logic                          awvalid_o,
    input logic                          awready_i,
    input logic                          wlast_o,
    input logic                          wvalid_o,
    input logic                          wready_i,
    input logic                          bvalid_i,
    input logic                          bready_o,
    input logic     [     WrClients-1:0] cmd_valid_i,
    input logic     [     WrClients-1:0] cmd_ready_o,
    input wr_cmd_t  [     WrClients-1:0] cmd_i,
    input logic     [     WrClients-1:0] beat_valid_i,
    input logic     [     WrClients-1:0] beat_ready_o,
    input logic     [     WrClients-1:0] ack_valid_o,
    input logic                          idle_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned BurstW = 5;
  localparam int unsigned PageW = 9;
  localparam logic [BurstW-1:0] MaxBeats = BurstW'(MaxBurst);
  localparam logic [PageW-1:0] PageBeats = PageW'(PageBytes / BeatBytes);
  localparam int unsigned WGap = 2;
  localparam int unsigned DrainGap = 2;

  typedef enum logic [1:0] {
    TrackIdle,
    TrackQueued,
    TrackIssued
  } track_e;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic [WrClients-1:0] cmd_take;
  logic [WrClients-1:0] beat_take;
  logic                 aw_wait_q;
  logic                 aw_new;
  logic                 w_take;
  logic                 w_end;
  logic                 b_take;
  logic                 live_q;

  assign cmd_take  = cmd_valid_i & cmd_ready_o;
  assign beat_take = (beat_valid_i & beat_ready_o) & {WrClients{!flush_i}};
  assign aw_new    = awvalid_o && !aw_wait_q;
  assign w_take    = wvalid_o && wready_i;
  assign w_end     = w_take && wlast_o;
  assign b_take    = bvalid_i && bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      live_q    <= 1'b0;
    end else begin
      aw_wait_q <= awvalid_o && !awready_i;
      live_q    <= 1'b1;
    end
  end

  // ===========================================================================
  // Reference split per client
  // ===========================================================================

  logic [WrClients-1:0]                split_active_q;
  logic [WrClients-1:0][AxiAddrW-1:4]  split_addr_q;
  logic [WrClients-1:0][WrBeatsW-1:0]  split_left_q;
  logic [WrClients-1:0][  BurstW-1:0]  split_fill_q;
  logic [WrClients-1:0][WrBeatsW-1:0]  split_len;
  logic [WrClients-1:0]                split_end;
  logic [WrClients-1:0]                split_cmd_end;
  logic [WrClients-1:0]                stray_beat;
  logic [WrClients-1:0][  CountW-1:0]  cmd_owed_q;

  for (genvar client = 0; client < WrClients; client++) begin : gen_split
    logic [PageW-1:0] page_room;
    logic [PageW-1:0] cap;

    assign page_room = PageBeats - PageW'(split_addr_q[client][11:4]);
    assign cap = (page_room < PageW'(MaxBeats)) ? page_room : PageW'(MaxBeats);
    assign split_len[client] = (PageW'(split_left_q[client]) < cap) ? split_left_q[client] :
        WrBeatsW'(cap);
    assign split_end[client] = beat_take[client]
                            && (WrBeatsW'(split_fill_q[client]) + 1'b1 == split_len[client]);
    assign split_cmd_end[client] = split_end[client]
                                && (split_left_q[client] == split_len[client]);
    assign stray_beat[client] = beat_take[client] && !split_active_q[client];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        split_active_q[client] <= 1'b0;
        split_fill_q[client]   <= '0;
      end else if (flush_i) begin
        split_active_q[client] <= 1'b0;
        split_fill_q[client]   <= '0;
      end else if (cmd_take[client]) begin
        split_active_q[client] <= 1'b1;
        split_fill_q[client]   <= '0;
      end else if (split_end[client]) begin
        split_active_q[client] <= !split_cmd_end[client];
        split_fill_q[client]   <= '0;
      end else if (beat_take[client]) begin
        split_fill_q[client] <= split_fill_q[client] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmd_take[client]) begin
        split_addr_q[client] <= cmd_i[client].addr[AxiAddrW-1:4];
        split_left_q[client] <= cmd_i[client].beats;
      end else if (split_end[client]) begin
        split_addr_q[client] <= split_addr_q[client] + (AxiAddrW - 4)'(split_len[client]);
        split_left_q[client] <= split_left_q[client] - split_len[client];
      end
    end

    // Commands still owed an acknowledgement, saturating
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_owed_q[client] <= '0;
      end else if (cmd_take[client] && !ack_valid_o[client] && (cmd_owed_q[client] != '1)) begin
        cmd_owed_q[client] <= cmd_owed_q[client] + 1'b1;
      end else if (!cmd_take[client] && ack_valid_o[client] && (cmd_owed_q[client] != '0)) begin
        cmd_owed_q[client] <= cmd_owed_q[client] - 1'b1;
      end
    end
  end

  // The burst ended by this cycle's beat, at most one client at a time
  logic [WrClientW-1:0] end_client;
  logic                 any_end;

  always_comb begin
    end_client = '0;
    for (int client = 0; client < WrClients; client++) begin
      if (split_end[client]) begin
        end_client = WrClientW'(client);
      end
    end
  end

  assign any_end = (split_end != '0);

  // ===========================================================================
  // Bursts between the client ports and AXI
  // ===========================================================================

  // queued: complete at the client, address not yet presented
  // w_owed: address presented, last W beat not yet sent
  // b_owed: address presented, response not yet received

  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] w_owed_q;
  logic [CountW-1:0] b_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      w_owed_q <= '0;
      b_owed_q <= '0;
    end else begin
      queued_q <= flush_i ? '0 : queued_q + CountW'(any_end) - CountW'(aw_new);
      w_owed_q <= w_owed_q + CountW'(aw_new) - CountW'(w_end);
      b_owed_q <= b_owed_q + CountW'(aw_new) - CountW'(b_take);
    end
  end

  // ===========================================================================
  // Tracked burst
  // ===========================================================================

`ifdef FORMAL
  (* anyseq *) logic arm;
`else
  logic arm;
  assign arm = 1'b1;
`endif

  track_e               track_q;
  logic [ CountW-1:0]   track_ahead_q;
  logic [ CountW-1:0]   track_w_ahead_q;
  logic [ CountW-1:0]   track_b_ahead_q;
  logic [AxiAddrW-1:4]  track_addr_q;
  logic [         3:0]  track_len_q;
  logic [WrClientW-1:0] track_client_q;
  logic                 track_cmd_last_q;
  logic [  BurstW-1:0]  track_beats_q;
  logic                 track_w_done_q;
  logic [WrClients-1:0] track_ack_q;

  logic                 track_start;
  logic                 track_present;
  logic [  CountW-1:0]  w_ahead;
  logic [  BurstW-1:0]  track_beats;
  logic                 track_w_done;
  logic                 track_in_w;
  logic                 track_in_b;

  assign track_start   = arm && any_end && (track_q == TrackIdle);
  assign track_present = (track_q == TrackQueued) && (track_ahead_q == '0) && aw_new;
  assign w_ahead       = track_present ? w_owed_q : track_w_ahead_q;
  assign track_beats   = track_present ? '0 : track_beats_q;
  assign track_w_done  = !track_present && track_w_done_q;
  assign track_in_w    = ((track_q == TrackIssued) || track_present) && !track_w_done
                      && (w_ahead == '0);
  assign track_in_b    = (track_q == TrackIssued) && (track_b_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q     <= TrackIdle;
      track_ack_q <= '0;
    end else begin
      track_ack_q <= '0;
      if (track_in_b && b_take && track_cmd_last_q) begin
        track_ack_q[track_client_q] <= 1'b1;
      end

      unique case (track_q)
        TrackIdle: begin
          if (track_start) begin
            track_q <= TrackQueued;
          end
        end
        TrackQueued: begin
          if (track_present) begin
            track_q <= TrackIssued;
          end else if (flush_i) begin
            track_q <= TrackIdle;
          end
        end
        TrackIssued: begin
          if (track_in_b && b_take) begin
            track_q <= TrackIdle;
          end
        end
        default: track_q <= TrackIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_ahead_q    <= queued_q - CountW'(aw_new);
      track_addr_q     <= split_addr_q[end_client];
      track_len_q      <= 4'(split_len[end_client] - 1'b1);
      track_client_q   <= end_client;
      track_cmd_last_q <= split_cmd_end[end_client];
    end else if ((track_q == TrackQueued) && aw_new) begin
      track_ahead_q <= track_ahead_q - 1'b1;
    end

    if (track_present) begin
      track_b_ahead_q <= b_owed_q - CountW'(b_take);
    end else if (b_take) begin
      track_b_ahead_q <= track_b_ahead_q - 1'b1;
    end

    if (track_in_w && w_take) begin
      track_beats_q  <= track_beats + 1'b1;
      track_w_done_q <= wlast_o;
    end else begin
      track_beats_q  <= track_beats;
      track_w_done_q <= track_w_done;
    end

    if (w_end && !track_in_w) begin
      track_w_ahead_q <= w_ahead - 1'b1;
    end else begin
      track_w_ahead_q <= w_ahead;
    end
  end

  // ===========================================================================
  // Waits
  // ===========================================================================

  logic [CountW-1:0] w_wait_q;
  logic [CountW-1:0] drain_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wait_q     <= '0;
      drain_wait_q <= '0;
    end else begin
      w_wait_q <= ((w_owed_q != '0) && !wvalid_o && (w_wait_q != '1)) ? w_wait_q + 1'b1 : '0;
      drain_wait_q <= (flush_i && (w_owed_q == '0) && (b_owed_q == '0) && !idle_o
                       && (drain_wait_q != '1)) ? drain_wait_q + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // wr_shape: every burst has at most 16 beats and stays in its 4-KB page
  // wr_split: bursts leave in the order their data completed, at the address
  //   and length of the reference split
  // wr_data_first: no address before the burst's data is complete
  // wr_w_issued: W beats only for a presented address, exactly awlen + 1 of
  //   them with WLAST on the last
  // wr_w_flow: owed W beats are never held back for more than WGap cycles
  // wr_ack: one acknowledgement per command, the cycle after the response of
  //   its last burst and at no other time
  // wr_flush_stop: no new address once a flush is seen
  // wr_flush_drain: idle only when every presented burst has its W beats and
  //   its response, and idle within DrainGap cycles of that under a flush
  // wr_client: one client's beats at a time, only for an accepted command

  logic [WrClients-1:0] track_ack_expect;

  assign track_ack_expect = track_ack_q;

`ifdef FORMAL

  // Previous-cycle values for the checks that look one cycle back
  logic flush_q;
  logic b_take_q;
  logic track_b_q;
  logic track_beat_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q   <= 1'b0;
      b_take_q  <= 1'b0;
      track_b_q <= 1'b0;
    end else begin
      flush_q   <= flush_i;
      b_take_q  <= b_take;
      track_b_q <= track_in_b && b_take;
    end
  end

  assign track_beat_ok = !(track_in_w && w_take)
                      || (wlast_o == (track_beats == BurstW'(track_len_q)));

  logic [WrClients-1:0] ack_owed_ok;

  for (genvar client = 0; client < WrClients; client++) begin : gen_owed
    assign ack_owed_ok[client] = !ack_valid_o[client] || (cmd_owed_q[client] != '0);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      wr_shape: assert (!awvalid_o || ((awlen_o < AxiLenW'(MaxBurst)) && (awaddr_o[3:0] == '0)
                        && (PageW'(awaddr_o[11:4]) + PageW'(awlen_o) < PageBeats)));
      wr_split: assert (!track_present || ((awaddr_o == {track_addr_q, 4'b0000})
                        && (awlen_o == AxiLenW'(track_len_q))));
      wr_data_first: assert (!aw_new || (queued_q != '0));
      wr_w_issued: assert ((!wvalid_o || (w_owed_q != '0) || aw_new) && track_beat_ok);
      wr_w_flow: assert (w_wait_q <= CountW'(WGap));
      wr_ack: assert ((!track_b_q || (ack_valid_o == track_ack_expect))
                      && ((ack_valid_o == '0) || b_take_q) && (ack_owed_ok == '1)
                      && ((ack_valid_o & (ack_valid_o - 1'b1)) == '0));
      wr_flush_stop: assert (!(flush_q && aw_new));
      wr_flush_drain: assert ((!idle_o || ((w_owed_q == '0) && (b_owed_q == '0)
                               && (queued_q == '0))) && (drain_wait_q <= CountW'(DrainGap))
                              && (!live_q || bready_o));
      wr_client: assert (((beat_take & (beat_take - 1'b1)) == '0) && (stray_beat == '0));
    end
  end

`else

  wr_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid_o |-> awlen_o < AxiLenW'(MaxBurst) && awaddr_o[3:0] == '0
    && PageW'(awaddr_o[11:4]) + PageW'(awlen_o) < PageBeats)
  else $error("%m: wr_shape");

  wr_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_present |-> awaddr_o == {track_addr_q, 4'b0000} && awlen_o == AxiLenW'(track_len_q))
  else $error("%m: wr_split");

  wr_data_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_new |-> queued_q != '0)
  else $error("%m: wr_data_first");

  wr_w_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_o |-> w_owed_q != '0 || aw_new)
  else $error("%m: wr_w_issued");

  wr_w_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_in_w && w_take |-> wlast_o == (track_beats == BurstW'(track_len_q)))
  else $error("%m: wr_w_length");

  wr_w_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_owed_q != '0 && !wvalid_o) [* WGap + 1] |-> 1'b0)
  else $error("%m: wr_w_flow");

  wr_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_in_b && b_take |=> ack_valid_o == track_ack_expect)
  else $error("%m: wr_ack");

  for (genvar client = 0; client < WrClients; client++) begin : gen_ack
    wr_ack_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_valid_o[client] |-> cmd_owed_q[client] != '0 && $past(b_take))
    else $error("%m: wr_ack_owed");
  end

  wr_ack_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ack_valid_o))
  else $error("%m: wr_ack_one");

  wr_flush_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !aw_new)
  else $error("%m: wr_flush_stop");

  wr_flush_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> w_owed_q == '0 && b_owed_q == '0 && queued_q == '0)
  else $error("%m: wr_flush_drain");

  wr_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (flush_i && w_owed_q == '0 && b_owed_q == '0 && !idle_o) [* DrainGap + 1] |-> 1'b0)
  else $error("%m: wr_flush_idle");

  wr_bready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> bready_o)
  else $error("%m: wr_bready");

  wr_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(beat_take) && stray_beat == '0)
  else $error("%m: wr_client");

`endif

endmodule

bind eu_wr eu_wr_sva u_wr_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .awaddr_o    (awaddr_o),
    .awlen_o     (awlen_o),
    .awvalid_o   (awvalid_o),
    .awready_i   (awready_i),
    .wlast_o     (wlast_o),
    .wvalid_o    (wvalid_o),
    .wready_i    (wready_i),
    .bvalid_i    (bvalid_i),
    .bready_o    (bready_o),
    .cmd_valid_i (cmd_valid_i),
    .cmd_ready_o (cmd_ready_o),
    .cmd_i       (cmd_i),
    .beat_valid_i(beat_valid_i),
    .beat_ready_o(beat_ready_o),
    .ack_valid_o (ack_valid_o),
    .idle_o      (idle_o)
);
