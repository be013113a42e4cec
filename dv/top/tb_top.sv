// =============================================================================
// tb_top.sv : Eupen-RSP top-level testbench
// =============================================================================

module tb_top
  import tb_dpi_pkg::*;
;
  timeunit 1ns; timeprecision 1ps;

  `include "eu_regs.svh"

  // ===========================================================================
  // Clock, reset and DUT ports
  // ===========================================================================

  logic                clk;
  logic                rst_n;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic        [ 11:0] paddr;
  logic        [ 31:0] pwdata;
  logic        [  3:0] pstrb;
  logic        [  2:0] pprot;
  logic                pready;
  logic        [ 31:0] prdata;
  logic                pslverr;

  logic        [  3:0] awid;
  logic        [ 39:0] awaddr;
  logic        [  7:0] awlen;
  logic        [  2:0] awsize;
  logic        [  1:0] awburst;
  logic                awlock;
  logic        [  3:0] awcache;
  logic        [  2:0] awprot;
  logic        [  3:0] awqos;
  logic        [  3:0] awregion;
  logic                awvalid;
  logic                awready;
  logic        [127:0] wdata;
  logic        [ 15:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic        [  3:0] bid;
  logic        [  1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic        [  3:0] arid;
  logic        [ 39:0] araddr;
  logic        [  7:0] arlen;
  logic        [  2:0] arsize;
  logic        [  1:0] arburst;
  logic                arlock;
  logic        [  3:0] arcache;
  logic        [  2:0] arprot;
  logic        [  3:0] arqos;
  logic        [  3:0] arregion;
  logic                arvalid;
  logic                arready;
  logic        [  3:0] rid;
  logic        [127:0] rdata;
  logic        [  1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
  logic                irq;

  int unsigned         rd_lat_min;
  int unsigned         rd_lat_max;
  int unsigned         wr_lat_min;
  int unsigned         wr_lat_max;
  int unsigned         stall_pct;

  initial clk = 1'b0;
  always #1 clk = !clk;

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

  tb_axi_mem u_mem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rd_lat_min_i(rd_lat_min),
      .rd_lat_max_i(rd_lat_max),
      .wr_lat_min_i(wr_lat_min),
      .wr_lat_max_i(wr_lat_max),
      .stall_pct_i (stall_pct),
      .arid_i      (arid),
      .araddr_i    (araddr),
      .arlen_i     (arlen),
      .arsize_i    (arsize),
      .arburst_i   (arburst),
      .arlock_i    (arlock),
      .arcache_i   (arcache),
      .arprot_i    (arprot),
      .arqos_i     (arqos),
      .arregion_i  (arregion),
      .arvalid_i   (arvalid),
      .arready_o   (arready),
      .rid_o       (rid),
      .rdata_o     (rdata),
      .rresp_o     (rresp),
      .rlast_o     (rlast),
      .rvalid_o    (rvalid),
      .rready_i    (rready),
      .awid_i      (awid),
      .awaddr_i    (awaddr),
      .awlen_i     (awlen),
      .awsize_i    (awsize),
      .awburst_i   (awburst),
      .awlock_i    (awlock),
      .awcache_i   (awcache),
      .awprot_i    (awprot),
      .awqos_i     (awqos),
      .awregion_i  (awregion),
      .awvalid_i   (awvalid),
      .awready_o   (awready),
      .wdata_i     (wdata),
      .wstrb_i     (wstrb),
      .wlast_i     (wlast),
      .wvalid_i    (wvalid),
      .wready_o    (wready),
      .bid_o       (bid),
      .bresp_o     (bresp),
      .bvalid_o    (bvalid),
      .bready_i    (bready)
  );

  // ===========================================================================
  // Watchdog, reset outputs and interrupt monitor
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned budget;
  int unsigned     errors;
  int unsigned     irq_rises;
  logic            irq_q;
  int unsigned     reset_cycles;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %0t cycle %0d: %s", $time, cycle, what);
  endfunction

  initial begin
    cycle        = 0;
    budget       = 1_000_000;
    errors       = 0;
    irq_rises    = 0;
    reset_cycles = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget) begin
      $display("ERROR: watchdog, test did not finish in %0d cycles", budget);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // No port accepts or starts a transfer while the block is in reset.
  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles >= 1) begin
      if ({pready, awvalid, wvalid, bready, arvalid, rready, irq} !== 7'b0)
        fail($sformatf(
             "outputs in reset: pready %b awvalid %b wvalid %b bready %b arvalid %b rready %b irq %b",
             pready,
             awvalid,
             wvalid,
             bready,
             arvalid,
             rready,
             irq
             ));
    end
    irq_q <= irq;
    if (rst_n && irq && !irq_q) irq_rises++;
    if (rst_n && $isunknown(irq)) fail("irq_o unknown");
  end

  // ===========================================================================
  // APB4 driver
  // ===========================================================================

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wvalue,
                            output logic [31:0] rvalue, output logic err);
    int waits = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wvalue;
    pstrb   <= 4'hF;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      waits++;
      if (waits > 16) begin
        fail($sformatf("APB access to %03h never completed", addr));
        break;
      end
      @(posedge clk);
    end
    if (waits != 0) fail($sformatf("APB access to %03h took %0d wait states", addr, waits));
    rvalue = prdata;
    err    = pslverr;
    if ($isunknown(err) || (!write && $isunknown(rvalue)))
      fail($sformatf("APB %s of %03h returned unknown bits", write ? "write" : "read", addr));
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] value,
                           input bit expect_err = 1'b0);
    logic [31:0] unused;
    logic        err;
    apb_access(1'b1, addr, value, unused, err);
    if (err !== expect_err)
      fail($sformatf("APB write %03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] value,
                          input bit expect_err = 1'b0);
    logic err;
    apb_access(1'b0, addr, '0, value, err);
    if (err !== expect_err)
      fail($sformatf("APB read %03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== want)
      fail($sformatf("%s: register %03h reads %08h, expected %08h", what, addr, value, want));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset the block and the memory together, then make an APB access whose
  // setup phase is the first cycle after reset.
  task automatic reset_block(input int cycles);
    logic [31:0] value;
    rst_n   <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    pprot   <= '0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    apb_read(RegId, value);
    if (value !== IdValue)
      fail($sformatf("ID read in the first cycle after reset gives %08h", value));
  endtask

  // ===========================================================================
  // Ring handling
  // ===========================================================================

  task automatic start_ring(input int phase);
    longint        base = eu_dpi_ring_base(phase);
    int            size = eu_dpi_ring_size(phase);
    int            count = eu_dpi_ring_count(phase);
    logic   [31:0] value;
    apb_write(RegRingSize, 32'(size));
    apb_write(RegRingBaseLo, base[31:0]);
    apb_write(RegRingBaseHi, {24'd0, base[39:32]});
    apb_expect(RegRingBaseLo, {base[31:7], 7'd0}, "ring base");
    apb_expect(RegRingSize, 32'(size), "ring size");
    apb_expect(RegConsIdx, 32'd0, "consumer index after RING_SIZE");
    apb_write(RegIrqEnable, IrqAll);
    apb_write(RegCtrl, CtrlEnable);

    // The first descriptor alone, then the rest while it runs
    apb_write(RegProdIdx, 32'(1 % size));
    if (count > 1) begin
      repeat ($urandom_range(400, 20)) @(posedge clk);
      apb_write(RegProdIdx, 32'(count % size));
    end
    apb_read(RegStatus, value);
    $display("phase %0d: ring at %010h, %0d descriptors, STATUS %08h", phase, base, count, value);
  endtask

  task automatic wait_ring(input int phase);
    int          size = eu_dpi_ring_size(phase);
    int          count = eu_dpi_ring_count(phase);
    logic [31:0] cons;
    logic [31:0] status;
    do begin
      repeat (256) @(posedge clk);
      apb_read(RegConsIdx, cons);
      apb_read(RegStatus, status);
    end while (cons != 32'(count % size) || (status & (StatusBusy | StatusPending)) != 0);
    $display("phase %0d: ring done at cycle %0d", phase, cycle);
  endtask

  // ===========================================================================
  // Register checks
  // ===========================================================================

  task automatic register_checks();
    logic [31:0] value;
    apb_expect(RegId, IdValue, "ID");
    apb_expect(RegVersion, VersionValue, "VERSION");
    apb_expect(RegStatus, 32'd0, "STATUS after reset");
    apb_expect(RegJobCount, 32'd0, "JOB_COUNT after reset");
    apb_expect(RegErrInfo, 32'd0, "ERR_INFO after reset");
    apb_expect(RegIrqStatus, 32'd0, "IRQ_STATUS after reset");

    // unmapped offsets
    apb_read(12'h03C, value, 1'b1);
    if (value !== 32'd0) fail("unmapped 03C does not read 0");
    apb_read(12'h050, value, 1'b1);
    apb_read(12'hFFC, value, 1'b1);
    apb_write(12'h03C, 32'hFFFF_FFFF, 1'b1);
    apb_write(12'h800, 32'hFFFF_FFFF, 1'b1);

    // read-only registers ignore writes
    apb_write(RegId, 32'h1234_5678);
    apb_expect(RegId, IdValue, "ID after a write");
    apb_write(RegJobCount, 32'h55);
    apb_expect(RegJobCount, 32'd0, "JOB_COUNT after a write");

    // field widths
    apb_write(RegRingBaseLo, 32'hFFFF_FFFF);
    apb_expect(RegRingBaseLo, 32'hFFFF_FF80, "RING_BASE_LO bits 31:7");
    apb_write(RegRingBaseHi, 32'hFFFF_FFFF);
    apb_expect(RegRingBaseHi, 32'h0000_00FF, "RING_BASE_HI bits 7:0");
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    apb_expect(RegIrqEnable, IrqAll, "IRQ_ENABLE bits 4:0");
    apb_write(RegIrqEnable, 32'd0);

    // ring indices
    apb_write(RegRingSize, 32'd8);
    apb_expect(RegRingSize, 32'd8, "RING_SIZE");
    apb_write(RegProdIdx, 32'd3);
    apb_expect(RegProdIdx, 32'd3, "PROD_IDX");
    apb_expect(RegStatus, StatusPending, "STATUS with PROD_IDX ahead");
    apb_write(RegProdIdx, 32'd8);
    apb_expect(RegProdIdx, 32'd3, "PROD_IDX after an out-of-range write");
    apb_expect(RegIrqStatus, IrqProdErr, "PROD_ERR");
    if (irq !== 1'b0) fail("irq_o high with IRQ_ENABLE clear");
    apb_write(RegIrqEnable, IrqProdErr);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq_o low with PROD_ERR enabled");
    apb_write(RegIrqStatus, IrqProdErr);
    @(posedge clk);
    apb_expect(RegIrqStatus, 32'd0, "IRQ_STATUS after W1C");
    if (irq !== 1'b0) fail("irq_o high after W1C");
    apb_write(RegRingSize, 32'd16);
    apb_expect(RegProdIdx, 32'd0, "PROD_IDX after RING_SIZE");
    apb_expect(RegConsIdx, 32'd0, "CONS_IDX after RING_SIZE");

    // control
    apb_write(RegCtrl, CtrlAbort);
    apb_expect(RegCtrl, 32'd0, "CTRL after ABORT while idle");
    apb_expect(RegStatus, 32'd0, "STATUS after ABORT while idle");
    apb_write(RegCtrl, CtrlEnable);
    apb_expect(RegCtrl, CtrlEnable, "CTRL.ENABLE");
    apb_write(RegRingSize, 32'd4);
    apb_expect(RegRingSize, 32'd16, "RING_SIZE written while ENABLE");
    apb_write(RegCtrl, 32'd0);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin : main
    string        test;
    int           seed;
    int           phases;
    logic  [31:0] value;
    logic  [31:0] status;
    int           check_errors;

    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) $fatal(1, "no +TEST=<case>");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (eu_dpi_build(test, seed) != 0) $fatal(1, "unknown case %s", test);
    phases     = eu_dpi_phases();
    budget     = longint'(eu_dpi_knob("budget"));
    rd_lat_min = int'(eu_dpi_knob("rd_lat_min"));
    rd_lat_max = int'(eu_dpi_knob("rd_lat_max"));
    wr_lat_min = int'(eu_dpi_knob("wr_lat_min"));
    wr_lat_max = int'(eu_dpi_knob("wr_lat_max"));
    stall_pct  = int'(eu_dpi_knob("stall_pct"));
    $display(
        "test %s seed %0d: %0d phases, budget %0d cycles, read latency %0d to %0d, stalls %0d%%",
        test, seed, phases, budget, rd_lat_min, rd_lat_max, stall_pct);

    reset_block(8);
    if (eu_dpi_knob("apb_checks") != 0) register_checks();

    for (int phase = 0; phase < phases; phase++) begin
      start_ring(phase);

      // Reset in mid-job: the ring is run again from the start afterwards
      if (phase == 0 && eu_dpi_knob("reset_wbeats") != 0) begin
        wait (u_mem.w_beats >= longint'(eu_dpi_knob("reset_wbeats")));
        $display("reset at cycle %0d with %0d writes and %0d reads outstanding", cycle,
                 u_mem.wr_outstanding, u_mem.rd_outstanding);
        @(posedge clk);
        eu_dpi_note(phase, 0, NoteReset);
        reset_block(4);
        continue;
      end

      // Abort with writes outstanding
      if (eu_dpi_knob("abort_wbeats") != 0) begin
        wait (u_mem.w_beats >= longint'(eu_dpi_knob("abort_wbeats")) && u_mem.wr_outstanding > 2);
        apb_read(RegConsIdx, value);
        apb_write(RegCtrl, CtrlEnable | CtrlAbort);
        apb_read(RegStatus, status);
        $display("abort of descriptor %0d at cycle %0d, STATUS %08h", value, cycle, status);
        eu_dpi_note(phase, int'(value), NoteAbort);
      end
      wait_ring(phase);
    end

    // ===========================================================================
    // Results
    // ===========================================================================

    check_errors = eu_dpi_check();
    if (check_errors != 0) fail($sformatf("%0d memory or invariant errors", check_errors));
    errors += u_mem.errors + u_mem.quiet_errors();

    apb_expect(RegJobCount, 32'(eu_dpi_expect_jobs()), "JOB_COUNT");
    apb_read(RegIrqStatus, value);
    if ((value & ~IrqProdErr) !== 32'(eu_dpi_expect_irq()))
      fail($sformatf("IRQ_STATUS %08h, expected %08h", value, eu_dpi_expect_irq()));
    @(posedge clk);
    if (irq !== (value != 0)) fail($sformatf("irq_o %b with IRQ_STATUS %08h enabled", irq, value));
    apb_write(RegIrqStatus, IrqAll);
    apb_expect(RegIrqStatus, 32'd0, "IRQ_STATUS after W1C");
    @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high after clearing IRQ_STATUS");
    if (eu_dpi_expect_irq() != 0 && irq_rises == 0) fail("irq_o never rose");

    if (eu_dpi_expect_err_info() != 0) begin
      automatic longint addr = eu_dpi_expect_err_addr();
      apb_expect(RegErrAddrLo, addr[31:0], "ERR_ADDR_LO");
      apb_expect(RegErrAddrHi, {24'd0, addr[39:32]}, "ERR_ADDR_HI");
      apb_expect(RegErrInfo, 32'(eu_dpi_expect_err_info()), "ERR_INFO");
    end else begin
      apb_expect(RegErrInfo, 32'd0, "ERR_INFO without errors");
    end

    if (eu_dpi_knob("perf") != 0) begin
      logic [31:0] samples;
      logic [31:0] span;
      logic [31:0] stall;
      logic [31:0] job;
      real         rate;
      apb_read(RegPerfSamples, samples);
      apb_read(RegPerfSpan, span);
      apb_read(RegPerfStall, stall);
      apb_read(RegPerfJob, job);
      rate = (span != 0) ? real'(samples) / (2.0 * real'(span)) : 0.0;
      $display(
          "PERF: samples %0d span %0d stall %0d job %0d cycles, FFT input rate %.3f of 2 samples/cycle",
          samples, span, stall, job, rate);
      $display("PERF: Doppler CFAR stall %0d cycles per tile row over %0d tile rows",
               stall / 32'(eu_dpi_knob("perf_rows")), eu_dpi_knob("perf_rows"));
      if (samples !== 32'(eu_dpi_knob("perf_samples")))
        fail($sformatf("PERF_SAMPLES %0d, expected %0d", samples, eu_dpi_knob("perf_samples")));
      if (eu_dpi_knob("perf") == 1 && rate < 0.9)
        fail($sformatf("FFT input rate %.3f below 0.90", rate));
    end

    $display(
        "AXI: %0d read bursts (peak %0d outstanding), %0d write bursts (peak %0d), %0d and %0d error responses",
        u_mem.rd_bursts, u_mem.rd_peak, u_mem.wr_bursts, u_mem.wr_peak, u_mem.rd_errors,
        u_mem.wr_errors);
    $display("test %s seed %0d finished at cycle %0d with %0d errors", test, seed, cycle, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
