// =============================================================================
// tb_ang_eng.sv : angle engine unit test against the C reference
// =============================================================================

module tb_ang_eng;
  import eu_pkg::*;
  import eu_fft_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function int ang_eng_ref(
    input int a_log2,
    input int rows,
    input int e_log2,
    input int az_scale,
    input int el_scale,
    input int unsigned grid[512],
    output int unsigned result[11]
  );

  localparam int GridWords = 512;
  localparam int BankWords = 256;
  localparam int Timeout = 5_000_000;

  typedef int unsigned grid_t[GridWords];

  typedef struct {
    ang_res_t res;
    int       sat;
    int       index;
  } expect_t;

  typedef enum int {
    DataFull,
    DataSmall,
    DataTiny,
    DataImpulse,
    DataZero,
    DataTone,
    DataReal
  } data_e;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  logic                                       flush;
  logic                                       loan;
  logic      [  AngALog2W-1:0]                a_log2;
  logic      [   AngRowsW-1:0]                rows;
  logic      [  AngELog2W-1:0]                e_log2;
  logic      [AngAzStages-1:0]                az_scale;
  logic      [AngElStages-1:0]                el_scale;
  logic                                       grid_valid;
  logic                                       grid_ready;
  logic                                       grid_sel;
  logic                                       grid_free;
  logic                                       grid_free_sel;
  logic      [TwiddleIdxW-1:0]                twiddle_index;
  twiddle_t                                   twiddle;
  bank_req_t [   AngBanks-1:0]                bank_req;
  logic      [   AngBanks-1:0][LoanWordW-1:0] bank_rdata;
  logic                                       res_valid;
  logic                                       res_ready;
  ang_res_t                                   res;
  logic      [            2:0]                sat;
  logic                                       busy;

  eu_ang_eng u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .loan_i         (loan),
      .a_log2_i       (a_log2),
      .rows_i         (rows),
      .e_log2_i       (e_log2),
      .az_scale_i     (az_scale),
      .el_scale_i     (el_scale),
      .grid_valid_i   (grid_valid),
      .grid_ready_o   (grid_ready),
      .grid_sel_i     (grid_sel),
      .grid_free_o    (grid_free),
      .grid_free_sel_o(grid_free_sel),
      .twiddle_index_o(twiddle_index),
      .twiddle_i      (twiddle),
      .bank_req_o     (bank_req),
      .bank_rdata_i   (bank_rdata),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_o          (res),
      .sat_o          (sat),
      .busy_o         (busy)
  );

  eu_fft_twiddle u_twiddle (
      .index_i  (twiddle_index),
      .twiddle_o(twiddle)
  );

  // ===========================================================================
  // Bank models
  // ===========================================================================

  // The loader writes one grid word per cycle into a pair the engine does not
  // own, as the input path does.
  logic                 load_en;
  int                   load_bank;
  logic [ LoanRowW-1:0] load_addr;
  logic [LoanWordW-1:0] load_data;
  logic [LoanWordW-1:0] mem       [AngBanks][BankWords];

  always_ff @(posedge clk) begin
    for (int b = 0; b < AngBanks; b++) begin
      if (bank_req[b].req && bank_req[b].we) begin
        mem[b][bank_req[b].addr] <= bank_req[b].wdata;
      end else if (bank_req[b].req) begin
        bank_rdata[b] <= mem[b][bank_req[b].addr];
      end else begin
        bank_rdata[b] <= 'x;
      end
    end
    if (load_en) begin
      mem[load_bank][load_addr] <= load_data;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  longint  cycle;
  int      errors;
  int      checks;
  int      sat_seen;
  int      sat_expected;
  int      sat_base;
  int      ties;
  int      late_ties;
  int      el_clips;
  int      zero_results;
  int      sat_jobs;
  bit      owned        [2];
  expect_t expected     [$];
  longint  accept_cycle [$];
  longint  result_cycle [$];

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // bank use and ownership
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < AngBanks; b++) begin
        if (bank_req[b].req && b >= BankGrid && b < BankScr) begin
          if (bank_req[b].we) fail($sformatf("engine writes grid bank %0d", b));
          if (!owned[(b-BankGrid)/2]) fail($sformatf("grid bank %0d read while not owned", b));
        end
        if (bank_req[b].req && b < BankGrid) fail($sformatf("engine uses table bank %0d", b));
        if (load_en && load_bank == b && bank_req[b].req)
          fail($sformatf("loader and engine collide on bank %0d", b));
      end
      if (!busy && bank_req != '0) fail("bank request while idle");
    end
  end

  // results
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      sat_seen = sat_seen + int'(sat);
      if (res_valid && res_ready) begin
        if (expected.size() == 0) begin
          fail("result without a detection");
        end else begin
          expect_t want;
          want = expected.pop_front();
          checks++;
          result_cycle.push_back(cycle);
          if (res !== want.res) begin
            fail($sformatf(
                 "detection %0d: got u %0d v %0d valid %0d lq %h, want u %0d v %0d valid %0d lq %h",
                 want.index,
                 res.az_bin,
                 res.el_bin,
                 res.valid,
                 res.lq,
                 want.res.az_bin,
                 want.res.el_bin,
                 want.res.valid,
                 want.res.lq
                 ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int parity(input int word);
    return $countones(word) % 2;
  endfunction

  function automatic int unsigned pack(input int re, input int im);
    return int'(unsigned'(im) * 65536 + (unsigned'(re) & 65535));
  endfunction

  function automatic grid_t make_grid(input data_e kind, input int cols_log2, input int nrows);
    grid_t grid;
    int    cols;
    real   pi;
    real   ku;
    real   kv;
    real   amp;
    real   kr;
    cols = 1 << cols_log2;
    kr   = real'(cols / 4 + 1 + $urandom_range(0, cols / 4 - 2));
    pi   = 3.14159265358979;
    ku   = real'($urandom_range(0, cols - 1)) + real'($urandom_range(0, 9)) / 10.0;
    kv   = real'($urandom_range(0, 31)) / 8.0;
    amp  = real'($urandom_range(200, 4000));
    for (int w = 0; w < GridWords; w++) grid[w] = 0;
    for (int e = 0; e < nrows; e++) begin
      for (int a = 0; a < cols; a++) begin
        unique case (kind)
          DataFull: grid[e*cols+a] = $urandom();
          DataSmall:
          grid[e*cols+a] = ($urandom_range(0, 3) == 0) ? 0 :
              pack($urandom_range(0, 4095) - 2048, $urandom_range(0, 4095) - 2048);
          DataTiny:
          grid[e*cols+a] = ($urandom_range(0, 1) == 0) ? 0 :
              pack($urandom_range(0, 2) - 1, $urandom_range(0, 2) - 1);
          DataImpulse: grid[e*cols+a] = 0;
          DataZero: grid[e*cols+a] = 0;
          DataTone: begin
            real phase;
            phase = 2.0 * pi * (ku * a / cols + kv * e / 8.0);
            grid[e*cols+a] = pack(int'(amp * $cos(phase)), int'(amp * $sin(phase)));
          end
          // A real tone has equal powers at u and A - u.
          DataReal: begin
            real phase;
            phase          = 2.0 * pi * (kr * a / cols + kv * e / 8.0);
            grid[e*cols+a] = pack(int'(amp * $cos(phase + ku)), 0);
          end
          default: grid[e*cols+a] = 0;
        endcase
      end
    end
    if (kind == DataImpulse) begin
      grid[$urandom_range(0, nrows-1)*cols] =
          pack($urandom_range(0, 30000) - 15000, $urandom_range(0, 30000) - 15000);
    end
    return grid;
  endfunction

  // load a grid into pair p, one word per cycle
  task automatic load_grid(input int p, input grid_t grid, input int words);
    for (int w = 0; w < words; w++) begin
      load_en   <= 1'b1;
      load_bank <= BankGrid + 2 * p + parity(w);
      load_addr <= LoanRowW'(w >> 1);
      load_data <= grid[w];
      @(posedge clk);
    end
    load_en <= 1'b0;
  endtask

  int next_pair;
  int detection;

  // Run detections of one geometry back to back through both pairs.
  task automatic run_job(input int al, input int nr, input int el, input int azs, input int els,
                         input int count, input data_e kind, input int flush_at = -1);
    int words;
    sat_base = sat_seen;
    a_log2   <= AngALog2W'(al);
    rows     <= AngRowsW'(nr);
    e_log2   <= AngELog2W'(el);
    az_scale <= AngAzStages'(azs);
    el_scale <= AngElStages'(els);
    loan     <= 1'b1;
    @(posedge clk);
    words = nr << al;
    for (int n = 0; n < count; n++) begin
      grid_t       grid;
      int unsigned out       [11];
      expect_t     want;
      data_e       this_kind;
      this_kind = kind;
      if (kind == DataTiny && n % 3 == 2) this_kind = DataImpulse;
      if (kind == DataSmall && n % 5 == 4) this_kind = DataZero;
      while (owned[next_pair]) @(posedge clk);
      grid = make_grid(this_kind, al, nr);
      load_grid(next_pair, grid, words);
      want.sat        = ang_eng_ref(al, nr, el, azs, els, grid, out);
      want.res.az_bin = AngColW'(out[0]);
      want.res.el_bin = AngElBinW'(out[1]);
      want.res.valid  = out[2][0];
      for (int k = 0; k < AngLqCount; k++) want.res.lq[k] = LqW'(out[3+k]);
      want.index = detection++;
      if (out[9] != 0) late_ties++;
      if (out[10] != 0) el_clips++;
      if (out[3] == out[4] || out[5] == out[4]) ties++;
      if (!want.res.valid) zero_results++;
      sat_expected += want.sat;
      expected.push_back(want);
      grid_valid <= 1'b1;
      grid_sel   <= 1'(next_pair);
      do @(negedge clk); while (!grid_ready);
      @(posedge clk);
      grid_valid <= 1'b0;
      next_pair = 1 - next_pair;
      if (n == flush_at) begin
        repeat ($urandom_range(1, 1400)) @(posedge clk);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        expected.delete();
        sat_expected = 0;
        sat_base     = sat_seen;
        repeat (3) @(posedge clk);
        if (busy) fail("busy after flush");
      end
    end
    while (expected.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (busy) fail("busy after the last result");
    if (sat_seen - sat_base != sat_expected) begin
      fail($sformatf("saturation count %0d, want %0d", sat_seen - sat_base, sat_expected));
    end
    if (sat_expected != 0) sat_jobs++;
    sat_expected = 0;
    loan <= 1'b0;
    @(posedge clk);
  endtask

  // pairs the engine owns
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      owned[0] = 1'b0;
      owned[1] = 1'b0;
    end else begin
      if (grid_free) begin
        if (!owned[grid_free_sel]) fail("grid released twice");
        owned[grid_free_sel] = 1'b0;
      end
      if (grid_valid && grid_ready) begin
        if (owned[grid_sel]) fail("grid handed over twice");
        owned[grid_sel] = 1'b1;
        accept_cycle.push_back(cycle);
      end
    end
  end

  // random back-pressure on the results
  int ready_percent;
  always_ff @(posedge clk) begin
    res_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // cycles per detection over one back-to-back job
  task automatic measure(input int al, input int nr, input int el, input int count);
    longint start;
    longint stop;
    ready_percent = 100;
    accept_cycle.delete();
    result_cycle.delete();
    run_job(al, nr, el, 'h7f, 'h1f, count, DataTone);
    start = accept_cycle[1];
    stop  = accept_cycle[count-1];
    $display("%0d x %0d grid, E = %0d: %0d cycles per detection, %0d from grid to result", nr,
             1 << al, 1 << el, (stop - start) / (longint'(count) - 2),
             result_cycle[count-1] - accept_cycle[count-1]);
  endtask

  initial begin
    rst_n         = 1'b0;
    flush         = 1'b0;
    loan          = 1'b0;
    grid_valid    = 1'b0;
    grid_sel      = 1'b0;
    load_en       = 1'b0;
    load_bank     = 0;
    a_log2        = '0;
    rows          = '0;
    e_log2        = '0;
    az_scale      = '0;
    el_scale      = '0;
    sat_expected  = 0;
    sat_base      = 0;
    ties          = 0;
    late_ties     = 0;
    el_clips      = 0;
    zero_results  = 0;
    sat_jobs      = 0;
    next_pair     = 0;
    detection     = 0;
    ready_percent = 60;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // shapes: a_log2, rows, e_log2, az_scale, el_scale, count, data
    run_job(3, 1, 0, 'h00, 'h00, 6, DataSmall);  // 1 x 8, E = 1
    run_job(3, 1, 0, 'h00, 'h00, 6, DataTiny);
    run_job(3, 1, 5, 'h7f, 'h1f, 6, DataTone);  // 1 x 8, E = 32
    run_job(6, 4, 4, 'h3f, 'h0f, 8, DataTone);  // 4 x 64, E = 16
    run_job(6, 4, 4, 'h00, 'h00, 6, DataFull);  // saturation in both FFTs
    run_job(5, 16, 4, 'h1f, 'h00, 6, DataTone);  // elevation saturation
    run_job(6, 4, 4, 'h00, 'h00, 6, DataTiny);  // ties
    run_job(5, 16, 4, 'h15, 'h0a, 6, DataSmall);  // 16 x 32, E = 16
    run_job(5, 16, 5, 'h1f, 'h1f, 4, DataTone);  // 16 x 32, E = 32
    run_job(5, 16, 0, 'h00, 'h00, 4, DataFull);  // 16 x 32, E = 1
    run_job(7, 4, 2, 'h7f, 'h03, 6, DataTone);  // 4 x 128, E = 4
    run_job(7, 4, 0, 'h00, 'h00, 4, DataTiny);  // 4 x 128, E = 1
    run_job(7, 2, 1, 'h00, 'h00, 4, DataSmall);  // 2 x 128, E = 2
    run_job(4, 8, 3, 'h0c, 'h05, 6, DataSmall);  // 8 x 16, E = 8
    run_job(3, 3, 2, 'h00, 'h00, 6, DataTiny);  // 3 x 8, E = 4, zero padding
    run_job(4, 1, 0, 'h00, 'h00, 6, DataImpulse);
    run_job(3, 2, 1, 'h00, 'h00, 6, DataTiny);
    run_job(4, 1, 2, 'h7f, 'h00, 6, DataReal);  // late equal maxima
    run_job(5, 4, 3, 'h7f, 'h00, 6, DataReal);

    // random geometries with back-pressure
    for (int j = 0; j < 20; j++) begin
      int al;
      int nr;
      int el;
      al = $urandom_range(3, 7);
      nr = $urandom_range(1, 16);
      while ((nr << al) > GridWords) nr = $urandom_range(1, 16);
      el = $urandom_range(0, 5);
      while (el != 0 && (1 << el) < nr) el = $urandom_range(0, 5);
      ready_percent = $urandom_range(5, 100);
      run_job(al, nr, el, $urandom(), $urandom(), 3, data_e'($urandom_range(0, 6)));
    end

    // flush at any point of a detection, then carry on
    for (int j = 0; j < 8; j++) begin
      ready_percent = $urandom_range(5, 100);
      run_job(6, 4, 4, 'h3f, 'h0f, 4, DataTone, 1);
    end
    run_job(6, 4, 4, 'h3f, 'h0f, 3, DataSmall);

    // throughput
    measure(6, 4, 4, 12);
    measure(7, 4, 4, 8);

    $display("%0d results checked, %0d with a tie next to the peak, %0d with a late equal maximum",
             checks, ties, late_ties);
    $display("%0d zero results, %0d jobs with clips, %0d detections with elevation clips",
             zero_results, sat_jobs, el_clips);
    $display("%0d errors", errors);
    if (errors == 0 && checks > 150 && ties > 5 && late_ties > 5 && zero_results > 2 &&
        sat_jobs > 3 && el_clips > 3)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * Timeout);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
