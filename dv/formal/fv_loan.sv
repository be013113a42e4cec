// =============================================================================
// fv_loan.sv : formal harness of the bank loan in eu_top
// =============================================================================

module fv_loan
  import eu_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    input logic [         2:0] pprot_i,
    input logic                awready_i,
    input logic                wready_i,
    input logic [  AxiIdW-1:0] bid_i,
    input logic [         1:0] bresp_i,
    input logic                bvalid_i,
    input logic                arready_i,
    input logic [  AxiIdW-1:0] rid_i,
    input logic [AxiDataW-1:0] rdata_i,
    input logic [         1:0] rresp_i,
    input logic                rlast_i,
    input logic                rvalid_i
);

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

  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic [  AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [ AxiLenW-1:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic [         3:0] awregion;
  logic                awvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                bready;
  logic [  AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [ AxiLenW-1:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic [         3:0] arregion;
  logic                arvalid;
  logic                rready;
  logic                irq;

  eu_top u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pprot_i   (pprot_i),
      .pready_o  (pready),
      .prdata_o  (prdata),
      .pslverr_o (pslverr),
      .awid_o    (awid),
      .awaddr_o  (awaddr),
      .awlen_o   (awlen),
      .awsize_o  (awsize),
      .awburst_o (awburst),
      .awlock_o  (awlock),
      .awcache_o (awcache),
      .awprot_o  (awprot),
      .awqos_o   (awqos),
      .awregion_o(awregion),
      .awvalid_o (awvalid),
      .awready_i (awready_i),
      .wdata_o   (wdata),
      .wstrb_o   (wstrb),
      .wlast_o   (wlast),
      .wvalid_o  (wvalid),
      .wready_i  (wready_i),
      .bid_i     (bid_i),
      .bresp_i   (bresp_i),
      .bvalid_i  (bvalid_i),
      .bready_o  (bready),
      .arid_o    (arid),
      .araddr_o  (araddr),
      .arlen_o   (arlen),
      .arsize_o  (arsize),
      .arburst_o (arburst),
      .arlock_o  (arlock),
      .arcache_o (arcache),
      .arprot_o  (arprot),
      .arqos_o   (arqos),
      .arregion_o(arregion),
      .arvalid_o (arvalid),
      .arready_i (arready_i),
      .rid_i     (rid_i),
      .rdata_i   (rdata_i),
      .rresp_i   (rresp_i),
      .rlast_i   (rlast_i),
      .rvalid_i  (rvalid_i),
      .rready_o  (rready),
      .irq_o     (irq)
  );

  logic unused;
  assign unused = ^{pready, prdata, pslverr, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awvalid, wdata, wstrb, wlast, wvalid, bready, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, arvalid, rready, irq};

endmodule
