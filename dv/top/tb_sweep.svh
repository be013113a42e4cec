// =============================================================================
// tb_sweep.svh : aborts swept cycle by cycle over a small job
// =============================================================================

// Included inside tb_top, whose APB driver, bus monitor and ring tasks it uses.

  import "DPI-C" function int eu_sweep_step(input int index);
  import "DPI-C" function int eu_sweep_steps(input int kind);
  import "DPI-C" function void eu_sweep_event(
    input int     index,
    input int     kind,
    input longint at
  );
  import "DPI-C" function int eu_sweep_resolve();

  // Steps and events, as in eu_case_sweep.c
  localparam int SweepClean = 0;
  localparam int SweepFetch = 1;
  localparam int SweepMid = 2;
  localparam int SweepCpl = 3;
  localparam int SweepPass = 4;
  localparam int SweepErr = 5;
  localparam int SweepRange = 6;
  localparam int SweepEngine = 7;
  localparam int SweepCm = 8;
  localparam int SweepErrSingle = 2;

  localparam int EvSweepAbort = 0;
  localparam int EvSweepPrevCplB = 1;
  localparam int EvSweepFetch = 2;
  localparam int EvSweepFetchEnd = 3;
  localparam int EvSweepDoppler = 4;
  localparam int EvSweepLastB = 5;
  localparam int EvSweepCplIssue = 6;
  localparam int EvSweepReads = 7;
  localparam int EvSweepWrites = 8;
  localparam int EvSweepPrevB = 9;
  localparam int EvSweepEvents = 10;

  // Cycles before and after the completion write that its window reaches
  localparam int SweepCplReach = 12;
  localparam int SweepCplPast = 4;

  // ===========================================================================
  // Job events
  // ===========================================================================

  bit              sweep_on;
  longint          sweep_ev   [MaxJobs] [EvSweepEvents];
  longint          cpl_aw_at  [MaxJobs];
  longint          cpl_b_at   [MaxJobs];
  longint          rec_aw_at  [MaxJobs];
  longint          row_ar_at  [MaxJobs];
  int unsigned     rec_aw_count[MaxJobs];
  longint          rec_b_last [MaxJobs];
  longint          rec_b_prev [MaxJobs];
  int unsigned     rec_b_count[MaxJobs];
  int              sweep_rec_bursts;

  // Request rises and the rise of every accepted W beat, by beat number
  longint unsigned ar_rise;
  longint unsigned aw_rise;
  longint unsigned w_rise;
  bit              ar_wait;
  bit              aw_wait;
  bit              w_wait;
  longint unsigned w_start    [$];
  int              sweep_aw   [$];

  initial begin
    sweep_on         = 1'b0;
    sweep_rec_bursts = 0;
    ar_wait          = 1'b0;
    aw_wait          = 1'b0;
    w_wait           = 1'b0;
    foreach (cpl_aw_at[i]) begin
      cpl_aw_at[i]   = -1;
      cpl_b_at[i]    = -1;
      rec_aw_at[i]   = -1;
      row_ar_at[i]   = -1;
      rec_aw_count[i] = 0;
      rec_b_last[i]  = -1;
      rec_b_prev[i]  = -1;
      rec_b_count[i] = 0;
    end
    foreach (sweep_ev[i, j]) sweep_ev[i][j] = (j == EvSweepReads || j == EvSweepWrites) ? 0 : -1;
  end

  function automatic int unsigned sweep_pending(int n, int tag);
    int unsigned count = 0;
    foreach (sweep_aw[i]) if (sweep_aw[i] == n * 16 + tag) count++;
    return count;
  endfunction

  // A request is presented from its rise until its handshake. The completion
  // write is issued at the first rise of its address or of its first W beat,
  // which follows every earlier burst's beats.
  always @(posedge clk) begin
    if (rst_n && sweep_on) begin
      if (arvalid && !ar_wait) ar_rise = cycle;
      if (awvalid && !aw_wait) aw_rise = cycle;
      if (wvalid && !w_wait) w_rise = cycle;
      ar_wait = arvalid && !arready;
      aw_wait = awvalid && !awready;
      w_wait  = wvalid && !wready;

      if (arvalid && arready) begin
        automatic int where = eu_dpi_classify(longint'(araddr), 0);
        if (counted(where)) begin
          if (where % 16 == AccFetch && sweep_ev[where/16][EvSweepFetch] < 0)
            sweep_ev[where/16][EvSweepFetch] = longint'(ar_rise);
          if (where % 16 != AccFetch) sweep_ev[where/16][EvSweepReads]++;
          if (where % 16 == AccPmRd && row_ar_at[where/16] < 0) row_ar_at[where/16] = longint'(cycle);
        end
      end

      if (awvalid && awready) begin
        automatic int where = eu_dpi_classify(longint'(awaddr), 1);
        sweep_aw.push_back(where);
        if (counted(where) && where % 16 == AccCpl) begin
          automatic longint unsigned first = aw_beat_total;
          automatic longint unsigned issue = aw_rise;
          if (first < w_beat_total && w_start[first] < issue) issue = w_start[first];
          if (first == w_beat_total && wvalid && w_rise < issue) issue = w_rise;
          if (sweep_ev[where/16][EvSweepCplIssue] < 0)
            sweep_ev[where/16][EvSweepCplIssue] = longint'(issue);
          cpl_aw_at[where/16] = longint'(cycle);
        end else if (counted(where)) begin
          sweep_ev[where/16][EvSweepWrites]++;
          if (where % 16 == AccRec) begin
            rec_aw_at[where/16] = longint'(cycle);
            rec_aw_count[where/16]++;
          end
        end
      end
      if (wvalid && wready) w_start.push_back(w_rise);

      if (bvalid && bready && sweep_aw.size() != 0) begin
        automatic int where = sweep_aw.pop_front();
        automatic int n = where / 16;
        automatic int tag = where % 16;
        if (counted(where)) begin
          if (tag == AccCpl) begin
            cpl_b_at[n] = longint'(cycle);
            if (n + 1 < MaxJobs) sweep_ev[n+1][EvSweepPrevCplB] = longint'(cycle);
          end
          if ((tag == AccDc || tag == AccPmWr) && sweep_ev[n][EvSweepDoppler] < 0 &&
              eu_dpi_doppler_written(0, n) != 0 && sweep_pending(n, AccDc) == 0 &&
              sweep_pending(n, AccPmWr) == 0)
            sweep_ev[n][EvSweepDoppler] = longint'(cycle);
          if (tag == AccRec) begin
            rec_b_prev[n] = rec_b_last[n];
            rec_b_last[n] = longint'(cycle);
            rec_b_count[n]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  longint sweep_lo  [SweepCm+1];
  longint sweep_step[SweepCm+1];

  // ABORT write with its handshake in cycle target
  task automatic sweep_abort(input int n, input longint target, input string what);
    if (longint'(cycle) + 2 > target) begin
      fail($sformatf("descriptor %0d: ABORT %s for cycle %0d is due at cycle %0d already", n, what,
                     target, cycle));
      return;
    end
    while (longint'(cycle) + 2 < target) @(posedge clk);
    apb_write(RegCtrl, CtrlEnable | CtrlAbort);
    @(posedge clk);
    sweep_ev[n][EvSweepAbort] = longint'(abort_at);
    if (longint'(abort_at) != target)
      fail($sformatf("descriptor %0d: ABORT %s written at cycle %0d, planned %0d", n, what,
                     abort_at, target));
  endtask

  task automatic place_sweep(input int n);
    int step = eu_sweep_step(n);
    int kind = step >> 16;
    int index = step & 16'hFFFF;
    longint offset = sweep_lo[kind] + longint'(index) * sweep_step[kind];
    case (kind)
      SweepFetch: begin
        while (cpl_aw_at[n-1] < 0) @(posedge clk);
        sweep_abort(n, cpl_aw_at[n-1] + offset,
                    $sformatf("%0d cycles after the previous completion address", offset));
      end
      SweepMid, SweepPass, SweepRange, SweepCm: begin
        while (sweep_ev[n][EvSweepFetch] < 0) @(posedge clk);
        sweep_abort(n, sweep_ev[n][EvSweepFetch] + offset,
                    $sformatf("%0d cycles after the fetch address", offset));
      end
      SweepCpl: begin
        while (rec_aw_count[n] < sweep_rec_bursts && cpl_aw_at[n] < 0) @(posedge clk);
        if (rec_aw_count[n] < sweep_rec_bursts) begin
          missed(n, "after the last record address");
          return;
        end
        sweep_abort(n, rec_aw_at[n] + offset,
                    $sformatf("%0d cycles after the last record address", offset));
      end
      // One error held past its due cycle, then two errors let through one
      // at a time: the memory raises bvalid only on an edge without the hold
      SweepErr: begin
        if (index < SweepErrSingle) begin
          while (rec_aw_count[n] < sweep_rec_bursts && cpl_aw_at[n] < 0) @(posedge clk);
          if (index != 0 && cpl_aw_at[n] < 0) begin
            @(negedge clk);
            hold_b = 1'b1;
            repeat (wr_lat_min + 200) @(posedge clk);
            @(negedge clk);
            hold_b = 1'b0;
          end
        end else begin
          while (rec_aw_count[n] + 1 < sweep_rec_bursts && cpl_aw_at[n] < 0) @(posedge clk);
          @(negedge clk);
          hold_b = 1'b1;
          while (rec_aw_count[n] < sweep_rec_bursts && cpl_aw_at[n] < 0) @(posedge clk);
          repeat (wr_lat_min + 2) @(posedge clk);
          for (int k = 0; k < 2; k++) begin
            automatic int unsigned answered = rec_b_count[n];
            @(negedge clk);
            hold_b = 1'b0;
            @(negedge clk);
            hold_b = 1'b1;
            while (rec_b_count[n] == answered && cpl_aw_at[n] < 0) @(posedge clk);
            repeat (index - SweepErrSingle) @(posedge clk);
          end
          @(negedge clk);
          hold_b = 1'b0;
        end
      end
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Windows
  // ===========================================================================

  // Steps of one kind in the ring
  function automatic bit sweep_uses(input int kind);
    for (int n = 0; n < eu_dpi_ring_count(0); n++) if (eu_sweep_step(n) >> 16 == kind) return 1'b1;
    return 1'b0;
  endfunction

  // Offsets of each step from its anchor, from the clean run of descriptor
  // ref behind descriptor ref - 1
  function automatic void sweep_windows(input int ref_n);
    longint reach;
    longint hi;
    sweep_rec_bursts = int'(rec_aw_count[ref_n]);
    if (sweep_rec_bursts == 0 || rec_b_count[ref_n] != sweep_rec_bursts)
      fail($sformatf("reference descriptor %0d wrote %0d record bursts and had %0d answered", ref_n,
                     sweep_rec_bursts, rec_b_count[ref_n]));
    $display("sweep reference %0d: fetch address %0d, first window address %0d, last record address %0d and response %0d, completion issued %0d, address %0d, response %0d",
             ref_n, sweep_ev[ref_n][EvSweepFetch], win_first_ar[ref_n], rec_aw_at[ref_n],
             rec_b_last[ref_n], sweep_ev[ref_n][EvSweepCplIssue], cpl_aw_at[ref_n],
             cpl_b_at[ref_n]);
    if (ref_n == 0) return;

    // from before the previous completion response to past the window load
    sweep_lo[SweepFetch]   = cpl_b_at[ref_n-1] - cpl_aw_at[ref_n-1] - 3;
    sweep_step[SweepFetch] = 1;
    hi = longint'(win_first_ar[ref_n]) - cpl_aw_at[ref_n-1] + 3;
    $display("sweep fetch window: %0d to %0d cycles after the previous completion address",
             sweep_lo[SweepFetch], hi);
    if (sweep_uses(SweepFetch) &&
        (sweep_lo[SweepFetch] < 3 || hi - sweep_lo[SweepFetch] + 1 > eu_sweep_steps(SweepFetch)))
      fail($sformatf("fetch window of %0d cycles from %0d does not fit %0d steps",
                     hi - sweep_lo[SweepFetch] + 1, sweep_lo[SweepFetch],
                     eu_sweep_steps(SweepFetch)));

    // from the window load to the last record address, evenly
    sweep_lo[SweepMid]   = longint'(win_first_ar[ref_n]) - sweep_ev[ref_n][EvSweepFetch] + 1;
    hi                   = rec_aw_at[ref_n] - sweep_ev[ref_n][EvSweepFetch];
    sweep_step[SweepMid] = (hi - sweep_lo[SweepMid]) / eu_sweep_steps(SweepMid);
    $display("sweep middle: from %0d cycles after the fetch address in steps of %0d",
             sweep_lo[SweepMid], sweep_step[SweepMid]);
    if (sweep_uses(SweepMid) && sweep_step[SweepMid] < 1) fail("no room for the middle steps");

    // from before the last Doppler-pass response to past the first row read
    sweep_lo[SweepPass]   = sweep_ev[ref_n][EvSweepDoppler] - 12 - sweep_ev[ref_n][EvSweepFetch];
    sweep_step[SweepPass] = 1;
    hi = row_ar_at[ref_n] + 3 - sweep_ev[ref_n][EvSweepFetch];
    $display("sweep pass window: %0d to %0d cycles after the fetch address", sweep_lo[SweepPass], hi);
    if (sweep_uses(SweepPass) && (sweep_ev[ref_n][EvSweepDoppler] < 0 || row_ar_at[ref_n] < 0 ||
                                  hi - sweep_lo[SweepPass] + 1 > eu_sweep_steps(SweepPass)))
      fail($sformatf("pass window of %0d cycles from %0d does not fit %0d steps",
                     hi - sweep_lo[SweepPass] + 1, sweep_lo[SweepPass], eu_sweep_steps(SweepPass)));

    // from the first row read to the last record address, evenly
    sweep_lo[SweepRange]   = row_ar_at[ref_n] - 4 - sweep_ev[ref_n][EvSweepFetch];
    hi                     = rec_aw_at[ref_n] - sweep_ev[ref_n][EvSweepFetch];
    sweep_step[SweepRange] = (hi - sweep_lo[SweepRange]) / eu_sweep_steps(SweepRange);
    $display("sweep range pass: from %0d cycles after the fetch address in steps of %0d",
             sweep_lo[SweepRange], sweep_step[SweepRange]);
    if (sweep_uses(SweepRange) && (row_ar_at[ref_n] < 0 || sweep_step[SweepRange] < 1))
      fail("no room for the range-pass steps");

    // every cycle from before the first row read to past the completion write
    sweep_lo[SweepCm]   = row_ar_at[ref_n] - 4 - sweep_ev[ref_n][EvSweepFetch];
    sweep_step[SweepCm] = 1;
    hi = sweep_ev[ref_n][EvSweepCplIssue] + SweepCplPast - sweep_ev[ref_n][EvSweepFetch];
    $display("sweep map: %0d to %0d cycles after the fetch address, %0d steps", sweep_lo[SweepCm],
             hi, eu_sweep_steps(SweepCm));
    if (sweep_uses(SweepCm) && (row_ar_at[ref_n] < 0 || sweep_ev[ref_n][EvSweepCplIssue] < 0 ||
                                hi - sweep_lo[SweepCm] + 1 > eu_sweep_steps(SweepCm)))
      fail($sformatf("map window of %0d cycles from %0d does not fit %0d steps",
                     hi - sweep_lo[SweepCm] + 1, sweep_lo[SweepCm], eu_sweep_steps(SweepCm)));

    // from before the last record response and the completion to past its address
    reach = sweep_ev[ref_n][EvSweepCplIssue] - SweepCplReach;
    if (rec_b_last[ref_n] < reach) reach = rec_b_last[ref_n];
    sweep_lo[SweepCpl]   = reach - 3 - rec_aw_at[ref_n];
    sweep_step[SweepCpl] = 1;
    if (sweep_lo[SweepCpl] < 3) sweep_lo[SweepCpl] = 3;
    hi = sweep_ev[ref_n][EvSweepCplIssue] + SweepCplPast - rec_aw_at[ref_n];
    $display("sweep completion window: %0d to %0d cycles after the last record address",
             sweep_lo[SweepCpl], hi);
    if (sweep_uses(SweepCpl) && (hi - sweep_lo[SweepCpl] + 1 > eu_sweep_steps(SweepCpl) ||
                                 rec_aw_at[ref_n] + sweep_lo[SweepCpl] > rec_b_last[ref_n]))
      fail($sformatf("completion window of %0d cycles from %0d does not fit %0d steps",
                     hi - sweep_lo[SweepCpl] + 1, sweep_lo[SweepCpl], eu_sweep_steps(SweepCpl)));
  endfunction

  // ===========================================================================
  // Ring run
  // ===========================================================================

  // Each swept descriptor is released together with the clean one before it.
  // Nothing reads the APB while a job runs, so the ABORT write is the only
  // access near the cycles it is aimed at.
  task automatic run_sweep(input int phase);
    int size = eu_dpi_ring_size(phase);
    int count = eu_dpi_ring_count(phase);
    int n = 0;
    int failures;
    monitor_on = 1'b1;
    sweep_on   = 1'b1;
    foreach (sweep_lo[i]) begin
      sweep_lo[i]   = 0;
      sweep_step[i] = 0;
    end
    setup_ring(phase);
    while (n < count) begin
      automatic int kind = eu_sweep_step(n) >> 16;
      automatic int next = (n + 1 < count) ? eu_sweep_step(n + 1) >> 16 : -1;
      automatic int last = n;
      automatic longint unsigned started;
      if (kind == SweepClean && (next == SweepFetch || next == SweepMid || next == SweepCpl ||
                                 next == SweepPass || next == SweepRange || next == SweepCm ||
                                 (n == 0 && next == SweepClean)))
        last = n + 1;
      @(posedge clk);
      apb_write(RegProdIdx, 32'((last + 1) % size));
      place_sweep(last);

      started = cycle;
      while (cpl_b_at[last] < 0 && cycle - started < StepLimit) @(posedge clk);
      if (cpl_b_at[last] < 0) begin
        fail($sformatf("descriptor %0d did not complete in %0d cycles", last, StepLimit));
        break;
      end
      repeat (4) @(posedge clk);
      apb_expect(RegConsIdx, 32'((last + 1) % size), "CONS_IDX after a sweep step");
      apb_expect(RegStatus, 32'd0, "STATUS after a sweep step");
      if (n == 0) sweep_windows(last);
      n = last + 1;
    end
    if (hold_b) fail("bus holds left on");

    for (int i = 0; i < count; i++) begin
      if (rec_b_count[i] == sweep_rec_bursts) begin
        sweep_ev[i][EvSweepLastB] = rec_b_last[i];
        sweep_ev[i][EvSweepPrevB] = rec_b_prev[i];
      end
      sweep_ev[i][EvSweepFetchEnd] = fetch_rlast_cycle[i] == 0 ? -1 : longint'(fetch_rlast_cycle[i]);
      for (int kind = 0; kind < EvSweepEvents; kind++) eu_sweep_event(i, kind, sweep_ev[i][kind]);
    end
    failures = eu_sweep_resolve();
    if (failures != 0) fail($sformatf("%0d swept aborts with an outcome the timing forbids", failures));
    sweep_on = 1'b0;
    $display("phase %0d: sweep ring done at cycle %0d", phase, cycle);
  endtask
