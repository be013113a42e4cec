// =============================================================================
// tb_nci.sv : eu_nci unit testbench
// =============================================================================

module tb_nci;

  import eu_pkg::*;

  localparam int unsigned MaxLines = 1024;
  localparam int unsigned MaxBins = 512;
  localparam logic [30:0] PowerMax = '1;
  localparam int unsigned LoanRows = 256;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                     clk;
  logic                                     rst_n;
  cfg_t                                     cfg;
  logic                                     job_start;
  logic                                     start;
  logic                                     flush;
  logic                                     in_valid;
  logic                                     in_ready;
  fft_out_t                                 in_data;
  logic                                     cfe_valid;
  logic                                     cfe_ready;
  cfe_in_t                                  cfe_data;
  logic                                     dec_valid;
  logic                                     dec_ready;
  dop_dec_t                                 dec_data;
  logic                                     cmd_valid;
  logic                                     cmd_ready;
  wr_cmd_t                                  cmd_data;
  logic                                     beat_valid;
  logic                                     beat_ready;
  wr_beat_t                                 beat_data;
  logic                                     ack_valid;
  logic                                     ack_err;
  logic                                     done;
  logic      [         31:0]                sat_count;
  logic                                     stall;
  logic                                     busy;

  logic                                     loan;
  bank_req_t [LoanBanks-1:0]                loan_req;
  logic      [LoanBanks-1:0][LoanWordW-1:0] loan_rdata;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 2_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  eu_nci u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .job_start_i    (job_start),
      .start_i        (start),
      .flush_i        (flush),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_data),
      .cfe_valid_o    (cfe_valid),
      .cfe_ready_i    (cfe_ready),
      .cfe_o          (cfe_data),
      .dec_valid_i    (dec_valid),
      .dec_ready_o    (dec_ready),
      .dec_i          (dec_data),
      .pm_cmd_valid_o (cmd_valid),
      .pm_cmd_ready_i (cmd_ready),
      .pm_cmd_o       (cmd_data),
      .pm_beat_valid_o(beat_valid),
      .pm_beat_ready_i(beat_ready),
      .pm_beat_o      (beat_data),
      .pm_ack_valid_i (ack_valid),
      .pm_ack_err_i   (ack_err),
      .done_o         (done),
      .sat_count_o    (sat_count),
      .stall_o        (stall),
      .busy_o         (busy),
      .loan_i         (loan),
      .loan_req_i     (loan_req),
      .loan_rdata_o   (loan_rdata)
  );

  // ===========================================================================
  // Job state shared by the models
  // ===========================================================================

  int unsigned        errors;
  int unsigned        cycle;
  int unsigned        doppler_bins;
  int unsigned        span;
  int unsigned        range_start;
  int unsigned        range_count;
  int unsigned        channels;
  int unsigned        expected_sat;
  int unsigned        done_count;
  int unsigned        stall_cycles;
  int unsigned        in_rate;
  int unsigned        cfe_rate;
  int unsigned        wr_rate;
  bit                 running;
  bit                 dec_by_line;

  // Expected power and Doppler flag of every (range index, bin)
  logic        [30:0] power_exp    [MaxLines]         [MaxBins];
  bit                 flag_exp     [MaxLines]         [MaxBins];

  fft_out_t           token_queue  [       $];
  logic        [ 7:0] memory       [longint unsigned];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, message);
  endtask

  function automatic string verdict(input int unsigned begin_errors);
    return (errors == begin_errors) ? "" : $sformatf(" FAILED, %0d errors", errors - begin_errors);
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // ===========================================================================
  // Reference accumulation, from the power and accumulation rules
  // ===========================================================================

  function automatic longint unsigned square_law(input cplx_t x, input logic [4:0] shift);
    longint signed i;
    longint signed q;
    i = longint'($signed(x.i));
    q = longint'($signed(x.q));
    return longint'(i * i + q * q) >> shift;
  endfunction

  function automatic void accumulate(input logic [9:0] line, input logic [8:0] bin, input cplx_t x,
                                     input bit first);
    longint unsigned sum;
    sum = first ? 0 : longint'(power_exp[line][bin]);
    sum += square_law(x, cfg.nci_shift);
    if (sum > longint'(PowerMax)) begin
      sum = longint'(PowerMax);
      expected_sat++;
    end
    power_exp[line][bin] = 31'(sum);
  endfunction

  function automatic cplx_t random_sample(input int unsigned style);
    cplx_t                 x;
    logic signed [IqW-1:0] i;
    logic signed [IqW-1:0] q;
    case (style)
      0: begin
        i = 16'($urandom);
        q = 16'($urandom);
      end
      1: begin
        i = 16'($signed(8'($urandom)));
        q = 16'($signed(8'($urandom)));
      end
      default: begin
        i = ($urandom % 2 == 1) ? 16'sh8000 : 16'sh7FFF;
        q = ($urandom % 2 == 1) ? 16'sh8000 : 16'sh7FFF;
      end
    endcase
    x.i = i;
    x.q = q;
    return x;
  endfunction

  // Lines in the order the FFT delivers them: tile rows, channels, valid doppler_bins
  task automatic build_tokens(input int unsigned style);
    int unsigned rows;
    rows = (range_count + TileBins - 1) / TileBins;
    token_queue.delete();
    expected_sat = 0;
    for (int unsigned row = 0; row < rows; row++) begin
      int unsigned valid_bins;
      valid_bins = (range_count - row * TileBins >= TileBins) ? TileBins
                                                              : range_count - row * TileBins;
      for (int unsigned chan = 0; chan < channels; chan++) begin
        for (int unsigned slot = 0; slot < valid_bins; slot++) begin
          for (int unsigned k = 0; k < doppler_bins / 2; k++) begin
            fft_out_t token;
            int unsigned line;
            line = row * TileBins + slot;
            token.x0 = random_sample(style);
            token.x1 = random_sample(style);
            token.k = HalfBinW'(k);
            token.last = (k == doppler_bins / 2 - 1);
            token.tag.range_bin = RangeW'(range_start + line);
            token.tag.slot = TileBinW'(slot);
            token.tag.chan = ChanW'(chan);
            token.tag.first_chan = (chan == 0);
            token.tag.last_chan = (chan == channels - 1);
            token.tag.last_bin = (slot == valid_bins - 1);
            token.tag.last_job   = (row == rows - 1) && (chan == channels - 1)
                                 && (slot == valid_bins - 1);
            accumulate(10'(line), 9'(k), token.x0, chan == 0);
            accumulate(10'(line), 9'(k + doppler_bins / 2), token.x1, chan == 0);
            token_queue.push_back(token);
          end
        end
      end
    end
    for (int unsigned line = 0; line < range_count; line++) begin
      for (int unsigned bin = 0; bin < doppler_bins; bin++) begin
        flag_exp[line][bin] = ($urandom % 3) == 0;
      end
    end
  endtask

  // ===========================================================================
  // FFT output driver
  // ===========================================================================

  // With hold_armed the pair (hold_line, channel 0, hold_pair) waits until the
  // flag write stream is in the phase that flag_full needs
  bit                  hold_armed;
  int unsigned         hold_line;
  logic [HalfBinW-1:0] hold_pair;
  int unsigned         hold_release;

  function automatic bit front_held();
    return hold_armed && token_queue.size() != 0
        && token_queue[0].tag.range_bin == RangeW'(range_start + hold_line)
        && token_queue[0].tag.first_chan && token_queue[0].k == hold_pair;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (running && !flush && token_queue.size() != 0 && ($urandom % 100) < in_rate
          && !(front_held() && !flag_in_phase())) begin
        if (front_held()) begin
          hold_armed   = 1'b0;
          hold_release = cycle;
        end
        in_data  <= token_queue.pop_front();
        in_valid <= 1'b1;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && running && stall) stall_cycles++;
    if (rst_n && in_valid && !in_ready && !flush && !stall && running) begin
      // Held while the accumulation owns a region is legal only before a row opens
      if (u_dut.active_q && u_dut.regions_used_q < u_dut.regions_q) begin
        fail("FFT output held with a free region");
      end
    end
  end

  // ===========================================================================
  // Estimator and threshold stand-in
  // ===========================================================================

  // Every streamed cell_power is checked against the reference power. A decision
  // for bin k is released only after cell_power k + W of its line has arrived, as
  // the estimator would, and after a random delay. With dec_by_line the
  // decisions of a line are all held until its last cell and then come back
  // to back.

  localparam int unsigned HeldDec = 32'hFFFF_FFFF;

  typedef struct {
    int unsigned release_cycle;
    dop_dec_t    dec;
  } pending_dec_t;

  pending_dec_t dec_queue[$];
  int unsigned stream_line;
  int unsigned stream_pos;

  always @(posedge clk) begin
    cfe_ready <= running && !flush && (($urandom % 100) < cfe_rate);
  end

  always @(posedge clk) begin
    if (rst_n && running && cfe_valid && cfe_ready && !flush) begin
      logic        [30:0] cell_power;
      logic               dflag;
      logic        [ 9:0] idx;
      logic        [ 1:0] side;
      logic               seg_last;
      logic               line_last;
      int unsigned        bin;
      int unsigned        line_len;
      {cell_power, dflag, idx, side, seg_last, line_last} = cfe_data;
      line_len = doppler_bins + 2 * span;
      bin = (doppler_bins - span + stream_pos) % doppler_bins;
      if (stream_line >= range_count) begin
        fail("stream beyond the computed range");
      end else begin
        if (cell_power !== power_exp[stream_line][bin]) begin
          fail($sformatf(
               "stream line %0d pos %0d bin %0d: cell_power %0h expected %0h",
               stream_line,
               stream_pos,
               bin,
               cell_power,
               power_exp[stream_line][bin]
               ));
        end
        if (idx != 10'(bin)) fail($sformatf("stream idx %0d expected %0d", idx, bin));
        if (dflag || side != 2'(SIDE_BOTH)) fail("stream dflag or side");
        if (seg_last != (stream_pos == line_len - 1) || line_last != seg_last) begin
          fail($sformatf("stream last flags at pos %0d", stream_pos));
        end
        if (stream_pos >= 2 * span) begin
          pending_dec_t pending;
          int unsigned  k;
          k                     = stream_pos - 2 * span;
          pending.release_cycle = dec_by_line ? HeldDec : cycle + rand_range(1, 40);
          pending.dec.flag      = flag_exp[stream_line][k];
          pending.dec.idx       = DopplerW'(k);
          pending.dec.line_last = (k == doppler_bins - 1);
          if (dec_queue.size() != 0 && dec_queue[$].release_cycle > pending.release_cycle) begin
            pending.release_cycle = dec_queue[$].release_cycle;
          end
          dec_queue.push_back(pending);
        end
      end
      if (stream_pos == line_len - 1) begin
        foreach (dec_queue[entry]) begin
          if (dec_queue[entry].release_cycle == HeldDec) dec_queue[entry].release_cycle = cycle + 1;
        end
        stream_pos = 0;
        stream_line++;
      end else begin
        stream_pos++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (!dec_valid || dec_ready) begin
      if (running && !flush && dec_queue.size() != 0 && dec_queue[0].release_cycle <= cycle) begin
        dec_data  <= dec_queue[0].dec;
        dec_valid <= 1'b1;
        void'(dec_queue.pop_front());
      end else begin
        dec_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write engine stand-in
  // ===========================================================================

  wr_cmd_t     open_cmd;
  bit          cmd_open;
  int unsigned beats_seen;
  int unsigned ack_due    [$];

  always @(posedge clk) begin
    cmd_ready  <= !flush && (($urandom % 100) < wr_rate);
    beat_ready <= (($urandom % 100) < wr_rate) || flush;
  end

  always @(posedge clk) begin
    ack_valid <= 1'b0;
    ack_err   <= 1'b0;
    if (rst_n && ack_due.size() != 0 && ack_due[0] <= cycle) begin
      ack_valid <= 1'b1;
      void'(ack_due.pop_front());
    end
    if (rst_n && cmd_valid && cmd_ready) begin
      if (cmd_open) fail("command presented before the last beat of the previous one");
      if (cmd_data.addr[3:0] != 0) fail("unaligned command address");
      if (cmd_data.beats < 1 || cmd_data.beats > 5) fail("command beat count");
      open_cmd   = cmd_data;
      cmd_open   = 1'b1;
      beats_seen = 0;
    end else if (rst_n && beat_valid && beat_ready) begin
      if (!cmd_open) begin
        fail("beat without a command");
      end else begin
        if (!flush) begin
          for (int byte_index = 0; byte_index < 16; byte_index++) begin
            if (beat_data.strb[byte_index]) begin
              longint unsigned address;
              int unsigned     offset;
              offset  = 16 * beats_seen + 32'(byte_index);
              address = longint'(open_cmd.addr) + longint'(offset);
              if (memory.exists(address)) fail($sformatf("byte %0h written twice", address));
              memory[address] = beat_data.data[8*byte_index+:8];
            end
          end
        end
        beats_seen++;
        if (beat_data.last != (beats_seen == 32'(open_cmd.beats))) fail("beat last flag");
        if (beats_seen == 32'(open_cmd.beats)) begin
          cmd_open = 1'b0;
          ack_due.push_back(cycle + rand_range(5, 60));
        end
      end
    end
    if (rst_n && done) done_count++;
  end

  // ===========================================================================
  // Power-map check
  // ===========================================================================

  task automatic check_power_map();
    int unsigned words;
    int unsigned bad;
    words = 0;
    bad   = 0;
    for (int unsigned bin = 0; bin < doppler_bins; bin++) begin
      for (int unsigned line = 0; line < range_count; line++) begin
        longint unsigned        address;
        logic            [31:0] word;
        logic            [31:0] want;
        int unsigned            offset;
        offset = 4 * (range_start + line);
        address = longint'(cfg.pm_base) + longint'(bin) * longint'(cfg.pm_row_stride)
                + longint'(offset);
        want = {flag_exp[line][bin], power_exp[line][bin]};
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (!memory.exists(address + longint'(byte_index))) begin
            word[8*byte_index+:8] = 'x;
          end else begin
            word[8*byte_index+:8] = memory[address+longint'(byte_index)];
          end
        end
        if (word !== want) begin
          bad++;
          if (bad <= 5) begin
            fail(
                $sformatf(
                "power map bin %0d range %0d: %0h expected %0h", bin, range_start + line, word, want
                ));
          end
        end
        words++;
      end
    end
    if (memory.num() != 4 * words) begin
      fail($sformatf("%0d bytes written, %0d expected", memory.num(), 4 * words));
    end
    if (bad != 0) fail($sformatf("%0d power-map words wrong", bad));
  endtask

  // A job cut short may leave any part of its map written, and nothing else
  task automatic check_inside_map(input string name);
    int unsigned stray;
    stray = 0;
    foreach (memory[address]) begin
      longint unsigned offset;
      longint unsigned column;
      bit              in_map;
      in_map = 1'b0;
      if (address >= longint'(cfg.pm_base)) begin
        offset = address - longint'(cfg.pm_base);
        column = offset % longint'(cfg.pm_row_stride);
        in_map = (offset / longint'(cfg.pm_row_stride) < longint'(doppler_bins))
              && (column >= 4 * longint'(range_start))
              && (column < 4 * (longint'(range_start) + longint'(range_count)));
      end
      if (!in_map) begin
        stray++;
        if (stray <= 5) begin
          fail($sformatf("%s: byte %0h written outside the power map", name, address));
        end
      end
    end
  endtask

  // ===========================================================================
  // Bank meets
  // ===========================================================================

  // A meet is a cycle in which several users choose the same bank for the
  // next cycle. The bank must then go to the user of highest priority, and
  // the others retry. The choices are internal to eu_nci.

  typedef logic [31:0] mask_t;

  mask_t       acc_next;
  mask_t       sweep_want;
  mask_t       wout_want;
  mask_t       meet_three_q;
  mask_t       meet_two_q;
  int unsigned meet_three;
  int unsigned meet_two;

  always_comb begin
    acc_next   = u_dut.acc_next;
    sweep_want = '0;
    if (u_dut.u_sweep.flag_head_valid) sweep_want |= mask_t'(1) << u_dut.u_sweep.flag_head.bank;
    if (u_dut.u_sweep.flag_rd_want) sweep_want |= mask_t'(1) << u_dut.u_sweep.flag_rd_bank;
    if (u_dut.u_sweep.stream_want) sweep_want |= mask_t'(1) << u_dut.u_sweep.stream_bank;
    wout_want = u_dut.u_wout.read_want ? u_dut.u_wout.read_mask : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meet_three_q <= '0;
      meet_two_q   <= '0;
    end else begin
      mask_t acc_banks;
      mask_t sweep_banks;
      mask_t wout_banks;
      acc_banks   = u_dut.acc_rd_mask | u_dut.acc_wr_mask;
      sweep_banks = u_dut.flag_rd_mask | u_dut.flag_wr_mask | u_dut.stream_mask;
      wout_banks  = u_dut.wout_mask;

      // Winners of the meets chosen last cycle
      if ((acc_banks & meet_three_q) != meet_three_q
          || ((sweep_banks | wout_banks) & meet_three_q) != '0) begin
        fail($sformatf("banks %h of a three-way meet not given to the accumulation",
                       meet_three_q));
      end
      if ((sweep_banks & meet_two_q) != meet_two_q || (wout_banks & meet_two_q) != '0) begin
        fail($sformatf("banks %h of a sweep and write-out meet not given to the sweep",
                       meet_two_q));
      end

      meet_three_q <= '0;
      meet_two_q   <= '0;
      if (!flush) begin
        meet_three_q <= acc_next & sweep_want & wout_want;
        meet_two_q   <= ~acc_next & sweep_want & wout_want;
        if ((acc_next & sweep_want & wout_want) != '0) meet_three++;
        if ((sweep_want & wout_want) != '0) meet_two++;
      end
    end
  end

  // Jobs whose users must meet on one bank at least once between them. At
  // D = 512 the accumulator holds one tile row, and the sweep starts only
  // after the last write-back of the row, so the accumulation can never meet
  // the other two there. The sweep and the write-out of the last line still
  // meet, so those meets are counted instead.
  task automatic meet_jobs(input string name, input int unsigned log2_bins,
                           input int unsigned count, input int unsigned chans, input int jobs);
    int unsigned three_before;
    int unsigned two_before;
    int unsigned meets;
    bit          three_way;
    three_way    = (log2_bins < 9);
    three_before = meet_three;
    two_before   = meet_two;
    for (int job = 0; job < jobs; job++) begin
      configure(log2_bins, 0, count, chans, 4);
      run_job($sformatf("%s_%0d", name, job), 1);
    end
    meets = three_way ? meet_three - three_before : meet_two - two_before;
    if (meets == 0) begin
      fail($sformatf("%s: no cycle in which the %s met on one bank", name,
                     three_way ? "accumulation, sweep and write-out" : "sweep and write-out"));
    end
    $display("%-12s %0d cycles of three-way meets, %0d of sweep and write-out", name,
             meet_three - three_before, meet_two - two_before);
  endtask

  // ===========================================================================
  // Requests after a flush
  // ===========================================================================

  // A flush cancels every choice made in its cycle, so no user may drive a
  // bank in the cycle after one.

  mask_t own_masks;
  bit    flush_last;

  assign own_masks = u_dut.acc_rd_mask | u_dut.acc_wr_mask | u_dut.flag_rd_mask
                   | u_dut.flag_wr_mask | u_dut.stream_mask | u_dut.wout_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_last <= 1'b0;
    end else begin
      if (flush_last && own_masks != '0) begin
        fail($sformatf("banks %h requested in the cycle after a flush", own_masks));
      end
      flush_last <= flush;
    end
  end

  // ===========================================================================
  // Flag queue
  // ===========================================================================

  // The flag write queue fills only when the flag write loses its bank to the
  // accumulation in two cycles running while three words are in flight. Only
  // the write-back of pair p and the read of pair p + 4 block one bank twice
  // running, and the flag read two cycles before escapes the read of pair
  // p + 2 only if that pair is of the first channel, which reads nothing. So
  // the pairs around the step from channel 0 to channel 1 must come back to
  // back, in a tile row of 1, 5, 9 or 13 lines, while the flags of the row
  // before are written at full rate. flag_full holds pair 13 of the last
  // line of channel 0 until the flag writes are in phase.

  int unsigned flag_full_cycles;

  always @(posedge clk) begin
    if (rst_n && !u_dut.u_sweep.flag_push_ready) flag_full_cycles++;
  end

  // Sampled at a clock edge, so for the cycle before the pair is presented:
  // three words in flight, a write going, and the head in a line whose slot
  // is 0 mod 4 and at a bin that is 0 mod 4, with decisions left for more
  // than eight cycles. The head is then at 1 mod 4 when the pair is taken.
  function automatic bit flag_in_phase();
    return u_dut.u_sweep.flag_issued_q && u_dut.u_sweep.flag_sent_q
        && u_dut.u_sweep.flag_count == 1 && u_dut.u_sweep.flag_wr_go
        && u_dut.u_sweep.flag_head.bank[4:3] == 2'b00 && u_dut.u_sweep.flag_head.bank[1:0] == 2'b00
        && dec_queue.size() >= 8 && dec_queue[7].release_cycle <= cycle;
  endfunction

  // ===========================================================================
  // Bank loan
  // ===========================================================================

  // A borrower on the loan port fills every lent bank, then reads and writes
  // random rows, one request per bank in a cycle. Outside the loan it drives
  // noise with req low, which eu_nci must ignore. Every one of the 32
  // accumulator banks is lent, and each must be written and read back in
  // every loan.

  typedef enum int unsigned {
    LoanOff,
    LoanFill,
    LoanMix
  } loan_phase_e;

  loan_phase_e                 loan_phase;
  int unsigned                 loan_row;
  int unsigned                 loan_reads;
  logic        [LoanWordW-1:0] lent_word  [LoanBanks] [LoanRows];
  bit                          read_issued[LoanBanks];
  bit                          read_due   [LoanBanks];
  logic        [LoanWordW-1:0] issued_word[LoanBanks];
  logic        [LoanWordW-1:0] due_word   [LoanBanks];
  int unsigned                 bank_reads [LoanBanks];
  int unsigned                 bank_writes[LoanBanks];

  always @(posedge clk) begin
    for (int bank = 0; bank < LoanBanks; bank++) begin
      bank_req_t                 request;
      logic                      write;
      logic      [ LoanRowW-1:0] row;
      logic      [LoanWordW-1:0] word;
      logic                      active;
      write             = 1'($urandom);
      row               = 8'($urandom);
      word              = $urandom;
      request.req       = 1'b0;
      request.we        = write;
      request.addr      = row;
      request.wdata     = word;
      read_due[bank]    = read_issued[bank];
      due_word[bank]    = issued_word[bank];
      read_issued[bank] = 1'b0;
      if (loan_phase == LoanFill) begin
        request.req  = 1'b1;
        request.we   = 1'b1;
        request.addr = 8'(loan_row);
      end else if (loan_phase == LoanMix) begin
        active      = ($urandom % 5) != 0;
        request.req = active;
      end
      if (request.req && request.we) begin
        lent_word[bank][request.addr] = request.wdata;
        bank_writes[bank]++;
      end
      if (request.req && !request.we) begin
        read_issued[bank] = 1'b1;
        issued_word[bank] = lent_word[bank][request.addr];
      end
      loan_req[bank] <= request;
    end
    loan_row = (loan_phase == LoanFill) ? loan_row + 1 : 0;
  end

  // Read data follows the request by one cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < LoanBanks; bank++) begin
        if (read_due[bank]) begin
          loan_reads++;
          bank_reads[bank]++;
          if (loan_rdata[bank] !== due_word[bank]) begin
            fail($sformatf(
                 "lent bank %0d read %0h expected %0h", bank, loan_rdata[bank], due_word[bank]));
          end
        end
      end
      if (loan && busy) fail("busy while the banks are lent");
    end
  end

  task automatic loan_check(input int unsigned mix_cycles);
    int unsigned reads_before;
    int unsigned idle_banks;
    reads_before = loan_reads;
    foreach (bank_reads[bank]) begin
      bank_reads[bank]  = 0;
      bank_writes[bank] = 0;
    end
    if (LoanBanks != eu_nci_pkg::NciBanks) begin
      fail($sformatf("%0d of %0d accumulator banks lent", LoanBanks, eu_nci_pkg::NciBanks));
    end
    @(posedge clk);
    loan       <= 1'b1;
    loan_phase <= LoanFill;
    repeat (LoanRows) @(posedge clk);
    loan_phase <= LoanMix;
    repeat (mix_cycles) @(posedge clk);
    loan_phase <= LoanOff;
    repeat (2) @(posedge clk);
    loan <= 1'b0;
    repeat (2) @(posedge clk);
    if (loan_reads - reads_before < mix_cycles) begin
      fail($sformatf("only %0d reads of lent banks", loan_reads - reads_before));
    end
    idle_banks = 0;
    foreach (bank_reads[bank]) begin
      if (bank_reads[bank] == 0 || bank_writes[bank] < LoanRows) begin
        idle_banks++;
        fail($sformatf("lent bank %0d: %0d writes, %0d reads checked", bank, bank_writes[bank],
                       bank_reads[bank]));
      end
    end
    $display("%-12s %0d reads checked in %0d banks", "loan", loan_reads - reads_before,
             LoanBanks - idle_banks);
  endtask

  // ===========================================================================
  // Job sequencing
  // ===========================================================================

  task automatic configure(input int unsigned log2_bins, input int unsigned start_bin,
                           input int unsigned count, input int unsigned chans,
                           input logic [4:0] shift);
    int unsigned max_span;
    int unsigned ref_cells;
    int unsigned guard;
    doppler_bins = 1 << log2_bins;
    range_start  = start_bin;
    range_count  = count;
    channels     = chans;
    max_span     = (doppler_bins - 1) / 2;
    ref_cells    = rand_range(2, (max_span < 64) ? max_span : 64);
    guard        = rand_range(0, (max_span - ref_cells < 8) ? max_span - ref_cells : 8);
    if ($urandom % 4 == 0) begin
      ref_cells = (max_span < 64) ? max_span : 64;
      guard     = (max_span - ref_cells < 8) ? max_span - ref_cells : 8;
    end
    span                = ref_cells + guard;
    cfg                 = '0;
    cfg.pass            = PASS_BOTH;
    cfg.fft_log2        = 4'(log2_bins);
    cfg.nci_shift       = 5'(shift);
    cfg.channels        = 9'(chans);
    cfg.range_start     = 10'(start_bin);
    cfg.range_count     = 11'(count);
    cfg.dcfar.ref_cells = 7'(ref_cells);
    cfg.dcfar.guard     = 4'(guard);
    cfg.pm_base         = 40'h12_3400_0000 + 40'(16 * rand_range(0, 4096));
    cfg.pm_row_stride   = 32'((4 * (start_bin + count) + 15) / 16 * 16 + 16 * rand_range(0, 3));
  endtask

  // Moves the map of the configured job to base, whose last byte must stay
  // inside the 40-bit address space
  task automatic place_map(input logic [AxiAddrW-1:0] base);
    longint unsigned map_end;
    cfg.pm_base = base;
    map_end = longint'(base) + (longint'(doppler_bins) - 1) * longint'(cfg.pm_row_stride)
            + 4 * (longint'(range_start) + longint'(range_count));
    if (map_end > (longint'(1) << AxiAddrW)) begin
      fail($sformatf("map at %0h leaves the address space", base));
    end
  endtask

  task automatic launch(input int unsigned style);
    build_tokens(style);
    memory.delete();
    dec_queue.delete();
    stream_line  = 0;
    stream_pos   = 0;
    done_count   = 0;
    stall_cycles = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (3) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start   <= 1'b0;
    running <= 1'b1;
  endtask

  // settle is the number of idle cycles after done and the last response,
  // before the job is checked and the next one may start
  task automatic run_job(input string name, input int unsigned style,
                         input int unsigned settle = 80);
    int unsigned begin_cycle;
    int unsigned begin_errors;
    int unsigned limit;
    launch(style);
    begin_cycle = cycle;
    begin_errors = errors;
    limit = 200000 + 40 * token_queue.size();
    while (done_count == 0 && cycle - begin_cycle < limit) @(posedge clk);
    while ((ack_due.size() != 0 || cmd_open) && cycle - begin_cycle < limit) @(posedge clk);
    repeat (settle) @(posedge clk);
    running <= 1'b0;
    if (done_count != 1) fail($sformatf("%s: done pulsed %0d times", name, done_count));
    if (busy) fail($sformatf("%s: busy after done", name));
    if (token_queue.size() != 0)
      fail($sformatf("%s: %0d pairs not taken", name, token_queue.size()));
    if (sat_count != expected_sat) begin
      fail($sformatf("%s: saturation count %0d expected %0d", name, sat_count, expected_sat));
    end
    check_power_map();
    $display("%-12s D=%0d R=%0d start=%0d base=%0h C=%0d W=%0d sat=%0d cycles=%0d stall=%0d%s",
             name, doppler_bins, range_count, range_start, cfg.pm_base, channels, span,
             expected_sat, cycle - begin_cycle, stall_cycles, verdict(begin_errors));
  endtask

  // A job cut short by a flush, or by a reset, in mid-traffic
  task automatic interrupt_job(input bit by_reset);
    int unsigned wait_cycles;
    launch(1);
    wait_cycles = rand_range(50, 4000);
    repeat (wait_cycles) @(posedge clk);
    if (by_reset) begin
      rst_n   <= 1'b0;
      running <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      flush   <= 1'b1;
      running <= 1'b0;
      repeat (2) @(posedge clk);
      while (busy) @(posedge clk);
      @(posedge clk);
      flush <= 1'b0;
    end
    token_queue.delete();
    dec_queue.delete();
    ack_due.delete();
    cmd_open = 1'b0;
    @(posedge clk);
    if (busy) fail("busy after the interruption");
    $display("%-12s after %0d cycles", by_reset ? "reset" : "flush", wait_cycles);
  endtask

  // A flush in the delay-th cycle after start_i, held only until busy falls
  task automatic flush_after_start(input string name, input int unsigned delay);
    int unsigned begin_errors;
    begin_errors = errors;
    launch(1);
    repeat (delay - 1) @(posedge clk);
    flush   <= 1'b1;
    running <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    flush <= 1'b0;
    token_queue.delete();
    dec_queue.delete();
    ack_due.delete();
    cmd_open = 1'b0;
    @(posedge clk);
    if (busy) fail($sformatf("%s: busy after the flush", name));
    if (done_count != 0) fail($sformatf("%s: done after the flush", name));
    check_inside_map(name);
    $display("%-12s start=%0d base=%0h flushed in cycle %0d after start%s", name, range_start,
             cfg.pm_base, delay, verdict(begin_errors));
  endtask

  // Points of a job at which a flush is raised. The accumulation's read mask
  // is decoded in the cycle after a take and loaded into its register at the
  // end of the cycle it is decoded in. The write-back mask follows three
  // cycles later. A meet is a cycle in which two or three users want one
  // bank for the next cycle.
  typedef enum int unsigned {
    AtTake,
    AtReadMask,
    AtWriteMask,
    AtMeetAcc,
    AtMeetThree,
    AtMeetTwo
  } flush_point_e;

  function automatic bit at_point(input flush_point_e point);
    case (point)
      AtTake:      return u_dut.acc_take && !u_dut.in_i.tag.first_chan;
      AtReadMask:  return u_dut.u_acc.rd_mask_d != '0;
      AtWriteMask: return u_dut.u_acc.wr_mask_d != '0;
      AtMeetAcc:   return (acc_next & (sweep_want | wout_want)) != '0;
      AtMeetThree: return (acc_next & sweep_want & wout_want) != '0;
      default:     return (sweep_want & wout_want) != '0;
    endcase
  endfunction

  // A flush raised delay cycles after the skip-th cycle at the point, then
  // held until busy falls. The flush is raised between clock edges, so it is
  // high in the cycle of the point itself when delay is 0.
  task automatic flush_at(input string name, input flush_point_e point, input int unsigned skip,
                          input int unsigned delay);
    int unsigned begin_errors;
    int unsigned begin_cycle;
    int unsigned seen;
    int unsigned flush_cycle;
    bit          found;
    begin_errors = errors;
    launch(1);
    begin_cycle = cycle;
    seen        = 0;
    found       = 1'b0;
    while (!found && done_count == 0 && cycle - begin_cycle < 200000) begin
      @(negedge clk);
      if (at_point(point)) begin
        if (seen == skip) found = 1'b1;
        else seen++;
      end
    end
    if (!found) fail($sformatf("%s: job ended after %0d cycles at %s", name, seen, point.name()));
    repeat (delay) @(negedge clk);
    flush   <= 1'b1;
    running <= 1'b0;
    @(posedge clk);
    flush_cycle = cycle - begin_cycle;
    while (busy) @(posedge clk);
    flush <= 1'b0;
    token_queue.delete();
    dec_queue.delete();
    ack_due.delete();
    cmd_open = 1'b0;
    @(posedge clk);
    if (busy) fail($sformatf("%s: busy after the flush", name));
    if (done_count != 0) fail($sformatf("%s: done after the flush", name));
    check_inside_map(name);
    $display("%-12s D=%0d C=%0d flushed %0d cycles after %s %0d, in cycle %0d%s", name,
             doppler_bins, channels, delay, point.name(), skip, flush_cycle, verdict(begin_errors));
  endtask

  // A flush at a point, then two jobs back to back on another map
  task automatic flush_then_jobs(input string name, input flush_point_e point,
                                 input int unsigned skip, input int unsigned delay,
                                 input int unsigned log2_bins, input int unsigned count,
                                 input int unsigned chans);
    configure(log2_bins, rand_range(0, 1024 - count), count, chans, 4);
    flush_at(name, point, skip, delay);
    configure(log2_bins, rand_range(0, 1024 - count), count, chans, 4);
    run_job({name, "_a"}, 1, 1);
    configure(5, rand_range(0, 1000), rand_range(1, 24), 2, 4);
    run_job({name, "_b"}, 0);
  endtask

  initial begin
    int unsigned seed;
    errors           = 0;
    cycle            = 0;
    running          = 1'b0;
    cmd_open         = 1'b0;
    rst_n            = 1'b0;
    job_start        = 1'b0;
    start            = 1'b0;
    flush            = 1'b0;
    cfg              = '0;
    loan             = 1'b0;
    loan_phase       = LoanOff;
    loan_reads       = 0;
    meet_three       = 0;
    meet_two         = 0;
    flag_full_cycles = 0;
    dec_by_line      = 1'b0;
    hold_armed       = 1'b0;
    foreach (read_issued[bank]) read_issued[bank] = 1'b0;
    in_rate  = 100;
    cfe_rate = 100;
    wr_rate  = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed corners
    configure(9, 0, 16, 1, 4);
    run_job("d512_full", 1);
    configure(9, 237, 21, 2, 0);
    run_job("d512_partial", 0);
    configure(5, 3, 61, 1, 8);
    run_job("d32_regions", 1);
    configure(6, 1001, 23, 3, 0);
    run_job("saturate", 2);
    configure(8, 237, 6, 2, 10);
    run_job("d256_six", 0);

    // Users meeting on one bank, with input stalls so that the accumulation
    // does not keep one phase against the sweep
    in_rate  = 90;
    cfe_rate = 80;
    wr_rate  = 80;
    meet_jobs("meet_d32", 5, 512, 4, 3);
    in_rate  = 100;
    cfe_rate = 100;
    wr_rate  = 100;
    meet_jobs("meet_d512", 9, 16, 2, 1);

    // Lent banks between jobs, and the accumulator's own traffic after them
    loan_check(1000);
    configure(9, 0, 16, 3, 4);
    run_job("after_loan", 1);

    // Random jobs with random stalls on every stream
    for (int job = 0; job < 14; job++) begin
      in_rate  = rand_range(40, 100);
      cfe_rate = rand_range(30, 100);
      wr_rate  = rand_range(20, 100);
      begin
        int unsigned log2_bins;
        int unsigned start_bin;
        log2_bins = rand_range(5, 9);
        start_bin = rand_range(0, 1000);
        configure(log2_bins, start_bin, rand_range(
                  1, (1024 - start_bin < 50) ? 1024 - start_bin : 50), rand_range(
                  1, (log2_bins >= 8) ? 2 : 5), 5'(rand_range(0, 12)));
      end
      run_job($sformatf("random%0d", job), $urandom % 3);
      if (job == 4) interrupt_job(1'b0);
      if (job == 9) interrupt_job(1'b1);
      if (job == 5 || job == 10) loan_check(rand_range(100, 800));
    end

    // Throughput with a free-running FFT and write engine
    in_rate  = 100;
    cfe_rate = 100;
    wr_rate  = 100;
    configure(7, 0, 64, 16, 6);
    run_job("rate_d128", 1);

    // First map row at the range limits, on bases whose ones carry into bit 39
    configure(5, 0, 20, 2, 4);
    place_map(40'hFF_FFF0_0000);
    run_job("map_start0", 0);
    configure(5, 1, 37, 1, 4);
    place_map(40'hA5_0000_1230);
    run_job("map_start1", 1);
    configure(6, 3, 14, 2, 4);
    place_map(40'h00_0000_0000);
    run_job("map_start3", 0);
    configure(5, 1023, 1, 2, 4);
    place_map(40'h7F_FFFF_FFF0);
    run_job("map_start1023", 1);
    configure(5, 4, 29, 1, 4);
    place_map(40'h7F_FFFF_FFF0);
    run_job("map_carry4", 0);
    configure(5, 512, 16, 1, 4);
    place_map(40'h7F_FFFF_F800);
    run_job("map_carry512", 1);
    configure(5, 511, 2, 3, 4);
    place_map(40'h3F_FFFF_F810);
    run_job("map_start511", 0);
    configure(7, 1008, 16, 1, 4);
    place_map(40'hFF_FFF0_0000);
    run_job("map_start1008", 1);

    // Flush in the first and second cycle after start_i, then a job with
    // another base and range start
    configure(5, 901, 40, 1, 4);
    place_map(40'h7F_FFFF_FFF0);
    flush_after_start("flush_early1", 1);
    configure(5, 6, 30, 2, 4);
    place_map(40'h01_0000_0000);
    run_job("after_flush1", 0);
    configure(5, 517, 23, 1, 4);
    place_map(40'h5A_5A5A_5A50);
    flush_after_start("flush_early2", 2);
    configure(5, 2, 9, 1, 4);
    place_map(40'h7F_FFFF_FFF0);
    run_job("after_flush2", 1);

    // Flush around the loads of the accumulation's mask registers: in the
    // take before a read mask, in the cycle a mask is decoded and in the
    // cycles after, each followed by two jobs back to back
    flush_then_jobs("flush_rd_first", AtReadMask, 0, 0, 5, 40, 2);
    flush_then_jobs("flush_wr_first", AtWriteMask, 0, 0, 6, 20, 2);
    flush_then_jobs("flush_take", AtTake, rand_range(1, 400), 0, 5, 48, 3);
    flush_then_jobs("flush_rd0", AtReadMask, rand_range(1, 400), 0, 5, 48, 3);
    flush_then_jobs("flush_rd1", AtReadMask, rand_range(1, 400), 1, 7, 33, 2);
    flush_then_jobs("flush_rd2", AtReadMask, rand_range(1, 400), 2, 5, 48, 3);
    flush_then_jobs("flush_wr0", AtWriteMask, rand_range(1, 400), 0, 8, 20, 2);
    flush_then_jobs("flush_wr1", AtWriteMask, rand_range(1, 400), 1, 5, 48, 3);
    flush_then_jobs("flush_wr2", AtWriteMask, rand_range(1, 400), 2, 5, 48, 3);

    // Flush in the cycle of a bank meet and in the cycle after it, with the
    // stalls of the meet jobs
    in_rate  = 90;
    cfe_rate = 80;
    wr_rate  = 80;
    flush_then_jobs("flush_meet3", AtMeetThree, rand_range(0, 1), 0, 5, 512, 4);
    flush_then_jobs("flush_meet3_1", AtMeetThree, rand_range(0, 1), 1, 5, 512, 4);
    flush_then_jobs("flush_meet_acc", AtMeetAcc, rand_range(0, 40), 0, 5, 512, 4);
    flush_then_jobs("flush_meet2", AtMeetTwo, rand_range(0, 40), 0, 6, 256, 3);
    in_rate  = 100;
    cfe_rate = 100;
    wr_rate  = 100;
    flush_then_jobs("flush_meet2_d512", AtMeetTwo, rand_range(0, 4), 0, 9, 16, 2);

    // Flag write queue filled: a row of 16 lines, then one of 5 whose channel
    // 0 waits at pair 13 of line 4 for the flags of the first row
    begin
      int unsigned full_before;
      full_before  = flag_full_cycles;
      dec_by_line  = 1'b1;
      hold_line    = 20;
      hold_pair    = 13;
      hold_release = 0;
      hold_armed   = 1'b1;
      configure(5, rand_range(0, 1000), 21, 2, 4);
      run_job("flag_full", 1);
      dec_by_line = 1'b0;
      if (hold_armed) fail("flag_full: the flag writes never came in phase");
      hold_armed = 1'b0;
      if (flag_full_cycles == full_before) fail("flag_full: the flag write queue never filled");
      $display("%-12s pair released in cycle %0d, %0d cycles with the flag write queue full",
               "flag_full", hold_release, flag_full_cycles - full_before);
    end

    // Back-to-back jobs whose range start and base differ
    configure(5, 777, 33, 2, 4);
    place_map(40'h7F_FFFF_FF00);
    run_job("back_first", 0, 1);
    configure(5, 5, 12, 1, 4);
    place_map(40'h80_0000_0100);
    run_job("back_second", 1, 1);
    configure(5, 1019, 5, 1, 4);
    place_map(40'h7F_FFFF_FFF0);
    run_job("back_third", 0);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
