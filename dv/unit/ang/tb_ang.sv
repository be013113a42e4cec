// =============================================================================
// tb_ang.sv : eu_ang unit testbench against the C reference model
// =============================================================================

module tb_ang;
  import eu_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int ResultWords = 3 + AngLqCount;
  localparam int TableWords = 2 * MaxChan;
  localparam int BankDepth = 1 << LoanRowW;
  localparam int FlushBound = 64;
  localparam longint SatMax = 64'hFFFF_FFFF;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void ang_seed(input int seed);

  import "DPI-C" function void ang_job(
    input int     chan,
    input int     log2d,
    input int     a_log2,
    input int     rows,
    input int     e_log2,
    input int     az_scale,
    input int     el_scale,
    input longint tbl_base,
    input int     flags
  );

  import "DPI-C" function int unsigned ang_table_word(input int index);

  import "DPI-C" function void ang_record(
    input  int          k,
    input  int          fold,
    input  int          kind,
    output int unsigned samples[MaxChan],
    output int unsigned result[ResultWords],
    output longint      sat
  );


  // table flags of ang_dpi.c
  localparam int TblDuplicate = 'h01;
  localparam int TblDisabled = 'h02;
  localparam int TblOutside = 'h04;
  localparam int TblTdm = 'h08;
  localparam int TblCal = 'h10;
  localparam int TblRailGain = 'h20;
  localparam int TblAll = 'h1f;

  // sample kinds of ang_dpi.c
  localparam int SmpNoise = 0;
  localparam int SmpSmall = 1;
  localparam int SmpTarget = 2;
  localparam int SmpRails = 3;
  localparam int SmpZero = 4;
  localparam int SmpDelta = 5;
  localparam int SmpConst = 6;
  localparam int SmpMirror = 7;
  localparam int SmpMixed = -1;

  typedef int unsigned samples_t[MaxChan];

  typedef struct {
    int       index;
    int       k;
    int       fold;
    int       kind;
    samples_t samples;
    ang_res_t expected;
  } record_t;

  typedef struct {
    int                  elems;
    logic [AxiAddrW-1:0] addr;
    bit                  last;
    longint              due;
  } burst_t;

  // how one job is drawn and driven
  typedef struct {
    int chan;
    int log2d;
    int a_log2;
    int rows;
    int e_log2;
    int az_scale;
    int el_scale;
    int flags;
    int records;
    int kind;         // sample kind, or SmpMixed
    int edge_bins;    // Doppler bins near -D/2, D/2-1 and 0 only
    int folds;        // DAR_FOLDS, folds n from -2^(folds-1) to 2^(folds-1)-1, or 0 for n = 0
    int latency_min;
    int latency_max;
    int smp_gap_pct;
    int res_stall_pct;
    bit early_sample; // first sample offered in the cycle after start_i
  } job_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  cfg_t                                    cfg;
  logic                                    job_start;
  logic                                    start;
  logic                                    flush;
  logic                                    loan;
  logic                                    tbl_cmd_valid;
  logic                                    tbl_cmd_ready;
  rd_cmd_t                                 tbl_cmd;
  logic                                    tbl_rsv_valid;
  logic                                    tbl_rsv_ready;
  rd_rsv_t                                 tbl_rsv;
  logic                                    tbl_data_valid;
  rd_beat_t                                tbl_data;
  logic                                    smp_valid;
  logic                                    smp_ready;
  ang_smp_t                                smp;
  logic                                    res_valid;
  logic                                    res_ready;
  ang_res_t                                res;
  bank_req_t [AngBanks-1:0]                bank_req;
  logic      [AngBanks-1:0][LoanWordW-1:0] bank_rdata;
  logic      [  SatCntW-1:0]               sat_count;
  logic                                    busy;

  eu_ang u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .job_start_i     (job_start),
      .start_i         (start),
      .flush_i         (flush),
      .loan_i          (loan),
      .tbl_cmd_valid_o (tbl_cmd_valid),
      .tbl_cmd_ready_i (tbl_cmd_ready),
      .tbl_cmd_o       (tbl_cmd),
      .tbl_rsv_valid_i (tbl_rsv_valid),
      .tbl_rsv_ready_o (tbl_rsv_ready),
      .tbl_rsv_i       (tbl_rsv),
      .tbl_data_valid_i(tbl_data_valid),
      .tbl_data_i      (tbl_data),
      .smp_valid_i     (smp_valid),
      .smp_ready_o     (smp_ready),
      .smp_i           (smp),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_o           (res),
      .bank_req_o      (bank_req),
      .bank_rdata_i    (bank_rdata),
      .sat_count_o     (sat_count),
      .busy_o          (busy)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  int          seed;
  int          errors;
  int          result_checks;
  int          job_checks;
  int          flush_checks;
  longint      cycle;
  int unsigned table_words     [TableWords];
  record_t     smp_queue       [         $];
  record_t     res_queue       [         $];
  burst_t      rsv_queue       [         $];
  burst_t      flight_queue    [         $];
  int          flight_beat;
  int          smp_position;
  int          smp_gap_pct;
  int          res_stall_pct;
  int          latency_min;
  int          latency_max;
  bit          smp_enable;
  bit          table_pending;
  int          table_commands;
  int          records_accepted;
  int          results_accepted;
  longint      sat_expected;
  string       job_name;
  int          job_number;
  longint      start_cycle;
  longint      table_done_cycle;
  longint      first_accept_cycle;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d (%s, seed %0d): %s", cycle, job_name, seed, text);
  endfunction

  task automatic clear_traffic();
    smp_queue.delete();
    res_queue.delete();
    rsv_queue.delete();
    flight_queue.delete();
    flight_beat      = 0;
    smp_position     = 0;
    smp_enable       = 1'b0;
    table_pending    = 1'b0;
    records_accepted = 0;
    results_accepted = 0;
  endtask

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  logic [LoanWordW-1:0] bank_mem[AngBanks][BankDepth];

  // Contents are random at every range-pass start, as eu_nci leaves them
  task automatic scramble_banks();
    for (int b = 0; b < AngBanks; b++) begin
      for (int a = 0; a < BankDepth; a++) bank_mem[b][a] = $urandom();
    end
  endtask

  longint bank_reads [AngBanks];
  longint bank_writes[AngBanks];

  always @(posedge clk) begin
    for (int b = 0; b < AngBanks; b++) begin
      if (bank_req[b].req) begin
        if (bank_req[b].we) begin
          bank_mem[b][bank_req[b].addr] = bank_req[b].wdata;
          bank_writes[b]++;
        end else begin
          bank_rdata[b] <= bank_mem[b][bank_req[b].addr];
          bank_reads[b]++;
        end
      end
    end
  end

  // A borrower uses the banks only while lent, and not once idle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < AngBanks; b++) begin
        if (bank_req[b].req && !loan) fail($sformatf("bank %0d requested outside the loan", b));
        if (b >= BankGrid && b < BankScr && bank_req[b].req && bank_req[b].we &&
            bank_req[b].wdata != '0 && table_pending)
          fail($sformatf("grid bank %0d written with data before the table is loaded", b));
        if (bank_req[b].req && !busy && !start)
          fail($sformatf("bank %0d requested with busy_o low", b));
      end
    end
  end

  // ===========================================================================
  // Table read client, a model of eu_rd's window client
  // ===========================================================================

  function automatic int unsigned table_element(logic [AxiAddrW-1:0] addr);
    logic [AxiAddrW-1:0] offset = addr - cfg.tbl_base;
    if (addr < cfg.tbl_base || offset >= AxiAddrW'(8 * int'(cfg.channels)) ||
        offset[1:0] != 2'd0) begin
      fail($sformatf("table read outside the table at 0x%0h", addr));
      return 0;
    end
    return table_words[int'(offset[10:2])];
  endfunction

  // The run becomes bursts from the 16-byte aligned address, split at 16
  // beats and at 4-KB boundaries
  task automatic expand_command(logic [AxiAddrW-1:0] start_addr, int elems);
    logic [AxiAddrW-1:0] finish = start_addr + AxiAddrW'(4 * elems);
    logic [AxiAddrW-1:0] beat_addr = start_addr & ~AxiAddrW'(15);
    while (beat_addr < finish) begin
      burst_t              burst;
      logic [AxiAddrW-1:0] burst_end = beat_addr + AxiAddrW'(16 * MaxBurst);
      if ((burst_end >> 12) != (beat_addr >> 12)) burst_end = (beat_addr | 4095) + 1;
      if (burst_end > finish) burst_end = finish;
      burst.addr = (beat_addr > start_addr) ? beat_addr : start_addr;
      burst.elems = int'((burst_end - burst.addr) / 4);
      burst.last = (burst_end == finish);
      burst.due = 0;
      rsv_queue.push_back(burst);
      beat_addr = (burst_end + 15) & ~AxiAddrW'(15);
    end
  endtask

  // The strides are don't-care in a command of one run
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic check_command(rd_cmd_t command);
    table_commands++;
    if (table_commands > 1) fail("second table read in one range pass");
    if (command.addr !== cfg.tbl_base)
      fail($sformatf("table read at 0x%0h, expected 0x%0h", command.addr, cfg.tbl_base));
    if (int'(command.run_elems) != 2 * int'(cfg.channels))
      fail($sformatf("table run of %0d elements, expected %0d", command.run_elems,
                     2 * int'(cfg.channels)));
    if (command.runs1 != 10'd1 || command.runs2 != ChanCntW'(1))
      fail($sformatf("table read of %0d x %0d runs", command.runs1, command.runs2));
    if (command.gather) fail("table read in gather mode");
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tbl_cmd_ready  <= 1'b0;
      tbl_rsv_valid  <= 1'b0;
      tbl_data_valid <= 1'b0;
      rsv_queue.delete();
      flight_queue.delete();
      flight_beat = 0;
    end else begin
      if (start) table_pending = 1'b1;
      if (tbl_cmd_valid && tbl_cmd_ready) begin
        check_command(tbl_cmd);
        expand_command(tbl_cmd.addr, int'(tbl_cmd.run_elems));
      end
      tbl_cmd_ready <= ($urandom_range(3) == 0);

      if (tbl_rsv_valid && tbl_rsv_ready) begin
        automatic burst_t burst = rsv_queue.pop_front();
        burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
        flight_queue.push_back(burst);
      end
      if (tbl_rsv_valid && !tbl_rsv_ready) fail("table reservation not granted at once");
      if (!(tbl_rsv_valid && !tbl_rsv_ready)) begin
        tbl_rsv_valid <= (rsv_queue.size() > 0) && ($urandom_range(3) != 0);
        tbl_rsv.elems <= (rsv_queue.size() > 0) ? RsvElemW'(rsv_queue[0].elems) : '0;
      end

      tbl_data_valid <= 1'b0;
      if (flight_queue.size() > 0 && flight_queue[0].due <= cycle) begin
        automatic burst_t burst = flight_queue[0];
        automatic int first = flight_beat * BeatElems;
        automatic int count = (burst.elems - first > BeatElems) ? BeatElems : burst.elems - first;
        tbl_data_valid <= 1'b1;
        tbl_data.data  <= '0;
        tbl_data.mask  <= '0;
        for (int lane = 0; lane < count; lane++) begin
          automatic int unsigned offset = 4 * (first + lane);
          tbl_data.data[32*lane+:32] <= table_element(burst.addr + AxiAddrW'(offset));
          tbl_data.mask[lane] <= 1'b1;
        end
        tbl_data.err  <= 1'b0;
        tbl_data.last <= burst.last && (first + count == burst.elems);
        if (first + count == burst.elems) begin
          void'(flight_queue.pop_front());
          flight_beat = 0;
          if (burst.last) begin
            table_pending = 1'b0;
            table_done_cycle = cycle;
          end
        end else begin
          flight_beat++;
        end
      end
    end
  end

  // ===========================================================================
  // Sample driver
  // ===========================================================================

  function automatic ang_smp_t make_sample(record_t rec, int c);
    ang_smp_t element;
    element.sample  = rec.samples[c];
    element.chan    = ChanW'(c);
    element.doppler = DopplerW'(rec.k);
    element.fold    = DarFoldW'(rec.fold);
    element.last    = (c == int'(cfg.channels) - 1);
    return element;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      smp_valid <= 1'b0;
    end else begin
      // armed by start_i as the block sees it, so the first sample can follow at once
      if (start) smp_enable = 1'b1;
      if (smp_valid && smp_ready) begin
        if (smp_position == 0) begin
          records_accepted++;
          if (first_accept_cycle < start_cycle) first_accept_cycle = cycle;
        end
        smp_position++;
        if (smp_position == int'(cfg.channels)) begin
          void'(smp_queue.pop_front());
          smp_position = 0;
        end
      end
      if (!(smp_valid && !smp_ready)) begin
        if (smp_enable && smp_queue.size() > 0 && $urandom_range(99) >= smp_gap_pct) begin
          smp_valid <= 1'b1;
          smp       <= make_sample(smp_queue[0], smp_position);
        end else begin
          smp_valid   <= 1'b0;
          smp.sample  <= $urandom();
          smp.chan    <= ChanW'($urandom());
          smp.doppler <= DopplerW'($urandom());
          smp.fold    <= DarFoldW'($urandom());
          smp.last    <= 1'($urandom());
        end
      end
    end
  end

  // ===========================================================================
  // Result checker
  // ===========================================================================

  function automatic string lq_name(logic [2:0] index);
    string names[AngLqCount] = '{"P[u*-1]", "P[u*]", "P[u*+1]", "Q[v*-1]", "Q[v*]", "Q[v*+1]"};
    return names[index];
  endfunction

  task automatic compare_result(record_t rec, ang_res_t actual);
    string where = $sformatf("record %0d (k %0d, n %0d, kind %0d)", rec.index, rec.k, rec.fold,
                             rec.kind);
    result_checks++;
    if (actual.valid !== rec.expected.valid)
      fail($sformatf("%s: valid %0d, expected %0d", where, actual.valid, rec.expected.valid));
    if (actual.az_bin !== rec.expected.az_bin)
      fail($sformatf("%s: az_bin %0d, expected %0d", where, actual.az_bin, rec.expected.az_bin));
    if (actual.el_bin !== rec.expected.el_bin)
      fail($sformatf("%s: el_bin %0d, expected %0d", where, actual.el_bin, rec.expected.el_bin));
    for (int i = 0; i < AngLqCount; i++) begin
      if (actual.lq[i] !== rec.expected.lq[i])
        fail($sformatf("%s: Lq(%s) 0x%04h, expected 0x%04h", where, lq_name(3'(i)), actual.lq[i],
                       rec.expected.lq[i]));
    end
  endtask

  always @(posedge clk) begin
    res_ready <= ($urandom_range(99) >= res_stall_pct);
    if (rst_n && !flush && res_valid && res_ready) begin
      if (res_queue.size() == 0) begin
        fail("result without a record");
      end else begin
        compare_result(res_queue[0], res);
        void'(res_queue.pop_front());
        results_accepted++;
      end
    end
  end

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

  // Work accepted and not yet delivered keeps busy_o high
  always @(posedge clk) begin
    if (rst_n && !flush && !start && !busy) begin
      if (table_pending) fail("busy_o low while the table loads");
      if (records_accepted > results_accepted)
        fail($sformatf("busy_o low with %0d records in flight", records_accepted - results_accepted
                       ));
    end
  end

  // An offered result or table read is held until taken, except by a flush
  logic     res_held;
  ang_res_t res_last;
  logic     cmd_held;
  rd_cmd_t  cmd_last;

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (res_held && (!res_valid || res !== res_last)) fail("offered result changed before it was taken");
      if (cmd_held && (!tbl_cmd_valid || tbl_cmd !== cmd_last))
        fail("offered table read changed before it was taken");
    end
    res_held <= rst_n && !flush && res_valid && !res_ready;
    res_last <= res;
    cmd_held <= rst_n && !flush && tbl_cmd_valid && !tbl_cmd_ready;
    cmd_last <= tbl_cmd;
  end

  // No output is active in reset. State is random until the first clock edge
  // in reset, so the check starts after it.
  int reset_edges;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges > 0) begin
      if (busy || res_valid || tbl_cmd_valid) fail("output active in reset");
      for (int b = 0; b < AngBanks; b++) begin
        if (bank_req[b].req) fail($sformatf("bank %0d requested in reset", b));
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic job_t default_job(int a_log2, int rows, int e_log2, int chan);
    job_t job;
    job.chan          = chan;
    job.log2d         = $urandom_range(FftLog2Max, FftLog2Min);
    job.a_log2        = a_log2;
    job.rows          = rows;
    job.e_log2        = e_log2;
    job.az_scale      = $urandom_range((1 << AngAzStages) - 1);
    job.el_scale      = $urandom_range((1 << AngElStages) - 1);
    job.flags         = TblCal;
    job.records       = 6;
    job.kind          = SmpMixed;
    job.edge_bins     = 0;
    job.folds         = 0;
    job.latency_min   = 2;
    job.latency_max   = $urandom_range(60, 2);
    job.smp_gap_pct   = $urandom_range(40);
    job.res_stall_pct = $urandom_range(50);
    job.early_sample  = 1'b0;
    return job;
  endfunction

  function automatic int draw_kind();
    int roll = $urandom_range(99);
    if (roll < 30) return SmpTarget;
    if (roll < 50) return SmpNoise;
    if (roll < 62) return SmpSmall;
    if (roll < 72) return SmpRails;
    if (roll < 80) return SmpDelta;
    if (roll < 88) return SmpConst;
    return SmpZero;
  endfunction

  function automatic int draw_bin(int log2d, bit edge_bins);
    int d = 1 << log2d;
    int edges[6] = '{d / 2, d / 2 + 1, d / 2 - 1, d / 2 - 2, 0, d - 1};
    if (edge_bins || $urandom_range(3) == 0) return edges[$urandom_range(5)];
    return $urandom_range(d - 1);
  endfunction

  // Folds at both ends of the range half of the time, as they give the
  // largest unfolded bins
  function automatic int draw_fold(int folds);
    int half = 1 << (folds - 1);
    if ($urandom_range(1) == 0) return ($urandom_range(1) == 0) ? -half : half - 1;
    return int'($urandom_range(2 * half - 1)) - half;
  endfunction

  function automatic logic [AxiAddrW-1:0] draw_table_base(int chan);
    logic [AxiAddrW-1:0] base = {1'b0, 7'($urandom()), $urandom()} & ~AxiAddrW'(15);
    // Half of the tables cross a 4-KB boundary, which splits a burst
    if ($urandom_range(1) == 0)
      base = (base | AxiAddrW'(4095)) + 1 - AxiAddrW'(16 * $urandom_range((chan + 1) / 2, 1));
    return base;
  endfunction

  // Configuration of the job, with every unrelated field random
  task automatic set_config(job_t job);
    cfg_t                   next;
    logic [$bits(cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(cfg_t); i++) bits[i] = 1'($urandom());
    next = cfg_t'(bits);
    next.pass     = ($urandom_range(1) == 0) ? PASS_RANGE : PASS_BOTH;
    next.ang_en   = 1'b1;
    next.dar_en   = (job.folds != 0);
    next.channels = ChanCntW'(job.chan);
    next.fft_log2 = FftLog2W'(job.log2d);
    next.a_log2   = AngALog2W'(job.a_log2);
    next.rows     = AngRowsW'(job.rows);
    next.e_log2   = AngELog2W'(job.e_log2);
    next.az_scale = AngAzStages'(job.az_scale);
    next.el_scale = AngElStages'(job.el_scale);
    next.tbl_base = draw_table_base(job.chan);
    cfg <= next;
    @(posedge clk);
  endtask

  // Draws the table and every record of the job, with their expected results
  task automatic prepare_job(job_t job);
    job_number++;
    job_name = $sformatf("job %0d, grid %0dx%0d, E %0d, C %0d, D %0d, flags 0x%02h, H %0d",
                         job_number, job.rows, 1 << job.a_log2, 1 << job.e_log2, job.chan,
                         1 << job.log2d, job.flags, (job.folds != 0) ? 1 << job.folds : 0);
    set_config(job);
    ang_job(job.chan, job.log2d, job.a_log2, job.rows, job.e_log2, job.az_scale, job.el_scale,
            longint'(cfg.tbl_base), job.flags);
    for (int i = 0; i < TableWords; i++) table_words[i] = (i < 2 * job.chan) ? ang_table_word(i) : 0;

    sat_expected = 0;
    for (int i = 0; i < job.records; i++) begin
      record_t     rec;
      int unsigned words[ResultWords];
      longint      clips;
      rec.index = i;
      rec.k     = draw_bin(job.log2d, job.edge_bins != 0);
      rec.fold  = (job.folds != 0) ? draw_fold(job.folds) : 0;
      rec.kind  = (job.kind == SmpMixed) ? draw_kind() : job.kind;
      ang_record(rec.k, rec.fold, rec.kind, rec.samples, words, clips);
      rec.expected.valid  = words[0][0];
      rec.expected.az_bin = AngColW'(words[1]);
      rec.expected.el_bin = AngElBinW'(words[2]);
      for (int l = 0; l < AngLqCount; l++) rec.expected.lq[l] = LqW'(words[3+l]);
      sat_expected += clips;
      smp_queue.push_back(rec);
      res_queue.push_back(rec);
    end
    if (sat_expected > SatMax) sat_expected = SatMax;

    latency_min   = job.latency_min;
    latency_max   = job.latency_max;
    smp_gap_pct   = job.smp_gap_pct;
    res_stall_pct = job.res_stall_pct;
  endtask

  // Job start, then the range-pass start with the loan
  task automatic start_job(job_t job, bit first_cycle = 1'b0);
    scramble_banks();
    table_commands = 0;
    if (!first_cycle) repeat ($urandom_range(3)) @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    if (!job.early_sample) repeat ($urandom_range(6)) @(posedge clk);
    loan <= 1'b1;
    if ($urandom_range(1) == 0) @(posedge clk);
    start <= 1'b1;
    start_cycle        = cycle;
    first_accept_cycle = -1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_idle(int bound);
    int waited = 0;
    while ((smp_queue.size() > 0 || res_queue.size() > 0 || table_pending || busy) &&
           waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= bound)
      fail($sformatf("no end after %0d cycles: %0d records to send, %0d results due, busy %0d",
                     bound, smp_queue.size(), res_queue.size(), busy));
    repeat (2) @(posedge clk);
  endtask

  task automatic end_job(job_t job);
    int bound = 20000 + job.records * (6000 + 40 * job.chan) + 4 * job.latency_max;
    wait_idle(bound);
    job_checks++;
    if (table_commands != 1) fail($sformatf("%0d table reads", table_commands));
    if (longint'(sat_count) != sat_expected)
      fail($sformatf("sat_count_o %0d, expected %0d", sat_count, sat_expected));
    smp_enable = 1'b0;
    loan <= 1'b0;
    @(posedge clk);
    $display("%s: %0d records, %0d saturations, table in %0d cycles, first sample at %0d",
             job_name, job.records, sat_expected, table_done_cycle - start_cycle,
             first_accept_cycle - start_cycle);
  endtask

  task automatic run_job(job_t job);
    prepare_job(job);
    start_job(job);
    end_job(job);
  endtask

  // Flush, then check the return to idle and the quiet ports after it
  task automatic flush_now(string where);
    int waited = 0;
    $display("%s: flush %s at cycle %0d", job_name, where, cycle);
    flush <= 1'b1;
    @(posedge clk);
    clear_traffic();
    while (busy && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    flush_checks++;
    if (waited > FlushBound) fail($sformatf("busy_o still high %0d cycles into the flush", waited));
    repeat ($urandom_range(3)) @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    repeat (20) begin
      if (res_valid || tbl_cmd_valid || busy) fail("output active after the flush");
      @(posedge clk);
    end
    loan <= 1'b0;
    @(posedge clk);
  endtask

  // Flush once the chosen record is partly sent
  task automatic flush_job(job_t job, int after_records);
    int waited = 0;
    prepare_job(job);
    start_job(job);
    while (!(records_accepted > after_records && smp_position > 0) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) fail("flush point not reached");
    flush_now($sformatf("in record %0d", after_records));
  endtask

  // Flush in the cycle in which the table load or the engine holds the given
  // state. The state is read at the falling edge, so the flush meets it at
  // the next rising edge.
  localparam int unsigned TableStates = 4;
  localparam int unsigned EngineStates = 9;
  localparam int unsigned EngineSelQ = 5;

  task automatic flush_in_state(job_t job, bit engine, int state);
    string table_names[TableStates] = '{"TblIdle", "TblCmd", "TblData", "TblLoaded"};
    string engine_names[EngineStates] = '{
        "StIdle", "StAz", "StNbrP", "StLqP", "StEl", "StSelQ", "StNbrQ", "StLqQ", "StResult"};
    string name = engine ? engine_names[state] : table_names[state];
    int waited = 0;
    int now;
    prepare_job(job);
    start_job(job);
    forever begin
      @(negedge clk);
      now = engine ? int'(u_dut.u_eng.state_q) : int'(u_dut.u_in.tbl_state_q);
      if (now == state || waited >= 200000) break;
      waited++;
    end
    if (waited >= 200000) fail($sformatf("state %s not reached", name));
    flush_now($sformatf("in state %s", name));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    job_t job;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ang_seed(seed);
    errors        = 0;
    result_checks = 0;
    job_checks    = 0;
    flush_checks  = 0;
    job_number    = 0;
    job_name      = "reset";
    reset_edges   = 0;
    for (int b = 0; b < AngBanks; b++) begin
      bank_reads[b]  = 0;
      bank_writes[b] = 0;
    end
    clear_traffic();
    scramble_banks();
    cfg       = '0;
    job_start = 1'b0;
    start     = 1'b0;
    flush     = 1'b0;
    loan      = 1'b0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // the grids of the specification's tests
    job = default_job(3, 1, 0, 8);
    run_job(job);
    job = default_job(4, 1, 0, 12);
    job.flags = TblCal | TblTdm;
    run_job(job);
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    run_job(job);
    job = default_job(5, 16, 5, 256);
    job.flags = TblCal | TblDuplicate;
    run_job(job);
    job = default_job(7, 4, 0, 192);
    job.flags = TblCal | TblTdm | TblOutside;
    run_job(job);
    job = default_job(7, 4, 2, 256);
    job.records = 4;
    run_job(job);

    // E = 32 on a single row, E = 1 on several rows
    job = default_job(3, 1, 5, 10);
    job.flags = TblCal | TblDuplicate | TblDisabled;
    run_job(job);
    job = default_job(5, 8, 0, 200);
    run_job(job);

    // duplicates, disabled channels and entries outside the grid
    job = default_job(4, 2, 1, 64);
    job.flags = TblDuplicate | TblDisabled | TblOutside;
    run_job(job);
    job = default_job(3, 3, 2, 40);
    job.flags = TblOutside | TblDisabled;
    job.kind = SmpTarget;
    run_job(job);
    job = default_job(3, 2, 1, 7);
    job.flags = TblDuplicate | TblOutside | TblCal;
    run_job(job);

    // TDM rotation at the Doppler bins near -D/2, D/2-1 and 0
    for (int log2d = FftLog2Min; log2d <= FftLog2Max; log2d += 2) begin
      job = default_job(4, 4, 2, 48);
      job.log2d = log2d;
      job.flags = TblCal | TblTdm;
      job.edge_bins = 1;
      job.records = 8;
      run_job(job);
    end

    // TDM rotation of unfolded bins with DAR_EN, every D and every fold
    // count, Doppler bins at the edges, and the extreme folds
    for (int log2d = FftLog2Min; log2d <= FftLog2Max; log2d++) begin
      job = default_job(4, 4, 2, 48);
      job.log2d = log2d;
      job.flags = TblCal | TblTdm;
      job.edge_bins = 1;
      job.folds = DarFoldsMax;
      job.records = 8;
      run_job(job);
    end
    for (int folds = DarFoldsMin; folds <= DarFoldsMax; folds++) begin
      job = default_job(5, 4, 2, 192);
      job.flags = TblAll;
      job.folds = folds;
      job.kind = SmpTarget;
      job.records = 6;
      run_job(job);
    end
    job = default_job(3, 2, 1, 16);
    job.log2d = FftLog2Max;
    job.flags = TblTdm | TblRailGain;
    job.kind = SmpRails;
    job.folds = DarFoldsMax;
    job.az_scale = 0;
    job.el_scale = 0;
    job.records = 8;
    job.smp_gap_pct = 0;
    run_job(job);

    // equal powers: zero, one populated cell, a constant grid and a real cosine
    for (int kind = SmpZero; kind <= SmpMirror; kind++) begin
      job = default_job(4, 2, 3, 32);
      job.flags = 0;
      job.kind = kind;
      job.az_scale = (kind == SmpMirror) ? (1 << AngAzStages) - 1 : 0;
      job.el_scale = 0;
      run_job(job);
    end

    // saturations in every step, without stage halving
    job = default_job(6, 2, 2, 128);
    job.flags = TblCal | TblTdm | TblRailGain;
    job.kind = SmpRails;
    job.az_scale = 0;
    job.el_scale = 0;
    run_job(job);
    job = default_job(5, 4, 3, 128);
    job.flags = TblTdm | TblRailGain;
    job.kind = SmpNoise;
    job.az_scale = 0;
    run_job(job);

    // back to back records alternate the grid pairs
    job = default_job(5, 2, 1, 64);
    job.flags = TblAll;
    job.records = 16;
    job.smp_gap_pct = 0;
    job.res_stall_pct = 0;
    run_job(job);
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    job.records = 10;
    job.smp_gap_pct = 0;
    job.res_stall_pct = 80;
    run_job(job);

    // first sample in the cycle after start_i, table 200 cycles away
    job = default_job(6, 4, 4, 192);
    job.flags = TblCal | TblTdm | TblDisabled;
    job.early_sample = 1'b1;
    job.latency_min = 200;
    job.latency_max = 200;
    job.smp_gap_pct = 0;
    run_job(job);
    job = default_job(3, 1, 0, 8);
    job.early_sample = 1'b1;
    job.latency_min = 200;
    job.latency_max = 200;
    job.smp_gap_pct = 0;
    job.records = 3;
    run_job(job);

    // flush in mid-record, then a job whose results must match again
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    job.records = 8;
    flush_job(job, 2);
    job = default_job(5, 16, 5, 256);
    job.flags = TblAll;
    run_job(job);
    job = default_job(4, 1, 0, 12);
    job.smp_gap_pct = 0;
    flush_job(job, 0);
    job = default_job(4, 1, 0, 12);
    run_job(job);

    // results held until every grid pair is full, then released
    job = default_job(5, 4, 2, 128);
    job.flags = TblAll;
    job.records = 8;
    job.smp_gap_pct = 0;
    job.res_stall_pct = 100;
    prepare_job(job);
    start_job(job);
    repeat (30000) @(posedge clk);
    res_stall_pct = 10;
    end_job(job);

    // flush with every grid pair full and a result offered
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    job.records = 8;
    job.smp_gap_pct = 0;
    job.res_stall_pct = 100;
    prepare_job(job);
    start_job(job);
    repeat (30000) @(posedge clk);
    if (!res_valid) fail("no result offered under back-pressure");
    flush_now("with a result offered");
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    run_job(job);

    // flush while the table loads
    job = default_job(7, 4, 2, 256);
    job.latency_min = 150;
    job.latency_max = 200;
    prepare_job(job);
    start_job(job);
    repeat (60) @(posedge clk);
    flush_now("in the table load");
    job = default_job(6, 2, 1, 100);
    run_job(job);

    // flush in every table and engine state, E = 1 for the single elevation
    // candidate, and a flush with the table idle after it
    for (int state = 1; state < TableStates; state++) begin
      job = default_job(4, 2, 1, 24);
      job.latency_min = 20;
      job.latency_max = 40;
      flush_in_state(job, 1'b0, state);
    end
    flush_now("with the table idle");
    for (int state = 0; state < EngineStates; state++) begin
      job = default_job(4, 2, (state == EngineSelQ) ? 0 : 1, 24);
      job.records = 3;
      job.smp_gap_pct = 0;
      flush_in_state(job, 1'b1, state);
    end
    job = default_job(4, 2, 1, 24);
    run_job(job);

    // reset in mid-record, then a job in the first cycle after it
    job = default_job(6, 4, 4, 192);
    job.flags = TblAll;
    job.records = 8;
    prepare_job(job);
    start_job(job);
    while (!(records_accepted > 3 && smp_position > 0)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_traffic();
    loan <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    job = default_job(5, 4, 2, 100);
    job.flags = TblAll;
    prepare_job(job);
    start_job(job, 1'b1);
    end_job(job);

    // reset with a result offered, then a job in the first cycle after it
    job = default_job(4, 2, 1, 32);
    job.records = 8;
    job.smp_gap_pct = 0;
    job.res_stall_pct = 100;
    prepare_job(job);
    start_job(job);
    repeat (20000) @(posedge clk);
    if (!res_valid) fail("no result offered under back-pressure");
    $display("%s: reset with a result offered at cycle %0d", job_name, cycle);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_traffic();
    loan <= 1'b0;
    job = default_job(3, 1, 0, 1);
    job.records = 4;
    prepare_job(job);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    start_job(job, 1'b1);
    end_job(job);

    // random geometries
    for (int i = 0; i < 6; i++) begin
      automatic int a_log2 = $urandom_range(AngALog2Max, AngALog2Min);
      automatic int rows = $urandom_range((AngGridMax >> a_log2) < AngRowsMax ? (AngGridMax >> a_log2) :
                                AngRowsMax, 1);
      automatic int e_min = $clog2(rows);
      job = default_job(a_log2, rows, ($urandom_range(3) == 0) ? 0 : $urandom_range(
                        AngELog2Max, e_min), $urandom_range(MaxChan, 1));
      job.flags = $urandom_range(63);
      job.records = $urandom_range(8, 2);
      job.folds = ($urandom_range(1) == 0) ? 0 : $urandom_range(DarFoldsMax, DarFoldsMin);
      run_job(job);
    end

    for (int b = 0; b < AngBanks; b++) begin
      $display("bank %2d: %0d reads, %0d writes", b, bank_reads[b], bank_writes[b]);
      if (b < BankScr && (bank_reads[b] == 0 || bank_writes[b] == 0))
        fail($sformatf("table or grid bank %0d unused", b));
    end
    $display("%0d jobs, %0d flushes, %0d results checked, %0d errors", job_checks, flush_checks,
             result_checks, errors);
    if (errors == 0 && job_checks >= 30 && flush_checks >= 17 && result_checks >= 150)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * 20_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
