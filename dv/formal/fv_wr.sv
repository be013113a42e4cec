// =============================================================================
// fv_wr.sv : formal harness of eu_wr
// =============================================================================

module fv_wr
  import eu_pkg::*;
#(
    parameter int unsigned Outstanding = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input logic                          awready_i,
    input logic                          wready_i,
    input logic     [               1:0] bresp_i,
    input logic                          bvalid_i,
    input logic     [     WrClients-1:0] cmd_valid_i,
    input wr_cmd_t  [     WrClients-1:0] cmd_i,
    input logic     [     WrClients-1:0] beat_valid_i,
    input wr_beat_t [     WrClients-1:0] beat_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned HighBit = 14;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == init_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [ AxiIdW-1:0]   awid;
  logic [AxiAddrW-1:0]  awaddr;
  logic [ AxiLenW-1:0]  awlen;
  logic [         2:0]  awsize;
  logic [         1:0]  awburst;
  logic                 awlock;
  logic [         3:0]  awcache;
  logic [         2:0]  awprot;
  logic [         3:0]  awqos;
  logic [         3:0]  awregion;
  logic                 awvalid;
  logic [AxiDataW-1:0]  wdata;
  logic [AxiStrbW-1:0]  wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 bready;
  logic [WrClients-1:0] cmd_ready;
  logic [WrClients-1:0] beat_ready;
  logic [WrClients-1:0] ack_valid;
  logic                 ack_err;
  logic                 err_valid;
  axi_err_t             err;
  logic                 idle;

  eu_wr #(
      .MaxOutstanding(Outstanding)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .awid_o      (awid),
      .awaddr_o    (awaddr),
      .awlen_o     (awlen),
      .awsize_o    (awsize),
      .awburst_o   (awburst),
      .awlock_o    (awlock),
      .awcache_o   (awcache),
      .awprot_o    (awprot),
      .awqos_o     (awqos),
      .awregion_o  (awregion),
      .awvalid_o   (awvalid),
      .awready_i   (awready_i),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .wlast_o     (wlast),
      .wvalid_o    (wvalid),
      .wready_i    (wready_i),
      .bid_i       ('0),
      .bresp_i     (bresp_i),
      .bvalid_i    (bvalid_i),
      .bready_o    (bready),
      .cmd_valid_i (cmd_valid_i),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready),
      .beat_i      (beat_i),
      .ack_valid_o (ack_valid),
      .ack_err_o   (ack_err),
      .err_valid_o (err_valid),
      .err_o       (err),
      .idle_o      (idle)
  );

  // ===========================================================================
  // Clients
  // ===========================================================================

  for (genvar client = 0; client < WrClients; client++) begin : gen_client
    always_comb begin
      if (cmd_valid_i[client]) begin
        assume (cmd_i[client].addr[3:0] == '0);
        assume (cmd_i[client].addr[AxiAddrW-1:HighBit] == '0);
        assume ((cmd_i[client].beats != '0) && (32'(cmd_i[client].beats) <= 4 * MaxBurst));
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && $past(rst_ni) && $past(cmd_valid_i[client] && !cmd_ready[client] && !flush_i)
          && !flush_i) begin
        assume (cmd_valid_i[client] && (cmd_i[client] == $past(cmd_i[client])));
      end
    end
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  // Once raised, a flush is held until the engine is idle
  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni) && $past(flush_i && !idle)) begin
      assume (flush_i || idle);
    end
  end

  // ===========================================================================
  // AXI subordinate
  // ===========================================================================

  // A response follows both the address handshake and the last W beat of its
  // burst, in order.
  logic [CountW-1:0] aw_done_q;
  logic [CountW-1:0] w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= '0;
      w_done_q  <= '0;
    end else begin
      aw_done_q <= aw_done_q + CountW'(awvalid && awready_i) - CountW'(bvalid_i && bready);
      w_done_q  <= w_done_q + CountW'(wvalid && wready_i && wlast) - CountW'(bvalid_i && bready);
    end
  end

  always_comb begin
    if (bvalid_i) begin
      assume ((aw_done_q != '0) && (w_done_q != '0));
    end
  end

  logic unused;
  assign unused = ^{awid, awsize, awburst, awlock, awcache, awprot, awqos, awregion, wdata, wstrb,
                    ack_err, err_valid, err};

endmodule
