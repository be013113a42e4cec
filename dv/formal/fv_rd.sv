// =============================================================================
// fv_rd.sv : formal harness of eu_rd
// =============================================================================

module fv_rd
  import eu_pkg::*;
#(
    parameter int unsigned Outstanding = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    input logic                         arready_i,
    input logic    [    AxiDataW-1:0]   rdata_i,
    input logic    [               1:0] rresp_i,
    input logic                         rvalid_i,
    input logic    [   RdClients-1:0]   cmd_valid_i,
    input rd_cmd_t [   RdClients-1:0]   cmd_i,
    input logic    [   RdClients-1:0]   rsv_ready_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned Tracked = Outstanding;
  localparam int unsigned SlotW = $clog2(Tracked);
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

  logic [  AxiIdW-1:0]  arid;
  logic [AxiAddrW-1:0]  araddr;
  logic [ AxiLenW-1:0]  arlen;
  logic [         2:0]  arsize;
  logic [         1:0]  arburst;
  logic                 arlock;
  logic [         3:0]  arcache;
  logic [         2:0]  arprot;
  logic [         3:0]  arqos;
  logic [         3:0]  arregion;
  logic                 arvalid;
  logic                 rready;
  logic                 rlast;
  logic [RdClients-1:0] cmd_ready;
  logic [RdClients-1:0] rsv_valid;
  rd_rsv_t [RdClients-1:0] rsv;
  logic [RdClients-1:0] data_valid;
  rd_beat_t             data;
  logic                 err_valid;
  axi_err_t             err;
  logic                 idle;

  eu_rd #(
      .MaxOutstanding(Outstanding)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .arid_o      (arid),
      .araddr_o    (araddr),
      .arlen_o     (arlen),
      .arsize_o    (arsize),
      .arburst_o   (arburst),
      .arlock_o    (arlock),
      .arcache_o   (arcache),
      .arprot_o    (arprot),
      .arqos_o     (arqos),
      .arregion_o  (arregion),
      .arvalid_o   (arvalid),
      .arready_i   (arready_i),
      .rid_i       ('0),
      .rdata_i     (rdata_i),
      .rresp_i     (rresp_i),
      .rlast_i     (rlast),
      .rvalid_i    (rvalid_i),
      .rready_o    (rready),
      .cmd_valid_i (cmd_valid_i),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd_i),
      .rsv_valid_o (rsv_valid),
      .rsv_ready_i (rsv_ready_i),
      .rsv_o       (rsv),
      .data_valid_o(data_valid),
      .data_o      (data),
      .err_valid_o (err_valid),
      .err_o       (err),
      .idle_o      (idle)
  );

  // ===========================================================================
  // Clients
  // ===========================================================================

  for (genvar client = 0; client < RdClients; client++) begin : gen_client
    always_comb begin
      if (cmd_valid_i[client]) begin
        assume (cmd_i[client].addr[1:0] == '0);
        assume (cmd_i[client].addr[AxiAddrW-1:HighBit] == '0);
        assume ((cmd_i[client].run_elems != '0)
                && (32'(cmd_i[client].run_elems) <= 2 * MaxRange));
        assume ((cmd_i[client].runs1 != '0) && (cmd_i[client].runs2 != '0));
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

  // Bursts are answered in address order with exactly arlen + 1 beats
  logic [    3:0] length_q[Tracked];
  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [ CountW-1:0] owed_q;
  logic [    3:0] beat_q;

  assign rlast = (beat_q == length_q[head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      owed_q <= '0;
      beat_q <= '0;
    end else begin
      if (arvalid && arready_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (rvalid_i && rready) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
        if (rlast) begin
          head_q <= head_q + 1'b1;
        end
      end
      owed_q <= owed_q + CountW'(arvalid && arready_i) - CountW'(rvalid_i && rready && rlast);
    end
  end

  always_ff @(posedge clk_i) begin
    if (arvalid && arready_i) begin
      length_q[tail_q] <= arlen[3:0];
    end
  end

  always_comb begin
    if (rvalid_i) begin
      assume (owed_q != '0);
    end
  end

  logic unused;
  assign unused = ^{arid, araddr, arlen[AxiLenW-1:4], arsize, arburst, arlock, arcache, arprot,
                    arqos, arregion, err_valid, err, data.data, data.last, data.err};

endmodule
