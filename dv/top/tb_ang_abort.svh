// =============================================================================
// tb_ang_abort.svh : aborts in every cycle of an angle engine run
// =============================================================================

// Included inside tb_top after tb_sweep.svh, whose bus events, ABORT write,
// ring run and judgement it uses.

  // No ABORT lands earlier than this many cycles after the record address
  // that anchors it, the earliest an APB write can follow a bus event
  localparam int EngineLead = 3;
  // Cycles past the address of the swept record that the window reaches
  localparam int EnginePast = 2;
  localparam int EngineRecords = 32;

  // ===========================================================================
  // Record addresses and gathers
  // ===========================================================================

  longint      eng_rec_aw     [MaxJobs] [EngineRecords];
  int unsigned eng_rec_gathers[MaxJobs] [EngineRecords];
  int unsigned eng_rec_count  [MaxJobs];

  initial begin
    foreach (eng_rec_count[i]) eng_rec_count[i] = 0;
    foreach (eng_rec_aw[i, j]) begin
      eng_rec_aw[i][j]      = -1;
      eng_rec_gathers[i][j] = 0;
    end
  end

  // Each record address with the gather reads of its job answered by then
  always @(posedge clk) begin
    if (rst_n && sweep_on && awvalid && awready) begin
      automatic int where = eu_dpi_classify(longint'(awaddr), 1);
      if (counted(where) && where % 16 == AccRec && eng_rec_count[where/16] < EngineRecords) begin
        eng_rec_aw[where/16][eng_rec_count[where/16]]      = longint'(cycle);
        eng_rec_gathers[where/16][eng_rec_count[where/16]] = r_done[where/16][AccGather];
        eng_rec_count[where/16]++;
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  // The engine takes a record once its gather is in and the record before it
  // has been issued. When the gathers run ahead, the engine run of record m
  // therefore spans the cycles between the addresses of records m - 1 and m.
  // The sweep covers the last cycles of that run, which hold the elevation
  // transform, the choice of v* and the result, up to just past the address
  // of record m. Its first step is this many cycles after record m - 1.
  longint engine_first;

  task automatic engine_window(input int ref_n, input int record, input int steps);
    longint span;
    engine_first = EngineLead;
    if (eng_rec_count[ref_n] <= record) begin
      fail($sformatf("reference descriptor %0d wrote %0d records, the sweep needs %0d",
                     ref_n, eng_rec_count[ref_n], record + 1));
      return;
    end
    for (int i = 0; i < int'(eng_rec_count[ref_n]); i++)
      $display("engine reference %0d: record %0d address %0d cycles after the fetch address, %0d gather reads answered",
               ref_n, i, eng_rec_aw[ref_n][i] - sweep_ev[ref_n][EvSweepFetch],
               eng_rec_gathers[ref_n][i]);
    span = eng_rec_aw[ref_n][record] - eng_rec_aw[ref_n][record-1];
    if (span + EnginePast - longint'(steps) + 1 > engine_first)
      engine_first = span + EnginePast - longint'(steps) + 1;
    $display("engine window %0d: record %0d runs for %0d cycles from the address of record %0d, swept from %0d to %0d",
             ref_n, record, span, record - 1, engine_first, engine_first + longint'(steps) - 1);
    if (eng_rec_gathers[ref_n][record-1] < 32'(eu_dpi_knob("engine_gathers")))
      fail($sformatf("the gather of record %0d was not answered before record %0d was issued (%0d of %0d reads), so the engine waited",
                     record, record - 1, eng_rec_gathers[ref_n][record-1],
                     eu_dpi_knob("engine_gathers")));
  endtask

  // Swept descriptors that follow reference descriptor ref_n
  function automatic int engine_steps_after(input int ref_n);
    int steps = 0;
    for (int n = ref_n + 1; n < eu_dpi_ring_count(0); n++) begin
      if (eu_sweep_step(n) == (SweepClean << 16 | 1)) break;
      if (eu_sweep_step(n) >> 16 == SweepEngine) steps++;
    end
    return steps;
  endfunction

  // Each sweep follows a reference run of its job, a clean descriptor of
  // index 1, whose record addresses give the window
  task automatic place_engine_aborts(input int phase);
    int          count = eu_dpi_ring_count(phase);
    int          record = int'(eu_dpi_knob("engine_record"));
    int          placed = 0;
    logic [31:0] status;
    wait (sweep_on);

    for (int n = 1; n < count && sweep_on; n++) begin
      automatic int     index = eu_sweep_step(n) & 16'hFFFF;
      automatic longint target;
      if (eu_sweep_step(n) == (SweepClean << 16 | 1)) begin
        while (cpl_b_at[n] < 0 && sweep_on) @(posedge clk);
        if (cpl_b_at[n] >= 0) engine_window(n, record, engine_steps_after(n));
        continue;
      end
      if (eu_sweep_step(n) >> 16 != SweepEngine) continue;
      while (eng_rec_count[n] < record && cpl_aw_at[n] < 0 && sweep_on) @(posedge clk);
      if (eng_rec_count[n] < record) begin
        missed(n, $sformatf("after the address of record %0d", record - 1));
        continue;
      end

      // A range-only job has no Doppler pass to acknowledge, so its range
      // pass is judged to start at its first power-map read
      if (sweep_ev[n][EvSweepDoppler] < 0 && aw_seen[n][AccDc] + aw_seen[n][AccPmWr] == 0)
        sweep_ev[n][EvSweepDoppler] = row_ar_at[n] - 1;

      target = eng_rec_aw[n][record-1] + engine_first + longint'(index);
      while (longint'(cycle) + 2 < target && cpl_aw_at[n] < 0) @(posedge clk);
      if (cpl_aw_at[n] >= 0) begin
        missed(n, $sformatf("%0d cycles after the address of record %0d",
                            target - eng_rec_aw[n][record-1], record - 1));
        continue;
      end
      sweep_abort(n, target, $sformatf("%0d cycles after the address of record %0d",
                                       target - eng_rec_aw[n][record-1], record - 1));
      placed++;

      // The flush runs until the completion, which waits for the writes
      // issued before the abort
      apb_read(RegStatus, status);
      if ((status & (StatusBusy | StatusFlushing)) != (StatusBusy | StatusFlushing))
        fail($sformatf("descriptor %0d: STATUS %08h after an ABORT in the engine run", n,
                       status));
    end
    if (placed != int'(eu_dpi_knob("engine_steps")))
      fail($sformatf("%0d of %0d engine aborts placed", placed, eu_dpi_knob("engine_steps")));
  endtask

  // The ring runs as the abort sweep's, and the ABORT writes are placed from
  // each swept descriptor's own record addresses alongside
  task automatic run_ang_engine(input int phase);
    fork
      run_sweep(phase);
      place_engine_aborts(phase);
    join
  endtask
