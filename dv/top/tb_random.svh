// =============================================================================
// tb_random.svh : random ring with aborts at random cycles
// =============================================================================

// Included inside tb_top, whose APB driver, bus monitor and ring tasks it uses.

  import "DPI-C" function int eu_rand_abort_delay(
    input int phase,
    input int index
  );
  import "DPI-C" function void eu_rand_event(
    input int     index,
    input int     kind,
    input longint at
  );
  import "DPI-C" function void eu_rand_abort(
    input int     index,
    input longint at
  );
  import "DPI-C" function int eu_rand_resolve();

  // ===========================================================================
  // Job events
  // ===========================================================================

  // First handshake of each kind per descriptor, as in eu_case_random.c
  localparam int EvFetch = 0;
  localparam int EvData = 1;
  localparam int EvRange = 2;
  localparam int EvCpl = 3;
  localparam int EvCount = 4;

  bit     random_on;
  longint event_at    [MaxJobs][EvCount];
  int     current_job;

  initial begin
    random_on   = 1'b0;
    current_job = -1;
    foreach (event_at[i, j]) event_at[i][j] = -1;
  end

  function automatic void job_event(input int where, input bit write);
    int n;
    int tag;
    if (where < 0) begin
      fail($sformatf("%s burst outside the buffers of every descriptor", write ? "write" : "read"));
      return;
    end
    n   = where / 16;
    tag = where % 16;
    if (n >= MaxJobs) return;
    if (tag == AccFetch) begin
      if (event_at[n][EvFetch] < 0) begin
        event_at[n][EvFetch] = longint'(cycle);
        $display("descriptor %0d fetched at cycle %0d", n, cycle);
      end
      current_job = n;
      return;
    end
    if (n != current_job)
      fail($sformatf("%s burst to buffer %0d of descriptor %0d while descriptor %0d runs",
                     write ? "write" : "read", tag, n, current_job));
    if (tag == AccCpl) begin
      if (event_at[n][EvCpl] < 0) event_at[n][EvCpl] = longint'(cycle);
      return;
    end
    if (event_at[n][EvData] < 0) event_at[n][EvData] = longint'(cycle);
    if (tag == AccPmRd && event_at[n][EvRange] < 0) event_at[n][EvRange] = longint'(cycle);
  endfunction

  always @(posedge clk) begin
    if (random_on && rst_n) begin
      if (arvalid && arready) job_event(eu_dpi_classify(longint'(araddr), 0), 1'b0);
      if (awvalid && awready) job_event(eu_dpi_classify(longint'(awaddr), 1), 1'b1);
    end
  end

  // ===========================================================================
  // Ring run
  // ===========================================================================

  // Each planned abort waits its delay after the fetch of its descriptor. It
  // is dropped once the next descriptor has been fetched, so that it can only
  // land on its own descriptor or in the fetch that follows.
  task automatic run_random(input int phase);
    int count = eu_dpi_ring_count(phase);
    int failures;
    monitor_on = 1'b1;
    random_on  = 1'b1;
    start_ring(phase);
    for (int n = 0; n < count; n++) begin
      automatic int delay = eu_rand_abort_delay(phase, n);
      if (delay < 0) continue;
      while (event_at[n][EvFetch] < 0) @(posedge clk);
      while (cycle < longint'(event_at[n][EvFetch]) + delay) @(posedge clk);
      if (n + 1 < count && event_at[n+1][EvFetch] >= 0) begin
        $display("random abort of descriptor %0d dropped, descriptor %0d already fetched", n,
                 n + 1);
        continue;
      end
      apb_write(RegCtrl, CtrlEnable | CtrlAbort);
      eu_rand_abort(n, longint'(cycle));
      $display("random abort aimed at descriptor %0d at cycle %0d, %0d cycles after its fetch", n,
               cycle, longint'(cycle) - event_at[n][EvFetch]);
    end
    wait_ring(phase);
    random_on = 1'b0;
    for (int n = 0; n < count; n++)
      for (int kind = 0; kind < EvCount; kind++) eu_rand_event(n, kind, event_at[n][kind]);
    failures = eu_rand_resolve();
    if (failures != 0) fail($sformatf("%0d random aborts with an outcome the timing forbids", failures));
  endtask
