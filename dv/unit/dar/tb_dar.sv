// =============================================================================
// tb_dar.sv : eu_dar unit testbench
// =============================================================================

module tb_dar;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function void dar_mem_setup(
    input int unsigned seed,
    input int unsigned hit_rate,
    input int unsigned power_mode
  );
  import "DPI-C" function int dar_mem_set(
    input longint unsigned addr,
    input int unsigned     word
  );
  import "DPI-C" function int unsigned dar_mem_word(input longint unsigned addr);
  import "DPI-C" function void dar_configure(
    input int unsigned     folds,
    input int unsigned     log2d,
    input int unsigned     fft_log2,
    input int unsigned     ratio,
    input longint unsigned base,
    input int unsigned     stride
  );
  import "DPI-C" function int dar_plan(
    input int unsigned k,
    input int unsigned r
  );
  import "DPI-C" function longint unsigned dar_plan_addr(input int index);
  import "DPI-C" function int unsigned dar_plan_cells(input int index);
  import "DPI-C" function int dar_plan_last(input int index);
  import "DPI-C" function longint unsigned dar_cell(
    input int unsigned k,
    input int unsigned r,
    input int          fold,
    input int unsigned place
  );
  import "DPI-C" function int dar_expect(
    input  int unsigned k,
    input  int unsigned r,
    output int          fold,
    output int          hit,
    output int          multi
  );

  localparam longint unsigned AddrMask = (64'd1 << AxiAddrW) - 1;
  localparam int unsigned RatioMax = (1 << DarRatioW) - 1;
  localparam int unsigned CaseCycles = 400000;

  // Powers of the map: full range, small values that tie, or zero
  localparam int unsigned PowerFull = 0;
  localparam int unsigned PowerTies = 1;
  localparam int unsigned PowerZero = 2;

  // What starts the flush or reset of a case, counted from its first
  // occurrence after `after` records were sent
  typedef enum int {
    StopNone,
    StopWalkIdle,
    StopSetup,
    StopMul,
    StopReady,
    StopSecond,
    StopCmdStall,
    StopMidRecord,
    StopResultWait,
    StopQueueFull,
    StopRandom
  } stop_e;

  typedef struct {
    string           name;
    int unsigned     folds;
    int unsigned     log2d;
    int unsigned     fft_log2;
    int unsigned     ratio;
    longint unsigned base;
    int unsigned     stride;
    int unsigned     records;
    int unsigned     hit_rate;
    int unsigned     power_mode;
    int unsigned     req_gap;
    int unsigned     cmd_stall;
    int unsigned     res_stall;
    int unsigned     lat_min;
    int unsigned     lat_max;
    int unsigned     beat_gap;
    stop_e           stop;
    bit              reset;
    int unsigned     after;
    bit              directed;
  } case_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     cells;
    bit              last;
    int unsigned     record;
  } cmd_exp_t;

  typedef struct {
    int          fold;
    int          hit;
    int          multi;
    int unsigned record;
    int unsigned k;
    int unsigned r;
  } res_exp_t;

  typedef struct {
    longint       due;
    logic [127:0] data;
    logic [3:0]   mask;
  } beat_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  // Reset from time 0, and again in the middle of some cases
  assign rst_n = !boot_reset && !traffic_reset;

  initial clk = 1'b0;
  always #1 clk = !clk;

  cfg_t     cfg;
  logic     start;
  logic     flush;
  logic     req_valid;
  logic     req_ready;
  dar_req_t req;
  logic     cmd_valid;
  logic     cmd_ready;
  dar_cmd_t cmd;
  logic     data_valid;
  rd_beat_t data;
  logic     res_valid;
  logic     res_ready;
  dar_res_t res;
  logic     busy;

  eu_dar u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .start_i     (start),
      .flush_i     (flush),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req),
      .cmd_valid_o (cmd_valid),
      .cmd_ready_i (cmd_ready),
      .cmd_o       (cmd),
      .data_valid_i(data_valid),
      .data_i      (data),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res),
      .busy_o      (busy)
  );

  // ===========================================================================
  // Case state
  // ===========================================================================

  case_t       cur;
  int unsigned rec_k            [ $];
  int unsigned rec_r            [ $];
  cmd_exp_t    cmd_q            [ $];
  res_exp_t    res_q            [ $];
  beat_t       flight_q         [ $];

  longint      cycle;
  int          errors;
  bit          running;
  bit          stop_armed;
  int unsigned sent;
  int unsigned accepted;
  int unsigned results;
  int unsigned commands;
  int unsigned beats;
  int unsigned outstanding;
  int unsigned reset_cycles;
  bit          after_stop;
  longint      last_due;
  longint      first_cmd_cycle;
  longint      last_start_cycle;
  int unsigned starts_seen;
  int unsigned splits_at_start;
  longint      prev_cmd_cycle;
  int unsigned prev_cmd_record;
  longint      hyp_cycles;
  int unsigned hyp_gaps;
  int unsigned split_cmds;
  bit          start_pending;
  bit          results_full_seen;
  logic        boot_reset;
  logic        traffic_reset;

  // Flush and reset coverage: which states of eu_dar they met
  int unsigned stop_walk        [ 3];
  int unsigned stop_eng         [ 3];
  int unsigned stop_second;
  int unsigned stop_scoring;
  int unsigned stop_results;
  int unsigned total_records;
  int unsigned total_commands;
  int unsigned model_errors;
  int unsigned hits_seen;
  int unsigned multis_seen;
  int unsigned folds_seen       [16];

  task automatic fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d (%s): %s", cycle, cur.name, text);
  endtask

  // ===========================================================================
  // Expected values
  // ===========================================================================

  task automatic expect_record(int unsigned k, int unsigned r);
    int       count;
    res_exp_t e;
    count = dar_plan(k, r);
    if (count <= 0) begin
      model_errors++;
      fail($sformatf("no command plan for k %0d, r %0d", k, r));
      return;
    end
    for (int i = 0; i < count; i++) begin
      cmd_exp_t c;
      c.addr   = dar_plan_addr(i);
      c.cells  = dar_plan_cells(i);
      c.last   = dar_plan_last(i) != 0;
      c.record = accepted;
      cmd_q.push_back(c);
    end
    if (dar_expect(k, r, e.fold, e.hit, e.multi) != 0) begin
      model_errors++;
      fail($sformatf("model and second implementation disagree, k %0d, r %0d", k, r));
    end
    e.record = accepted;
    e.k      = k;
    e.r      = r;
    res_q.push_back(e);
  endtask

  function automatic logic [127:0] beat_data(longint unsigned addr, int unsigned cells);
    logic [127:0] d;
    for (int lane = 0; lane < 4; lane++) begin
      // Lanes past the cells carry other data, hits included
      d[32*lane+:32] = {$urandom()};
      if (lane < cells) begin
        d[32*lane+:32] = dar_mem_word((addr + longint'(lane) * longint'(cur.stride)) & AddrMask);
      end
    end
    return d;
  endfunction

  // ===========================================================================
  // Stop trigger
  // ===========================================================================

  // The trigger looks at the state of eu_dar to place a flush or reset in
  // each of its phases. Expected values never come from it.

  function automatic bit stop_now();
    if (!stop_armed || cur.stop == StopNone || sent < cur.after) return 1'b0;
    unique case (cur.stop)
      StopWalkIdle:   return int'(u_dut.u_cmd.walk_q) == 0 && busy;
      StopSetup:      return int'(u_dut.u_cmd.walk_q) == 1;
      StopMul:        return int'(u_dut.u_cmd.eng_q) == 1;
      StopReady:      return int'(u_dut.u_cmd.eng_q) == 2;
      StopSecond:     return u_dut.u_cmd.second_q;
      StopCmdStall:   return cmd_valid && !cmd_ready;
      StopMidRecord:  return u_dut.u_score.cells_q != 0 || u_dut.u_score.fold_q != 0;
      StopResultWait: return res_valid && !res_ready;
      StopQueueFull:  return req_valid && !req_ready;
      StopRandom:     return $urandom_range(199) == 0;
      default:        return 1'b0;
    endcase
  endfunction

  task automatic note_stop();
    stop_walk[int'(u_dut.u_cmd.walk_q)]++;
    stop_eng[int'(u_dut.u_cmd.eng_q)]++;
    if (u_dut.u_cmd.second_q) stop_second++;
    if (u_dut.u_score.cells_q != 0 || u_dut.u_score.fold_q != 0) stop_scoring++;
    if (res_valid) stop_results++;
  endtask

  task automatic drop_expectations();
    // Beats of commands issued before the stop are lost, as they may be
    cmd_q.delete();
    res_q.delete();
    flight_q.delete();
    outstanding = 0;
  endtask

  // ===========================================================================
  // Drivers and monitors
  // ===========================================================================

  always @(posedge clk) begin
    bit          deliver;
    logic [31:0] idle_word;
    cycle <= cycle + 1;
    if (!running) begin
      req_valid  <= 1'b0;
      cmd_ready  <= 1'b0;
      res_ready  <= 1'b0;
      data_valid <= 1'b0;
      flush      <= 1'b0;
      start      <= 1'b0;
    end else if (!rst_n) begin
      if (cmd_valid || res_valid || busy) fail("output or busy asserted in reset");
      req_valid  <= 1'b0;
      data_valid <= 1'b0;
      cmd_ready  <= 1'b0;
      res_ready  <= 1'b0;

      // The cycle after reset already offers a record
      reset_cycles = reset_cycles - 1;
      if (reset_cycles == 0) begin
        traffic_reset <= 1'b0;
        after_stop = 1'b1;
        if (sent < rec_k.size()) begin
          req_valid     <= 1'b1;
          req.doppler   <= DopplerW'(rec_k[sent]);
          req.range_bin <= RangeW'(rec_r[sent]);
        end
      end
    end else begin
      start <= start_pending;
      start_pending = 1'b0;

      // After a flush or reset nothing is left
      if (after_stop) begin
        if (busy || cmd_valid || res_valid) fail("state left after a flush or reset");
        after_stop = 1'b0;
      end

      // Anything unreturned keeps busy_o up
      if (outstanding != 0 && !busy) fail("busy low with records unreturned");

      if (flush) begin
        // A record taken in the flush cycle is dropped with the others
        if (req_valid && req_ready) sent++;
        flush <= 1'b0;
        drop_expectations();
        after_stop = 1'b1;
      end else begin

        // Records
        if (req_valid && req_ready) begin
          expect_record(32'(req.doppler), 32'(req.range_bin));
          accepted++;
          outstanding++;
          sent++;
        end

        // Commands
        if (cmd_valid && cmd_ready) begin
          cmd_exp_t e;
          beat_t    b;
          commands++;
          total_commands++;
          if (cmd_q.size() == 0) begin
            fail("command with none expected");
          end else begin
            e = cmd_q.pop_front();
            if (cmd.cmd.addr !== AxiAddrW'(e.addr) || int'(cmd.cmd.runs1) != e.cells ||
                cmd.last !== e.last) begin
              fail($sformatf(
                   "record %0d command: addr %h cells %0d last %0d, expected %h %0d %0d",
                   e.record,
                   cmd.cmd.addr,
                   cmd.cmd.runs1,
                   cmd.last,
                   e.addr,
                   e.cells,
                   e.last
                   ));
            end
            if (cmd.cmd.run_elems != 1 || cmd.cmd.stride1 !== StrideW'(cur.stride) ||
                cmd.cmd.runs2 != 1 || cmd.cmd.stride2 != 0 || cmd.cmd.gather !== 1'b1) begin
              fail("command shape");
            end
            // Record starts and hypothesis spacing, for the rate
            if (e.record != prev_cmd_record || prev_cmd_cycle < 0) begin
              if (first_cmd_cycle < 0) first_cmd_cycle = cycle;
              last_start_cycle = cycle;
              starts_seen++;
              splits_at_start = split_cmds;
            end else if (e.cells == 3) begin
              hyp_cycles += cycle - prev_cmd_cycle;
              hyp_gaps++;
            end
            if (e.cells < 3) split_cmds++;
            prev_cmd_cycle  = cycle;
            prev_cmd_record = e.record;
          end
          b.due = cycle + longint'($urandom_range(cur.lat_max, cur.lat_min));
          if (b.due <= last_due) b.due = last_due + 1;
          last_due = b.due;
          b.data   = beat_data(64'(cmd.cmd.addr), int'(cmd.cmd.runs1));
          b.mask   = 4'((1 << cmd.cmd.runs1) - 1);
          flight_q.push_back(b);
        end

        // Results
        if (res_valid && res_ready) begin
          res_exp_t e;
          results++;
          if (res_q.size() == 0) begin
            fail("result with none expected");
          end else begin
            e = res_q.pop_front();
            outstanding--;
            if (int'(res.fold) != e.fold || res.hit !== 1'(e.hit) || res.multi !== 1'(e.multi)) begin
              fail($sformatf(
                   "record %0d (k %0d, r %0d): fold %0d hit %0d multi %0d, expected %0d %0d %0d",
                   e.record,
                   e.k,
                   e.r,
                   res.fold,
                   res.hit,
                   res.multi,
                   e.fold,
                   e.hit,
                   e.multi
                   ));
            end
            if (e.hit != 0) hits_seen++;
            if (e.multi != 0) multis_seen++;
            folds_seen[e.fold&15]++;
          end
        end
      end

      // Flush or reset
      if (!flush && stop_now()) begin
        note_stop();
        stop_armed = 1'b0;
        if (cur.reset) begin
          traffic_reset <= 1'b1;
          reset_cycles = $urandom_range(4, 1);
          drop_expectations();
        end else begin
          flush <= 1'b1;
        end
      end

      // Next record; a flush may drop one that was offered
      if (!req_valid || req_ready || flush) begin
        if (sent < rec_k.size() && $urandom_range(99) >= cur.req_gap) begin
          req_valid     <= 1'b1;
          req.doppler   <= DopplerW'(rec_k[sent]);
          req.range_bin <= RangeW'(rec_r[sent]);
        end else begin
          req_valid <= 1'b0;
        end
      end

      cmd_ready  <= ($urandom_range(99) >= cur.cmd_stall);
      res_ready  <= ($urandom_range(99) >= cur.res_stall);

      // Read data in command order, one beat a cycle at most
      data_valid <= 1'b0;
      deliver = (flight_q.size() > 0) && ($urandom_range(99) >= cur.beat_gap);
      if (deliver && flight_q[0].due <= cycle) begin
        beat_t b;
        b = flight_q.pop_front();
        data_valid <= 1'b1;
        data.data  <= b.data;
        data.mask  <= b.mask;
        data.last  <= 1'b1;
        data.err   <= 1'b0;
        beats++;
      end else begin
        // Drawn first, because Verilator 5.052 evaluates the right-hand side
        // once per 32-bit word of a wide packed-struct field
        idle_word = $urandom();
        data.data <= {4{idle_word}};
        idle_word = $urandom();
        data.mask <= 4'(idle_word);
      end
    end
  end

  // ===========================================================================
  // Case runner
  // ===========================================================================

  function automatic cfg_t make_cfg(case_t c);
    cfg_t v;
    v                = '0;
    v.fft_log2       = FftLog2W'(c.fft_log2);
    v.dar_en         = 1'b1;
    v.dar_folds      = DarFoldsW'(c.folds);
    v.dar_ratio      = DarRatioW'(c.ratio);
    v.dar_log2d      = DarLog2W'(c.log2d);
    v.dar_pm_base    = AxiAddrW'(c.base);
    v.dar_row_stride = StrideW'(c.stride);
    return v;
  endfunction

  task automatic run_case(case_t c);
    longint limit;
    cur             = c;
    cfg             = make_cfg(c);
    sent            = 0;
    accepted        = 0;
    results         = 0;
    commands        = 0;
    beats           = 0;
    outstanding     = 0;
    last_due        = 0;
    first_cmd_cycle = -1;
    starts_seen     = 0;
    split_cmds      = 0;
    hyp_cycles      = 0;
    hyp_gaps        = 0;
    prev_cmd_cycle  = -1;
    stop_armed      = 1'b1;
    after_stop      = 1'b0;
    drop_expectations();
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);

    @(posedge clk);
    start_pending = 1'b1;
    running       = 1'b1;

    limit         = cycle + longint'(CaseCycles);
    while (cycle < limit) begin
      @(posedge clk);
      if (rst_n && !flush && sent >= rec_k.size() && res_q.size() == 0 && cmd_q.size() == 0 &&
          flight_q.size() == 0 && outstanding == 0 && !req_valid) begin
        break;
      end
    end
    if (cycle >= limit) fail("case did not finish");

    // Idle and silent once every result is back
    repeat (20) begin
      @(posedge clk);
      if (busy || cmd_valid || res_valid) fail("not idle after the case");
    end
    running = 1'b0;
    total_records += rec_k.size();
    $display("case %-28s H %2d D_A %3d D_B %3d rho %7d: %4d records, %4d commands, %0d errors",
             c.name, 1 << c.folds, 1 << c.log2d, 1 << c.fft_log2, c.ratio, rec_k.size(), commands,
             errors);
    rec_k.delete();
    rec_r.delete();
    @(posedge clk);
  endtask

  // ===========================================================================
  // Random cases
  // ===========================================================================

  function automatic int unsigned draw_ratio();
    unique case ($urandom_range(
        5
    ))
      0: return $urandom_range(16, 1);
      1: return RatioMax - $urandom_range(15);
      2: return 1 << 14;
      3: return $urandom_range(1 << 16, 1 << 12);
      default: return $urandom_range(RatioMax, 1);
    endcase
  endfunction

  function automatic longint unsigned draw_base();
    longint unsigned b;
    unique case ($urandom_range(
        3
    ))
      0: b = 0;
      1: b = AddrMask + 1 - (longint'($urandom_range(1 << 16)) << 4);
      default: b = {$urandom(), $urandom()};
    endcase
    return b & AddrMask & ~longint'(15);
  endfunction

  function automatic int unsigned draw_stride();
    unique case ($urandom_range(
        3
    ))
      0: return 16;
      1: return ($urandom_range(1024, 1) << 4);
      2: return $urandom() & ~32'hF;
      default: return 4096;
    endcase
  endfunction

  function automatic case_t random_case(string name);
    case_t c;
    c.name = name;
    c.folds = $urandom_range(4, 1);
    c.log2d = $urandom_range(9, 5);
    c.fft_log2 = $urandom_range(9, 5);
    c.ratio = draw_ratio();
    c.base = draw_base();
    c.stride = draw_stride();
    c.records = $urandom_range(60, 10);
    c.hit_rate = $urandom_range(3) == 0 ? 0 : $urandom_range(600, 20);
    c.power_mode = $urandom_range(3) == 0 ?
        PowerTies : ($urandom_range(7) == 0 ? PowerZero : PowerFull);
    c.req_gap = $urandom_range(90);
    c.cmd_stall = $urandom_range(3) == 0 ? 0 : $urandom_range(80);
    c.res_stall = $urandom_range(3) == 0 ? 0 : $urandom_range(95);
    c.lat_min = $urandom_range(3) == 0 ? 1 : $urandom_range(120, 1);
    c.lat_max = c.lat_min + $urandom_range(80);
    c.beat_gap = $urandom_range(50);
    c.stop = StopNone;
    c.reset = 1'b0;
    c.after = 0;
    c.directed = 1'b0;
    return c;
  endfunction

  task automatic random_records(case_t c);
    for (int i = 0; i < c.records; i++) begin
      rec_k.push_back($urandom_range((1 << c.fft_log2) - 1));
      rec_r.push_back($urandom_range(MaxRange - 1));
    end
  endtask

  task automatic run_random(case_t c);
    dar_mem_setup($urandom(), c.hit_rate, c.power_mode);
    random_records(c);
    run_case(c);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  function automatic case_t quiet_case(string name, int unsigned folds, int unsigned log2d,
                                       int unsigned fft_log2, int unsigned ratio);
    case_t c;
    c            = random_case(name);
    c.folds      = folds;
    c.log2d      = log2d;
    c.fft_log2   = fft_log2;
    c.ratio      = ratio;
    c.hit_rate   = 0;
    c.power_mode = PowerFull;
    c.directed   = 1'b1;
    return c;
  endfunction

  task automatic set_hit(int unsigned k, int unsigned r, int fold, int unsigned place,
                         int unsigned power);
    if (dar_mem_set(dar_cell(k, r, fold, place), 32'h8000_0000 | power) != 0) begin
      fail("override table full");
    end
  endtask

  // Wrap at bin 0 and at D_A-1: with rho = 1.0 and D_A = D_B every hypothesis
  // lands on bin k, so k = 0 and k = D_B-1 give the two splits
  task automatic directed_wraps();
    case_t c;
    c = quiet_case("wrap at 0 and D_A-1", 3, 6, 6, 1 << 14);
    dar_mem_setup(1, 0, PowerFull);
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);
    rec_k.push_back(0);
    rec_r.push_back(5);
    rec_k.push_back(63);
    rec_r.push_back(6);
    rec_k.push_back(1);
    rec_r.push_back(7);
    rec_k.push_back(62);
    rec_r.push_back(1023);
    set_hit(0, 5, 0, 0, 100);
    set_hit(63, 6, 0, 2, 100);
    set_hit(1, 7, 0, 1, 5);
    run_case(c);

    // Wrapped cells with random hits all over
    c = quiet_case("wraps with random hits", 4, 5, 5, 1 << 14);
    c.hit_rate = 300;
    dar_mem_setup(2, c.hit_rate, PowerTies);
    for (int i = 0; i < 40; i++) begin
      rec_k.push_back((i % 2 != 0) ? 31 : 0);
      rec_r.push_back($urandom_range(1023));
    end
    run_case(c);
  endtask

  // No hit, one hit, several hits, equal scores
  task automatic directed_scores();
    case_t       c;
    int unsigned k;
    int unsigned r;

    // Hypotheses 16 bins apart in A: rho = 2^14 * 16 / D_B with D_B = 64
    c = quiet_case("no hit", 4, 9, 6, 1 << 12);
    dar_mem_setup(3, 0, PowerFull);
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);
    for (int i = 0; i < 8; i++) begin
      rec_k.push_back($urandom_range(63));
      rec_r.push_back($urandom_range(1023));
    end
    run_case(c);

    c = quiet_case("one hit per fold", 4, 9, 6, 1 << 12);
    dar_mem_setup(4, 0, PowerFull);
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);
    for (int fold = -8; fold < 8; fold++) begin
      k = $urandom_range(63);
      r = 64 + 8 * (fold + 8);
      rec_k.push_back(k);
      rec_r.push_back(r);
      set_hit(k, r, fold, $urandom_range(2), $urandom());
    end
    run_case(c);

    c = quiet_case("several hits", 4, 9, 6, 1 << 12);
    dar_mem_setup(5, 0, PowerFull);
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);
    for (int i = 0; i < 12; i++) begin
      k = $urandom_range(63);
      r = 300 + 4 * i;
      rec_k.push_back(k);
      rec_r.push_back(r);
      for (int j = 0; j < 4; j++) begin
        set_hit(k, r, int'($urandom_range(15)) - 8, $urandom_range(2), $urandom_range(1000));
      end
    end
    run_case(c);

    // Equal scores: the earlier hypothesis in visiting order keeps the best,
    // so +m loses to -m and both lose to a smaller |n|
    c = quiet_case("equal scores", 4, 9, 6, 1 << 12);
    dar_mem_setup(6, 0, PowerFull);
    dar_configure(c.folds, c.log2d, c.fft_log2, c.ratio, c.base, c.stride);
    for (int m = 1; m < 8; m++) begin
      k = $urandom_range(63);
      r = 500 + 4 * m;
      rec_k.push_back(k);
      rec_r.push_back(r);
      set_hit(k, r, m, 0, 777);
      set_hit(k, r, -m, 2, 777);
      set_hit(k, r, m + 1 < 8 ? -(m + 1) : -8, 1, 777);
    end
    k = 9;
    r = 900;
    rec_k.push_back(k);
    rec_r.push_back(r);
    set_hit(k, r, 0, 1, 0);
    set_hit(k, r, -8, 1, 0);
    run_case(c);

    // A zero power still hits
    c = quiet_case("zero powers", 2, 7, 7, 3 << 13);
    c.hit_rate = 200;
    dar_mem_setup(7, c.hit_rate, PowerZero);
    for (int i = 0; i < 30; i++) begin
      rec_k.push_back($urandom_range(127));
      rec_r.push_back($urandom_range(1023));
    end
    run_case(c);
  endtask

  // H = 2 and H = 16 at the sizes' limits
  task automatic directed_sizes();
    case_t c;
    c = quiet_case("H 2, D_A 32, D_B 512", 1, 5, 9, RatioMax);
    c.hit_rate = 400;
    dar_mem_setup(8, c.hit_rate, PowerFull);
    random_records(c);
    run_case(c);

    c          = quiet_case("H 16, D_A 512, D_B 32", 4, 9, 5, 1 << 18);
    c.hit_rate = 100;
    c.base     = AddrMask + 1 - 64;
    c.stride   = 32'hFFFF_FFF0;
    dar_mem_setup(9, c.hit_rate, PowerTies);
    random_records(c);
    run_case(c);

    c = quiet_case("H 16, rho 1", 4, 5, 9, 1);
    c.hit_rate = 500;
    dar_mem_setup(10, c.hit_rate, PowerFull);
    random_records(c);
    run_case(c);
  endtask

  // Command rate: no stalls, records back to back. Every hypothesis must
  // take at most nine cycles, three a cell, with one more for a split.
  task automatic directed_rate(int unsigned folds);
    case_t       c;
    longint      span;
    int unsigned hyps;
    c = quiet_case($sformatf("rate, H %0d", 1 << folds), folds, 9, 8, 18432);
    c.hit_rate = 100;
    c.records = 40;
    c.req_gap = 0;
    c.cmd_stall = 0;
    c.res_stall = 0;
    c.beat_gap = 0;
    c.lat_min = 20;
    c.lat_max = 20;
    dar_mem_setup(11, c.hit_rate, PowerFull);
    random_records(c);
    run_case(c);
    span = last_start_cycle - first_cmd_cycle;
    hyps = (starts_seen - 1) << folds;
    $display("rate: H %0d, %0d records in %0d cycles, %0.2f cycles per cell, %0.2f per hypothesis",
             1 << folds, starts_seen - 1, span, real'(span) / real'(3 * hyps),
             real'(hyp_cycles) / real'(hyp_gaps));
    if (span > 9 * longint'(hyps) + longint'(splits_at_start) / 2) begin
      fail("records slower than three cycles a cell");
    end
  endtask

  // Results held back by eu_det until the result queue is full, so the
  // read-ahead stops on its credits
  task automatic directed_results_full();
    case_t c;
    c = quiet_case("results full, H 2", 1, 9, 8, 18432);
    c.hit_rate  = 100;
    c.records   = 24;
    c.req_gap   = 0;
    c.cmd_stall = 0;
    c.res_stall = 99;
    c.beat_gap  = 0;
    c.lat_min   = 20;
    c.lat_max   = 20;
    results_full_seen = 1'b0;
    dar_mem_setup(13, c.hit_rate, PowerFull);
    random_records(c);
    run_case(c);
    if (!results_full_seen) fail("the result queue never filled");
  endtask

  always @(posedge clk) begin
    if (32'(u_dut.res_count) == 4) results_full_seen <= 1'b1;
  end

  // A flush, then a reset, in each phase of eu_dar
  task automatic directed_stops();
    stop_e stops[] = '{
        StopWalkIdle,
        StopSetup,
        StopMul,
        StopReady,
        StopSecond,
        StopCmdStall,
        StopMidRecord,
        StopResultWait,
        StopQueueFull,
        StopRandom
    };
    for (int pass = 0; pass < 2; pass++) begin
      foreach (stops[i]) begin
        case_t c;
        c = random_case($sformatf("%s in %s", pass != 0 ? "reset" : "flush", stops[i].name()));
        c.folds = 4;
        c.log2d = 5;
        c.fft_log2 = 5;
        c.ratio = 1 << 14;
        c.hit_rate = 200;
        c.stop = stops[i];
        c.reset = pass != 0;
        c.after = $urandom_range(3);
        if (stops[i] == StopResultWait) c.res_stall = 90;
        if (stops[i] == StopCmdStall) c.cmd_stall = 60;
        if (stops[i] == StopQueueFull) begin
          c.req_gap   = 0;
          c.cmd_stall = 70;
        end
        dar_mem_setup($urandom(), c.hit_rate, PowerTies);
        random_records(c);
        run_case(c);
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int unsigned seed;
    int unsigned count;
    boot_reset    = 1'b1;
    traffic_reset = 1'b0;
    // make's SEED reaches $urandom through +verilator+seed; +seed= overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cases=%d", count)) count = 60;

    running        = 1'b0;
    errors         = 0;
    cycle          = 0;
    flush          = 1'b0;
    start          = 1'b0;
    cfg            = '0;
    req            = '0;
    data           = '0;
    total_records  = 0;
    total_commands = 0;
    model_errors   = 0;
    hits_seen      = 0;
    multis_seen    = 0;
    stop_second    = 0;
    stop_scoring   = 0;
    stop_results   = 0;
    foreach (stop_walk[i]) stop_walk[i] = 0;
    foreach (stop_eng[i]) stop_eng[i] = 0;
    foreach (folds_seen[i]) folds_seen[i] = 0;
    start_pending = 1'b0;
    repeat (3) @(posedge clk);
    boot_reset = 1'b0;
    repeat (2) @(posedge clk);

    directed_wraps();
    directed_scores();
    directed_sizes();
    directed_rate(4);
    directed_rate(1);
    directed_results_full();
    directed_stops();

    for (int i = 0; i < count; i++) begin
      case_t c;
      c = random_case($sformatf("random %0d", i));
      if ($urandom_range(3) == 0) begin
        c.stop  = stop_e'($urandom_range(int'(StopRandom), int'(StopWalkIdle)));
        c.reset = $urandom_range(1) != 0;
        c.after = $urandom_range(c.records);
      end
      run_random(c);
    end

    // Every phase met a flush or reset
    for (int i = 0; i < 3; i++) begin
      if (stop_walk[i] == 0) fail($sformatf("no stop with the walk in state %0d", i));
      if (stop_eng[i] == 0) fail($sformatf("no stop with the row offset in state %0d", i));
    end
    if (stop_second == 0) fail("no stop with a second command pending");
    if (stop_scoring == 0) fail("no stop in the middle of a record's beats");
    if (stop_results == 0) fail("no stop with results waiting");
    if (hits_seen == 0 || multis_seen == 0) fail("no hit or no multiple hit seen");
    for (int f = 0; f < 16; f++) begin
      if (folds_seen[f] == 0) fail($sformatf("fold %0d never chosen", f < 8 ? f : f - 16));
    end

    $display("%0d records, %0d commands, %0d hits, %0d multiple, %0d model disagreements",
             total_records, total_commands, hits_seen, multis_seen, model_errors);
    $display(
        "stops: walk %0d/%0d/%0d, row offset %0d/%0d/%0d, second %0d, scoring %0d, results %0d",
        stop_walk[0], stop_walk[1], stop_walk[2], stop_eng[0], stop_eng[1], stop_eng[2],
        stop_second, stop_scoring, stop_results);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
