// =============================================================================
// tb_random.svh : random ring with aborts placed on bus events
// =============================================================================

// Included inside tb_top, whose APB driver, bus monitor and ring tasks it uses.

  import "DPI-C" function int eu_rand_plan(
    input  int     index,
    output int     tag,
    output int     count,
    output int     delay,
    output longint addr,
    output int     write
  );
  import "DPI-C" function void eu_rand_event(
    input int     index,
    input int     kind,
    input longint at
  );
  import "DPI-C" function int eu_rand_resolve();

  // Abort triggers, as in eu_case_random.c
  localparam int TrigNone = 0;
  localparam int TrigFetch = 1;
  localparam int TrigBurst = 2;
  localparam int TrigErrIssue = 3;
  localparam int TrigErrResp = 4;

  // Job events, as in eu_case_random.c
  localparam int EvFetch = 0;
  localparam int EvFetchEnd = 1;
  localparam int EvData = 2;
  localparam int EvDopplerWr = 3;
  localparam int EvRange = 4;
  localparam int EvCpl = 5;
  localparam int EvCplIssue = 6;
  localparam int EvErrIssue = 7;
  localparam int EvErrResp = 8;
  localparam int EvAbort = 9;
  localparam int EvAfter = 10;
  localparam int EvLastAfter = 11;
  localparam int EvCount = 12;

  // Cycles the write channels stay held after an abort that follows an
  // error response
  localparam int ErrRespHold = 24;

  bit              random_on;
  longint          event_at    [MaxJobs] [EvCount];
  int              current_job;
  int              abort_target;

  int              plan_trig   [MaxJobs];
  int              plan_tag    [MaxJobs];
  int              plan_count  [MaxJobs];
  int              plan_delay  [MaxJobs];
  longint          plan_addr   [MaxJobs];
  int              plan_write  [MaxJobs];

  // Request rises, and the rise of every accepted W beat whose address has
  // not been accepted yet
  longint unsigned rnd_aw_rise;
  longint unsigned rnd_w_rise;
  bit              rnd_aw_wait;
  bit              rnd_w_wait;
  longint unsigned rnd_w_early [$];
  longint unsigned rnd_w_owed;

  initial begin
    random_on    = 1'b0;
    current_job  = -1;
    abort_target = -1;
    rnd_aw_wait  = 1'b0;
    rnd_w_wait   = 1'b0;
    rnd_w_owed   = 0;
    foreach (event_at[i, j]) event_at[i][j] = (j == EvAfter) ? 0 : -1;
    foreach (plan_trig[i]) plan_trig[i] = TrigNone;
  end

  // ===========================================================================
  // Job events
  // ===========================================================================

  function automatic bit carries(input int n, input logic [39:0] addr, input logic [7:0] len,
                                 input bit write);
    longint lo = longint'(addr);
    longint hi = lo + 16 * (longint'(len) + 1);
    return plan_trig[n] != TrigNone && plan_addr[n] != 0 && plan_write[n] == int'(write) &&
           lo <= plan_addr[n] && plan_addr[n] < hi;
  endfunction

  function automatic void job_event(input int where, input bit write, input logic [39:0] addr,
                                    input logic [7:0] len, input longint issue);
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
      if (event_at[n][EvCpl] < 0) begin
        event_at[n][EvCpl]      = longint'(cycle);
        event_at[n][EvCplIssue] = issue;
      end
      return;
    end
    if (event_at[n][EvData] < 0) event_at[n][EvData] = longint'(cycle);
    if (write && (tag == AccDc || tag == AccPmWr) && event_at[n][EvDopplerWr] < 0)
      event_at[n][EvDopplerWr] = longint'(cycle);
    if ((tag == AccPmRd || tag == AccGather || tag == AccSnap || tag == AccRec) &&
        event_at[n][EvRange] < 0)
      event_at[n][EvRange] = longint'(cycle);
    if (carries(n, addr, len, write) && event_at[n][EvErrIssue] < 0)
      event_at[n][EvErrIssue] = longint'(cycle);
    if (event_at[n][EvAbort] >= 0 && longint'(cycle) > event_at[n][EvAbort]) begin
      event_at[n][EvAfter]++;
      event_at[n][EvLastAfter] = longint'(cycle);
    end
  endfunction

  // The completion write is presented from the first rise of its address or
  // of its first W beat, whichever comes first
  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_aw_wait = 1'b0;
      rnd_w_wait  = 1'b0;
      rnd_w_owed  = 0;
      rnd_w_early.delete();
    end else if (random_on) begin
      if (awvalid && !rnd_aw_wait) rnd_aw_rise = cycle;
      if (wvalid && !rnd_w_wait) rnd_w_rise = cycle;
      rnd_aw_wait = awvalid && !awready;
      rnd_w_wait  = wvalid && !wready;

      if (arvalid && arready)
        job_event(eu_dpi_classify(longint'(araddr), 0), 1'b0, araddr, arlen, -1);
      if (awvalid && awready) begin
        automatic longint issue = longint'(rnd_aw_rise);
        automatic int     early = rnd_w_early.size();
        automatic int     beats = int'(awlen) + 1;
        automatic int     taken = (early < beats) ? early : beats;
        if (early != 0 && longint'(rnd_w_early[0]) < issue) issue = longint'(rnd_w_early[0]);
        if (early == 0 && rnd_w_owed == 0 && wvalid && longint'(rnd_w_rise) < issue)
          issue = longint'(rnd_w_rise);
        job_event(eu_dpi_classify(longint'(awaddr), 1), 1'b1, awaddr, awlen, issue);
        repeat (taken) void'(rnd_w_early.pop_front());
        rnd_w_owed += longint'(beats) - longint'(taken);
      end
      if (wvalid && wready) begin
        if (rnd_w_owed != 0) rnd_w_owed--;
        else rnd_w_early.push_back(rnd_w_rise);
      end

      if (current_job >= 0 && current_job < MaxJobs && event_at[current_job][EvErrResp] < 0 &&
          ((rvalid && rready && rresp[1]) || (bvalid && bready && bresp[1])))
        event_at[current_job][EvErrResp] = longint'(cycle);
      if (psel && penable && pready && pwrite && paddr == RegCtrl && pwdata[1] &&
          abort_target >= 0 && event_at[abort_target][EvAbort] < 0)
        event_at[abort_target][EvAbort] = longint'(cycle);
    end
  end

  // ===========================================================================
  // Abort placement
  // ===========================================================================

  function automatic int unsigned bursts_of(input int n, input int tag);
    return (tag == AccWin || tag == AccCube || tag == AccPmRd || tag == AccGather) ?
        ar_seen[n][tag] : aw_seen[n][tag];
  endfunction

  // Wait for the trigger of descriptor n and write ABORT. A trigger that
  // never comes before the completion write leaves the abort unwritten,
  // which the model reports as a failure.
  task automatic place_random_abort(input int n);
    string what;
    while (event_at[n][EvFetch] < 0) @(posedge clk);
    case (plan_trig[n])
      TrigFetch: begin
        while (longint'(cycle) < event_at[n][EvFetch] + longint'(plan_delay[n])) @(posedge clk);
        what = $sformatf("%0d cycles after its fetch address", plan_delay[n]);
      end
      TrigBurst: begin
        while (bursts_of(n, plan_tag[n]) < plan_count[n] && !completion_issued(n)) @(posedge clk);
        if (completion_issued(n)) begin
          $display("random abort of descriptor %0d not written: %0d of %0d bursts of buffer %0d",
                   n, bursts_of(n, plan_tag[n]), plan_count[n], plan_tag[n]);
          return;
        end
        repeat (plan_delay[n]) @(posedge clk);
        what = $sformatf("%0d cycles after burst %0d of buffer %0d", plan_delay[n], plan_count[n],
                         plan_tag[n]);
      end
      TrigErrIssue: begin
        while (event_at[n][EvErrIssue] < 0 && !completion_issued(n)) @(posedge clk);
        if (event_at[n][EvErrIssue] < 0) begin
          $display("random abort of descriptor %0d not written: no failing burst", n);
          return;
        end
        what = "at the address of its failing burst";
      end
      TrigErrResp: begin
        while (event_at[n][EvErrResp] < 0 && !completion_issued(n)) @(posedge clk);
        if (event_at[n][EvErrResp] < 0) begin
          $display("random abort of descriptor %0d not written: no error response", n);
          return;
        end
        set_holds(1'b1, 1'b1);
        what = "after its error response, write channels held";
      end
      default: return;
    endcase
    abort_target = n;
    apb_write(RegCtrl, CtrlEnable | CtrlAbort);
    @(posedge clk);
    $display("random abort of descriptor %0d at cycle %0d, %s", n, event_at[n][EvAbort], what);
    if (plan_trig[n] == TrigErrResp) begin
      repeat (ErrRespHold) @(posedge clk);
      set_holds(1'b0, 1'b0);
    end
    abort_target = -1;
  endtask

  // ===========================================================================
  // Ring run
  // ===========================================================================

  task automatic run_random(input int phase);
    int count = eu_dpi_ring_count(phase);
    int failures;
    for (int n = 0; n < count && n < MaxJobs; n++)
      plan_trig[n] = eu_rand_plan(n, plan_tag[n], plan_count[n], plan_delay[n], plan_addr[n],
                                  plan_write[n]);
    monitor_on = 1'b1;
    random_on  = 1'b1;
    start_ring(phase);
    for (int n = 0; n < count && n < MaxJobs; n++)
      if (plan_trig[n] != TrigNone) place_random_abort(n);
    wait_ring(phase);
    random_on = 1'b0;
    for (int n = 0; n < count && n < MaxJobs; n++) begin
      if (fetch_rlast_cycle[n] != 0) event_at[n][EvFetchEnd] = longint'(fetch_rlast_cycle[n]);
      for (int kind = 0; kind < EvCount; kind++) eu_rand_event(n, kind, event_at[n][kind]);
    end
    failures = eu_rand_resolve();
    if (failures != 0) fail($sformatf("%0d random aborts with an outcome the timing forbids", failures));
  endtask
