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
  logic                hold_ar;
  logic                hold_b;
  logic                hold_aw;
  logic                hold_w;
  int unsigned         hold_min;
  int unsigned         hold_max;
  int unsigned         open_min;
  int unsigned         open_max;
  logic        [  2:0] hold_mask;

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
      .hold_ar_i   (hold_ar),
      .hold_b_i    (hold_b),
      .hold_aw_i   (hold_aw),
      .hold_w_i    (hold_w),
      .hold_min_i  (hold_min),
      .hold_max_i  (hold_max),
      .open_min_i  (open_min),
      .open_max_i  (open_max),
      .hold_mask_i (hold_mask),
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
      $display(
          "bus at the watchdog: %0d reads and %0d writes outstanding, %0d read and %0d write bursts, %0d error responses given",
          u_mem.rd_outstanding, u_mem.wr_outstanding, u_mem.rd_bursts, u_mem.wr_bursts,
          u_mem.wr_errors + u_mem.rd_errors);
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
  // Bus monitor for stepped rings
  // ===========================================================================

  // Every handshake is attributed to a job and one of its buffers. Read and
  // write bursts are tracked until their last beat and their response, so the
  // completion write can be checked against everything else of the job.
  localparam int MaxJobs = 2048;
  localparam longint unsigned StepLimit = 200_000;

  bit          monitor_on;
  bit          trace_on;
  int unsigned ar_seen    [MaxJobs] [AccTags];
  int unsigned r_done     [MaxJobs] [AccTags];
  int unsigned aw_seen    [MaxJobs] [AccTags];
  int unsigned b_done     [MaxJobs] [AccTags];
  int unsigned b_err      [MaxJobs];

  // Window-table load span, and the writes of the failing buffer still
  // outstanding at the first error response of a job
  longint unsigned win_first_ar[MaxJobs];
  longint unsigned win_last_r  [MaxJobs];
  int unsigned     err_where   [MaxJobs];
  int unsigned     err_pending [MaxJobs];

  initial begin
    foreach (win_first_ar[i]) begin
      win_first_ar[i] = 0;
      win_last_r[i]   = 0;
      err_where[i]    = 0;
      err_pending[i]  = 0;
    end
    foreach (ar_seen[i, j]) begin
      ar_seen[i][j] = 0;
      r_done[i][j]  = 0;
      aw_seen[i][j] = 0;
      b_done[i][j]  = 0;
    end
    foreach (b_err[i]) b_err[i] = 0;
  end

  // Bursts in flight, oldest first
  int ar_pending[$];
  int aw_pending[$];

  function automatic bit counted(int where);
    return where >= 0 && where / 16 < MaxJobs;
  endfunction

  function automatic int unsigned pending_writes(int where);
    int unsigned count = 0;
    foreach (aw_pending[i]) if (aw_pending[i] == where) count++;
    return count;
  endfunction

  // Bus trace with +TRACE
  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (psel && penable && pready)
        $display(
            "apb %0d: %s %03h %08h",
            cycle,
            pwrite ? "write" : "read",
            paddr,
            pwrite ? pwdata : prdata
        );
      if (arvalid && arready) $display("bus %0d: AR %010h len %0d", cycle, araddr, arlen);
      if (rvalid && rready && rlast) $display("bus %0d: R last, resp %0d", cycle, rresp);
      if (awvalid && awready) $display("bus %0d: AW %010h len %0d", cycle, awaddr, awlen);
      if (bvalid && bready) $display("bus %0d: B resp %0d", cycle, bresp);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_pending.delete();
      aw_pending.delete();
    end else if (monitor_on) begin
      if (arvalid && arready) begin
        automatic int where = eu_dpi_classify(longint'(araddr), 0);
        ar_pending.push_back(where);
        if (counted(where) && where % 16 == AccWin && ar_seen[where/16][AccWin] == 0)
          win_first_ar[where/16] = cycle;
        if (counted(where)) ar_seen[where/16][where%16]++;
      end
      if (rvalid && rready && rlast && ar_pending.size() != 0) begin
        automatic int where = ar_pending.pop_front();
        if (counted(where)) r_done[where/16][where%16]++;
        if (counted(where) && where % 16 == AccWin) win_last_r[where/16] = cycle;
      end
      if (awvalid && awready) begin
        automatic int where = eu_dpi_classify(longint'(awaddr), 1);
        automatic bit completion = counted(where) && where % 16 == AccCpl;
        if (completion && (ar_pending.size() != 0 || aw_pending.size() != 0))
          fail($sformatf(
               "completion of descriptor %0d issued with %0d reads and %0d writes outstanding",
               where / 16,
               ar_pending.size(),
               aw_pending.size()
               ));
        aw_pending.push_back(where);
        if (counted(where)) aw_seen[where/16][where%16]++;
      end
      if (bvalid && bready && aw_pending.size() != 0) begin
        automatic int where = aw_pending.pop_front();
        if (counted(where)) begin
          b_done[where/16][where%16]++;
          if (bresp[1] && b_err[where/16] == 0) begin
            err_where[where/16]   = where;
            err_pending[where/16] = pending_writes(where);
          end
          if (bresp[1]) b_err[where/16]++;
        end
      end
    end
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
    if (psel !== 1'b1 || penable !== 1'b1 || pwrite !== write || paddr !== addr)
      fail($sformatf("APB %s of %03h was not driven on the bus", write ? "write" : "read", addr));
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
    desc_size_now = DescSizeSmall;
    apb_read(RegId, value);
    if (value !== IdValue)
      fail($sformatf("ID read in the first cycle after reset gives %08h", value));
  endtask

  // ===========================================================================
  // Ring handling
  // ===========================================================================

  // DESC_SIZE as the block holds it. A ring of 128-byte descriptors is set
  // up as a 1.0 driver does it, without writing DESC_SIZE, unless a ring of
  // 256-byte descriptors ran before it.
  logic [31:0] desc_size_now;

  task automatic setup_ring(input int phase);
    longint      base = eu_dpi_ring_base(phase);
    int          size = eu_dpi_ring_size(phase);
    logic [31:0] want = 32'(eu_dpi_knob($sformatf("desc_size%0d", phase)));
    if (want == 32'd0) want = DescSizeSmall;
    if (want != desc_size_now) begin
      apb_write(RegCtrl, 32'd0);
      apb_write(RegDescSize, want);
      apb_expect(RegDescSize, want, "DESC_SIZE");
      desc_size_now = want;
    end
    apb_write(RegRingSize, 32'(size));
    apb_write(RegRingBaseLo, base[31:0]);
    apb_write(RegRingBaseHi, {24'd0, base[39:32]});
    apb_expect(RegRingBaseLo, {base[31:7], 7'd0}, "ring base");
    apb_expect(RegRingSize, 32'(size), "ring size");
    apb_expect(RegConsIdx, 32'd0, "consumer index after RING_SIZE");
    apb_write(RegIrqEnable, IrqAll);
    apb_write(RegCtrl, CtrlEnable);
  endtask

  task automatic start_ring(input int phase);
    longint        base = eu_dpi_ring_base(phase);
    int            size = eu_dpi_ring_size(phase);
    int            count = eu_dpi_ring_count(phase);
    logic   [31:0] value;
    setup_ring(phase);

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
  // Stepped rings with aborts placed by bus events
  // ===========================================================================

  function automatic bit completion_issued(int n);
    return aw_seen[n][AccCpl] != 0;
  endfunction

  task automatic abort_now(input int n, input string where, input bit expect_flush);
    logic [31:0] status;
    apb_write(RegCtrl, CtrlEnable | CtrlAbort);
    apb_read(RegStatus, status);
    $display(
        "abort of descriptor %0d %s at cycle %0d, STATUS %08h, %0d reads and %0d writes outstanding",
        n, where, cycle, status, ar_pending.size(), aw_pending.size());
    if (!status[0]) fail($sformatf("descriptor %0d: STATUS not BUSY after the abort", n));
    if (status[2] !== expect_flush)
      fail($sformatf("descriptor %0d: STATUS.FLUSHING %b after the abort %s", n, status[2], where));
  endtask

  function automatic void missed(input int n, input string where);
    fail($sformatf("descriptor %0d: the abort %s could not be placed", n, where));
  endfunction

  // Completion writes are held for a while after an abort, so a completion
  // issued ahead of an outstanding response is seen by the monitor.
  task automatic hold_responses(input int cycles);
    hold_b = 1'b1;
    repeat (cycles) @(posedge clk);
    hold_b = 1'b0;
  endtask

  // A placed abort is reported to the model, which then expects its outcome
  task automatic place_abort(input int phase, input int n, input int plan);
    int unsigned errors_before;
    if (variant_of(n) != 0) begin
      place_variant(phase, n, variant_of(n));
      return;
    end
    case (plan)
      // No flush is needed before the job has started
      PlanFetch: begin
        while (ar_seen[n][AccFetch] == 0) @(posedge clk);
        abort_now(n, "during the descriptor fetch", 1'b0);
        if (r_done[n][AccFetch] != 0) fail("descriptor data arrived before the abort");
        hold_responses(100);
      end
      PlanWindow: begin
        while (ar_seen[n][AccWin] == 0 && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          missed(n, "during the window load");
          return;
        end
        abort_now(n, "during the window load", 1'b1);
        if (r_done[n][AccWin] != 0) fail("window data arrived before the abort");
        hold_responses(100);
      end
      PlanDoppler: begin
        while (aw_seen[n][AccDc] < 40 && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          missed(n, "during the Doppler pass");
          return;
        end
        abort_now(n, "during the Doppler pass", 1'b1);
        hold_responses(300);
      end
      PlanDrain: begin
        while (eu_dpi_doppler_written(phase, n) == 0 && !completion_issued(n)) @(posedge clk);
        hold_b = 1'b1;
        repeat (2) @(posedge clk);
        if (aw_pending.size() == 0 || ar_seen[n][AccPmRd] != 0) begin
          hold_b = 1'b0;
          missed(n, "with the last Doppler-pass responses held");
          return;
        end
        abort_now(n, "with the last Doppler-pass responses held", 1'b1);
        repeat (300) @(posedge clk);
        hold_b = 1'b0;
      end
      PlanBetween: begin
        while (eu_dpi_doppler_written(phase, n) == 0 && !completion_issued(n)) @(posedge clk);
        hold_ar = 1'b1;
        while (aw_pending.size() != 0) @(posedge clk);
        repeat (20) @(posedge clk);
        if (ar_seen[n][AccPmRd] != 0) begin
          hold_ar = 1'b0;
          missed(n, "between the passes");
          return;
        end
        abort_now(n, "between the passes", 1'b1);
        repeat (50) @(posedge clk);
        hold_ar = 1'b0;
      end
      PlanRange: begin
        while (aw_seen[n][AccRec] < 2 && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          missed(n, "during the range pass");
          return;
        end
        abort_now(n, "during the range pass", 1'b1);
        hold_responses(300);
      end
      PlanAfterCpl: begin
        while (!completion_issued(n)) @(posedge clk);
        hold_b = 1'b1;
        abort_now(n, "after the completion write was issued", 1'b0);
        if (b_done[n][AccCpl] != 0) fail("completion response arrived before the abort");
        repeat (50) @(posedge clk);
        hold_b = 1'b0;
      end
      PlanAbortErr: begin
        errors_before = int'(u_mem.wr_errors);
        while (int'(u_mem.wr_errors) == errors_before && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          missed(n, "ahead of the error response");
          return;
        end
        abort_now(n, "ahead of the error response", 1'b1);
        if (b_err[n] != 0) fail("error response arrived before the abort");
      end
      PlanErrAbort: begin
        while (b_err[n] == 0 && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          missed(n, "after the error response");
          return;
        end
        if (aw_pending.size() == 0 && ar_pending.size() == 0)
          fail("nothing outstanding in the flush after the error response");
        abort_now(n, "in the flush after the error response", 1'b1);
        if (completion_issued(n)) fail("completion issued before the abort");
      end
      default: begin
        bit placed = 1'b0;
        if (plan >= PlanAbortWrites && plan < PlanAbortWrites + AccTags)
          abort_with_writes(phase, n, plan - PlanAbortWrites, placed);
        else if (plan >= PlanErrWrites && plan < PlanErrWrites + AccTags)
          error_with_writes(n, plan - PlanErrWrites, placed);
        else if (plan >= PlanAwHeld && plan < PlanAwHeld + AccTags)
          abort_aw_held(phase, n, plan - PlanAwHeld, 1'b0, placed);
        else if (plan >= PlanAwHeldPartial && plan < PlanAwHeldPartial + AccTags)
          abort_aw_held(phase, n, plan - PlanAwHeldPartial, 1'b1, placed);
        else if (plan >= PlanWinCycle && plan < PlanWinCycle + 4)
          abort_window_cycle(phase, n, plan - PlanWinCycle, placed);
        if (!placed) return;
      end
    endcase
    eu_dpi_note(phase, n, NotePlaced);
  endtask

  // Abort once writes of one buffer are outstanding. Responses are held from
  // before the abort, so those writes are still outstanding when it lands.
  task automatic abort_with_writes(input int phase, input int n, input int tag, output bit placed);
    int where = n * 16 + tag;
    int unsigned issued = (tag == AccDc) ? 40 : 4;
    placed = 1'b0;
    forever begin
      while ((aw_seen[n][tag] < issued || pending_writes(where) == 0) && !completion_issued(n))
        @(posedge clk);
      if (completion_issued(n)) begin
        missed(n, $sformatf("with writes of buffer %0d outstanding", tag));
        return;
      end
      hold_b = 1'b1;
      repeat (2) @(posedge clk);
      if (pending_writes(where) != 0) break;
      hold_b = 1'b0;
    end
    abort_now(n, $sformatf("with %0d writes of buffer %0d outstanding", pending_writes(where), tag),
              1'b1);
    if (pending_writes(where) == 0)
      fail($sformatf("descriptor %0d: no write of buffer %0d outstanding at the abort", n, tag));
    eu_dpi_note(phase, n, NoteAbort);
    repeat (300) @(posedge clk);
    hold_b = 1'b0;
    placed = 1'b1;
  endtask

  // The injected error must hit a write of the named buffer while others of
  // that buffer are outstanding
  task automatic error_with_writes(input int n, input int tag, output bit placed);
    placed = 1'b0;
    while (b_err[n] == 0 && !completion_issued(n)) @(posedge clk);
    if (b_err[n] == 0) begin
      missed(n, $sformatf("as an error response on buffer %0d", tag));
      return;
    end
    $display("error response of descriptor %0d at cycle %0d on buffer %0d, %0d more writes of it outstanding",
             n, cycle, err_where[n] % 16, err_pending[n]);
    if (int'(err_where[n] % 16) != tag || err_pending[n] == 0)
      fail($sformatf("descriptor %0d: error on buffer %0d with %0d of its writes outstanding, expected buffer %0d",
                     n, err_where[n] % 16, err_pending[n], tag));
    placed = 1'b1;
  endtask

  // ===========================================================================
  // Aborts on a held write address and at the start of the window load
  // ===========================================================================

  import "DPI-C" function void eu_case_port_burst(
    input longint addr,
    input int     beats,
    input int     write
  );
  import "DPI-C" function void eu_case_port_fact(
    input int     index,
    input int     kind,
    input longint value
  );

  // Plans as in eu_case_review.c, each plus an Acc tag or a cycle
  localparam int PlanAwHeld = 48;
  localparam int PlanAwHeldPartial = 64;
  localparam int PlanWinCycle = 80;

  // Facts of a placed abort, as in eu_case_review.c
  localparam int FactAbortAt = 0;
  localparam int FactWinFirstAr = 1;
  localparam int FactWinBursts = 2;
  localparam int FactHeldAddr = 3;
  localparam int FactHeldBeats = 4;
  localparam int FactWAhead = 5;
  localparam int FactStillHeld = 6;
  localparam int FactHeldCycles = 7;

  bit              port_on;
  longint unsigned aw_beat_total;
  longint unsigned w_beat_total;
  longint unsigned abort_at;

  initial begin
    port_on       = 1'b0;
    aw_beat_total = 0;
    w_beat_total  = 0;
    abort_at      = 0;
  end

  // Beats owed by accepted write addresses and beats accepted, the edge of
  // the last ABORT write, and every burst for the model when port_log is set
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_beat_total <= 0;
      w_beat_total  <= 0;
    end else begin
      if (awvalid && awready) aw_beat_total <= aw_beat_total + longint'(awlen) + 1;
      if (wvalid && wready) w_beat_total <= w_beat_total + 1;
      if (psel && penable && pready && pwrite && paddr == RegCtrl && pwdata[1]) abort_at <= cycle;
      if (port_on && arvalid && arready) eu_case_port_burst(longint'(araddr), int'(arlen) + 1, 0);
      if (port_on && awvalid && awready) eu_case_port_burst(longint'(awaddr), int'(awlen) + 1, 1);
    end
  end

  function automatic longint w_ahead();
    return longint'(w_beat_total) - longint'(aw_beat_total);
  endfunction

  // Hold changes are made on the falling edge, so the memory sees them at
  // the next rising edge whatever the order of processes at that edge.
  task automatic set_holds(input logic aw, input logic w);
    @(negedge clk);
    hold_aw = aw;
    hold_w  = w;
  endtask

  // Hold a write address of one buffer until W beats of its burst have been
  // accepted, then abort. With partial set, W is held while the address is
  // sought and then let through one beat at a time, so the abort finds the
  // burst part sent.
  task automatic abort_aw_held(input int phase, input int n, input int tag, input bit partial,
                               output bit placed);
    int              where = n * 16 + tag;
    int              tries = 0;
    int              targets = 0;
    int              waited;
    logic   [39:0]   addr;
    int              beats;
    longint          ahead;
    bit              still;
    longint unsigned held_from;
    placed = 1'b0;
    while (aw_seen[n][tag] < 4 && !completion_issued(n)) @(posedge clk);

    forever begin
      if (completion_issued(n) || tries > 400 || targets > 8) begin
        set_holds(1'b0, 1'b0);
        missed(n, $sformatf("with a write address of buffer %0d held (%0d of its bursts held)",
                            tag, targets));
        return;
      end
      set_holds(1'b1, partial);
      repeat (2) @(posedge clk);
      waited = 0;
      while (!awvalid && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      addr  = awaddr;
      beats = int'(awlen) + 1;
      if (awvalid && !awready && eu_dpi_classify(longint'(addr), 1) == where &&
          (!partial || beats > 1)) begin
        held_from = cycle;
        targets++;
        if (!partial) begin
          waited = 0;
          while (w_ahead() < longint'(beats) && waited < 1000) begin
            @(posedge clk);
            waited++;
          end
          if (w_ahead() >= longint'(beats)) break;
        end else begin
          repeat (2) @(posedge clk);
          waited = 0;
          while (w_ahead() < 1 && waited < 2000) begin
            set_holds(1'b1, 1'b0);
            set_holds(1'b1, 1'b1);
            repeat (2) @(posedge clk);
            waited++;
          end
          if (w_ahead() >= 1 && w_ahead() < longint'(beats)) break;
        end
      end

      // not this one: let it through and hold the next
      set_holds(1'b0, 1'b0);
      waited = 0;
      while (!(awvalid && awready) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      tries++;
    end

    ahead = w_ahead();
    abort_now(n, $sformatf("with the address %010h of %0d beats held and %0d W beats accepted",
                           addr, beats, ahead), 1'b1);
    still = awvalid && !awready && awaddr == addr;
    eu_case_port_fact(n, FactAbortAt, longint'(abort_at));
    eu_case_port_fact(n, FactHeldAddr, longint'(addr));
    eu_case_port_fact(n, FactHeldBeats, longint'(beats));
    eu_case_port_fact(n, FactWAhead, ahead);
    eu_case_port_fact(n, FactStillHeld, longint'(still));
    eu_case_port_fact(n, FactHeldCycles, longint'(cycle - held_from));
    eu_dpi_note(phase, n, NoteAbort);
    repeat (100) @(posedge clk);
    set_holds(1'b1, 1'b0);
    repeat (50) @(posedge clk);
    set_holds(1'b0, 1'b0);
    placed = 1'b1;
  endtask

  // Abort a given number of cycles after the first window read address is
  // accepted. The address is held from the fetch on, so the testbench picks
  // the cycle of its handshake (stall_pct 0). The knob win_offset moves the
  // ABORT write if the measured distance disagrees.
  task automatic abort_window_cycle(input int phase, input int n, input int delta,
                                    output bit placed);
    int where = n * 16 + AccWin;
    int waited = 0;
    int lead = 3 + delta + int'(eu_dpi_knob("win_offset"));
    placed = 1'b0;
    while (ar_seen[n][AccFetch] == 0 && !completion_issued(n)) @(posedge clk);
    @(negedge clk);
    hold_ar = 1'b1;
    while (!(arvalid && eu_dpi_classify(longint'(araddr), 0) == where) && waited < 20000 &&
           !completion_issued(n)) begin
      @(posedge clk);
      waited++;
    end
    if (!(arvalid && !arready && eu_dpi_classify(longint'(araddr), 0) == where)) begin
      @(negedge clk);
      hold_ar = 1'b0;
      missed(n, "at the first window read address");
      return;
    end

    // Handshake three edges on, the ABORT write delta edges after it
    fork
      begin
        repeat (3) @(posedge clk);
        @(negedge clk);
        hold_ar = 1'b0;
      end
      begin
        repeat (lead) @(posedge clk);
        abort_now(n, $sformatf("in cycle %0d of the window load", delta), 1'b1);
      end
    join
    eu_case_port_fact(n, FactAbortAt, longint'(abort_at));
    eu_case_port_fact(n, FactWinFirstAr, longint'(win_first_ar[n]));
    eu_case_port_fact(n, FactWinBursts, longint'(ar_seen[n][AccWin]));
    eu_dpi_note(phase, n, NoteAbort);
    placed = 1'b1;
  endtask

  // ===========================================================================
  // Aborts and errors in short sequencer phases
  // ===========================================================================

  // Variants as in eu_case_cover.c, one nibble per descriptor
  localparam int VarFetchCmd = 1;
  localparam int VarFetchEnd = 2;
  localparam int VarDrainAbort = 7;
  localparam int VarDrainErr = 8;
  localparam int VarFlushRdErr = 9;
  localparam int VarCplCmd = 10;
  localparam int VarCplData = 11;
  localparam int VarSnapHold = 12;
  localparam int QuietCycles = 200;

  longint unsigned fetch_ar_cycle   [MaxJobs];
  longint unsigned fetch_rlast_cycle[MaxJobs];
  int              fetch_open;
  longint unsigned request_cycle;
  bit              err_read_seen;

  initial begin
    foreach (fetch_ar_cycle[i]) begin
      fetch_ar_cycle[i]    = 0;
      fetch_rlast_cycle[i] = 0;
    end
    fetch_open    = -1;
    request_cycle = 0;
    err_read_seen = 1'b0;
  end

  function automatic int variant_of(input int n);
    longint bits = eu_dpi_knob(n < 16 ? "variants_lo" : "variants_hi");
    return (n < 32) ? int'((bits >> (4 * (n % 16))) & 64'hF) : 0;
  endfunction

  // Descriptor fetch edges, the last address handshake and the read address
  // that carries the injected read error
  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      if (arvalid && arready) begin
        automatic int     where = eu_dpi_classify(longint'(araddr), 0);
        automatic longint bad = eu_dpi_knob("read_err_addr");
        request_cycle = cycle;
        if (counted(where) && where % 16 == AccFetch) begin
          fetch_ar_cycle[where/16] = cycle;
          fetch_open               = where / 16;
        end
        if (bad != 0 && longint'(araddr) <= bad && bad < longint'(araddr) + 16 * (longint'(arlen) + 1))
          err_read_seen = 1'b1;
      end
      if (awvalid && awready) request_cycle = cycle;
      if (rvalid && rready && rlast && fetch_open >= 0) begin
        fetch_rlast_cycle[fetch_open] = cycle;
        fetch_open                    = -1;
      end
    end
  end

  // Wait until every read of the job has returned, writes are outstanding
  // and no address has been accepted for QuietCycles, with B held.
  task automatic wait_drained(input int n, output bit drained);
    longint unsigned started = cycle;
    drained = 1'b0;
    while (!completion_issued(n) && cycle - started < 50_000) begin
      if (ar_pending.size() == 0 && aw_pending.size() != 0 && cycle - request_cycle >= QuietCycles) begin
        drained = 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Hold AW and W, letting other write addresses through one at a time,
  // until the completion address of descriptor n is presented
  task automatic find_completion(input int n, output bit found);
    int tries = 0;
    int waited;
    found = 1'b0;
    while (!completion_issued(n) && tries < 200) begin
      waited = 0;
      set_holds(1'b1, 1'b1);
      repeat (2) @(posedge clk);
      while (!awvalid && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      if (awvalid && !awready && eu_dpi_classify(longint'(awaddr), 1) == n * 16 + AccCpl) begin
        found = 1'b1;
        return;
      end
      set_holds(1'b0, 1'b0);
      waited = 0;
      while (!(awvalid && awready) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      tries++;
    end
    set_holds(1'b0, 1'b0);
  endtask

  task automatic place_variant(input int phase, input int n, input int variant);
    bit              ok;
    int unsigned     rd_errors_before;
    longint unsigned target;
    longint          offset;
    case (variant)
      VarFetchCmd: begin
        while (!(arvalid && eu_dpi_classify(longint'(araddr), 0) == n * 16 + AccFetch)) @(posedge clk);
        abort_now(n, "with the descriptor read address held", 1'b0);
        if (!arvalid || arready || ar_seen[n][AccFetch] != 0)
          fail($sformatf("descriptor %0d: descriptor read address accepted before the abort", n));
        repeat (20) @(posedge clk);
        @(negedge clk);
        hold_ar = 1'b0;
      end
      VarFetchEnd, VarFetchEnd + 1, VarFetchEnd + 2, VarFetchEnd + 3, VarFetchEnd + 4: begin
        // The fetch span of descriptor 0 repeats exactly, with one read
        // latency and no stalls, so the ABORT write is timed from the address.
        automatic longint unsigned span = fetch_rlast_cycle[0] - fetch_ar_cycle[0];
        while (ar_seen[n][AccFetch] == 0) @(posedge clk);
        target = fetch_ar_cycle[n] + span + longint'(variant - VarFetchEnd);
        while (cycle + 2 < target) @(posedge clk);
        abort_now(n, $sformatf("%0d cycles after the last fetch beat", variant - VarFetchEnd), 1'b0);
        offset = longint'(abort_at) - longint'(fetch_rlast_cycle[n]);
        $display("descriptor %0d: fetch %0d cycles, ABORT write %0d cycles after the last fetch beat",
                 n, fetch_rlast_cycle[n] - fetch_ar_cycle[n], offset);
        if (fetch_rlast_cycle[n] == 0 || offset != longint'(variant - VarFetchEnd))
          fail($sformatf("descriptor %0d: ABORT write %0d cycles after the last fetch beat, expected %0d",
                         n, offset, variant - VarFetchEnd));
        if (ar_seen[n][AccWin] + ar_seen[n][AccPmRd] != 0)
          fail($sformatf("descriptor %0d: data read before the abort", n));
      end
      VarDrainAbort, VarDrainErr: begin
        while (aw_seen[n][AccRec] == 0 && !completion_issued(n)) @(posedge clk);
        @(negedge clk);
        hold_b = 1'b1;
        wait_drained(n, ok);
        if (!ok) begin
          @(negedge clk);
          hold_b = 1'b0;
          missed(n, "with the range pass drained and its responses held");
          return;
        end
        if (variant == VarDrainAbort) begin
          abort_now(n, $sformatf("with the range pass drained and %0d record writes held",
                                 aw_pending.size()), 1'b1);
          eu_dpi_note(phase, n, NoteAbort);
          repeat (100) @(posedge clk);
          @(negedge clk);
          hold_b = 1'b0;
        end else begin
          automatic longint unsigned quiet_from = request_cycle;
          if (b_err[n] != 0) fail($sformatf("descriptor %0d: error response before the drain", n));
          $display("descriptor %0d: range pass drained at cycle %0d with %0d writes held", n, cycle,
                   aw_pending.size());
          @(negedge clk);
          hold_b = 1'b0;
          while (b_err[n] == 0 && !completion_issued(n)) @(posedge clk);
          if (b_err[n] == 0 || request_cycle != quiet_from)
            fail($sformatf("descriptor %0d: no record write error received in the drain", n));
        end
      end
      VarFlushRdErr: begin
        err_read_seen = 1'b0;
        rd_errors_before = int'(u_mem.rd_errors);
        while (!err_read_seen && !completion_issued(n)) @(posedge clk);
        if (!err_read_seen) begin
          missed(n, "with the failing read outstanding");
          return;
        end
        abort_now(n, "with the failing cube read outstanding", 1'b1);
        if (int'(u_mem.rd_errors) != rd_errors_before)
          fail($sformatf("descriptor %0d: read error given before the abort", n));
        eu_dpi_note(phase, n, NoteAbort);
        while (int'(u_mem.rd_errors) == rd_errors_before && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) fail($sformatf("descriptor %0d: completion before the read error", n));
        $display("descriptor %0d: read error response at cycle %0d, %0d cycles after the abort", n,
                 cycle, cycle - abort_at);
      end
      VarCplCmd, VarCplData: begin
        find_completion(n, ok);
        if (!ok) begin
          missed(n, "with the completion address held");
          return;
        end
        if (variant == VarCplData) begin
          automatic int waited = 0;
          set_holds(1'b0, 1'b1);
          while (!completion_issued(n) && waited < 1000) begin
            @(posedge clk);
            waited++;
          end
          if (!completion_issued(n) || w_ahead() >= 0) begin
            set_holds(1'b0, 1'b0);
            missed(n, "with the completion data held");
            return;
          end
          abort_now(n, $sformatf("with the completion data held, %0d beats owed", -w_ahead()), 1'b0);
          if (w_ahead() >= 0) fail($sformatf("descriptor %0d: completion data accepted before the abort", n));
        end else begin
          abort_now(n, "with the completion address held", 1'b0);
          if (!awvalid || completion_issued(n) ||
              eu_dpi_classify(longint'(awaddr), 1) != n * 16 + AccCpl)
            fail($sformatf("descriptor %0d: completion address accepted before the abort", n));
        end
        repeat (20) @(posedge clk);
        set_holds(1'b0, 1'b0);
      end
      VarSnapHold: begin
        while (aw_seen[n][AccSnap] == 0 && !completion_issued(n)) @(posedge clk);
        set_holds(1'b1, 1'b1);
        repeat (3000) @(posedge clk);
        $display("descriptor %0d: write channels held for 3000 cycles from the first snapshot write, %0d reads accepted meanwhile",
                 n, ar_seen[n][AccGather]);
        set_holds(1'b0, 1'b0);
      end
      default: fail($sformatf("descriptor %0d: unknown variant %0d", n, variant));
    endcase
    eu_dpi_note(phase, n, NotePlaced);
  endtask

  // Accesses that a descriptor made to its buffers after the abort allows
  function automatic void check_after_abort(input int n, input int plan);
    int unsigned reads = ar_seen[n][AccWin] + ar_seen[n][AccCube] + ar_seen[n][AccPmRd] +
        ar_seen[n][AccGather];
    int unsigned doppler_writes = aw_seen[n][AccDc] + aw_seen[n][AccPmWr];
    int unsigned record_writes = aw_seen[n][AccRec] + aw_seen[n][AccSnap];
    if (plan == PlanFetch && reads + doppler_writes + record_writes != 0)
      fail($sformatf(
           "descriptor %0d aborted in its fetch made %0d reads and %0d writes",
           n,
           reads,
           doppler_writes + record_writes
           ));
    if (plan == PlanWindow && doppler_writes + record_writes != 0)
      fail($sformatf(
           "descriptor %0d aborted in its window load made %0d writes",
           n,
           doppler_writes + record_writes
           ));
    if ((plan == PlanDoppler || plan == PlanDrain) && (ar_seen[n][AccPmRd] + record_writes != 0))
      fail($sformatf("descriptor %0d aborted in its Doppler pass started its range pass", n));
    if (plan == PlanBetween && (ar_seen[n][AccPmRd] > 1 || record_writes != 0))
      fail($sformatf(
           "descriptor %0d aborted between the passes made %0d row reads and %0d writes",
           n,
           ar_seen[n][AccPmRd],
           record_writes
           ));
    if ((plan == PlanAbortErr || plan == PlanErrAbort) && b_err[n] != 1)
      fail($sformatf("descriptor %0d received %0d error responses, expected 1", n, b_err[n]));
  endfunction

  task automatic run_steps(input int phase);
    int                     size = eu_dpi_ring_size(phase);
    int                     count = eu_dpi_ring_count(phase);
    logic            [31:0] cons;
    logic            [31:0] prod;
    logic            [31:0] ctrl;
    logic            [31:0] status;
    logic            [31:0] job_cycles;
    longint unsigned        started;
    monitor_on = 1'b1;
    setup_ring(phase);
    for (int n = 0; n < count; n++) begin
      automatic int plan = eu_dpi_plan(phase, n);

      // Every descriptor starts on a fresh clock edge. An APB access that
      // follows one of the previous loop iteration in the same time step
      // loses its first nonblocking assignments in the simulator (5.052).
      @(posedge clk);
      if (plan == PlanIdle) begin
        apb_write(RegCtrl, CtrlEnable | CtrlAbort);
        apb_expect(RegStatus, 32'd0, "STATUS after an abort while idle");
        $display("abort while idle before descriptor %0d at cycle %0d", n, cycle);
        eu_dpi_note(phase, n, NotePlaced);
      end
      if (variant_of(n) == VarFetchCmd) begin
        @(negedge clk);
        hold_ar = 1'b1;
      end
      apb_write(RegProdIdx, 32'((n + 1) % size));
      apb_expect(RegProdIdx, 32'((n + 1) % size), "PROD_IDX");
      place_abort(phase, n, plan);

      // Completion
      started = cycle;
      do begin
        repeat (64) @(posedge clk);
        apb_read(RegConsIdx, cons);
        apb_read(RegStatus, status);
      end while ((cons != 32'((n + 1) % size) || status[0]) && cycle - started < StepLimit);
      if (cycle - started >= StepLimit) begin
        apb_read(RegProdIdx, prod);
        apb_read(RegCtrl, ctrl);
        fail($sformatf(
             "descriptor %0d did not complete in %0d cycles: CONS_IDX %0d, PROD_IDX %0d, CTRL %08h, STATUS %08h",
             n,
             StepLimit,
             cons,
             prod,
             ctrl,
             status
             ));
        hold_ar = 1'b0;
        hold_b  = 1'b0;
        break;
      end
      apb_read(RegPerfJob, job_cycles);
      eu_dpi_job_cycles(phase, n, int'(job_cycles));
      check_after_abort(n, plan);
      if (hold_ar || hold_b) fail("bus holds left on");
    end
    $display("phase %0d: stepped ring done at cycle %0d", phase, cycle);
  endtask

  `include "tb_random.svh"
  `include "tb_sweep.svh"
  `include "tb_ang_abort.svh"
  `include "tb_ring4k.svh"
  `include "tb_cm.svh"
  `include "tb_cm_stress.svh"
  `include "tb_cm_close.svh"
  `include "tb_dar.svh"
  `include "tb_dar_err.svh"
  `include "tb_bfp.svh"

  // ===========================================================================
  // Register checks
  // ===========================================================================

  task automatic register_checks();
    logic [31:0] value;
    apb_expect(RegId, IdValue, "ID");
    apb_read(RegVersion, value);
    if (value[31:16] !== VersionMajor) fail($sformatf("VERSION %08h, major not 1", value));
    apb_expect(RegStatus, 32'd0, "STATUS after reset");
    apb_expect(RegJobCount, 32'd0, "JOB_COUNT after reset");
    apb_expect(RegErrInfo, 32'd0, "ERR_INFO after reset");
    apb_expect(RegIrqStatus, 32'd0, "IRQ_STATUS after reset");

    // unmapped offsets
    apb_read(12'h050, value, 1'b1);
    if (value !== 32'd0) fail("unmapped 050 does not read 0");
    apb_read(12'h054, value, 1'b1);
    apb_read(12'hFFC, value, 1'b1);
    apb_write(12'h054, 32'hFFFF_FFFF, 1'b1);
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

  // DESC_SIZE after reset and VERSION
  task automatic desc_size_checks();
    apb_expect(RegVersion, VersionValue, "VERSION");
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after reset");
    apb_write(RegDescSize, 32'd192);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after a write of 192");
    apb_write(RegDescSize, 32'd0);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after a write of 0");
    apb_write(RegDescSize, DescSizeLarge);
    apb_expect(RegDescSize, DescSizeLarge, "DESC_SIZE after a write of 256");
    apb_write(RegDescSize, 32'd512);
    apb_expect(RegDescSize, DescSizeLarge, "DESC_SIZE after a write of 512");

    // the ring indices stay
    apb_write(RegRingSize, 32'd8);
    apb_write(RegProdIdx, 32'd5);
    apb_write(RegDescSize, DescSizeSmall);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE back to 128");
    apb_expect(RegProdIdx, 32'd5, "PROD_IDX after a DESC_SIZE write");
    apb_expect(RegConsIdx, 32'd0, "CONS_IDX after a DESC_SIZE write");
    apb_expect(RegRingSize, 32'd8, "RING_SIZE after a DESC_SIZE write");

    // ignored while ENABLE is set, with no descriptor pending
    apb_write(RegRingSize, 32'd16);
    apb_write(RegCtrl, CtrlEnable);
    apb_write(RegDescSize, DescSizeLarge);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE written while ENABLE");
    apb_write(RegCtrl, 32'd0);
    apb_expect(RegStatus, 32'd0, "STATUS after the DESC_SIZE checks");
    desc_size_now = DescSizeSmall;
  endtask

  // DESC_SIZE written while a descriptor runs is ignored. ENABLE is cleared
  // first, so BUSY seen after the write was also set during it.
  task automatic desc_size_busy(input int phase);
    logic [31:0] status;
    logic [31:0] value;
    apb_write(RegCtrl, 32'd0);
    apb_write(RegDescSize, desc_size_now ^ 32'h180);
    apb_read(RegStatus, status);
    apb_read(RegDescSize, value);
    if (status[0] && value !== desc_size_now)
      fail($sformatf("DESC_SIZE written while BUSY reads %0d, expected %0d", value, desc_size_now));
    if (!status[0]) begin
      $display("NOTE: phase %0d was no longer BUSY at the DESC_SIZE write", phase);
      apb_write(RegDescSize, desc_size_now);
    end
    apb_write(RegCtrl, CtrlEnable);
  endtask

  // Gather reads accepted, for a reset in the range pass of an angle job
  longint unsigned gather_ars;

  always @(posedge clk) begin
    if (!rst_n) gather_ars <= 0;
    else if (arvalid && arready && eu_dpi_knob("reset_gathers") != 0 &&
             eu_dpi_classify(longint'(araddr), 0) % 16 == AccGather)
      gather_ars <= gather_ars + 1;
  end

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

    psel       = 1'b0;
    penable    = 1'b0;
    rst_n      = 1'b0;
    hold_ar    = 1'b0;
    hold_b     = 1'b0;
    hold_aw    = 1'b0;
    hold_w     = 1'b0;
    monitor_on = 1'b0;
    trace_on   = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test)) $fatal(1, "no +TEST=<case>");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // Validation limits of the reduced build. The gate-level build has no
    // eu_pkg, so the model keeps the full-size limits there.
`ifdef EU_REDUCED
    eu_dpi_limits(eu_pkg::FftLog2Max, eu_pkg::RefMax);
    $display("reduced build: FFT_LOG2 up to %0d, P up to %0d", eu_pkg::FftLog2Max, eu_pkg::RefMax);
`endif
    if (eu_dpi_build(test, seed) != 0) $fatal(1, "unknown case %s", test);
    phases     = eu_dpi_phases();
    budget     = longint'(eu_dpi_knob("budget"));
    rd_lat_min = int'(eu_dpi_knob("rd_lat_min"));
    rd_lat_max = int'(eu_dpi_knob("rd_lat_max"));
    wr_lat_min = int'(eu_dpi_knob("wr_lat_min"));
    wr_lat_max = int'(eu_dpi_knob("wr_lat_max"));
    stall_pct  = int'(eu_dpi_knob("stall_pct"));
    port_on    = eu_dpi_knob("port_log") != 0;
    cm_watch   = eu_dpi_knob("reset_cm_writes") != 0;
    cms_on     = eu_dpi_knob("cms_on") != 0;
    hold_min   = int'(eu_dpi_knob("hold_min"));
    hold_max   = int'(eu_dpi_knob("hold_max"));
    open_min   = int'(eu_dpi_knob("open_min"));
    open_max   = int'(eu_dpi_knob("open_max"));
    hold_mask  = 3'(eu_dpi_knob("hold_mask"));
    $display(
        "test %s seed %0d: %0d phases, budget %0d cycles, read latency %0d to %0d, stalls %0d%%",
        test, seed, phases, budget, rd_lat_min, rd_lat_max, stall_pct);

    desc_size_now = DescSizeSmall;
    reset_block(8);
    if (eu_dpi_knob("apb_checks") != 0) register_checks();
    if (eu_dpi_knob("desc_checks") != 0) desc_size_checks();

    for (int phase = 0; phase < phases; phase++) begin
      // A fresh clock edge for the first APB access of the phase (see run_steps)
      @(posedge clk);
      if (eu_dpi_knob("engine_steps") != 0) begin
        run_ang_engine(phase);
        continue;
      end
      if (eu_dpi_knob("sweep") != 0) begin
        run_sweep(phase);
        continue;
      end
      if (eu_dpi_knob("step") != 0) begin
        run_steps(phase);
        continue;
      end
      if (eu_dpi_knob("random") != 0) begin
        run_random(phase);
        continue;
      end
      if (eu_dpi_knob("ring4k") != 0) begin
        run_ring4k(phase);
        continue;
      end
      if (eu_dpi_knob("cm_close") != 0) begin
        run_cm_close(phase);
        continue;
      end
      start_ring(phase);
      if (eu_dpi_knob("desc_busy") != 0) desc_size_busy(phase);

      // Reset in the range pass of an angle job, with gathers and angles in
      // flight. DESC_SIZE returns to 128 and is written again for the rerun.
      if (phase == 0 && eu_dpi_knob("reset_gathers") != 0) begin
        wait (gather_ars >= longint'(eu_dpi_knob("reset_gathers")));
        repeat (int'(eu_dpi_knob("reset_delay"))) @(posedge clk);
        $display("reset at cycle %0d after %0d gather reads, with %0d writes and %0d reads outstanding",
                 cycle, gather_ars, u_mem.wr_outstanding, u_mem.rd_outstanding);
        @(posedge clk);
        eu_dpi_note(phase, 0, NoteReset);
        reset_block(4);
        apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after reset");
        continue;
      end

      if (phase == 0 && eu_dpi_knob("reset_cm_writes") != 0) begin
        cm_reset_mid(phase);
        continue;
      end

      if (phase == 0 && eu_dpi_knob("reset_dar_reads") != 0) begin
        dar_reset_mid(phase);
        continue;
      end

      if (phase == 0 && eu_dpi_knob("reset_dc_writes") != 0) begin
        bfp_reset_mid(phase);
        continue;
      end

      if (phase == 0 && eu_dpi_knob("cms_abort") != 0) cm_stall_abort(phase);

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

    if (cms_on) cm_stress_summary();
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
      // One Doppler-only job of 256 bins x 256 chirps x 192 channels per
      // instance, at the FFT input rate just measured
      if (rate > 0.0) begin
        automatic real full = 256.0 * 256.0 * 192.0 / 2.0;
        $display(
            "FRAME: 1024 x 256 x 192 frame as four Doppler-only 256-bin jobs: %.2f M cycles per instance at the full rate, %.2f M at the measured rate %.3f, %.2f ms at 425 MHz",
            full / 1.0e6, full / rate / 1.0e6, rate, full / rate / 425.0e3);
      end else begin
        fail("no FFT input rate for the frame-time estimate");
      end
      if (samples !== 32'(eu_dpi_knob("perf_samples")))
        fail($sformatf("PERF_SAMPLES %0d, expected %0d", samples, eu_dpi_knob("perf_samples")));
      if (eu_dpi_knob("perf") == 1 && rate < 0.9)
        fail($sformatf("FFT input rate %.3f below 0.90", rate));
    end

    if (eu_dpi_knob("bfp_bytes") != 0) bfp_bytes_check();

    // Window-table load, first address to last data beat
    if (eu_dpi_knob("win_limit") != 0) begin
      for (int n = 0; n < eu_dpi_ring_count(0); n++) begin
        automatic longint unsigned span = win_last_r[n] - win_first_ar[n] + 1;
        if (ar_seen[n][AccWin] == 0 || r_done[n][AccWin] != ar_seen[n][AccWin]) begin
          fail($sformatf("descriptor %0d: window table not read in full", n));
          continue;
        end
        $display("WINDOW: descriptor %0d: %0d bursts, %0d cycles from the first address to the last data beat, limit %0d, read latency %0d",
                 n, ar_seen[n][AccWin], span, eu_dpi_knob("win_limit"), rd_lat_min);
        if (span > longint'(eu_dpi_knob("win_limit")))
          fail($sformatf("window load of descriptor %0d takes %0d cycles, limit %0d", n, span,
                         eu_dpi_knob("win_limit")));
      end
    end

    // One instance's quarter of the frame; four instances run side by side
    if (eu_dpi_knob("frame_ms_x100") != 0) begin
      logic [31:0] samples;
      logic [31:0] span;
      logic [31:0] stall;
      logic [31:0] job;
      real         ms;
      real         limit;
      apb_read(RegPerfSamples, samples);
      apb_read(RegPerfSpan, span);
      apb_read(RegPerfStall, stall);
      apb_read(RegPerfJob, job);
      ms    = real'(job) / 425.0e3;
      limit = real'(eu_dpi_knob("frame_ms_x100")) / 100.0;
      $display("FRAME: job of 256 x 256 x 192, both passes: %0d cycles (samples %0d, span %0d, stall %0d), FFT input rate %.3f",
               job, samples, span, stall, real'(samples) / (2.0 * real'(span)));
      $display("FRAME: four instances finish the 1024 x 256 x 192 frame in %.2f ms at 425 MHz, limit %.1f ms",
               ms, limit);
      if (samples !== 32'(eu_dpi_knob("perf_samples")))
        fail($sformatf("PERF_SAMPLES %0d, expected %0d", samples, eu_dpi_knob("perf_samples")));
      if (ms > limit) fail($sformatf("frame time %.2f ms over %.1f ms", ms, limit));
    end

    $display(
        "AXI: %0d read bursts (peak %0d outstanding), %0d write bursts (peak %0d), %0d and %0d error responses",
        u_mem.rd_bursts, u_mem.rd_peak, u_mem.wr_bursts, u_mem.wr_peak, u_mem.rd_errors,
        u_mem.wr_errors);
    $display("test %s seed %0d finished at cycle %0d with %0d errors", test, seed, cycle, errors);
    // A failing test ends with $finish rather than $fatal, so that its
    // coverage data is still written for make coverage
    if (errors != 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
