// =============================================================================
// tb_fft.sv : eu_fft unit test against the C reference
// =============================================================================

module tb_fft;
  import eu_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function int fft_ref_line(
    input int log2,
    input int stage_scale,
    input int unsigned x[512],
    input int unsigned window[512],
    output int unsigned y[512]
  );

  import "DPI-C" function real fft_ref_error(
    input int log2,
    input int stage_scale,
    input int unsigned x[512],
    input int unsigned window[512],
    input int unsigned y[512]
  );

  // Block-floating-point word of the reference model
  import "DPI-C" function int unsigned eu_bfp_encode(
    input int unsigned even,
    input int unsigned odd
  );

  localparam int MaxPoints = 512;
  localparam int Timeout = 2_000_000;
  // window load at D = 512 with every read taking 200 cycles
  localparam int LoadLatency = 200;
  localparam int LoadBound = 600;

  typedef int unsigned samples_t[MaxPoints];

  typedef struct {
    samples_t  x;
    samples_t  y;
    line_tag_t tag;
  } line_t;

  typedef struct {
    int                  elems;
    logic [AxiAddrW-1:0] addr;
    bit                  last;
    longint              due;
  } burst_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  cfg_t                   cfg;
  logic                   job_start;
  logic                   win_start;
  logic                   win_done;
  logic                   flush;
  logic                   win_cmd_valid;
  logic                   win_cmd_ready;
  rd_cmd_t                win_cmd;
  logic                   win_rsv_valid;
  logic                   win_rsv_ready;
  rd_rsv_t                win_rsv;
  logic                   win_data_valid;
  rd_beat_t               win_data;
  logic                   in_valid;
  logic                   in_ready;
  fft_in_t                in_pair;
  logic                   out_valid;
  logic                   out_ready;
  fft_out_t               out_pair;
  logic                   dc_cmd_valid;
  logic                   dc_cmd_ready;
  wr_cmd_t                dc_cmd;
  logic                   dc_beat_valid;
  logic                   dc_beat_ready;
  wr_beat_t               dc_beat;
  logic                   dc_ack_valid;
  logic                   in_fire;
  logic     [SatCntW-1:0] sat_count;
  logic                   busy;

  eu_fft u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .job_start_i     (job_start),
      .win_start_i     (win_start),
      .win_done_o      (win_done),
      .flush_i         (flush),
      .win_cmd_valid_o (win_cmd_valid),
      .win_cmd_ready_i (win_cmd_ready),
      .win_cmd_o       (win_cmd),
      .win_rsv_valid_i (win_rsv_valid),
      .win_rsv_ready_o (win_rsv_ready),
      .win_rsv_i       (win_rsv),
      .win_data_valid_i(win_data_valid),
      .win_data_i      (win_data),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_i            (in_pair),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_o           (out_pair),
      .dc_cmd_valid_o  (dc_cmd_valid),
      .dc_cmd_ready_i  (dc_cmd_ready),
      .dc_cmd_o        (dc_cmd),
      .dc_beat_valid_o (dc_beat_valid),
      .dc_beat_ready_i (dc_beat_ready),
      .dc_beat_o       (dc_beat),
      .dc_ack_valid_i  (dc_ack_valid),
      .dc_ack_err_i    (1'b0),
      .in_fire_o       (in_fire),
      .sat_count_o     (sat_count),
      .busy_o          (busy)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  int          errors;
  int          out_checks;
  int          dc_checks;
  int          job_checks;
  longint      cycle;
  int          in_gap_pct;
  int          out_stall_pct;
  int          dc_stall_pct;
  int          rd_latency_min;
  int          rd_latency_max;
  int          load_cycles;
  int unsigned window_table    [MaxPoints];
  line_t       in_lines        [        $];
  line_t       out_lines       [        $];
  line_t       dc_lines        [        $];
  burst_t      rsv_queue       [        $];
  burst_t      flight_queue    [        $];
  longint      ack_due         [        $];
  longint      sat_expected;
  int          in_position;
  int          out_position;
  int          dc_half;
  int          dc_beat_index;
  bit          dc_in_command;
  int          flight_beat;
  int          win_done_pulses;
  int          in_fires;
  int          bfp_checks;
  int          bfp_exponents   [       16];
  int          bfp_saturations;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic int points();
    return 1 << cfg.fft_log2;
  endfunction

  function automatic int bitrev(int value, int bits);
    int result = 0;
    for (int b = 0; b < bits; b++) begin
      if (value[b]) result[bits-1-b] = 1'b1;
    end
    return result;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  task automatic clear_traffic();
    in_lines.delete();
    out_lines.delete();
    dc_lines.delete();
    rsv_queue.delete();
    flight_queue.delete();
    ack_due.delete();
    in_position   = 0;
    out_position  = 0;
    dc_half       = 0;
    dc_beat_index = 0;
    dc_in_command = 1'b0;
    flight_beat   = 0;
  endtask

  // ===========================================================================
  // Window read client, a model of the read engine
  // ===========================================================================

  function automatic int unsigned window_element(logic [AxiAddrW-1:0] addr);
    logic [AxiAddrW-1:0] offset = addr - cfg.win_base;
    int                  index = int'(offset[9:0]) / 2;
    if (offset + 4 > AxiAddrW'(2 * points()) || offset[1:0] != 2'd0) begin
      fail($sformatf("window read outside the table at 0x%0h", addr));
      return 0;
    end
    return {window_table[index+1][15:0], window_table[index][15:0]};
  endfunction

  // Runs become bursts from the 16-byte aligned address, split at 16 beats and
  // at 4-KB boundaries.
  task automatic expand_command(rd_cmd_t command);
    if (command.gather) fail("gather command on the window client");
    for (int r2 = 0; r2 < int'(command.runs2); r2++) begin
      for (int r1 = 0; r1 < int'(command.runs1); r1++) begin
        logic [AxiAddrW-1:0] start;
        logic [AxiAddrW-1:0] finish;
        logic [AxiAddrW-1:0] beat_addr;
        start = command.addr + AxiAddrW'(r2) * command.stride2 + AxiAddrW'(r1) * command.stride1;
        finish = start + 4 * command.run_elems;
        beat_addr = start & ~AxiAddrW'(15);
        while (beat_addr < finish) begin
          burst_t burst;
          logic [AxiAddrW-1:0] burst_end;
          burst_end = beat_addr + 16 * MaxBurst;
          if ((burst_end >> 12) != (beat_addr >> 12)) burst_end = (beat_addr | 4095) + 1;
          if (burst_end > finish) burst_end = finish;
          burst.addr = (beat_addr > start) ? beat_addr : start;
          burst.elems = int'((burst_end - burst.addr) / 4);
          burst.last = (r2 == int'(command.runs2) - 1) && (r1 == int'(command.runs1) - 1) &&
                       (burst_end == finish);
          burst.due = 0;
          rsv_queue.push_back(burst);
          beat_addr = (burst_end + 15) & ~AxiAddrW'(15);
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      win_cmd_ready  <= 1'b0;
      win_rsv_valid  <= 1'b0;
      win_data_valid <= 1'b0;
      rsv_queue.delete();
      flight_queue.delete();
      flight_beat = 0;
    end else begin
      if (win_cmd_valid && win_cmd_ready) expand_command(win_cmd);
      win_cmd_ready <= ($urandom_range(3) == 0);

      if (win_rsv_valid && win_rsv_ready) begin
        automatic burst_t burst = rsv_queue.pop_front();
        burst.due = cycle + longint'($urandom_range(rd_latency_max, rd_latency_min));
        flight_queue.push_back(burst);
      end
      // a held reservation stays until accepted, a new one comes after a random wait
      if (!(win_rsv_valid && !win_rsv_ready)) begin
        win_rsv_valid <= (rsv_queue.size() > 0) && ($urandom_range(3) != 0);
        win_rsv.elems <= (rsv_queue.size() > 0) ? RsvElemW'(rsv_queue[0].elems) : '0;
      end

      win_data_valid <= 1'b0;
      if (flight_queue.size() > 0 && flight_queue[0].due <= cycle) begin
        automatic burst_t burst = flight_queue[0];
        automatic int first = flight_beat * BeatElems;
        automatic int count = (burst.elems - first > BeatElems) ? BeatElems : burst.elems - first;
        win_data_valid <= 1'b1;
        win_data.data  <= '0;
        win_data.mask  <= '0;
        for (int lane = 0; lane < count; lane++) begin
          automatic int unsigned offset = 4 * (first + lane);
          win_data.data[32*lane+:32] <= window_element(burst.addr + AxiAddrW'(offset));
          win_data.mask[lane] <= 1'b1;
        end
        win_data.err  <= 1'b0;
        win_data.last <= burst.last && (first + count == burst.elems);
        if (first + count == burst.elems) begin
          void'(flight_queue.pop_front());
          flight_beat = 0;
        end else begin
          flight_beat++;
        end
      end
    end
  end

  // Work accepted and not yet delivered keeps busy_o high
  always @(posedge clk) begin
    if (rst_n && !flush && !busy) begin
      if (out_lines.size() > in_lines.size() || (out_lines.size() > 0 && in_position > 0))
        fail("busy_o low with lines in the pipeline");
      if (dc_lines.size() > in_lines.size() || dc_in_command || ack_due.size() > 0)
        fail("busy_o low with Doppler-cube writes pending");
    end
  end

  // Window loads finish with exactly one pulse
  always @(posedge clk) begin
    if (rst_n && !flush && win_done) win_done_pulses++;
  end

  // ===========================================================================
  // Corner-turn side
  // ===========================================================================

  function automatic fft_in_t make_pair(line_t line, int t);
    fft_in_t pair;
    int      half = points() / 2;
    int      m = bitrev(t, int'(cfg.fft_log2) - 1);
    pair.s0   = line.x[m];
    pair.s1   = line.x[m+half];
    pair.t    = HalfBinW'(t);
    pair.tag  = line.tag;
    pair.last = (t == half - 1);
    return pair;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_fires++;
        in_position++;
        if (in_position == points() / 2) begin
          void'(in_lines.pop_front());
          in_position = 0;
        end
      end
      if (!(in_valid && !in_ready)) begin
        if (in_lines.size() > 0 && $urandom_range(99) >= in_gap_pct) begin
          in_valid <= 1'b1;
          in_pair  <= make_pair(in_lines[0], in_position);
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // in_fire_o is registered, one cycle behind the handshake
  logic in_handshake_q;

  always @(posedge clk) begin
    in_handshake_q <= rst_n && in_valid && in_ready;
    if (rst_n && (in_fire != in_handshake_q)) fail("in_fire_o differs from the handshake");
  end

  // Input closed after the last pair of a pass
  logic pass_last_taken;
  int   pass_end_checks;

  always @(posedge clk) begin
    pass_last_taken <= rst_n && !flush && in_valid && in_ready && in_pair.last &&
                       in_pair.tag.last_job;
    if (rst_n && !flush && pass_last_taken) begin
      pass_end_checks++;
      if (in_ready) fail("input ready in the cycle after the last pair of a pass");
    end
  end

  // ===========================================================================
  // Channel-integration side
  // ===========================================================================

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) >= out_stall_pct);
    if (rst_n && !flush && out_valid && out_ready) begin
      if (out_lines.size() == 0) begin
        fail("unexpected FFT output");
      end else begin
        automatic int    half = points() / 2;
        automatic line_t line = out_lines[0];
        out_checks++;
        if (out_pair.k != HalfBinW'(out_position))
          fail($sformatf("k %0d, expected %0d", out_pair.k, out_position));
        if (out_pair.x0 !== line.y[out_position])
          fail($sformatf(
               "line r%0d c%0d bin %0d: 0x%08h, expected 0x%08h",
               line.tag.range_bin,
               line.tag.chan,
               out_position,
               out_pair.x0,
               line.y[out_position]
               ));
        if (out_pair.x1 !== line.y[out_position+half])
          fail($sformatf(
               "line r%0d c%0d bin %0d: 0x%08h, expected 0x%08h",
               line.tag.range_bin,
               line.tag.chan,
               out_position + half,
               out_pair.x1,
               line.y[out_position+half]
               ));
        if (out_pair.tag !== line.tag) fail("line tag differs");
        if (out_pair.last != (out_position == half - 1)) fail("last flag misplaced");
        out_position++;
        if (out_position == half) begin
          void'(out_lines.pop_front());
          out_position = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Doppler-cube write client
  // ===========================================================================

  // A half-line takes 2D bytes, or D bytes of block words with DC_BFP
  function automatic logic [AxiAddrW-1:0] line_address(int range_bin, int chan, int half);
    int half_bytes = cfg.dc_bfp ? points() : 2 * points();
    return cfg.dc_base + AxiAddrW'(chan) * AxiAddrW'(cfg.dc_chan_stride) +
        AxiAddrW'(range_bin) * AxiAddrW'(cfg.dc_range_stride) + AxiAddrW'(half * half_bytes);
  endfunction

  function automatic int half_beats();
    return cfg.dc_bfp ? points() / 16 : points() / 8;
  endfunction

  // Tally of the model's words: the exponents, and the values whose mantissa
  // rounds to 64 and saturates (v >= 63.5 * 2^e)
  function automatic void count_word(int unsigned even, int unsigned odd, int expo);
    logic [15:0] values[4] = '{even[15:0], even[31:16], odd[15:0], odd[31:16]};
    bfp_exponents[expo]++;
    foreach (values[index]) begin
      if (2 * int'($signed(values[index])) >= 127 * (1 << expo)) bfp_saturations++;
    end
  endfunction

  // Lane l of beat b of half h holds the word of bins 2j and 2j+1 of the line,
  // j = h*D/4 + 4b + l
  task automatic check_bfp_beat();
    line_t line = dc_lines[0];
    int    beats = half_beats();
    dc_checks++;
    for (int lane = 0; lane < BeatElems; lane++) begin
      automatic int          bin = dc_half * points() / 2 + 2 * (dc_beat_index * BeatElems + lane);
      automatic int unsigned expected = eu_bfp_encode(line.y[bin], line.y[bin+1]);
      bfp_checks++;
      count_word(line.y[bin], line.y[bin+1], int'(expected[3:0]));
      if (dc_beat.data[32*lane+:32] !== expected)
        fail($sformatf(
             "Doppler cube r%0d c%0d bins %0d and %0d: word 0x%08h, expected 0x%08h",
             line.tag.range_bin,
             line.tag.chan,
             bin,
             bin + 1,
             dc_beat.data[32*lane+:32],
             expected
             ));
    end
    if (dc_beat.strb !== '1) fail("Doppler-cube strobes not all set");
    if (dc_beat.last != (dc_beat_index == beats - 1)) fail("Doppler-cube last misplaced");
    dc_beat_index++;
    if (dc_beat_index == beats) begin
      dc_in_command = 1'b0;
      dc_beat_index = 0;
      ack_due.push_back(cycle + longint'($urandom_range(30, 1)));
      if (dc_half == 1) void'(dc_lines.pop_front());
      dc_half = 1 - dc_half;
    end
  endtask

  always @(posedge clk) begin
    dc_ack_valid <= 1'b0;
    if (!rst_n || flush) begin
      dc_cmd_ready  <= 1'b0;
      dc_beat_ready <= 1'b0;
      ack_due.delete();
    end else begin
      dc_cmd_ready  <= ($urandom_range(99) >= dc_stall_pct);
      dc_beat_ready <= ($urandom_range(99) >= dc_stall_pct);

      if (ack_due.size() > 0 && ack_due[0] <= cycle) begin
        dc_ack_valid <= 1'b1;
        void'(ack_due.pop_front());
      end

      if (dc_beat_valid && dc_beat_ready) begin
        if (!dc_in_command) begin
          fail("Doppler-cube beat before its command");
        end else if (cfg.dc_bfp) begin
          check_bfp_beat();
        end else begin
          automatic line_t line = dc_lines[0];
          automatic int    beats = points() / 8;
          dc_checks++;
          for (int lane = 0; lane < BeatElems; lane++) begin
            automatic int bin = dc_half * points() / 2 + dc_beat_index * BeatElems + lane;
            if (dc_beat.data[32*lane+:32] !== line.y[bin])
              fail($sformatf(
                   "Doppler cube r%0d c%0d bin %0d: 0x%08h, expected 0x%08h",
                   line.tag.range_bin,
                   line.tag.chan,
                   bin,
                   dc_beat.data[32*lane+:32],
                   line.y[bin]
                   ));
          end
          if (dc_beat.strb !== '1) fail("Doppler-cube strobes not all set");
          if (dc_beat.last != (dc_beat_index == beats - 1)) fail("Doppler-cube last misplaced");
          dc_beat_index++;
          if (dc_beat_index == beats) begin
            dc_in_command = 1'b0;
            dc_beat_index = 0;
            ack_due.push_back(cycle + longint'($urandom_range(30, 1)));
            if (dc_half == 1) void'(dc_lines.pop_front());
            dc_half = 1 - dc_half;
          end
        end
      end

      if (dc_cmd_valid && dc_cmd_ready) begin
        if (dc_in_command || dc_lines.size() == 0) begin
          fail("unexpected Doppler-cube command");
        end else begin
          automatic
          logic [AxiAddrW-1:0]
          expected = line_address(
              int'(dc_lines[0].tag.range_bin), int'(dc_lines[0].tag.chan), dc_half
          );
          dc_checks++;
          if (dc_cmd.addr !== expected)
            fail($sformatf("Doppler-cube address 0x%0h, expected 0x%0h", dc_cmd.addr, expected));
          if (int'(dc_cmd.beats) != half_beats())
            fail($sformatf("Doppler-cube command of %0d beats", dc_cmd.beats));
          dc_in_command = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int clip16(real value);
    int rounded = $rtoi(value + ((value < 0) ? -0.5 : 0.5));
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  function automatic int unsigned pack(logic [15:0] re, logic [15:0] im);
    return {im, re};
  endfunction

  // Kinds: full-scale noise, small noise, a tone near full scale, rails only,
  // noise of a random width from 1 to 16 bits
  function automatic samples_t make_samples(int kind);
    samples_t x;
    int       n = points();
    int       width = (kind == 4) ? $urandom_range(16, 1) : 16;
    real      freq = real'($urandom_range(n - 1)) + real'($urandom_range(99)) / 100.0;
    real      amplitude = 32767.0 * real'($urandom_range(100, 60)) / 100.0;
    for (int m = 0; m < MaxPoints; m++) begin
      x[m] = 0;
      if (m < n) begin
        case (kind)
          0: x[m] = $urandom();
          1: x[m] = pack(16'($urandom_range(4000) - 2000), 16'($urandom_range(4000) - 2000));
          2: begin
            real angle = 2.0 * 3.14159265358979 * freq * m / n;
            x[m] = pack(
                16'(clip16(
                    amplitude * $cos(angle) + real'($urandom_range(64)) - 32.0
                )),
                16'(clip16(
                    amplitude * $sin(angle) + real'($urandom_range(64)) - 32.0))
            );
          end
          3: begin
            int rails[4] = '{-32768, 32767, 0, -1};
            x[m] = pack(16'(rails[$urandom_range(3)]), 16'(rails[$urandom_range(3)]));
          end
          default: begin
            logic [15:0] re = 16'($urandom());
            logic [15:0] im = 16'($urandom());
            x[m] = pack(16'($signed(re) >>> (16 - width)), 16'($signed(im) >>> (16 - width)));
          end
        endcase
      end
    end
    return x;
  endfunction

  // Kinds: Hann, random up to 2.0, random below 1.0
  task automatic make_window(int kind);
    int n = points();
    for (int m = 0; m < MaxPoints; m++) begin
      window_table[m] = 0;
      if (m < n) begin
        case (kind)
          0:
          window_table[m] =
              $rtoi(32768.0 * (0.5 - 0.5 * $cos(2.0 * 3.14159265358979 * m / n)) + 0.5);
          1: window_table[m] = $urandom_range(65535);
          default: window_table[m] = $urandom_range(32768);
        endcase
      end
    end
  endtask

  task automatic wait_idle(string what);
    int waited = 0;
    while ((in_lines.size() > 0 || out_lines.size() > 0 || dc_lines.size() > 0 ||
            ack_due.size() > 0 || busy) && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Timeout) fail($sformatf("%s did not finish", what));
    repeat (2) @(posedge clk);
  endtask

  // One job: window load, then every line of the computed range
  task automatic run_job(int log2, int stage_scale, int channels, int range_start, int range_count,
                         int window_kind, int data_kind, bit stop_early = 1'b0, bit bfp = 1'b0);
    int  rows = (range_count + 15) / 16;
    int  full = (1 << log2) - 1;
    int  lines = 0;
    real worst_error = 0.0;
    string mode = bfp ? " DC_BFP" : "";

    cfg                 <= '0;
    cfg.pass            <= PASS_DOPPLER;
    cfg.fft_log2        <= FftLog2W'(log2);
    cfg.stage_scale     <= FftStages'(stage_scale);
    cfg.channels        <= ChanCntW'(channels);
    cfg.range_start     <= RangeW'(range_start);
    cfg.range_count     <= RangeCntW'(range_count);
    cfg.win_base        <= {8'h3c, $urandom()} & ~AxiAddrW'(15);
    cfg.dc_base         <= {8'h81, $urandom()} & ~AxiAddrW'(15);
    cfg.dc_range_stride <= (32'(1) << (log2 + 2)) * $urandom_range(4, 1) + 16 * $urandom_range(8);
    cfg.dc_chan_stride  <= $urandom() & ~32'(15);
    cfg.dc_bfp          <= bfp;
    @(posedge clk);
    make_window(window_kind);
    sat_expected = 0;
    win_done_pulses = 0;
    in_fires = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat ($urandom_range(5)) @(posedge clk);
    win_start <= 1'b1;
    @(posedge clk);
    win_start <= 1'b0;
    load_cycles = 1;
    for (int waited = 0; !win_done && waited < Timeout; waited++) begin
      @(posedge clk);
      load_cycles++;
    end
    @(posedge clk);
    if (win_done_pulses != 1) fail($sformatf("%0d win_done pulses", win_done_pulses));

    for (int row = 0; row < rows; row++) begin
      int valid_bins = (row == rows - 1) ? range_count - 16 * (rows - 1) : 16;
      for (int chan = 0; chan < channels; chan++) begin
        for (int slot = 0; slot < valid_bins; slot++) begin
          line_t line;
          int    kind = (data_kind >= 0) ? data_kind : $urandom_range(3);
          int    saturations;
          line.x = make_samples(kind);
          line.tag.range_bin = RangeW'(range_start + 16 * row + slot);
          line.tag.slot = TileBinW'(slot);
          line.tag.chan = ChanW'(chan);
          line.tag.first_chan = (chan == 0);
          line.tag.last_chan = (chan == channels - 1);
          line.tag.last_bin = (slot == valid_bins - 1);
          line.tag.last_job       = (row == rows - 1) && (chan == channels - 1) &&
                                    (slot == valid_bins - 1);
          saturations = fft_ref_line(log2, stage_scale, line.x, window_table, line.y);
          sat_expected += longint'(saturations);
          if (saturations == 0 && (stage_scale & full) == full) begin
            real error = fft_ref_error(log2, stage_scale, line.x, window_table, line.y);
            if (error > worst_error) worst_error = error;
          end
          in_lines.push_back(line);
          out_lines.push_back(line);
          dc_lines.push_back(line);
          lines++;
        end
      end
    end

    if (stop_early) return;

    wait_idle($sformatf("job D=%0d", 1 << log2));
    job_checks++;
    if (longint'(sat_count) != sat_expected)
      fail($sformatf("saturation count %0d, expected %0d", sat_count, sat_expected));
    // Rounding of a fully scaled transform stays within a few LSB squared
    if (worst_error > 4.0) fail($sformatf("reference error %f against the DFT", worst_error));
    $display("job D=%0d%s scale=0x%03h C=%0d R=%0d lines=%0d saturations=%0d model error %.3f%s",
             1 << log2, mode, stage_scale, channels, range_count, lines, sat_expected, worst_error,
             $sformatf(", idle at cycle %0d", cycle));
  endtask

  task automatic random_stalls();
    in_gap_pct     = $urandom_range(30);
    out_stall_pct  = $urandom_range(60);
    dc_stall_pct   = $urandom_range(60);
    rd_latency_min = 2;
    rd_latency_max = $urandom_range(40, 2);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors         = 0;
    out_checks     = 0;
    dc_checks      = 0;
    job_checks     = 0;
    pass_end_checks = 0;
    bfp_checks     = 0;
    bfp_saturations = 0;
    bfp_exponents  = '{default: 0};
    in_gap_pct     = 0;
    out_stall_pct  = 0;
    dc_stall_pct   = 0;
    rd_latency_min = 2;
    rd_latency_max = 8;
    clear_traffic();
    cfg       = '0;
    job_start = 1'b0;
    win_start = 1'b0;
    flush     = 1'b0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // every size with full, random and no scaling
    for (int log2 = FftLog2Min; log2 <= FftLog2Max; log2++) begin
      automatic int full = (1 << log2) - 1;
      automatic int count = (log2 >= 8) ? 18 : 40;
      random_stalls();
      run_job(log2, full, 2, $urandom_range(1000 - count), count - $urandom_range(6), 0, -1);
      random_stalls();
      run_job(log2, $urandom_range(511), $urandom_range(3, 1), $urandom_range(900), $urandom_range(
              count, 1), 1, -1);
      random_stalls();
      run_job(log2, 0, 1, $urandom_range(900), $urandom_range(count / 2, 1), 2, -1);
    end

    // window load with a fixed 200-cycle read latency, every size
    in_gap_pct     = 0;
    out_stall_pct  = 0;
    dc_stall_pct   = 0;
    rd_latency_min = LoadLatency;
    rd_latency_max = LoadLatency;
    for (int log2 = FftLog2Max; log2 >= FftLog2Min; log2--) begin
      run_job(log2, (1 << log2) - 1, 1, 200, 3, 1, -1);
      $display("window load D=%0d: %0d cycles at %0d cycles of read latency", 1 << log2,
               load_cycles, LoadLatency);
      if (log2 == 9 && load_cycles > LoadBound)
        fail($sformatf("window load of %0d cycles at D=512, bound %0d", load_cycles, LoadBound));
    end
    rd_latency_min = 2;

    // back to back at full rate
    in_gap_pct = 0;
    out_stall_pct = 0;
    dc_stall_pct = 0;
    run_job(9, 'h1ff, 1, 17, 20, 1, 2);

    // slow Doppler-cube writes fill both buffer regions
    dc_stall_pct = 90;
    run_job(9, 'h1ff, 1, 300, 6, 1, 0);
    run_job(5, 'h01f, 2, 60, 30, 1, -1);

    // reset in the middle of a line, then a job in the first cycle after it
    random_stalls();
    run_job(6, 'h03f, 2, 100, 40, 1, -1, 1'b1);
    while (in_fires < 200 || in_position == 0) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_traffic();
    repeat (3) @(posedge clk);
    if (busy || out_valid || dc_cmd_valid || dc_beat_valid || win_cmd_valid)
      fail("outputs active in reset");
    rst_n <= 1'b1;
    run_job(6, 'h015, 2, 3, 33, 1, -1);

    // flush in the middle of a pass
    random_stalls();
    run_job(7, 'h07f, 3, 500, 30, 0, -1, 1'b1);
    repeat (3000) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    clear_traffic();
    for (int waited = 0; busy && waited < 1000; waited++) @(posedge clk);
    if (busy) fail("busy_o stays high during flush");
    flush <= 1'b0;
    @(posedge clk);
    run_job(5, 'h01f, 4, 1000, 24, 2, -1);

    // flush while the window table loads
    cfg.fft_log2 <= 4'd9;
    rd_latency_min  = 100;
    rd_latency_max  = 150;
    win_done_pulses = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    win_start <= 1'b1;
    @(posedge clk);
    win_start <= 1'b0;
    repeat (60) @(posedge clk);
    if (!busy) fail("busy_o low during the window load");
    flush <= 1'b1;
    @(posedge clk);
    clear_traffic();
    for (int waited = 0; busy && waited < 1000; waited++) @(posedge clk);
    if (busy) fail("busy_o stays high during flush");
    flush <= 1'b0;
    @(posedge clk);
    if (win_done_pulses != 0) fail("win_done after a flushed load");
    rd_latency_min = 2;
    run_job(8, 'h0aa, 2, 0, 18, 1, -1);

    // DC_BFP at every size, the random data kinds and noise of every width
    for (int log2 = FftLog2Min; log2 <= FftLog2Max; log2++) begin
      automatic int count = (log2 >= 8) ? 18 : 40;
      random_stalls();
      run_job(log2, (1 << log2) - 1, 2, $urandom_range(900), count - $urandom_range(6), 0, -1, 1'b0,
              1'b1);
      random_stalls();
      run_job(log2, $urandom_range(511), $urandom_range(3, 1), $urandom_range(900),
              $urandom_range(count, 1), 1, 4, 1'b0, 1'b1);
    end

    // DC_BFP back to back at full rate, then with slow writes
    in_gap_pct    = 0;
    out_stall_pct = 0;
    dc_stall_pct  = 0;
    run_job(9, 'h1ff, 1, 17, 20, 1, 4, 1'b0, 1'b1);
    run_job(5, 'h000, 3, 40, 16, 1, 3, 1'b0, 1'b1);
    dc_stall_pct = 90;
    run_job(9, 'h1ff, 1, 300, 6, 1, 0, 1'b0, 1'b1);
    run_job(5, 'h01f, 2, 60, 30, 1, -1, 1'b0, 1'b1);

    // DC_BFP flushed in the middle of a pass, then jobs with and without it
    random_stalls();
    run_job(7, 'h07f, 3, 500, 30, 0, -1, 1'b1, 1'b1);
    repeat (3000) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    clear_traffic();
    for (int waited = 0; busy && waited < 1000; waited++) @(posedge clk);
    if (busy) fail("busy_o stays high during flush");
    flush <= 1'b0;
    @(posedge clk);
    run_job(6, 'h03f, 2, 1000, 24, 2, 4, 1'b0, 1'b1);
    run_job(6, 'h03f, 2, 12, 20, 2, -1);

    $display("DC_BFP: %0d words, %0d saturated values, exponents %p", bfp_checks, bfp_saturations,
             bfp_exponents);
    for (int expo = 0; expo <= 9; expo++) begin
      if (bfp_exponents[expo] == 0) fail($sformatf("no DC_BFP word with exponent %0d", expo));
    end
    for (int expo = 10; expo < 16; expo++) begin
      if (bfp_exponents[expo] != 0) fail($sformatf("model word with exponent %0d", expo));
    end
    if (bfp_saturations == 0) fail("no DC_BFP mantissa saturated");

    $display("%0d output, %0d Doppler-cube and %0d job checks, %0d errors", out_checks, dc_checks,
             job_checks, errors);
    if (errors == 0 && out_checks > 10000 && dc_checks > 1000 && job_checks > 15 &&
        pass_end_checks > 15 && bfp_checks > 10000)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(4 * Timeout);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
