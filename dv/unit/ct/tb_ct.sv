// =============================================================================
// tb_ct.sv : corner-turn unit testbench
// =============================================================================

module tb_ct;

  import eu_pkg::*;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic     clk_i;
  logic     rst_ni;
  cfg_t     cfg;
  logic     start;
  logic     flush;
  logic     cmd_valid;
  logic     cmd_ready;
  rd_cmd_t  cmd;
  logic     rsv_valid;
  logic     rsv_offered;
  logic     rsv_ready;
  rd_rsv_t  rsv;
  logic     data_valid;
  rd_beat_t data;
  logic     out_valid;
  logic     out_ready;
  fft_in_t  out;
  logic     busy;

  initial clk_i = 1'b0;
  always #1 clk_i = !clk_i;

  // Cycle limits of one wait and of the whole test
  localparam longint unsigned WaitCycles = 100_000;
  localparam int unsigned WatchdogCycles = 3_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  eu_ct dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .start_i     (start),
      .flush_i     (flush),
      .cmd_valid_o (cmd_valid),
      .cmd_ready_i (cmd_ready),
      .cmd_o       (cmd),
      .rsv_valid_i (rsv_offered),
      .rsv_ready_o (rsv_ready),
      .rsv_i       (rsv),
      .data_valid_i(data_valid),
      .data_i      (data),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_o       (out),
      .busy_o      (busy)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  int unsigned     cmd_ready_pct;
  int unsigned     rsv_pct;
  int unsigned     r_pct;
  int unsigned     out_ready_pct;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     salt;
  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;
  cfg_t            job_config;

  // ===========================================================================
  // Cube contents
  // ===========================================================================

  function automatic logic [31:0] cube_word(input logic [AxiAddrW-1:0] addr);
    logic [63:0] x;
    x = 64'(addr) * 64'h9e37_79b9_7f4a_7c15 + 64'(salt);
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  // ===========================================================================
  // Read engine model
  // ===========================================================================

  // Bursts follow the read engine's rules: one per run from the 16-byte
  // aligned address below its start, split at a 4-KB boundary. Data is packed
  // per run from lane 0, four elements a beat.

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         elems;
    bit                  run_last;
    bit                  cmd_last;
    longint unsigned     due;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0]  data;
    logic [BeatElems-1:0] mask;
    bit                   last;
  } beat_t;

  rd_cmd_t                    cmd_expected_q[$];
  burst_t                     pending_q     [$];
  burst_t                     outstanding_q [$];
  logic        [AxiAddrW-1:0] pack_q        [$];
  beat_t                      beats_q       [$];
  int unsigned                raw_done;
  int unsigned                cmds_seen;
  bit                         raw_ready;
  bit                         rsv_offer;

  // A waiting reservation is withdrawn in the first cycle of a flush, as the
  // read engine does
  assign rsv_offered = rsv_valid && !flush;

  function automatic void split_run(input logic [AxiAddrW-1:0] start_addr, input int unsigned elems,
                                    input bit cmd_last);
    logic   [AxiAddrW-1:0] stop_addr;
    logic   [AxiAddrW-1:0] page_end;
    burst_t                burst;
    stop_addr = start_addr + AxiAddrW'(4 * elems);
    page_end  = (start_addr | AxiAddrW'(PageBytes - 1)) + 1'b1;
    if (stop_addr > page_end) begin
      burst.addr     = start_addr;
      burst.elems    = int'((page_end - start_addr) >> 2);
      burst.run_last = 1'b0;
      burst.cmd_last = 1'b0;
      burst.due      = 0;
      pending_q.push_back(burst);
      burst.addr     = page_end;
      burst.elems    = elems - int'((page_end - start_addr) >> 2);
      burst.run_last = 1'b1;
      burst.cmd_last = cmd_last;
      pending_q.push_back(burst);
    end else begin
      burst.addr     = start_addr;
      burst.elems    = elems;
      burst.run_last = 1'b1;
      burst.cmd_last = cmd_last;
      burst.due      = 0;
      pending_q.push_back(burst);
    end
  endfunction

  function automatic void take_command(input rd_cmd_t command);
    logic    [AxiAddrW-1:0] run_addr;
    rd_cmd_t                expected;
    if (cmd_expected_q.size() == 0) begin
      $display("ERROR: unexpected read command at %h", command.addr);
      errors++;
      return;
    end
    expected = cmd_expected_q.pop_front();
    checks++;
    if (command !== expected) begin
      $display("ERROR: read command %0d is %p, expected %p", cmds_seen, command, expected);
      errors++;
    end
    cmds_seen++;
    for (int unsigned outer = 0; outer < int'(command.runs2); outer++) begin
      for (int unsigned inner = 0; inner < int'(command.runs1); inner++) begin
        run_addr = command.addr + AxiAddrW'(outer) * AxiAddrW'(command.stride2) +
                   AxiAddrW'(inner) * AxiAddrW'(command.stride1);
        split_run(run_addr, int'(command.run_elems),
                  (outer == int'(command.runs2) - 1) && (inner == int'(command.runs1) - 1));
      end
    end
  endfunction

  function automatic void model_clear();
    pending_q.delete();
    outstanding_q.delete();
    pack_q.delete();
    beats_q.delete();
    raw_done = 0;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Raw beats of the head burst enter the packer one per cycle
  function automatic void receive_raw_beat();
    burst_t                     burst;
    int unsigned                first_lane;
    int unsigned                raw_elems;
    int unsigned                remaining;
    beat_t                      beat;
    logic        [AxiAddrW-1:0] elem_addr;
    burst      = outstanding_q[0];
    first_lane = (raw_done == 0) ? int'(burst.addr[3:2]) : 0;
    remaining  = burst.elems - raw_done;
    raw_elems  = (4 - first_lane < remaining) ? 4 - first_lane : remaining;
    for (int unsigned index = 0; index < raw_elems; index++) begin
      elem_addr = burst.addr + AxiAddrW'(4 * int'(raw_done + index));
      pack_q.push_back(elem_addr);
    end
    raw_done += raw_elems;
    if (raw_done == burst.elems) begin
      void'(outstanding_q.pop_front());
      raw_done = 0;
    end
    while (pack_q.size() >= 4 || (pack_q.size() > 0 && burst.run_last && raw_done == 0)) begin
      beat.data = '0;
      beat.mask = '0;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (pack_q.size() > 0) begin
          beat.data[lane*32+:32] = cube_word(pack_q.pop_front());
          beat.mask[lane]        = 1'b1;
        end
      end
      beat.last = burst.cmd_last && raw_done == 0 && pack_q.size() == 0;
      beats_q.push_back(beat);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_clear();
      cmd_expected_q.delete();
      cmd_ready  <= 1'b0;
      rsv_valid  <= 1'b0;
      rsv        <= '0;
      data_valid <= 1'b0;
      data       <= '0;
    end else if (flush) begin
      // Outstanding reads drain on the bus and their data is dropped
      model_clear();
      cmd_expected_q.delete();
      cmd_ready  <= 1'b0;
      rsv_valid  <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      // Commands
      if (cmd_valid && cmd_ready) begin
        take_command(cmd);
      end
      cmd_ready <= chance(cmd_ready_pct);

      // Reservations
      if (rsv_valid && rsv_ready) begin
        burst_t burst;
        burst     = pending_q.pop_front();
        burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
        if (outstanding_q.size() > 0 && outstanding_q[$].due > burst.due) begin
          burst.due = outstanding_q[$].due;
        end
        outstanding_q.push_back(burst);
      end
      rsv_offer = pending_q.size() > 0 && outstanding_q.size() < RdOutstand;
      if (rsv_valid && !rsv_ready) begin
        rsv_valid <= 1'b1;
      end else if (rsv_offer && chance(rsv_pct)) begin
        rsv_valid <= 1'b1;
        rsv.elems <= RsvElemW'(pending_q[0].elems);
      end else begin
        rsv_valid <= 1'b0;
      end

      // Read data
      raw_ready = outstanding_q.size() > 0 && beats_q.size() < 2;
      if (raw_ready && outstanding_q[0].due <= cycle && chance(r_pct)) begin
        receive_raw_beat();
      end
      if (beats_q.size() > 0) begin
        beat_t beat;
        beat = beats_q.pop_front();
        data_valid <= 1'b1;
        data.data  <= beat.data;
        data.mask  <= beat.mask;
        data.last  <= beat.last;
        data.err   <= 1'b0;
      end else begin
        data_valid <= 1'b0;
        data       <= '0;
      end
    end
  end

  // ===========================================================================
  // FFT side and scoreboard
  // ===========================================================================

  fft_in_t         expected_q   [$];
  longint unsigned first_out;
  longint unsigned last_out;
  longint unsigned pairs_out;
  longint unsigned write_stalls;

  function automatic logic [7:0] bit_reverse(input logic [7:0] value, input int unsigned width);
    logic [7:0] result;
    result = '0;
    for (int unsigned index = 0; index < width; index++) begin
      result[width-1-index] = value[index];
    end
    return result;
  endfunction

  function automatic logic [31:0] sample (input int unsigned chan, input int unsigned chirp,
                                          input int unsigned range_bin);
    logic [AxiAddrW-1:0] addr;
    addr = job_config.cube_base + AxiAddrW'(chan) * AxiAddrW'(job_config.cube_chan_stride);
    addr = addr + AxiAddrW'(chirp) * AxiAddrW'(job_config.cube_chirp_stride);
    addr = addr + AxiAddrW'(4 * range_bin);
    return cube_word(addr);
  endfunction

  // Lines in tile-row, channel, bin order, pairs (bitrev(t), bitrev(t) + D/2)
  function automatic void build_expected();
    int unsigned range_count;
    int unsigned rows;
    int unsigned valid;
    int unsigned points;
    int unsigned chans;
    int unsigned chirp;
    fft_in_t     item;
    rd_cmd_t     command;
    range_count = int'(job_config.range_count);
    rows        = (range_count + 15) / 16;
    points      = 1 << job_config.fft_log2;
    chans       = int'(job_config.channels);
    expected_q.delete();
    cmd_expected_q.delete();
    for (int unsigned row = 0; row < rows; row++) begin
      valid = (row == rows - 1) ? range_count - 16 * row : 16;
      command = '0;
      command.addr      = job_config.cube_base + AxiAddrW'(4 * int'(int'(job_config.range_start) + 16 * row));
      command.run_elems = RunElemW'(valid);
      command.runs1 = 10'(points);
      command.stride1 = job_config.cube_chirp_stride;
      command.runs2 = ChanCntW'(chans);
      command.stride2 = job_config.cube_chan_stride;
      command.gather = 1'b0;
      cmd_expected_q.push_back(command);
      for (int unsigned chan = 0; chan < chans; chan++) begin
        for (int unsigned slot = 0; slot < valid; slot++) begin
          for (int unsigned pair = 0; pair < points / 2; pair++) begin
            chirp = int'(bit_reverse(8'(pair), int'(job_config.fft_log2) - 1));
            item = '0;
            item.s0 = cplx_t'(sample (chan, chirp, int'(job_config.range_start) + 16 * row + slot));
            item.s1 = cplx_t'(
                sample (chan, chirp + points / 2, int'(job_config.range_start) + 16 * row + slot));
            item.t = 8'(pair);
            item.last = (pair == points / 2 - 1);
            item.tag.range_bin = RangeW'(int'(job_config.range_start) + 16 * row + slot);
            item.tag.slot = TileBinW'(slot);
            item.tag.chan = ChanW'(chan);
            item.tag.first_chan = (chan == 0);
            item.tag.last_chan = (chan == chans - 1);
            item.tag.last_bin = (slot == valid - 1);
            item.tag.last_job = (row == rows - 1) && (chan == chans - 1) && (slot == valid - 1);
            expected_q.push_back(item);
          end
        end
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ready <= 1'b0;
    end else begin
      cycle++;
      if (dut.req_valid_q && dut.store_full) begin
        write_stalls++;
      end
      if (out_valid && out_ready) begin
        if (pairs_out == 0) begin
          first_out = cycle;
        end
        last_out = cycle;
        pairs_out++;
        if (expected_q.size() == 0) begin
          $display("ERROR: unexpected output %p", out);
          errors++;
        end else begin
          fft_in_t expected;
          expected = expected_q.pop_front();
          checks++;
          if (out !== expected) begin
            if (errors < 10) begin
              $display("ERROR: output %0d is %p, expected %p", pairs_out - 1, out, expected);
            end
            errors++;
          end
        end
      end
      out_ready <= chance(out_ready_pct);
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  typedef enum {
    KIND_CLEAN,
    KIND_RATE,
    KIND_RESET,
    KIND_FLUSH,
    KIND_FLUSH_HELD
  } kind_e;

  typedef struct {
    string       name;
    kind_e       kind;
    int unsigned log2;
    int unsigned chans;
    int unsigned range_start;
    int unsigned range_count;
    int unsigned out_pct;
    int unsigned lat_min;
    int unsigned lat_max;
  } job_t;

  job_t plan[$];

  function automatic cfg_t job_cfg(input job_t job);
    cfg_t result;
    result             = '0;
    result.pass        = PASS_DOPPLER;
    result.fft_log2    = FftLog2W'(job.log2);
    result.channels    = ChanCntW'(job.chans);
    result.range_start = RangeW'(job.range_start);
    result.range_count = RangeCntW'(job.range_count);
    result.cube_base   = AxiAddrW'({$urandom, $urandom}) & 40'hff_ffff_f000;
    result.cube_base += AxiAddrW'(4 * $urandom_range(1023));
    result.cube_chirp_stride = 32'(4096 + 4 * $urandom_range(2047));
    result.cube_chan_stride  = 32'(1 << job.log2) * result.cube_chirp_stride +
                               32'(4 * $urandom_range(4095));
    return result;
  endfunction

  function automatic void add_job(input string name, input kind_e kind, input int unsigned log2,
                                  input int unsigned chans, input int unsigned range_start,
                                  input int unsigned range_count, input int unsigned out_pct,
                                  input int unsigned lat_min, input int unsigned lat_max);
    job_t job;
    job.name        = name;
    job.kind        = kind;
    job.log2        = log2;
    job.chans       = chans;
    job.range_start = range_start;
    job.range_count = range_count;
    job.out_pct     = out_pct;
    job.lat_min     = lat_min;
    job.lat_max     = lat_max;
    plan.push_back(job);
  endfunction

  function automatic void add_random_job(input int unsigned index);
    int unsigned log2;
    int unsigned chans;
    int unsigned range_count;
    int unsigned lat_min;
    log2        = $urandom_range(9, 5);
    chans       = $urandom_range(5, 1);
    range_count = $urandom_range(60, 1);
    lat_min     = $urandom_range(60, 1);
    add_job($sformatf("random%0d_d%0d_c%0d_r%0d", index, 1 << log2, chans, range_count), KIND_CLEAN,
            log2, chans, $urandom_range(1024 - range_count), range_count, $urandom_range(100, 20),
            lat_min, lat_min + $urandom_range(200));
  endfunction

  // The configuration and the start pulse reach the unit in the same cycle
  task automatic start_job(input job_t job);
    job_config    = job_cfg(job);
    salt          = $urandom;
    out_ready_pct = job.out_pct;
    latency_min   = job.lat_min;
    latency_max   = job.lat_max;
    cmds_seen     = 0;
    pairs_out     = 0;
    write_stalls  = 0;
    cfg   <= job_config;
    start <= 1'b1;
    @(posedge clk_i);
    start <= 1'b0;

    // Built after the edge, so the model's reset and flush clearing is over
    build_expected();
  endtask

  task automatic finish_job(input job_t job);
    longint unsigned started;
    real             rate;
    started = cycle;
    @(posedge clk_i);
    while ((busy || expected_q.size() != 0) && cycle - started < 4_000_000) begin
      @(posedge clk_i);
    end
    checks++;
    if (busy || expected_q.size() != 0 || cmd_expected_q.size() != 0) begin
      $display("ERROR: %s did not finish, %0d outputs and %0d commands missing", job.name,
               expected_q.size(), cmd_expected_q.size());
      errors++;
    end else begin
      $display("%s: %0d pairs in %0d cycles, %0d reads held for writes", job.name, pairs_out,
               last_out - first_out + 1, write_stalls);
    end

    // Throughput with a sink that is always ready
    if (job.kind == KIND_RATE) begin
      rate = real'(pairs_out) / real'(last_out - first_out + 1);
      $display("%s: FFT input rate %.3f of 2 samples/cycle", job.name, rate);
      checks++;
      if (rate < 0.9) begin
        $display("ERROR: %s rate %.3f below 0.9", job.name, rate);
        errors++;
      end
    end
    repeat (4) @(posedge clk_i);
  endtask

  // Ends a job in mid-traffic by a reset or a flush
  task automatic interrupt_job(input job_t job);
    int unsigned     delay;
    longint unsigned started;
    started = cycle;
    while (pairs_out == 0 && cycle - started < WaitCycles) begin
      @(posedge clk_i);
    end
    if (pairs_out == 0) begin
      $display("ERROR: %s sent no output in %0d cycles", job.name, WaitCycles);
      errors++;
    end
    delay = $urandom_range(2000);
    repeat (delay) @(posedge clk_i);

    // Flush while a reservation waits for slots and reads are outstanding
    if (job.kind == KIND_FLUSH_HELD) begin
      started = cycle;
      do begin
        @(negedge clk_i);
      end while (!(rsv_valid && !rsv_ready && outstanding_q.size() > 0) &&
                 cycle - started < WaitCycles);
      checks++;
      if (!(rsv_valid && !rsv_ready && outstanding_q.size() > 0)) begin
        $display("ERROR: %s had no reservation waiting in %0d cycles", job.name, WaitCycles);
        errors++;
      end
      @(posedge clk_i);
    end
    checks++;
    if (expected_q.size() == 0) begin
      $display("ERROR: %s was not in mid-traffic when interrupted", job.name);
      errors++;
    end
    // The next job starts in the first cycle after the reset or the flush
    if (job.kind == KIND_RESET) begin
      rst_ni <= 1'b0;
      repeat (3) @(posedge clk_i);
    end else begin
      flush <= 1'b1;
      @(posedge clk_i);
      @(posedge clk_i);
      started = cycle;
      while (busy && cycle - started < WaitCycles) begin
        @(posedge clk_i);
      end
    end
    checks++;
    if (busy || out_valid || cmd_valid || rsv_ready) begin
      $display("ERROR: %s left the unit busy", job.name);
      errors++;
    end
    $display("%s: interrupted after %0d pairs", job.name, pairs_out);
    expected_q.delete();
    rst_ni <= 1'b1;
    flush  <= 1'b0;
  endtask

  initial begin
    rst_ni        = 1'b0;
    cfg           = '0;
    start         = 1'b0;
    flush         = 1'b0;
    cycle         = 0;
    errors        = 0;
    checks        = 0;
    cmd_ready_pct = 70;
    rsv_pct       = 80;
    r_pct         = 75;
    out_ready_pct = 100;
    latency_min   = 120;
    latency_max   = 200;
    salt          = 0;
    pairs_out     = 0;
    write_stalls  = 0;
    first_out     = 0;
    last_out      = 0;

    // Every FFT size, partial last tile rows
    add_job("d32_partial", KIND_CLEAN, 5, 4, 3, 37, 100, 120, 200);
    add_job("d64_full", KIND_CLEAN, 6, 3, 16, 48, 60, 120, 200);
    add_job("d128_top", KIND_CLEAN, 7, 2, 990, 34, 80, 20, 200);
    add_job("d256_slice", KIND_CLEAN, 8, 3, 237, 22, 50, 120, 200);
    add_job("d512_two_rows", KIND_CLEAN, 9, 2, 500, 40, 90, 120, 200);
    add_job("d512_one_bin", KIND_CLEAN, 9, 1, 0, 1, 100, 1, 10);
    add_job("d32_many_tiles", KIND_CLEAN, 5, 40, 7, 16, 100, 1, 30);
    add_job("d64_slow_sink", KIND_CLEAN, 6, 3, 100, 19, 15, 120, 200);

    // Random jobs
    for (int unsigned index = 0; index < 8; index++) begin
      add_random_job(index);
    end

    // Reset and flush in mid-traffic, each followed by a clean job
    add_job("reset_mid_job", KIND_RESET, 7, 4, 20, 40, 70, 120, 200);
    add_job("after_reset", KIND_CLEAN, 6, 3, 5, 29, 80, 120, 200);
    add_job("reset_d512", KIND_RESET, 9, 3, 900, 24, 90, 120, 200);
    add_job("after_reset_d512", KIND_CLEAN, 9, 3, 900, 24, 100, 120, 200);
    add_job("flush_mid_job", KIND_FLUSH, 9, 2, 64, 30, 70, 120, 200);
    add_job("after_flush", KIND_CLEAN, 9, 2, 64, 30, 100, 120, 200);
    add_job("flush_d32", KIND_FLUSH, 5, 8, 700, 50, 50, 1, 100);
    add_job("after_flush_d32", KIND_CLEAN, 5, 8, 700, 50, 100, 1, 100);
    add_job("flush_held_d512", KIND_FLUSH_HELD, 9, 2, 644, 11, 100, 120, 200);
    add_job("after_flush_held_d512", KIND_CLEAN, 9, 2, 644, 11, 100, 120, 200);

    // Throughput, 256 bins, 128 chirps, 16 channels, aligned and unaligned
    if (!$test$plusargs("no_rate")) begin
      add_job("rate_aligned", KIND_RATE, 7, 16, 256, 256, 100, 120, 200);
      add_job("rate_unaligned", KIND_RATE, 7, 16, 237, 256, 100, 120, 200);
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    foreach (plan[index]) begin
      if (index == 0 || plan[index-1].kind inside {KIND_CLEAN, KIND_RATE}) begin
        @(posedge clk_i);
      end
      start_job(plan[index]);
      if (plan[index].kind inside {KIND_RESET, KIND_FLUSH, KIND_FLUSH_HELD}) begin
        interrupt_job(plan[index]);
      end else begin
        finish_job(plan[index]);
      end
    end

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
