// =============================================================================
// eu_wr.sv : AXI write engine with response counting
// =============================================================================

`include "eu_assert.svh"

module eu_wr
  import eu_pkg::*;
#(
    parameter int unsigned MaxOutstanding = WrOutstand
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // AXI write address
    output logic [  AxiIdW-1:0] awid_o,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic [ AxiLenW-1:0] awlen_o,
    output logic [         2:0] awsize_o,
    output logic [         1:0] awburst_o,
    output logic                awlock_o,
    output logic [         3:0] awcache_o,
    output logic [         2:0] awprot_o,
    output logic [         3:0] awqos_o,
    output logic [         3:0] awregion_o,
    output logic                awvalid_o,
    input  logic                awready_i,

    // AXI write data
    output logic [AxiDataW-1:0] wdata_o,
    output logic [AxiStrbW-1:0] wstrb_o,
    output logic                wlast_o,
    output logic                wvalid_o,
    input  logic                wready_i,

    // AXI write response
    input  logic [AxiIdW-1:0] bid_i,
    input  logic [       1:0] bresp_i,
    input  logic              bvalid_i,
    output logic              bready_o,

    // Clients
    input  logic     [WrClients-1:0] cmd_valid_i,
    output logic     [WrClients-1:0] cmd_ready_o,
    input  wr_cmd_t  [WrClients-1:0] cmd_i,
    input  logic     [WrClients-1:0] beat_valid_i,
    output logic     [WrClients-1:0] beat_ready_o,
    input  wr_beat_t [WrClients-1:0] beat_i,
    output logic     [WrClients-1:0] ack_valid_o,
    output logic                     ack_err_o,

    // Status
    output logic     err_valid_o,
    output axi_err_t err_o,
    output logic     idle_o
);

  localparam int unsigned DataDepth = 64;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PendW = $clog2(MaxOutstanding + 1);
  localparam int unsigned BurstW = 5;  // 1 to 16 beats
  localparam logic [BurstW-1:0] MaxBeats = BurstW'(MaxBurst);

  // write data FIFO entry
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  // burst whose beats are all in the data FIFO
  typedef struct packed {
    logic [AxiAddrW-1:4]  beat_addr;
    logic [3:0]           len;
    logic [WrClientW-1:0] client;
    logic                 cmd_first;
    logic                 cmd_last;
  } burst_t;

  // burst waiting for its response
  typedef struct packed {
    logic [AxiAddrW-1:4]  beat_addr;
    logic [WrClientW-1:0] client;
    logic                 cmd_first;
    logic                 cmd_last;
  } pending_t;

  // ===========================================================================
  // Out of reset
  // ===========================================================================

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Client commands
  // ===========================================================================

  // active_q marks a command with beats not yet granted to the data FIFO. A
  // command can win the grant in the cycle of its own handshake.

  logic [WrClients-1:0] active_q;
  logic [WrClients-1:0] fresh_q;
  logic [ AxiAddrW-1:4] next_addr_q[WrClients];
  logic [ WrBeatsW-1:0] left_q     [WrClients];
  logic [ AxiAddrW-1:4] cur_addr   [WrClients];
  logic [ WrBeatsW-1:0] cur_left   [WrClients];
  logic [   BurstW-1:0] burst_beats[WrClients];
  logic [WrClients-1:0] cmd_take;
  logic [WrClients-1:0] request;
  logic [WrClients-1:0] owns;

  for (genvar client = 0; client < WrClients; client++) begin : gen_client
    logic [BurstW-1:0] page_room;

    assign cmd_ready_o[client] = live_q && !flush_i && !active_q[client] && !owns[client];
    assign cmd_take[client] = cmd_valid_i[client] && cmd_ready_o[client];
    assign request[client] = active_q[client] || cmd_take[client];
    assign cur_addr[client]    = cmd_take[client] ? cmd_i[client].addr[AxiAddrW-1:4] :
        next_addr_q[client];
    assign cur_left[client] = cmd_take[client] ? cmd_i[client].beats : left_q[client];

    assign page_room = (cur_addr[client][11:8] == 4'hF) ?
        MaxBeats - BurstW'(cur_addr[client][7:4]) : MaxBeats;
    assign burst_beats[client] = (cur_left[client] < WrBeatsW'(page_room)) ?
        BurstW'(cur_left[client]) : page_room;
  end

  // ===========================================================================
  // Burst grant
  // ===========================================================================

  // One client at a time owns the data FIFO input for one whole burst. The
  // next owner is chosen in the cycle of the previous owner's last beat.

  logic                 own_valid_q;
  logic [WrClientW-1:0] own_client_q;
  logic [   BurstW-1:0] own_left_q;
  logic [ AxiAddrW-1:4] own_addr_q;
  logic [          3:0] own_len_q;
  logic                 own_cmd_first_q;
  logic                 own_cmd_last_q;

  logic [WrClients-1:0] grant;
  logic [WrClientW-1:0] winner;
  logic                 any_req;
  logic                 push;
  logic                 own_done;
  logic                 take_grant;
  logic                 data_ready;
  logic                 queue_ready;

  eu_rr_arb #(
      .Clients(WrClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .advance_i(take_grant),
      .grant_o  (grant),
      .index_o  (winner),
      .valid_o  (any_req)
  );

  assign own_done   = push && (own_left_q == BurstW'(1));
  assign take_grant = any_req && (!own_valid_q || own_done) && !flush_i;

  always_comb begin
    owns = '0;
    owns[own_client_q] = own_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      fresh_q     <= '0;
      own_valid_q <= 1'b0;
    end else if (flush_i) begin
      active_q    <= '0;
      fresh_q     <= '0;
      own_valid_q <= 1'b0;
    end else begin
      for (int client = 0; client < WrClients; client++) begin
        if (take_grant && grant[client]) begin
          active_q[client] <= (cur_left[client] != WrBeatsW'(burst_beats[client]));
          fresh_q[client]  <= 1'b0;
        end else if (cmd_take[client]) begin
          active_q[client] <= 1'b1;
          fresh_q[client]  <= 1'b1;
        end
      end

      if (take_grant) begin
        own_valid_q <= 1'b1;
      end else if (own_done) begin
        own_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int client = 0; client < WrClients; client++) begin
      if (take_grant && grant[client]) begin
        next_addr_q[client] <= cur_addr[client] + (AxiAddrW - 4)'(burst_beats[client]);
        left_q[client]      <= cur_left[client] - WrBeatsW'(burst_beats[client]);
      end else if (cmd_take[client]) begin
        next_addr_q[client] <= cur_addr[client];
        left_q[client]      <= cur_left[client];
      end
    end

    if (take_grant) begin
      own_client_q    <= winner;
      own_left_q      <= burst_beats[winner];
      own_addr_q      <= cur_addr[winner];
      own_len_q       <= 4'(burst_beats[winner] - 1'b1);
      own_cmd_first_q <= cmd_take[winner] || fresh_q[winner];
      own_cmd_last_q  <= (cur_left[winner] == WrBeatsW'(burst_beats[winner]));
    end else if (push) begin
      own_left_q <= own_left_q - 1'b1;
    end
  end

  // ===========================================================================
  // Client beats
  // ===========================================================================

  // flush_i is kept out of beat_ready_o, which is due early. In the first
  // cycle of a flush the owner can still be taken, and push drops its beat.
  // Every client clears its beats on a flush whether or not its handshake
  // happened, and offers none from the flush's second cycle.

  wr_beat_t own_beat;
  logic     own_ready;

  assign own_beat  = beat_i[own_client_q];
  assign own_ready = own_valid_q && data_ready && ((own_left_q != BurstW'(1)) || queue_ready);
  assign push      = own_ready && beat_valid_i[own_client_q] && !flush_i;

  always_comb begin
    beat_ready_o = '0;
    if (own_ready) begin
      beat_ready_o[own_client_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Write data FIFO
  // ===========================================================================

  // Once every issued burst has sent its beats, what is left in the FIFO
  // belongs to bursts that were never issued, and a flush drops it.

  wbeat_t                           data_in;
  wbeat_t                           data_out;
  logic                             data_out_valid;
  logic                             w_take;
  logic   [              PendW-1:0] w_pending_q;
  logic                             data_flush;
  logic   [$clog2(DataDepth+1)-1:0] data_count;

  assign data_in = '{data: own_beat.data, strb: own_beat.strb, last: (own_left_q == BurstW'(1))};
  assign data_flush = flush_i && (w_pending_q == '0);

  eu_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (data_flush),
      .in_valid_i (push),
      .in_ready_o (data_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_out_valid),
      .out_ready_i(w_take),
      .out_data_o (data_out),
      .count_o    (data_count)
  );

  // ===========================================================================
  // Complete bursts
  // ===========================================================================

  burst_t burst_in;
  burst_t burst_head;
  logic burst_valid;
  logic aw_load;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  assign burst_in = '{
          beat_addr: own_addr_q,
          len: own_len_q,
          client: own_client_q,
          cmd_first: own_cmd_first_q,
          cmd_last: own_cmd_last_q
      };

  eu_fifo #(
      .Width($bits(burst_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (own_done),
      .in_ready_o (queue_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(aw_load),
      .out_data_o (burst_head),
      .count_o    (queue_count)
  );

  // ===========================================================================
  // Write address
  // ===========================================================================

  // A burst counts as issued once it is in the address register. Its beats
  // may then go out on W before awready, and a flush completes it.

  logic                awvalid_q;
  logic [AxiAddrW-1:4] aw_beat_addr_q;
  logic [         3:0] aw_len_q;
  logic                aw_free;
  logic                pend_ready;

  assign aw_free = !awvalid_q || awready_i;
  assign aw_load = burst_valid && aw_free && pend_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
    end else if (aw_free) begin
      awvalid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_beat_addr_q <= burst_head.beat_addr;
      aw_len_q       <= burst_head.len;
    end
  end

  assign awid_o     = '0;
  assign awaddr_o   = {aw_beat_addr_q, 4'b0000};
  assign awlen_o    = AxiLenW'(aw_len_q);
  assign awsize_o   = AxiSize;
  assign awburst_o  = AxiIncr;
  assign awlock_o   = 1'b0;
  assign awcache_o  = AxiCache;
  assign awprot_o   = AxiProt;
  assign awqos_o    = '0;
  assign awregion_o = '0;
  assign awvalid_o  = awvalid_q;

  // ===========================================================================
  // Write data
  // ===========================================================================

  assign wvalid_o   = data_out_valid && (w_pending_q != '0);
  assign wdata_o    = data_out.data;
  assign wstrb_o    = data_out.strb;
  assign wlast_o    = data_out.last;
  assign w_take     = wvalid_o && wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_pending_q <= '0;
    end else if (aw_load && !(w_take && wlast_o)) begin
      w_pending_q <= w_pending_q + 1'b1;
    end else if (!aw_load && w_take && wlast_o) begin
      w_pending_q <= w_pending_q - 1'b1;
    end
  end

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  pending_t             pend_in;
  pending_t             pend_head;
  logic                 pend_valid;
  logic                 b_take;
  logic                 b_err;
  logic     [PendW-1:0] pend_count;

  assign pend_in = '{
          beat_addr: burst_head.beat_addr,
          client: burst_head.client,
          cmd_first: burst_head.cmd_first,
          cmd_last: burst_head.cmd_last
      };

  eu_fifo #(
      .Width($bits(pending_t)),
      .Depth(MaxOutstanding)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (pend_ready),
      .in_data_i  (pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(b_take),
      .out_data_o (pend_head),
      .count_o    (pend_count)
  );

  // ===========================================================================
  // Responses and acknowledgements
  // ===========================================================================

  // An error seen on an earlier burst of a command is kept until the
  // command's last response. A command cut short by a flush never gets its
  // last response, so the first burst of every command starts afresh.

  logic     [WrClients-1:0] cmd_err_q;
  logic                     earlier_err;
  logic     [WrClients-1:0] ack_valid_q;
  logic                     ack_err_q;
  logic                     err_valid_q;
  axi_err_t                 err_q;

  assign bready_o = live_q;
  assign b_take   = bvalid_i && bready_o;
  assign b_err    = bresp_i[1];
  assign earlier_err = cmd_err_q[pend_head.client] && !pend_head.cmd_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_err_q   <= '0;
      ack_valid_q <= '0;
      ack_err_q   <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= '0;
      err_valid_q <= b_take && b_err;
      if (b_take) begin
        cmd_err_q[pend_head.client] <= earlier_err || b_err;
      end
      if (b_take && pend_head.cmd_last) begin
        ack_valid_q[pend_head.client] <= 1'b1;
        ack_err_q                     <= earlier_err || b_err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take && b_err) begin
      err_q.addr   <= {pend_head.beat_addr, 4'b0000};
      err_q.resp   <= axi_resp_e'(bresp_i);
      err_q.client <= 3'(pend_head.client);
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_err_o = ack_err_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = (active_q == '0) && !own_valid_q && (queue_count == '0) && !awvalid_q
                && (pend_count == '0) && (data_count == '0) && (w_pending_q == '0)
                && (ack_valid_q == '0) && !err_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_signals;
  assign unused_signals = ^{bid_i, own_beat.last, pend_valid};

  `EU_ASSERT_KNOWN(awready_known, awready_i)
  `EU_ASSERT_KNOWN(wready_known, wready_i)
  `EU_ASSERT_KNOWN(bvalid_known, bvalid_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT_KNOWN(awvalid_known, awvalid_o)
  `EU_ASSERT_KNOWN(wvalid_known, wvalid_o)
  `EU_ASSERT_STABLE_HS(aw_stable, awvalid_o, awready_i, {awaddr_o, awlen_o})
  `EU_ASSERT_STABLE_HS(w_stable, wvalid_o, wready_i, {wdata_o, wstrb_o, wlast_o})
  `EU_ASSERT(aw_len_limit, awvalid_o |-> (awlen_o < AxiLenW'(MaxBurst)))
  `EU_ASSERT(aw_beat_aligned, awvalid_o |-> (awaddr_o[3:0] == 4'b0000))
  `EU_ASSERT(aw_in_page, awvalid_o |-> (32'(awaddr_o[11:4]) + 32'(awlen_o) < PageBytes / BeatBytes))
  `EU_ASSERT(data_bounded, 32'(data_count) <= DataDepth)
  `EU_ASSERT(queue_bounded, 32'(queue_count) <= QueueDepth)
  `EU_ASSERT(outstanding_limit, 32'(pend_count) <= MaxOutstanding)
  `EU_ASSERT(w_pending_bounded, 32'(w_pending_q) <= 32'(pend_count))
  `EU_ASSERT(w_pending_no_underflow, w_take && wlast_o |-> (w_pending_q != '0))
  `EU_ASSERT(b_after_aw, bvalid_i |-> (32'(pend_count) > 32'(awvalid_q)))
  `EU_ASSERT(own_left_nonzero, own_valid_q |-> (own_left_q != '0))
  `EU_ASSERT(beat_last_matches,
             push |-> (own_beat.last == ((own_left_q == BurstW'(1)) && own_cmd_last_q)))
  `EU_ASSERT(ack_one_client, $onehot0(ack_valid_o))
  `EU_ASSERT(flush_withdraws_beats, flush_i |=> !flush_i || (beat_valid_i == '0))

  for (genvar client = 0; client < WrClients; client++) begin : gen_client_checks
    `EU_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i[client])
    `EU_ASSERT_KNOWN(beat_valid_known, beat_valid_i[client])
    // A flush may withdraw a request, so the rule holds only outside one
    `EU_ASSERT(cmd_stable,
               cmd_valid_i[client] && !cmd_ready_o[client] && !flush_i |=> flush_i
                           || (cmd_valid_i[client] && $stable(
                   cmd_i[client]
               )))
    `EU_ASSERT(beat_stable,
               beat_valid_i[client] && !beat_ready_o[client] && !flush_i |=> flush_i
                            || (beat_valid_i[client] && $stable(
                   beat_i[client]
               )))
    `EU_ASSERT(cmd_beats_range,
               cmd_take[client] |-> (cmd_i[client].beats != '0)
                                && (32'(cmd_i[client].beats) <= 4 * MaxBurst))
    `EU_ASSERT(cmd_addr_aligned, cmd_take[client] |-> (cmd_i[client].addr[3:0] == 4'b0000))
    `EU_ASSERT(left_nonzero, active_q[client] |-> (left_q[client] != '0))
  end

`ifndef SYNTHESIS

  // ===========================================================================
  // W burst length check
  // ===========================================================================

  // Beats per burst are counted on W against the lengths of the bursts in
  // the order their addresses were loaded.

  int unsigned check_lengths[$];
  int unsigned check_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_lengths.delete();
      check_beats <= 0;
    end else begin
      if (aw_load) begin
        check_lengths.push_back(32'(burst_head.len) + 1);
      end
      if (w_take) begin
        assert (check_lengths.size() != 0)
        else $error("%m: W beat with no burst issued");
        if (wlast_o) begin
          assert (check_beats + 1 == check_lengths[0])
          else $error("%m: burst of %0d beats sent %0d", check_lengths[0], check_beats + 1);
          void'(check_lengths.pop_front());
          check_beats <= 0;
        end else begin
          assert (check_beats + 1 < check_lengths[0])
          else $error("%m: W burst longer than %0d beats", check_lengths[0]);
          check_beats <= check_beats + 1;
        end
      end
    end
  end

`endif

endmodule
