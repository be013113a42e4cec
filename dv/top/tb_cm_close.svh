// =============================================================================
// tb_cm_close.svh : map errors and aborts by beat, Doppler-pass drain
// =============================================================================

// Included inside tb_top, whose APB driver, bus monitor and holds it uses.

  import "DPI-C" function int eu_cmc_step(input int index);
  import "DPI-C" function longint eu_cmc_arg(
    input int index,
    input int which
  );
  import "DPI-C" function void eu_cmc_arm(input int index);
  import "DPI-C" function void eu_cmc_landed(
    input int     index,
    input longint rd_beats,
    input longint wr_beats
  );
  import "DPI-C" function int eu_cmc_completion(input int index);
  import "DPI-C" function void eu_cmc_hold(
    input int     index,
    input longint dc_from,
    input longint dc_to,
    input longint reads,
    input longint waited
  );

  // Steps and arguments, as in eu_case_cm_close.c
  localparam int CmcClean = 0;
  localparam int CmcErrRd = 1;
  localparam int CmcErrWr = 2;
  localparam int CmcErrPm = 3;
  localparam int CmcAbortStart = 4;
  localparam int CmcAbortRd = 5;
  localparam int CmcAbortWr = 6;
  localparam int CmcAbortLastB = 7;
  localparam int CmcHold = 8;

  localparam int CmcArgRdBeats = 0;
  localparam int CmcArgWrBeats = 1;
  localparam int CmcArgDcBeats = 2;
  localparam int CmcArgLead = 3;
  localparam int CmcArgMask = 4;
  localparam int CmcArgCycles = 5;

  typedef struct {
    int where;
    int beats;
  } cmc_burst_t;

  bit              cmc_on;
  int              cmc_job;
  int              cmc_irq_job;
  longint unsigned cmc_rd_beats    [MaxJobs];
  longint unsigned cmc_wr_beats    [MaxJobs];
  longint unsigned cmc_wr_aw_beats [MaxJobs];
  longint unsigned cmc_dc_beats    [MaxJobs];
  int unsigned     cmc_doppler_open[MaxJobs];
  longint          cmc_cpl_aw      [MaxJobs];
  longint          cmc_cpl_b       [MaxJobs];
  longint          cmc_range_ar    [MaxJobs];
  bit              cmc_irq_early;

  initial begin
    cmc_on        = 1'b0;
    cmc_job       = -1;
    cmc_irq_job   = -1;
    cmc_irq_early = 1'b0;
    foreach (cmc_rd_beats[i]) begin
      cmc_rd_beats[i]     = 0;
      cmc_wr_beats[i]     = 0;
      cmc_wr_aw_beats[i]  = 0;
      cmc_dc_beats[i]     = 0;
      cmc_doppler_open[i] = 0;
      cmc_cpl_aw[i]       = -1;
      cmc_cpl_b[i]        = -1;
      cmc_range_ar[i]     = -1;
    end
  end

  function automatic bit cmc_range_read(int tag);
    return tag == AccPmRd || tag == AccCmRd || tag == AccGather || tag == AccTbl;
  endfunction

  // ===========================================================================
  // Bus events of every descriptor
  // ===========================================================================

  // Bursts in flight, oldest first
  cmc_burst_t      cmc_ar      [$];
  cmc_burst_t      cmc_w       [$];
  cmc_burst_t      cmc_b       [$];
  int unsigned     cmc_r_beat;
  int unsigned     cmc_w_beat;
  longint unsigned cmc_w_ahead;

  // Map beats are counted per job, W beats matched with their addresses in
  // order. An abort lands at its APB handshake, an error at its response.
  always @(posedge clk) begin
    if (!rst_n) begin
      cmc_ar.delete();
      cmc_w.delete();
      cmc_b.delete();
      cmc_r_beat  = 0;
      cmc_w_beat  = 0;
      cmc_w_ahead = 0;
    end else if (cmc_on) begin
      if (cmc_irq_job >= 0 && irq && cmc_cpl_b[cmc_irq_job] < 0 && !cmc_irq_early) begin
        cmc_irq_early = 1'b1;
        fail($sformatf("descriptor %0d: irq_o high before its completion response", cmc_irq_job));
      end

      if (psel && penable && pready && pwrite && paddr == RegCtrl && pwdata[1] && cmc_job >= 0)
        eu_cmc_landed(cmc_job, longint'(cmc_rd_beats[cmc_job]), longint'(cmc_wr_beats[cmc_job]));

      // Read addresses. The range pass reads only once the Doppler pass is
      // written and answered.
      if (arvalid && arready) begin
        automatic int where = eu_dpi_classify(longint'(araddr), 0);
        cmc_ar.push_back('{where, int'(arlen) + 1});
        if (where >= 0 && where / 16 < MaxJobs && cmc_range_read(where % 16)) begin
          automatic int n = where / 16;
          automatic bit doppler = eu_cmc_arg(n, CmcArgDcBeats) != 0;
          automatic bit written = eu_dpi_doppler_written(0, n) != 0;
          if (cmc_range_ar[n] < 0) cmc_range_ar[n] = longint'(cycle);
          if (cmc_doppler_open[n] != 0 || (doppler && !written))
            fail($sformatf(
                 "descriptor %0d: range-pass read %010h (buffer %0d) with %0d Doppler-pass writes unanswered, Doppler pass written %0d",
                 n,
                 araddr,
                 where % 16,
                 cmc_doppler_open[n],
                 written
                 ));
        end
      end

      // Read data
      if (rvalid && rready && cmc_ar.size() != 0) begin
        automatic cmc_burst_t b = cmc_ar[0];
        if (b.where >= 0 && b.where / 16 < MaxJobs) begin
          automatic int n = b.where / 16;
          if (rresp[1]) eu_cmc_landed(n, longint'(cmc_rd_beats[n]), longint'(cmc_wr_beats[n]));
          if (b.where % 16 == AccCmRd) cmc_rd_beats[n]++;
        end
        cmc_r_beat++;
        if (cmc_r_beat == b.beats) begin
          void'(cmc_ar.pop_front());
          cmc_r_beat = 0;
        end
      end

      // Write addresses. Nothing of a job is written after its completion
      // address, and that address comes only with every other write answered.
      if (awvalid && awready) begin
        automatic int where = eu_dpi_classify(longint'(awaddr), 1);
        automatic cmc_burst_t b = '{where, int'(awlen) + 1};
        cmc_w.push_back(b);
        cmc_b.push_back(b);
        if (where >= 0 && where / 16 < MaxJobs) begin
          automatic int n = where / 16;
          automatic int tag = where % 16;
          if (tag == AccCpl) begin
            cmc_cpl_aw[n] = longint'(cycle);
            if (eu_cmc_completion(n) != 0)
              fail($sformatf("descriptor %0d: outputs incomplete at its completion address", n));
          end else begin
            if (cmc_cpl_aw[n] >= 0)
              fail($sformatf(
                   "descriptor %0d: write %010h (buffer %0d) after its completion address",
                   n,
                   awaddr,
                   tag
                   ));
            if (tag == AccDc) cmc_dc_beats[n] += longint'(b.beats);
            if (tag == AccDc || tag == AccPmWr) cmc_doppler_open[n]++;
            if (tag == AccCmWr) cmc_wr_aw_beats[n] += longint'(b.beats);
          end
        end
      end

      // Write data
      if (wvalid && wready) cmc_w_ahead++;
      while (cmc_w.size() != 0 && cmc_w_ahead != 0) begin
        automatic cmc_burst_t b = cmc_w[0];
        cmc_w_ahead--;
        if (b.where >= 0 && b.where / 16 < MaxJobs && b.where % 16 == AccCmWr)
          cmc_wr_beats[b.where/16]++;
        cmc_w_beat++;
        if (cmc_w_beat == b.beats) begin
          void'(cmc_w.pop_front());
          cmc_w_beat = 0;
        end
      end

      // Write responses
      if (bvalid && bready && cmc_b.size() != 0) begin
        automatic cmc_burst_t b = cmc_b.pop_front();
        if (b.where >= 0 && b.where / 16 < MaxJobs) begin
          automatic int n = b.where / 16;
          automatic int tag = b.where % 16;
          if (bresp[1] && tag != AccCpl)
            eu_cmc_landed(n, longint'(cmc_rd_beats[n]), longint'(cmc_wr_beats[n]));
          if (tag == AccCpl) cmc_cpl_b[n] = longint'(cycle);
          if ((tag == AccDc || tag == AccPmWr) && cmc_doppler_open[n] != 0) cmc_doppler_open[n]--;
        end
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  task automatic cmc_abort(input int phase, input int n, input string where);
    if (completion_issued(n)) begin
      missed(n, where);
      return;
    end
    abort_now(n, where, 1'b1);
    eu_dpi_note(phase, n, NoteAbort);
  endtask

  // Hold the write channels of the mask once the job's Doppler-cube
  // addresses have come within the lead of their total
  task automatic cmc_hold(input int n);
    longint unsigned       total = longint'(eu_cmc_arg(n, CmcArgDcBeats));
    longint unsigned       lead = longint'(eu_cmc_arg(n, CmcArgLead));
    int                    cycles = int'(eu_cmc_arg(n, CmcArgCycles));
    logic            [2:0] mask = 3'(eu_cmc_arg(n, CmcArgMask));
    longint unsigned       target = total > lead ? total - lead : 0;
    longint unsigned       from;
    longint unsigned       reads;
    longint unsigned       waited = 0;
    while (cmc_dc_beats[n] < target && !completion_issued(n)) @(posedge clk);
    if (completion_issued(n)) begin
      missed(n, "around the last Doppler-cube writes");
      return;
    end
    from  = cmc_dc_beats[n];
    reads = u_mem.rd_bursts;
    @(negedge clk);
    hold_aw = mask[0];
    hold_w  = mask[1];
    hold_b  = mask[2];
    repeat (cycles) begin
      @(posedge clk);
      if ((mask[0] && awvalid && !awready) || (mask[1] && wvalid && !wready) ||
          (mask[2] && u_mem.wr_outstanding != 0))
        waited++;
    end
    @(negedge clk);
    hold_aw = 1'b0;
    hold_w  = 1'b0;
    hold_b  = 1'b0;
    eu_cmc_hold(n, longint'(from), longint'(cmc_dc_beats[n]), longint'(u_mem.rd_bursts - reads),
                longint'(waited));
  endtask

  task automatic cmc_place(input int phase, input int n, input int kind, input int index);
    longint unsigned total = longint'(eu_cmc_arg(n, CmcArgWrBeats));
    int              waited = 0;
    case (kind)
      CmcAbortStart: begin
        while (cmc_range_ar[n] < 0 && !completion_issued(n)) @(posedge clk);
        cmc_abort(phase, n, "at the first range-pass read address");
      end
      CmcAbortRd: begin
        while (cmc_rd_beats[n] < longint'(index) && !completion_issued(n)) @(posedge clk);
        cmc_abort(phase, n, $sformatf("at map read beat %0d", index));
      end
      CmcAbortWr: begin
        while (cmc_wr_beats[n] < longint'(index) && !completion_issued(n)) @(posedge clk);
        cmc_abort(phase, n, $sformatf("at map write beat %0d", index));
      end

      // Responses are held from the last map write address on, so the abort
      // finds that write unanswered
      CmcAbortLastB: begin
        while (cmc_wr_aw_beats[n] < total && !completion_issued(n)) @(posedge clk);
        @(negedge clk);
        hold_b = 1'b1;
        while (cmc_wr_beats[n] < total && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        repeat (20) @(posedge clk);
        if (b_done[n][AccCmWr] >= aw_seen[n][AccCmWr])
          fail($sformatf("descriptor %0d: no map write unanswered under the held responses", n));
        cmc_abort(phase, n, "with the last map write response held");
        repeat (200) @(posedge clk);
        @(negedge clk);
        hold_b = 1'b0;
      end
      CmcHold: cmc_hold(n);
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Ring run
  // ===========================================================================

  // One descriptor at a time. In the drain ring IRQ_STATUS is cleared before
  // each descriptor, so irq_o shows each completion and the last one stays.
  task automatic run_cm_close(input int phase);
    int size = eu_dpi_ring_size(phase);
    int count = eu_dpi_ring_count(phase);
    bit drain = eu_dpi_knob("cm_close") == 2;
    monitor_on = 1'b1;
    cmc_on     = 1'b1;
    setup_ring(phase);
    for (int n = 0; n < count; n++) begin
      automatic int step = eu_cmc_step(n);
      automatic longint unsigned started;
      @(posedge clk);
      if (drain) begin
        apb_write(RegIrqStatus, IrqAll);
        @(posedge clk);
        repeat (2) @(posedge clk);
        if (irq !== 1'b0) fail($sformatf("descriptor %0d: irq_o high after IRQ_STATUS cleared", n));
        cmc_irq_job = n;
      end
      cmc_job = n;
      eu_cmc_arm(n);
      apb_write(RegProdIdx, 32'((n + 1) % size));
      cmc_place(phase, n, step >> 16, step & 32'hFFFF);

      started = cycle;
      while (cmc_cpl_b[n] < 0 && cycle - started < StepLimit) @(posedge clk);
      if (cmc_cpl_b[n] < 0) begin
        fail($sformatf("descriptor %0d did not complete in %0d cycles", n, StepLimit));
        break;
      end
      if (drain) begin
        automatic int waited = 0;
        while (irq !== 1'b1 && waited < 50) begin
          @(posedge clk);
          waited++;
        end
        if (irq !== 1'b1)
          fail($sformatf("descriptor %0d: irq_o low 50 cycles after its completion response", n));
      end
      repeat (4) @(posedge clk);
      apb_expect(RegConsIdx, 32'((n + 1) % size), "CONS_IDX after a descriptor");
      apb_expect(RegStatus, 32'd0, "STATUS after a descriptor");
      if (hold_ar || hold_b || hold_aw || hold_w) fail("bus holds left on");
    end
    cmc_irq_job = -1;
    cmc_job     = -1;
    $display("phase %0d: ring of single descriptors done at cycle %0d", phase, cycle);
  endtask
