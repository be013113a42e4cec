// =============================================================================
// tb_wr.sv : eu_wr unit testbench
// =============================================================================

module tb_wr;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Clients = WrClients;
  localparam logic [AxiAddrW-1:0] SpaceBase = 40'h70_0000_0000;
  localparam int unsigned RegionShift = 24;
  localparam logic [AxiAddrW-1:0] FaultZone = 40'h80_0000;
  localparam int unsigned DrainLimit = 400000;
  localparam int unsigned MinBeats = 20000;
  localparam int unsigned MinFaults = 50;
  localparam real MinBeatRate = 0.95;
  localparam real MaxBurstCycles = 7.0;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         beats;
    bit                  cmd_last;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } beat_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         beats;
    int unsigned         seen;
    int unsigned         client;
    bit                  failed;
  } write_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    bit                  last;
    bit                  flushed;
  } stash_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } resp_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [1:0]          resp;
    int unsigned         client;
  } fault_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;
  logic in_reset_prev;
  logic flush;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 4_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  logic     [  AxiIdW-1:0] awid;
  logic     [AxiAddrW-1:0] awaddr;
  logic     [ AxiLenW-1:0] awlen;
  logic     [         2:0] awsize;
  logic     [         1:0] awburst;
  logic                    awlock;
  logic     [         3:0] awcache;
  logic     [         2:0] awprot;
  logic     [         3:0] awqos;
  logic     [         3:0] awregion;
  logic                    awvalid;
  logic                    awready;
  logic     [AxiDataW-1:0] wdata;
  logic     [AxiStrbW-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic     [         1:0] bresp;
  logic                    bvalid;
  logic                    bready;

  logic     [ Clients-1:0] cmd_valid;
  logic     [ Clients-1:0] cmd_ready;
  wr_cmd_t  [ Clients-1:0] cmd;
  logic     [ Clients-1:0] beat_valid;
  logic     [ Clients-1:0] beat_ready;
  wr_beat_t [ Clients-1:0] beat;
  logic     [ Clients-1:0] ack_valid;
  logic                    ack_err;
  logic                    err_valid;
  axi_err_t                err;
  logic                    idle;

  eu_wr u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .awid_o      (awid),
      .awaddr_o    (awaddr),
      .awlen_o     (awlen),
      .awsize_o    (awsize),
      .awburst_o   (awburst),
      .awlock_o    (awlock),
      .awcache_o   (awcache),
      .awprot_o    (awprot),
      .awqos_o     (awqos),
      .awregion_o  (awregion),
      .awvalid_o   (awvalid),
      .awready_i   (awready),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .wlast_o     (wlast),
      .wvalid_o    (wvalid),
      .wready_i    (wready),
      .bid_i       ('0),
      .bresp_i     (bresp),
      .bvalid_i    (bvalid),
      .bready_o    (bready),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .ack_valid_o (ack_valid),
      .ack_err_o   (ack_err),
      .err_valid_o (err_valid),
      .err_o       (err),
      .idle_o      (idle)
  );

  // ===========================================================================
  // Test knobs and counters
  // ===========================================================================

  int unsigned                   aw_ready_pct;
  int unsigned                   w_ready_pct;
  int unsigned                   b_valid_pct;
  int unsigned                   beat_pct;
  int unsigned                   latency_min;
  int unsigned                   latency_max;
  int unsigned                   fault_pct;
  int unsigned                   tput_kind;
  logic            [Clients-1:0] enable;

  int unsigned                   errors;
  int unsigned                   beats_checked;
  int unsigned                   bursts_checked;
  int unsigned                   faults_checked;
  int unsigned                   acks_checked;
  int unsigned                   flush_bursts;
  longint unsigned               cycle;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("%t ERROR %s", $time, text);
    end
  endtask

  function automatic bit coin(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [31:0] hash(input logic [AxiAddrW-1:0] addr);
    logic [63:0] product;
    product = {24'b0, addr} * 64'h9E37_79B9_7F4A_7C15;
    return product[63:32] ^ product[31:0];
  endfunction

  // Bursts starting in the fault zone of a region answer with errors now
  // and then, decided by their address alone.
  function automatic logic [1:0] mem_resp(input logic [AxiAddrW-1:0] addr);
    logic [31:0] value;
    value = hash(addr ^ 40'h33_3333_3330);
    if ((addr & FaultZone) != '0 && (value % 100) < fault_pct) begin
      return value[16] ? 2'b10 : 2'b11;
    end
    return value[17] && value[18] ? 2'b01 : 2'b00;
  endfunction

  function automatic int unsigned client_of(input logic [AxiAddrW-1:0] addr);
    return int'((addr >> RegionShift) & AxiAddrW'(15)) - 1;
  endfunction

  function automatic logic [AxiAddrW-1:0] region_base(input int unsigned client);
    return SpaceBase | (AxiAddrW'(client + 1) << RegionShift);
  endfunction

  // ===========================================================================
  // Reference: bursts of a command
  // ===========================================================================

  burst_t want_aw  [Clients][$];
  beat_t  want_w   [Clients][$];
  bit     want_ack [Clients][$];
  bit     cmd_fails[Clients][$];

  function automatic void expect_command(input logic [WrClientW-1:0] client,
                                         input wr_cmd_t command);
    logic        [AxiAddrW-1:0] start;
    int unsigned                left;
    bit                         failed;
    start  = command.addr;
    left   = int'(command.beats);
    failed = 1'b0;
    while (left != 0) begin
      burst_t            burst;
      int unsigned       page_beats;
      int unsigned       cap;
      logic        [1:0] resp;
      page_beats     = (PageBytes - int'(start[11:0])) / BeatBytes;
      cap            = page_beats < MaxBurst ? page_beats : MaxBurst;
      burst.addr     = start;
      burst.beats    = left < cap ? left : cap;
      burst.cmd_last = (burst.beats == left);
      resp           = mem_resp(start);
      failed         = failed | (resp == 2'b10) | (resp == 2'b11);
      want_aw[client].push_back(burst);
      start = start + AxiAddrW'(BeatBytes * burst.beats);
      left  = left - burst.beats;
    end
    want_ack[client].push_back(failed);
  endfunction

  function automatic wr_cmd_t make_command(input int unsigned client);
    wr_cmd_t                    command;
    logic        [AxiAddrW-1:0] base;
    int unsigned                offset;
    logic        [WrBeatsW-1:0] beats;
    base = region_base(client);
    if (coin(30)) begin
      base = base | FaultZone;
    end
    offset = 16 * ($urandom % (1 << 16));
    if (coin(30)) begin
      offset = 4096 * (1 + $urandom % 255) - 16 * (1 + $urandom % 20);
    end
    if (tput_kind == 1) begin
      offset = 4096 * ($urandom % 256) + 16 * ($urandom % 4);
      beats  = 5;
    end else if (tput_kind == 2) begin
      offset = 1024 * ($urandom % 1024);
      beats  = 64;
    end else if (coin(50)) begin
      beats = WrBeatsW'(1 + $urandom % 6);
    end else begin
      beats = WrBeatsW'(1 + $urandom % 64);
    end
    command.beats = beats;
    command.addr  = base + AxiAddrW'(offset);
    return command;
  endfunction

  // ===========================================================================
  // Clients
  // ===========================================================================

  // A client sends its beats after the command handshake and presents the
  // next command only after its last beat was accepted.

  int unsigned     beats_left    [Clients];
  longint unsigned first_accept;
  longint unsigned last_b;
  int unsigned     tput_beats;
  int unsigned     tput_bursts;
  int unsigned     tput_commands;

  // Drawn into variables first, because Verilator 5.052 evaluates the
  // right-hand side once per 32-bit word of a packed-struct field that
  // crosses a word boundary
  function automatic wr_beat_t make_beat(input bit last);
    wr_beat_t                value;
    logic     [AxiDataW-1:0] data;
    logic     [AxiStrbW-1:0] strb;
    data       = {$urandom, $urandom, $urandom, $urandom};
    strb       = coin(60) ? '1 : AxiStrbW'($urandom);
    value.data = data;
    value.strb = strb;
    value.last = last;
    return value;
  endfunction

  task automatic clear_clients();
    for (int client = 0; client < Clients; client++) begin
      want_aw[client].delete();
      want_w[client].delete();
      want_ack[client].delete();
      cmd_fails[client].delete();
      beats_left[client] = 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid  <= '0;
      beat_valid <= '0;
      clear_clients();
    end else begin
      for (int client = 0; client < Clients; client++) begin

        // handshakes
        if (beat_valid[client] && beat_ready[client] && !flush) begin
          beat_t record;
          record.data = beat[client].data;
          record.strb = beat[client].strb;
          want_w[client].push_back(record);
          beats_left[client]--;
        end
        if (cmd_valid[client] && cmd_ready[client]) begin
          int unsigned bursts_before;
          bursts_before = want_aw[client].size();
          expect_command(WrClientW'(client), cmd[client]);
          beats_left[client] = int'(cmd[client].beats);
          if (tput_kind != 0) begin
            if (tput_commands == 0) begin
              first_accept = cycle;
            end
            tput_commands++;
            tput_beats += int'(cmd[client].beats);
            tput_bursts += want_aw[client].size() - bursts_before;
          end
        end

        // next beat
        if (flush) begin
          beat_valid[client] <= 1'b0;
        end else if (!beat_valid[client] || beat_ready[client]) begin
          if (beats_left[client] != 0 && coin(beat_pct)) begin
            beat_valid[client] <= 1'b1;
            beat[client]       <= make_beat(beats_left[client] == 1);
          end else begin
            beat_valid[client] <= 1'b0;
          end
        end

        // next command
        if (flush) begin
          cmd_valid[client] <= 1'b0;
        end else if (!cmd_valid[client] || cmd_ready[client]) begin
          if (enable[client] && beats_left[client] == 0 && !(cmd_valid[client] && cmd_ready[client])
              && coin(
                  tput_kind != 0 ? 100 : 10
              )) begin
            cmd_valid[client] <= 1'b1;
            cmd[client]       <= make_command(client);
          end else begin
            cmd_valid[client] <= 1'b0;
          end
        end

        // acknowledgements
        if (ack_valid[client] && !flush) begin
          if (want_ack[client].size() == 0) begin
            fail($sformatf("client %0d: unexpected acknowledgement", client));
          end else begin
            bit want;
            want = want_ack[client].pop_front();
            acks_checked++;
            if (ack_err != want) begin
              fail($sformatf(
                   "client %0d: acknowledgement error %b, expected %b", client, ack_err, want));
            end
          end
        end
      end

      if (flush) begin
        clear_clients();
      end
    end
  end

  // ===========================================================================
  // Memory model
  // ===========================================================================

  write_t      writes          [$];
  stash_t      w_stash         [$];
  resp_t       resps           [$];
  fault_t      faults          [$];
  fault_t      resp_faults     [$];
  int unsigned outstanding;
  int unsigned outstanding_max;
  int unsigned aw_taken;
  int unsigned w_started;
  int unsigned w_index;
  bit          w_in_burst;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle         = 0;
    in_reset_prev = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes.delete();
      w_stash.delete();
      resps.delete();
      faults.delete();
      resp_faults.delete();
      outstanding = 0;
      aw_taken    = 0;
      w_started   = 0;
      w_index     = 0;
      w_in_burst  = 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= '0;
    end else begin

      // write address
      if (awvalid && awready) begin
        write_t write;
        if (awaddr[3:0] != 4'b0000 || awlen > 15 || int'(awaddr[11:4]) + int'(awlen) > 255
            || awsize != 3'd4 || awburst != 2'b01 || awid != '0 || awcache != 4'b0011
            || awlock != 1'b0 || awprot != 3'b000 || awqos != '0 || awregion != '0) begin
          fail($sformatf("illegal write burst %h len %0d", awaddr, awlen));
        end
        write.addr   = awaddr;
        write.beats  = int'(awlen) + 1;
        write.seen   = 0;
        write.client = client_of(awaddr);
        write.failed = 1'b0;
        if (flush) begin
          flush_bursts++;
          write.failed = 1'b1;
        end else if (write.client >= Clients || want_aw[write.client].size() == 0) begin
          fail($sformatf("write %h not expected", awaddr));
          write.failed = 1'b1;
        end else begin
          burst_t want;
          want = want_aw[write.client].pop_front();
          bursts_checked++;
          if (want.addr != awaddr || want.beats != write.beats) begin
            fail($sformatf(
                 "client %0d: write %h len %0d, expected %h len %0d",
                 write.client,
                 awaddr,
                 awlen,
                 want.addr,
                 want.beats - 1
                 ));
          end
        end
        writes.push_back(write);
        aw_taken++;
        outstanding++;
        if (outstanding > outstanding_max) begin
          outstanding_max = outstanding;
        end
        if (outstanding > WrOutstand) begin
          fail($sformatf("%0d writes outstanding", outstanding));
        end
      end

      // write data, matched to the bursts in address order once known
      if (wvalid && wready) begin
        stash_t beat_seen;
        if (!w_in_burst) begin
          w_started++;
          w_in_burst = 1'b1;
          if (w_started > aw_taken + (awvalid && !awready ? 1 : 0)) begin
            fail("write data ahead of its address");
          end
        end
        if (wlast) begin
          w_in_burst = 1'b0;
        end
        beat_seen.data    = wdata;
        beat_seen.strb    = wstrb;
        beat_seen.last    = wlast;
        beat_seen.flushed = flush;
        w_stash.push_back(beat_seen);
      end

      while (w_stash.size() != 0 && w_index < writes.size()) begin
        write_t write;
        stash_t beat_seen;
        beat_seen = w_stash.pop_front();
        write     = writes[w_index];
        write.seen++;
        if (beat_seen.last != (write.seen == write.beats)) begin
          fail($sformatf("wlast %b on beat %0d of %0d", beat_seen.last, write.seen, write.beats));
        end
        if (!write.failed && !beat_seen.flushed) begin
          if (want_w[write.client].size() == 0) begin
            fail($sformatf("client %0d: write data not sent by the client", write.client));
          end else begin
            beat_t want;
            want = want_w[write.client].pop_front();
            beats_checked++;
            if (beat_seen.strb != want.strb || (beat_seen.data & strobe_mask(
                    beat_seen.strb
                )) != (want.data & strobe_mask(
                    want.strb
                ))) begin
              fail($sformatf(
                   "client %0d: beat %h/%h, expected %h/%h",
                   write.client,
                   beat_seen.data,
                   beat_seen.strb,
                   want.data,
                   want.strb
                   ));
            end
          end
        end
        writes[w_index] = write;
        if (beat_seen.last) begin
          resp_t       response;
          int unsigned delay;
          delay         = latency_min + $urandom % (latency_max - latency_min + 1);
          response.resp = mem_resp(write.addr);
          response.due  = cycle + {32'b0, delay};
          resps.push_back(response);
          if (response.resp[1]) begin
            fault_t fault;
            fault.addr   = write.addr;
            fault.resp   = response.resp;
            fault.client = write.client;
            resp_faults.push_back(fault);
          end
          w_index++;
        end
      end

      // write response
      if (bvalid && bready) begin
        if (bresp[1]) begin
          faults.push_back(resp_faults.pop_front());
        end
        void'(writes.pop_front());
        void'(resps.pop_front());
        w_index--;
        outstanding--;
        if (tput_kind != 0) begin
          last_b = cycle;
        end
      end

      awready <= coin(aw_ready_pct);
      wready  <= coin(w_ready_pct);
      if (!bvalid || bready) begin
        if (resps.size() != 0 && resps[0].due <= cycle && coin(b_valid_pct)) begin
          bvalid <= 1'b1;
          bresp  <= resps[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  function automatic logic [AxiDataW-1:0] strobe_mask(input logic [AxiStrbW-1:0] strobes);
    logic [AxiDataW-1:0] mask;
    for (int byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
      mask[8*byte_index+:8] = {8{strobes[byte_index]}};
    end
    return mask;
  endfunction

  // ===========================================================================
  // Error reports and port rules
  // ===========================================================================


  always @(posedge clk) begin
    in_reset_prev <= !rst_n;
    if (rst_n) begin
      if (err_valid) begin
        if (faults.size() == 0) begin
          fail($sformatf("unexpected error report %h", err.addr));
        end else begin
          fault_t want;
          want = faults.pop_front();
          faults_checked++;
          if (err.addr != want.addr || err.resp != axi_resp_e'(want.resp)
              || int'(err.client) != int'(want.client)) begin
            fail($sformatf(
                 "error report %h %0d client %0d, expected %h %0d client %0d",
                 err.addr,
                 err.resp,
                 err.client,
                 want.addr,
                 want.resp,
                 want.client
                 ));
          end
        end
      end
      if (!in_reset_prev && !bready) begin
        fail("bready low out of reset");
      end
    end else if (in_reset_prev) begin
      if (awvalid || wvalid || bready || cmd_ready != '0 || beat_ready != '0 || ack_valid != '0)
      begin
        fail("handshake output high in reset");
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic bit drained();
    for (int client = 0; client < Clients; client++) begin
      if (want_aw[client].size() != 0 || want_w[client].size() != 0 || beats_left[client] != 0
          || want_ack[client].size() != 0 || cmd_valid[client]) begin
        return 1'b0;
      end
    end
    return idle && faults.size() == 0 && writes.size() == 0;
  endfunction

  task automatic settings(input int unsigned aw_pct, input int unsigned w_pct,
                          input int unsigned b_pct, input int unsigned client_pct,
                          input int unsigned lat_min, input int unsigned lat_max,
                          input int unsigned fault);
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    b_valid_pct  = b_pct;
    beat_pct     = client_pct;
    latency_min  = lat_min;
    latency_max  = lat_max;
    fault_pct    = fault;
  endtask

  task automatic traffic(input int unsigned cycles);
    enable = '1;
    repeat (cycles) @(negedge clk);
    enable = '0;
  endtask

  task automatic drain(input string phase);
    int unsigned waited;
    waited = 0;
    while (!drained() && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!drained()) begin
      fail($sformatf("%s: no drain after %0d cycles", phase, waited));
    end
    $display("%t %s: done, %0d beats checked", $time, phase, beats_checked);
  endtask

  task automatic do_flush();
    int unsigned waited;
    int unsigned bursts_at_start;
    bursts_at_start = flush_bursts;
    @(negedge clk);
    flush  = 1'b1;
    waited = 0;
    while (!(idle && writes.size() == 0) && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!idle) begin
      fail("flush never reached idle");
    end
    repeat ($urandom % 4) @(negedge clk);
    flush = 1'b0;
    if (flush_bursts - bursts_at_start > 1) begin
      fail($sformatf("%0d bursts issued during one flush", flush_bursts - bursts_at_start));
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    #0.3 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic measure(input string name, input int unsigned kind, input int unsigned commands,
                         input int unsigned lat_min, input int unsigned lat_max);
    real beat_rate;
    real burst_cycles;
    longint unsigned span;
    tput_kind     = kind;
    tput_commands = 0;
    tput_beats    = 0;
    tput_bursts   = 0;
    settings(100, 100, 100, 100, lat_min, lat_max, 0);
    enable = '0;
    enable[WrPm] = 1'b1;
    while (tput_commands < commands) begin
      @(negedge clk);
    end
    enable = '0;
    drain(name);
    span         = last_b - first_accept + 1;
    beat_rate    = real'(tput_beats) / real'(span);
    burst_cycles = real'(span) / real'(tput_bursts);
    $display(
        "%s: %0d beats in %0d bursts, %0d cycles, %0.2f beats per cycle, %0.2f cycles per burst",
        name, tput_beats, tput_bursts, span, beat_rate, burst_cycles);
    if (kind == 1 && burst_cycles > MaxBurstCycles) begin
      fail($sformatf("%s: %0.2f cycles per burst", name, burst_cycles));
    end
    if (kind == 2 && beat_rate < MinBeatRate) begin
      fail($sformatf("%s: %0.2f beats per cycle", name, beat_rate));
    end
    tput_kind = 0;
  endtask

  initial begin
    rst_n           = 1'b0;
    flush           = 1'b0;
    enable          = '0;
    tput_kind       = 0;
    errors          = 0;
    beats_checked   = 0;
    bursts_checked  = 0;
    faults_checked  = 0;
    acks_checked    = 0;
    flush_bursts    = 0;
    outstanding_max = 0;
    settings(70, 80, 80, 80, 1, 40, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // random traffic, clean then with error responses
    traffic(20000);
    drain("random");
    settings(60, 60, 70, 70, 1, 80, 10);
    traffic(20000);
    drain("faults");

    // slow clients
    settings(100, 100, 100, 20, 1, 10, 5);
    traffic(8000);
    drain("client stalls");

    // flush in mid-traffic
    settings(70, 70, 80, 80, 1, 80, 40);
    for (int round = 0; round < 12; round++) begin
      enable = '1;
      repeat (500 + $urandom % 3000) @(negedge clk);
      do_flush();
    end
    traffic(5000);
    drain("after flush");

    // reset in mid-traffic
    for (int round = 0; round < 3; round++) begin
      enable = '1;
      repeat (500 + $urandom % 3000) @(negedge clk);
      do_reset();
    end
    traffic(5000);
    drain("after reset");

    // power-map write-out and long Doppler-cube writes
    measure("power-map rows, long latency", 1, 512, 120, 200);
    measure("long commands, short latency", 2, 64, 1, 10);

    $display("tb_wr: %0d errors, %0d beats, %0d bursts, %0d acks, %0d faults, %0d outstanding",
             errors, beats_checked, bursts_checked, acks_checked, faults_checked, outstanding_max);
    if (beats_checked < MinBeats || faults_checked < MinFaults) begin
      fail("too few checks");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
