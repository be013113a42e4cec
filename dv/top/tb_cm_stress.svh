// =============================================================================
// tb_cm_stress.svh : clutter-map traffic under long write stalls
// =============================================================================

// Included inside tb_top, whose APB driver, bus holds and abort task it uses.

  import "DPI-C" function void eu_cm_stress_beat(
    input int     job,
    input longint addr,
    input int     strb,
    input int     write
  );
  import "DPI-C" function int eu_cm_stress_map(
    input int     job,
    input longint addr,
    input int     write
  );
  import "DPI-C" function void eu_cm_stress_aw(
    input int     job,
    input longint addr,
    input int     beats
  );
  import "DPI-C" function void eu_cm_stress_hold(
    input int     job,
    input longint cycles
  );
  import "DPI-C" function void eu_cm_stress_gap(
    input int     job,
    input longint cycles
  );
  import "DPI-C" function void eu_cm_stress_bus(
    input longint aw_wait,
    input longint w_wait,
    input longint b_delay,
    input longint spans
  );

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int          job;
  } cms_burst_t;

  // Descriptor that was fetched last, which owns all traffic until the next
  // fetch because jobs never overlap
  bit                     cms_on;
  int                     cms_job;
  longint unsigned        cms_map_reads;
  longint unsigned        cms_map_writes;

  cms_burst_t             cms_ar         [$];
  cms_burst_t             cms_aw         [$];
  logic            [15:0] cms_w          [$];
  int unsigned            cms_r_beat;
  int unsigned            cms_w_beat;
  bit                     cms_aw_wait;
  bit                     cms_aw_map;
  longint unsigned        cms_aw_since;
  longint unsigned        cms_ar_last;

  // ===========================================================================
  // Map traffic, beat by beat
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      cms_ar.delete();
      cms_aw.delete();
      cms_w.delete();
      cms_r_beat  = 0;
      cms_w_beat  = 0;
      cms_aw_wait = 1'b0;
    end else if (cms_on) begin
      // A write address is checked when first presented, before the read
      // data of this edge, which it cannot depend on
      if (awvalid && !cms_aw_wait) begin
        cms_aw_map   = eu_cm_stress_map(cms_job, longint'(awaddr), 1) != 0;
        cms_aw_since = cycle;
        eu_cm_stress_aw(cms_job, longint'(awaddr), int'(awlen) + 1);
      end
      cms_aw_wait = awvalid && !awready;
      if (awvalid && awready) begin
        automatic cms_burst_t b = '{awaddr, int'(awlen) + 1, cms_job};
        if (cms_aw_map) begin
          eu_cm_stress_hold(cms_job, longint'(cycle - cms_aw_since));
          cms_map_writes++;
        end
        cms_aw.push_back(b);
      end

      // Read addresses, the fetch naming the job
      if (arvalid && arready) begin
        automatic int where = eu_dpi_classify(longint'(araddr), 0);
        automatic cms_burst_t b;
        if (where >= 0 && where % 16 == AccFetch && where / 16 != cms_job) begin
          cms_job        = where / 16;
          cms_map_reads  = 0;
          cms_map_writes = 0;
          cms_ar_last    = 0;
        end
        if (eu_cm_stress_map(cms_job, longint'(araddr), 0) != 0) begin
          if (cms_ar_last != 0) eu_cm_stress_gap(cms_job, longint'(cycle - cms_ar_last));
          cms_ar_last = cycle;
          cms_map_reads++;
        end
        b = '{araddr, int'(arlen) + 1, cms_job};
        cms_ar.push_back(b);
      end

      // Read data
      if (rvalid && rready && cms_ar.size() != 0) begin
        eu_cm_stress_beat(cms_ar[0].job, longint'(cms_ar[0].addr) + longint'(16 * cms_r_beat), 0,
                          0);
        cms_r_beat++;
        if (cms_r_beat == cms_ar[0].beats) begin
          void'(cms_ar.pop_front());
          cms_r_beat = 0;
        end
      end

      // Write beats, matched with their addresses in order
      if (wvalid && wready) cms_w.push_back(wstrb);
      while (cms_aw.size() != 0 && cms_w.size() != 0) begin
        automatic logic [15:0] strb = cms_w.pop_front();
        eu_cm_stress_beat(cms_aw[0].job, longint'(cms_aw[0].addr) + longint'(16 * cms_w_beat),
                          int'(strb), 1);
        cms_w_beat++;
        if (cms_w_beat == cms_aw[0].beats) begin
          void'(cms_aw.pop_front());
          cms_w_beat = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Abort with a map write address held
  // ===========================================================================

  // Once the job has issued the knob's number of map writes, hold both write
  // channels until one of its map write addresses waits, keep it waiting
  // while the map writer and the prefetch queue fill, then abort. The holds
  // stay on for a while into the flush.
  task automatic cm_stall_abort(input int phase);
    int                     n = int'(eu_dpi_knob("cms_abort")) - 1;
    longint unsigned        writes = longint'(eu_dpi_knob("cms_abort_writes"));
    int                     tries = 0;
    int                     waited;
    logic            [39:0] addr;
    longint unsigned        held_from;
    longint unsigned        reads_before;
    wait (cms_job == n && cms_map_writes >= writes);

    forever begin
      set_holds(1'b1, 1'b1);
      repeat (2) @(posedge clk);
      waited = 0;
      while (!awvalid && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (awvalid && !awready && eu_cm_stress_map(n, longint'(awaddr), 1) != 0) break;
      if (tries++ > 100) begin
        set_holds(1'b0, 1'b0);
        fail($sformatf("descriptor %0d: no map write address could be held", n));
        return;
      end

      // not a map write: let it through and hold the next
      set_holds(1'b0, 1'b0);
      waited = 0;
      while (!(awvalid && awready) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
    end

    addr         = awaddr;
    held_from    = cycle;
    reads_before = cms_map_reads;
    repeat (int'(eu_dpi_knob("cms_abort_hold"))) @(posedge clk);
    if (!(awvalid && !awready && awaddr == addr))
      fail($sformatf("descriptor %0d: map write %010h no longer held at the abort", n, addr));
    abort_now(n, $sformatf(
              "with the map write %010h held for %0d cycles after %0d map writes, %0d map reads accepted meanwhile",
              addr,
              cycle - held_from,
              cms_map_writes,
              cms_map_reads - reads_before
              ), 1'b1);
    eu_dpi_note(phase, n, NoteAbort);
    repeat (300) @(posedge clk);
    set_holds(1'b0, 1'b0);
  endtask

  // Longest waits of the write channels, for the model's check
  task automatic cm_stress_summary();
    $display(
        "write stalls: %0d AW, %0d W and %0d B spans, longest waits AW %0d, W %0d, longest response delay %0d cycles",
        u_mem.hold_spans[0], u_mem.hold_spans[1], u_mem.hold_spans[2], u_mem.aw_wait_max,
        u_mem.w_wait_max, u_mem.b_delay_max);
    eu_cm_stress_bus(longint'(u_mem.aw_wait_max), longint'(u_mem.w_wait_max),
                     longint'(u_mem.b_delay_max),
                     longint'(u_mem.hold_spans[0] + u_mem.hold_spans[1] + u_mem.hold_spans[2]));
  endtask
