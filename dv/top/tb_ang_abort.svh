// =============================================================================
// tb_ang_abort.svh : aborts in every cycle of an angle engine run
// =============================================================================

// Included inside tb_top after tb_sweep.svh, whose bus events, ABORT write,
// ring run and judgement it uses.

  // Sweep step, as in eu_case_ang_abort.c
  localparam int SweepEngine = 7;

  // The first ABORT lands this many cycles after the record address that
  // anchors it, the earliest an APB write can follow a bus event
  localparam int EngineLead = 3;
  // Cycles after the next record address that the window must reach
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
  task automatic engine_window(input int ref_n, input int record, input int steps);
    longint span;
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
    $display("engine window: record %0d runs for %0d cycles from the address of record %0d, swept from %0d to %0d",
             record, span, record - 1, EngineLead, EngineLead + steps - 1);
    if (eng_rec_gathers[ref_n][record-1] < 32'(eu_dpi_knob("engine_gathers")))
      fail($sformatf("the gather of record %0d was not answered before record %0d was issued (%0d of %0d reads), so the engine waited",
                     record, record - 1, eng_rec_gathers[ref_n][record-1],
                     eu_dpi_knob("engine_gathers")));
    if (longint'(EngineLead + steps - 1) < span + EnginePast)
      fail($sformatf("engine window of %0d cycles does not fit %0d steps", span + EnginePast,
                     steps));
  endtask

  task automatic place_engine_aborts(input int phase);
    int          count = eu_dpi_ring_count(phase);
    int          record = int'(eu_dpi_knob("engine_record"));
    int          steps = int'(eu_dpi_knob("engine_steps"));
    logic [31:0] status;
    wait (sweep_on);
    while (cpl_b_at[1] < 0 && sweep_on) @(posedge clk);
    if (cpl_b_at[1] < 0) return;
    engine_window(1, record, steps);

    for (int n = 2; n < count && sweep_on; n++) begin
      automatic int     index = eu_sweep_step(n) & 16'hFFFF;
      automatic longint target;
      if (eu_sweep_step(n) >> 16 != SweepEngine) continue;
      while (eng_rec_count[n] < record && cpl_aw_at[n] < 0 && sweep_on) @(posedge clk);
      if (eng_rec_count[n] < record) begin
        missed(n, $sformatf("after the address of record %0d", record - 1));
        continue;
      end
      target = eng_rec_aw[n][record-1] + EngineLead + index;
      while (longint'(cycle) + 2 < target && cpl_aw_at[n] < 0) @(posedge clk);
      if (cpl_aw_at[n] >= 0) begin
        missed(n, $sformatf("%0d cycles after the address of record %0d", EngineLead + index,
                            record - 1));
        continue;
      end
      sweep_abort(n, target, $sformatf("%0d cycles after the address of record %0d",
                                       EngineLead + index, record - 1));

      // The flush runs until the completion, which waits for the writes
      // issued before the abort
      apb_read(RegStatus, status);
      if ((status & (StatusBusy | StatusFlushing)) != (StatusBusy | StatusFlushing))
        fail($sformatf("descriptor %0d: STATUS %08h after an ABORT in the engine run", n,
                       status));
    end
  endtask

  // The ring runs as the abort sweep's, and the ABORT writes are placed from
  // each swept descriptor's own record addresses alongside
  task automatic run_ang_engine(input int phase);
    fork
      run_sweep(phase);
      place_engine_aborts(phase);
    join
  endtask
