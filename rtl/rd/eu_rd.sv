// =============================================================================
// eu_rd.sv : AXI read engine with strided and gather fetch
// =============================================================================

`include "eu_assert.svh"

module eu_rd
  import eu_pkg::*;
#(
    parameter int unsigned MaxOutstanding = RdOutstand
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // AXI read address
    output logic [  AxiIdW-1:0] arid_o,
    output logic [AxiAddrW-1:0] araddr_o,
    output logic [ AxiLenW-1:0] arlen_o,
    output logic [         2:0] arsize_o,
    output logic [         1:0] arburst_o,
    output logic                arlock_o,
    output logic [         3:0] arcache_o,
    output logic [         2:0] arprot_o,
    output logic [         3:0] arqos_o,
    output logic [         3:0] arregion_o,
    output logic                arvalid_o,
    input  logic                arready_i,

    // AXI read data
    input  logic [  AxiIdW-1:0] rid_i,
    input  logic [AxiDataW-1:0] rdata_i,
    input  logic [         1:0] rresp_i,
    input  logic                rlast_i,
    input  logic                rvalid_i,
    output logic                rready_o,

    // Clients
    input  logic     [RdClients-1:0] cmd_valid_i,
    output logic     [RdClients-1:0] cmd_ready_o,
    input  rd_cmd_t  [RdClients-1:0] cmd_i,
    output logic     [RdClients-1:0] rsv_valid_o,
    input  logic     [RdClients-1:0] rsv_ready_i,
    output rd_rsv_t  [RdClients-1:0] rsv_o,
    output logic     [RdClients-1:0] data_valid_o,
    output rd_beat_t                 data_o,

    // Status
    output logic     err_valid_o,
    output axi_err_t err_o,
    output logic     idle_o
);

  localparam int unsigned TrackDepth = MaxOutstanding;
  localparam int unsigned TrackCountW = $clog2(TrackDepth + 1);
  localparam int unsigned BeatIndexW = 4;

  // per-burst routing entry, oldest at the head
  typedef struct packed {
    logic [AxiAddrW-1:4]  beat_addr;
    logic [RdClientW-1:0] client;
    logic [1:0]           lane;
    logic [1:0]           tail;
    logic                 run_last;
    logic                 cmd_last;
    logic                 gather;
  } track_t;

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
  // Burst generators
  // ===========================================================================

  logic [RdClients-1:0] gen_req;
  logic [RdClients-1:0] gen_issue;
  logic [RdClients-1:0] gen_busy;
  logic [ AxiAddrW-1:4] gen_beat_addr[RdClients];
  logic [          3:0] gen_len      [RdClients];
  logic [          1:0] gen_lane     [RdClients];
  logic [ RsvElemW-1:0] gen_elems    [RdClients];
  logic [RdClients-1:0] gen_run_last;
  logic [RdClients-1:0] gen_cmd_last;
  logic [RdClients-1:0] gen_gather;

  // Descriptor and power-map row fetches are single runs. Gathers and the
  // clutter-map rows of the window client walk two dimensions.
  for (genvar client = 0; client < RdClients; client++) begin : gen_client
    eu_rd_gen #(
        .Dims((client == RdTile) ? 3 : (client == RdGather || client == RdWindow) ? 2 : 1)
    ) u_gen (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .live_i     (live_q),
        .flush_i    (flush_i),
        .cmd_valid_i(cmd_valid_i[client]),
        .cmd_ready_o(cmd_ready_o[client]),
        .cmd_i      (cmd_i[client]),
        .rsv_valid_o(rsv_valid_o[client]),
        .rsv_ready_i(rsv_ready_i[client]),
        .rsv_o      (rsv_o[client]),
        .req_o      (gen_req[client]),
        .issue_i    (gen_issue[client]),
        .beat_addr_o(gen_beat_addr[client]),
        .len_o      (gen_len[client]),
        .lane_o     (gen_lane[client]),
        .elems_o    (gen_elems[client]),
        .run_last_o (gen_run_last[client]),
        .cmd_last_o (gen_cmd_last[client]),
        .gather_o   (gen_gather[client]),
        .busy_o     (gen_busy[client])
    );
  end

  // ===========================================================================
  // Burst arbitration
  // ===========================================================================

  logic [RdClients-1:0] grant;
  logic [RdClientW-1:0] winner;
  logic                 any_req;
  logic                 ar_free;
  logic                 track_ready;
  logic                 issue;
  logic                 arvalid_q;

  eu_rr_arb #(
      .Clients(RdClients)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (gen_req),
      .advance_i(issue),
      .grant_o  (grant),
      .index_o  (winner),
      .valid_o  (any_req)
  );

  assign ar_free   = !arvalid_q || arready_i;
  assign issue     = any_req && ar_free && track_ready && !flush_i;
  assign gen_issue = issue ? grant : '0;

  // ===========================================================================
  // Read address
  // ===========================================================================

  logic [AxiAddrW-1:4] ar_beat_addr_q;
  logic [         3:0] ar_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (ar_free) begin
      arvalid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_beat_addr_q <= gen_beat_addr[winner];
      ar_len_q       <= gen_len[winner];
    end
  end

  assign arid_o     = '0;
  assign araddr_o   = {ar_beat_addr_q, 4'b0000};
  assign arlen_o    = AxiLenW'(ar_len_q);
  assign arsize_o   = AxiSize;
  assign arburst_o  = AxiIncr;
  assign arlock_o   = 1'b0;
  assign arcache_o  = AxiCache;
  assign arprot_o   = AxiProt;
  assign arqos_o    = '0;
  assign arregion_o = '0;
  assign arvalid_o  = arvalid_q;

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  // An entry is written when the burst enters the address register, so the
  // count includes a burst still waiting for arready.

  track_t                   track_in;
  track_t                   head;
  logic                     head_valid;
  logic                     r_take;
  logic                     burst_done;
  logic   [TrackCountW-1:0] track_count;

  assign track_in = '{
          beat_addr: gen_beat_addr[winner],
          client: winner,
          lane: gen_lane[winner],
          tail: 2'(2'd0 - gen_lane[winner] - gen_elems[winner][1:0]),
          run_last: gen_run_last[winner],
          cmd_last: gen_cmd_last[winner],
          gather: gen_gather[winner]
      };

  eu_fifo #(
      .Width($bits(track_t)),
      .Depth(TrackDepth)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (track_ready),
      .in_data_i  (track_in),
      .out_valid_o(head_valid),
      .out_ready_i(burst_done),
      .out_data_o (head),
      .count_o    (track_count)
  );

  // ===========================================================================
  // Read data beats
  // ===========================================================================

  // The first beat of a burst skips head.lane lanes and the last beat drops
  // head.tail lanes, which is all the packer needs to know of its elements.

  logic                  pack_ready;
  logic                  first_q;
  logic [BeatIndexW-1:0] beat_index_q;
  logic                  err_seen_q;
  logic                  beat_err;
  logic [           1:0] beat_lane;
  logic [           1:0] beat_tail;
  logic [           2:0] beat_count;
  logic                  group_end;

  assign rready_o   = live_q && pack_ready;
  assign r_take     = rvalid_i && rready_o;
  assign burst_done = r_take && rlast_i;
  assign beat_err   = rresp_i[1];

  assign beat_lane  = first_q ? head.lane : 2'd0;
  assign beat_tail  = rlast_i ? head.tail : 2'd0;
  assign beat_count = 3'(BeatElems) - 3'(beat_lane) - 3'(beat_tail);
  assign group_end  = rlast_i && (head.cmd_last || (head.run_last && !head.gather));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q      <= 1'b1;
      beat_index_q <= '0;
      err_seen_q   <= 1'b0;
    end else if (r_take) begin
      if (rlast_i) begin
        first_q      <= 1'b1;
        beat_index_q <= '0;
        err_seen_q   <= 1'b0;
      end else begin
        first_q      <= 1'b0;
        beat_index_q <= beat_index_q + 1'b1;
        err_seen_q   <= err_seen_q || beat_err;
      end
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  logic     err_valid_q;
  axi_err_t err_q;
  logic     new_err;

  assign new_err = r_take && beat_err && !err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= new_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_err) begin
      err_q.addr   <= {head.beat_addr + (AxiAddrW - 4)'(beat_index_q), 4'b0000};
      err_q.resp   <= axi_resp_e'(rresp_i);
      err_q.client <= 3'(head.client);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ===========================================================================
  // Packing
  // ===========================================================================

  // R beats go straight into the packer. Data is discarded during a flush,
  // while the burst tracking above still follows every beat.

  logic pack_busy;

  eu_rd_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .in_valid_i    (r_take),
      .in_ready_o    (pack_ready),
      .in_data_i     (rdata_i),
      .in_lane_i     (beat_lane),
      .in_count_i    (beat_count),
      .in_client_i   (head.client),
      .in_group_end_i(group_end),
      .in_cmd_last_i (rlast_i && head.cmd_last),
      .in_err_i      (beat_err),
      .data_valid_o  (data_valid_o),
      .data_o        (data_o),
      .busy_o        (pack_busy)
  );

  assign idle_o = (gen_busy == '0) && (track_count == '0) && !pack_busy && !err_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_signals;
  assign unused_signals = ^{rid_i, head_valid};

  `EU_ASSERT_KNOWN(arready_known, arready_i)
  `EU_ASSERT_KNOWN(rvalid_known, rvalid_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT_KNOWN(arvalid_known, arvalid_o)
  `EU_ASSERT_KNOWN(rready_known, rready_o)
  `EU_ASSERT_STABLE_HS(ar_stable, arvalid_o, arready_i, {araddr_o, arlen_o})
  `EU_ASSERT(ar_len_limit, arvalid_o |-> (arlen_o < AxiLenW'(MaxBurst)))
  `EU_ASSERT(ar_beat_aligned, arvalid_o |-> (araddr_o[3:0] == 4'b0000))
  `EU_ASSERT(ar_in_page, arvalid_o |-> (32'(araddr_o[11:4]) + 32'(arlen_o) < PageBytes / BeatBytes))
  `EU_ASSERT(outstanding_limit, 32'(track_count) <= MaxOutstanding)
  `EU_ASSERT(issue_has_room, issue |-> track_ready)
  `EU_ASSERT(ar_tracked, arvalid_o |-> head_valid)
  `EU_ASSERT(grant_requested, issue |-> (gen_issue & ~gen_req) == '0)
  `EU_ASSERT(r_after_ar, rvalid_i |-> (32'(track_count) > 32'(arvalid_q)))
  `EU_ASSERT(beat_has_elements, r_take |-> (beat_count != '0))
  `EU_ASSERT(r_burst_length, r_take && !rlast_i |-> (beat_index_q != '1))
  `EU_ASSERT(rready_gap, !rready_o && live_q |=> rready_o)
  `EU_ASSERT(no_data_in_flush, flush_i |=> (data_valid_o == '0))

`ifndef SYNTHESIS

  // ===========================================================================
  // R burst length check
  // ===========================================================================

  // Beats per burst are counted on R against the lengths of the bursts in
  // the order their addresses were issued.

  int unsigned check_lengths[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_lengths.delete();
    end else begin
      if (issue) begin
        check_lengths.push_back(32'(gen_len[winner]) + 1);
      end
      if (r_take) begin
        assert (check_lengths.size() != 0)
        else $error("%m: R beat with no burst issued");
        assert (rlast_i == (32'(beat_index_q) + 1 == check_lengths[0]))
        else $error("%m: rlast on beat %0d of a %0d-beat burst", beat_index_q, check_lengths[0]);
        if (rlast_i) begin
          void'(check_lengths.pop_front());
        end
      end
    end
  end

`endif

endmodule
