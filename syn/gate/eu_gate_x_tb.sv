// =============================================================================
// eu_gate_x_tb.sv : netlist reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module eu_gate_x_tb;

  // Port widths of eu_pkg, which Icarus cannot read
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxiIdW   = 4;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiLenW  = 8;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned Controls    = 8;

  logic clk = 1'b0;
  logic rst_n;

  // ===========================================================================
  // Ports
  // ===========================================================================

  // Handshake inputs are idle and every data input is unknown
  logic                psel      = 1'b0;
  logic                penable   = 1'b0;
  logic                pwrite    = 1'bx;
  logic [ApbAddrW-1:0] paddr     = 'x;
  logic [ApbDataW-1:0] pwdata    = 'x;
  logic [         3:0] pstrb     = 'x;
  logic [         2:0] pprot     = 'x;
  logic                awready   = 1'b0;
  logic                wready    = 1'b0;
  logic [  AxiIdW-1:0] bid       = 'x;
  logic [         1:0] bresp     = 'x;
  logic                bvalid    = 1'b0;
  logic                arready   = 1'b0;
  logic [  AxiIdW-1:0] rid       = 'x;
  logic [AxiDataW-1:0] rdata     = 'x;
  logic [         1:0] rresp     = 'x;
  logic                rlast     = 1'bx;
  logic                rvalid    = 1'b0;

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
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .psel_i    (psel),
      .penable_i (penable),
      .pwrite_i  (pwrite),
      .paddr_i   (paddr),
      .pwdata_i  (pwdata),
      .pstrb_i   (pstrb),
      .pprot_i   (pprot),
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
      .awready_i (awready),
      .wdata_o   (wdata),
      .wstrb_o   (wstrb),
      .wlast_o   (wlast),
      .wvalid_o  (wvalid),
      .wready_i  (wready),
      .bid_i     (bid),
      .bresp_i   (bresp),
      .bvalid_i  (bvalid),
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
      .arready_i (arready),
      .rid_i     (rid),
      .rdata_i   (rdata),
      .rresp_i   (rresp),
      .rlast_i   (rlast),
      .rvalid_i  (rvalid),
      .rready_o  (rready),
      .irq_o     (irq)
  );

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  always #1.1765 clk = ~clk;

  logic [Controls-1:0] controls;
  string               names   [Controls] = '{
      "awvalid_o", "wvalid_o", "bready_o", "arvalid_o", "rready_o", "pready_o", "pslverr_o", "irq_o"
  };

  // Bit i is names[i]
  assign controls = {irq, pslverr, pready, rready, arvalid, bready, wvalid, awvalid};

  int unsigned errors = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    for (int unsigned index = 0; index < Controls; index++) begin
      if ($isunknown(controls[index])) begin
        $display("%%Error: %s is %b %s, cycle %0d", names[index], controls[index], phase, cycle);
        errors++;
      end
    end
  endtask

  // The reset input itself starts unknown for one cycle, like every flop
  initial begin
    rst_n = 1'bx;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset", 0);
    rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end
    if (errors == 0) begin
      $display("%0d control outputs known in reset and for %0d cycles after it", Controls,
               CheckCycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
