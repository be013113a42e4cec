// =============================================================================
// tb_dar_err.svh : ambiguity-resolution reads around errors, aborts and reset
// =============================================================================

// Included inside tb_top, whose APB driver, bus monitor and reset task it uses.

  import "DPI-C" function void eu_dar_bus_on();
  import "DPI-C" function int eu_dar_map_read(input longint addr);
  import "DPI-C" function void eu_dar_err_read(input int pending);
  import "DPI-C" function void eu_dar_fetch_read(
    input longint addr,
    input int     beats
  );
  import "DPI-C" function void eu_dar_job_reads(
    input longint cpl_addr,
    input int     bursts,
    input int     long_bursts
  );
  import "DPI-C" function void eu_dar_abort_seen(
    input int job,
    input int in_flight,
    input int reads,
    input int records
  );

  bit              dar_knob_read;
  bit              dar_watch;
  bit              dar_read_q   [$];
  int unsigned     dar_in_flight;
  longint unsigned dar_reads;
  int unsigned     dar_job_bursts;
  int unsigned     dar_job_long;
  int unsigned     dar_job_records;
  int              dar_job;

  initial begin
    dar_knob_read   = 1'b0;
    dar_watch       = 1'b0;
    dar_in_flight   = 0;
    dar_reads       = 0;
    dar_job_bursts  = 0;
    dar_job_long    = 0;
    dar_job_records = 0;
    dar_job         = -1;
  end

  function automatic int unsigned record_writes_pending();
    int unsigned count = 0;
    foreach (aw_pending[i]) if (counted(aw_pending[i]) && aw_pending[i] % 16 == AccRec) count++;
    return count;
  endfunction

  // DAR map reads in flight and per job, record beats written per job, and
  // the state at every ABORT write and read error response. The case is built
  // before the first reset ends, so its knob is read then.
  always @(posedge clk) begin
    if (!rst_n) begin
      dar_read_q.delete();
      dar_in_flight   = 0;
      dar_reads       = 0;
      dar_job_bursts  = 0;
      dar_job_long    = 0;
      dar_job_records = 0;
    end else begin
      if (!dar_knob_read) begin
        dar_watch     = eu_dpi_knob("dar_watch") != 0;
        dar_knob_read = 1'b1;
        if (dar_watch) eu_dar_bus_on();
      end
      if (dar_watch) begin
        if (arvalid && arready) begin
          automatic bit is_map = eu_dar_map_read(longint'(araddr)) != 0;
          automatic int where = eu_dpi_classify(longint'(araddr), 0);
          if (counted(where) && where % 16 == AccFetch) dar_job = where / 16;
          eu_dar_fetch_read(longint'(araddr), int'(arlen) + 1);
          dar_read_q.push_back(is_map);
          if (is_map) begin
            dar_in_flight++;
            dar_reads++;
            dar_job_bursts++;
            if (arlen != 0) dar_job_long++;
          end
        end
        if (rvalid && rready && rresp[1]) eu_dar_err_read(int'(record_writes_pending()));
        if (rvalid && rready && rlast && dar_read_q.size() != 0) begin
          if (dar_read_q.pop_front()) dar_in_flight--;
        end
        if (awvalid && awready) begin
          automatic int where = eu_dpi_classify(longint'(awaddr), 1);
          if (counted(where) && where % 16 == AccRec) dar_job_records += int'(awlen) + 1;
          if (counted(where) && where % 16 == AccCpl) begin
            eu_dar_job_reads(longint'(awaddr), int'(dar_job_bursts), int'(dar_job_long));
            dar_job_bursts  = 0;
            dar_job_long    = 0;
            dar_job_records = 0;
          end
        end
        if (psel && penable && pready && pwrite && paddr == RegCtrl && pwdata[1])
          eu_dar_abort_seen(dar_job, int'(dar_in_flight), int'(dar_job_bursts),
                            int'(dar_job_records));
      end
    end
  end

  // Reset once the knob's number of DAR map reads were accepted, with some
  // of them and some writes in flight. DESC_SIZE returns to 128.
  task automatic dar_reset_mid(input int phase);
    longint unsigned reads = longint'(eu_dpi_knob("reset_dar_reads"));
    wait (dar_reads >= reads && dar_in_flight != 0 && u_mem.wr_outstanding != 0);
    $display("reset at cycle %0d after %0d DAR reads, %0d of them in flight, with %0d reads and %0d writes outstanding",
             cycle, dar_reads, dar_in_flight, u_mem.rd_outstanding, u_mem.wr_outstanding);
    if (dar_in_flight == 0 || u_mem.wr_outstanding == 0)
      fail("no DAR read or no write in flight at the reset");
    @(posedge clk);
    eu_dpi_note(phase, 0, NoteReset);
    reset_block(4);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after reset");
  endtask
