// =============================================================================
// tb_rd.sv : eu_rd unit testbench
// =============================================================================

module tb_rd;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Clients = RdClients;
  localparam logic [AxiAddrW-1:0] SpaceBase = 40'hA0_0000_0000;
  localparam int unsigned RegionShift = 24;
  localparam logic [AxiAddrW-1:0] FaultZone = 40'h80_0000;
  localparam int unsigned DrainLimit = 400000;
  localparam int unsigned HandshakeWait = 2000;
  localparam int unsigned MinBeats = 20000;
  localparam int unsigned MinFaults = 50;
  localparam real MinRate = 8.0;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         beats;
    int unsigned         elems;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0]  data;
    logic [BeatElems-1:0] mask;
    bit                   last;
    bit                   err;
  } beat_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         beats;
    longint unsigned     due;
  } read_t;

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
  logic flush_prev;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 4_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  logic     [  AxiIdW-1:0] arid;
  logic     [AxiAddrW-1:0] araddr;
  logic     [ AxiLenW-1:0] arlen;
  logic     [         2:0] arsize;
  logic     [         1:0] arburst;
  logic                    arlock;
  logic     [         3:0] arcache;
  logic     [         2:0] arprot;
  logic     [         3:0] arqos;
  logic     [         3:0] arregion;
  logic                    arvalid;
  logic                    arready;
  logic     [AxiDataW-1:0] rdata;
  logic     [         1:0] rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;

  logic     [ Clients-1:0] cmd_valid;
  logic     [ Clients-1:0] cmd_ready;
  rd_cmd_t  [ Clients-1:0] cmd;
  logic     [ Clients-1:0] rsv_valid;
  logic     [ Clients-1:0] rsv_ready;
  rd_rsv_t  [ Clients-1:0] rsv;
  logic     [ Clients-1:0] data_valid;
  rd_beat_t                data;
  logic                    err_valid;
  axi_err_t                err;
  logic                    idle;

  eu_rd u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .arid_o      (arid),
      .araddr_o    (araddr),
      .arlen_o     (arlen),
      .arsize_o    (arsize),
      .arburst_o   (arburst),
      .arlock_o    (arlock),
      .arcache_o   (arcache),
      .arprot_o    (arprot),
      .arqos_o     (arqos),
      .arregion_o  (arregion),
      .arvalid_o   (arvalid),
      .arready_i   (arready),
      .rid_i       ('0),
      .rdata_i     (rdata),
      .rresp_i     (rresp),
      .rlast_i     (rlast),
      .rvalid_i    (rvalid),
      .rready_o    (rready),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .rsv_valid_o (rsv_valid),
      .rsv_ready_i (rsv_ready),
      .rsv_o       (rsv),
      .data_valid_o(data_valid),
      .data_o      (data),
      .err_valid_o (err_valid),
      .err_o       (err),
      .idle_o      (idle)
  );

  // ===========================================================================
  // Test knobs and counters
  // ===========================================================================

  int unsigned                   ar_ready_pct;
  int unsigned                   r_valid_pct;
  int unsigned                   rsv_ready_pct;
  int unsigned                   latency_min;
  int unsigned                   latency_max;
  int unsigned                   fault_pct;
  bit                            throughput_mode;
  bit                            directed_mode;
  bit                            directed_pending;
  rd_cmd_t                       directed_cmd;
  logic            [Clients-1:0] enable;

  int unsigned                   errors;
  int unsigned                   beats_checked;
  int unsigned                   bursts_checked;
  int unsigned                   faults_checked;
  int unsigned                   commands_done;
  int unsigned                   flush_bursts;
  int unsigned                   flush_cmds;
  int unsigned                   flush_rsvs;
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

  // ===========================================================================
  // Memory contents
  // ===========================================================================

  // Every word is a hash of its address, so a wrong address shows as wrong
  // data. Beats in the fault zone of a region answer with errors now and then.

  function automatic logic [31:0] mem_word(input logic [AxiAddrW-1:0] addr);
    logic [63:0] product;
    product = {24'b0, addr} * 64'h9E37_79B9_7F4A_7C15;
    return product[63:32] ^ product[31:0];
  endfunction

  function automatic logic [AxiDataW-1:0] mem_beat(input logic [AxiAddrW-1:0] addr);
    logic [AxiDataW-1:0] beat;
    for (int lane = 0; lane < BeatElems; lane++) begin
      beat[32*lane+:32] = mem_word((addr & ~AxiAddrW'(15)) + AxiAddrW'(4 * lane));
    end
    return beat;
  endfunction

  function automatic logic [1:0] mem_resp(input logic [AxiAddrW-1:0] addr);
    logic [31:0] hash;
    hash = mem_word((addr & ~AxiAddrW'(15)) ^ 40'h55_5555_5550);
    if ((addr & FaultZone) != '0 && (hash % 100) < fault_pct) begin
      return hash[16] ? 2'b10 : 2'b11;
    end
    return hash[17] && hash[18] ? 2'b01 : 2'b00;
  endfunction

  function automatic int unsigned client_of(input logic [AxiAddrW-1:0] addr);
    return int'((addr >> RegionShift) & AxiAddrW'(15)) - 1;
  endfunction

  function automatic logic [AxiAddrW-1:0] region_base(input int unsigned client);
    return SpaceBase | (AxiAddrW'(client + 1) << RegionShift);
  endfunction

  // ===========================================================================
  // Reference: bursts and packed beats of a command
  // ===========================================================================

  burst_t want_rsv [Clients][$];
  burst_t want_ar  [Clients][$];
  beat_t  want_beat[Clients][$];

  function automatic void expect_command(input logic [RdClientW-1:0] client,
                                         input rd_cmd_t command);
    logic        [AxiAddrW-1:0] elements    [$];
    logic        [AxiAddrW-1:0] run_start;
    int unsigned                group_starts[$];

    for (int outer = 0; outer < int'(command.runs2); outer++) begin
      for (int inner = 0; inner < int'(command.runs1); inner++) begin
        logic [AxiAddrW-1:0] start;
        int unsigned left;
        run_start = command.addr + AxiAddrW'(outer) * AxiAddrW'(command.stride2)
                  + AxiAddrW'(inner) * AxiAddrW'(command.stride1);
        if (!command.gather || elements.size() == 0) begin
          group_starts.push_back(elements.size());
        end
        for (int e = 0; e < int'(command.run_elems); e++) begin
          elements.push_back(run_start + AxiAddrW'(4 * e));
        end

        // bursts: aligned down, cut at 16 beats and at the page end
        start = run_start;
        left  = int'(command.run_elems);
        while (left != 0) begin
          burst_t      burst;
          int unsigned lane;
          int unsigned page_beats;
          int unsigned cap;
          int unsigned need;
          lane        = int'(start[3:2]);
          burst.addr  = {start[AxiAddrW-1:4], 4'b0000};
          page_beats  = (PageBytes - int'(burst.addr[11:0])) / BeatBytes;
          cap         = page_beats < MaxBurst ? page_beats : MaxBurst;
          need        = (lane + left + 3) / 4;
          burst.beats = need < cap ? need : cap;
          burst.elems = burst.beats * 4 - lane;
          if (burst.elems > left) begin
            burst.elems = left;
          end
          want_rsv[client].push_back(burst);
          start = start + AxiAddrW'(4 * burst.elems);
          left  = left - burst.elems;
        end
      end
    end
    group_starts.push_back(elements.size());

    // packed beats: four elements from lane 0, a new beat per group
    for (int group = 0; group + 1 < group_starts.size(); group++) begin
      for (
          int first = int'(group_starts[group]); first < int'(group_starts[group+1]); first += 4
      ) begin
        beat_t beat;
        logic [1:0] resp;
        beat.data = '0;
        beat.mask = '0;
        beat.err  = 1'b0;
        for (int lane = 0; lane < 4 && first + lane < int'(group_starts[group+1]); lane++) begin
          resp                   = mem_resp(elements[first+lane]);
          beat.data[32*lane+:32] = mem_word(elements[first+lane]);
          beat.mask[lane]        = 1'b1;
          beat.err               = beat.err | (resp == 2'b10) | (resp == 2'b11);
        end
        beat.last = (first + 4 >= int'(group_starts[group + 1]))
                 && (group_starts[group + 1] == elements.size());
        want_beat[client].push_back(beat);
      end
    end
  endfunction

  // ===========================================================================
  // Random commands
  // ===========================================================================

  function automatic rd_cmd_t make_command(input int unsigned client);
    rd_cmd_t                    command;
    logic        [AxiAddrW-1:0] base;
    int unsigned                offset;
    int unsigned                pick;
    bit                         gather;
    logic        [RunElemW-1:0] elems;
    logic        [         9:0] runs;
    logic        [ChanCntW-1:0] repeats;
    int unsigned                stride;
    int unsigned                stride_outer;

    base = region_base(client);
    if (coin(30)) begin
      base = base | FaultZone;
    end

    if (directed_mode) begin
      return directed_cmd;
    end

    // Every random value is drawn into a variable before it is assigned to a
    // field, because Verilator 5.052 evaluates the right-hand side once per 32-bit
    // word of a field that crosses a word boundary (addr, stride1, stride2).
    if (throughput_mode) begin
      // one tile row: 16 bins, 128 chirps, 4 channels
      offset            = 4 * ($urandom % 2 == 0 ? 237 : 256);
      command.addr      = base + AxiAddrW'(offset);
      command.run_elems = 16;
      command.runs1     = 128;
      command.stride1   = 1024;
      command.runs2     = 4;
      command.stride2   = 128 * 1024;
      command.gather    = 1'b0;
      return command;
    end

    offset = 4 * ($urandom % (1 << 18));
    if (coin(30)) begin
      offset = 4096 * (1 + $urandom % 255) - 4 * (1 + $urandom % 24);
    end
    command.addr = base + AxiAddrW'(offset);

    if (client == RdGather) begin
      runs              = 10'(coin(20) ? 1 + $urandom % 256 : 1 + $urandom % 24);
      stride            = 16 * (1 + $urandom % 256) + 4 * ($urandom % 4);
      command.gather    = 1'b1;
      command.run_elems = 1;
      command.runs1     = runs;
      command.stride1   = stride;
      command.runs2     = 1;
      command.stride2   = 0;
      return command;
    end

    // Clutter-map rows on the window client: 2R elements from an 8-byte
    // boundary, D rows at a 16-byte stride of at least 8R bytes
    if (client == RdWindow && coin(40)) begin
      offset         = 8 * (offset / 8);
      command.addr   = base + AxiAddrW'(offset);
      command.gather = 1'b0;
      if (coin(25)) begin
        elems = RunElemW'(2 * (1 + $urandom % 1024));
        runs  = 10'(1 + $urandom % 3);
      end else begin
        elems = RunElemW'(2 * (1 + $urandom % 24));
        runs  = 10'(coin(30) ? 512 : 1 + $urandom % 512);
      end
      stride            = 16 * ((4 * int'(elems) + 15) / 16 + $urandom % 8);
      command.run_elems = elems;
      command.runs1     = runs;
      command.stride1   = stride;
      command.runs2     = 1;
      command.stride2   = 0;
      return command;
    end

    gather = coin(15);
    pick   = $urandom % 10;
    if (pick < 5) begin
      elems = RunElemW'(1 + $urandom % 16);
    end else if (pick < 8) begin
      elems = RunElemW'(1 + $urandom % 80);
    end else if (pick < 9) begin
      elems = RunElemW'(1 + $urandom % 300);
    end else begin
      elems = RunElemW'(1 + $urandom % 1024);
    end
    runs              = 10'(coin(30) ? 1 : 1 + $urandom % 6);
    repeats           = ChanCntW'(coin(30) ? 1 : 1 + $urandom % 3);
    stride            = 4 * ($urandom % 4096);
    stride_outer      = 4 * ($urandom % 32768);

    command.gather    = gather;
    command.run_elems = elems;
    command.runs1     = runs;
    command.runs2     = repeats;
    command.stride1   = stride;
    command.stride2   = stride_outer;
    if (command.run_elems > 300 || client == RdDesc || client == RdWindow || client == RdRow) begin
      command.runs1 = 1;
      command.runs2 = 1;
    end
    return command;
  endfunction

  // ===========================================================================
  // Clients
  // ===========================================================================

  int unsigned                   room         [Clients];
  int                            credit       [Clients];
  int unsigned                   capacity     [Clients];
  logic            [Clients-1:0] rsv_coin;
  longint unsigned               first_accept;
  longint unsigned               last_data;
  int unsigned                   tput_elems;

  for (genvar client = 0; client < Clients; client++) begin : gen_rsv_ready
    assign rsv_ready[client] = rsv_coin[client] && (room[client] >= int'(rsv[client].elems));
  end

  task automatic clear_clients();
    for (int client = 0; client < Clients; client++) begin
      want_rsv[client].delete();
      want_ar[client].delete();
      want_beat[client].delete();
      room[client]   = capacity[client];
      credit[client] = 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= '0;
      rsv_coin  <= '0;
      clear_clients();
    end else begin
      for (int client = 0; client < Clients; client++) begin

        // data
        if (data_valid[client]) begin
          int unsigned count;
          count = $countones(data.mask);
          if (flush && flush_prev) begin
            fail($sformatf("client %0d: data during flush", client));
          end else if (want_beat[client].size() == 0) begin
            fail($sformatf("client %0d: unexpected beat", client));
          end else begin
            beat_t want;
            want = want_beat[client].pop_front();
            beats_checked++;
            if (data.mask != want.mask || data.last != want.last || data.err != want.err) begin
              fail($sformatf(
                   "client %0d: mask %b last %b err %b, expected %b %b %b",
                   client,
                   data.mask,
                   data.last,
                   data.err,
                   want.mask,
                   want.last,
                   want.err
                   ));
            end
            for (int lane = 0; lane < BeatElems; lane++) begin
              if (want.mask[lane] && data.data[32*lane+:32] !== want.data[32*lane+:32]) begin
                fail($sformatf(
                     "client %0d lane %0d: data %h, expected %h",
                     client,
                     lane,
                     data.data[32*lane+:32],
                     want.data[32*lane+:32]
                     ));
              end
            end
            if (want.last) begin
              commands_done++;
            end
          end
          room[client]   = room[client] + count;
          credit[client] = credit[client] - int'(count);
          if (credit[client] < 0) begin
            fail($sformatf("client %0d: more elements than reserved", client));
          end
          if (throughput_mode) begin
            last_data = cycle;
          end
        end

        // reservations
        if (rsv_valid[client] && rsv_ready[client]) begin
          if (flush) begin
            flush_rsvs++;
          end
          if (want_rsv[client].size() == 0) begin
            fail($sformatf("client %0d: unexpected reservation", client));
          end else begin
            burst_t want;
            want = want_rsv[client].pop_front();
            if (int'(rsv[client].elems) != int'(want.elems)) begin
              fail($sformatf(
                   "client %0d: reservation of %0d, expected %0d",
                   client,
                   rsv[client].elems,
                   want.elems
                   ));
            end
            want_ar[client].push_back(want);
          end
          room[client]   = room[client] - int'(rsv[client].elems);
          credit[client] = credit[client] + int'(rsv[client].elems);
        end
        rsv_coin[client] <= !flush && coin(rsv_ready_pct);

        // commands
        if (cmd_valid[client] && cmd_ready[client]) begin
          if (flush) begin
            flush_cmds++;
          end
          expect_command(RdClientW'(client), cmd[client]);
          directed_pending = 1'b0;
          if (throughput_mode) begin
            first_accept = cycle;
            tput_elems   = cmd[client].run_elems * cmd[client].runs1 * cmd[client].runs2;
          end
        end
        if (flush) begin
          cmd_valid[client] <= 1'b0;
        end else if (!cmd_valid[client] || cmd_ready[client]) begin
          if (directed_mode ? (enable[client] && directed_pending) :
              (enable[client] && want_beat[client].size() < 200 && coin(
                  throughput_mode ? 100 : 5
              ) && !(throughput_mode && tput_elems != 0))) begin
            cmd_valid[client] <= 1'b1;
            cmd[client]       <= make_command(client);
          end else begin
            cmd_valid[client] <= 1'b0;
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

  read_t       reads           [$];
  fault_t      faults          [$];
  int unsigned read_beat;
  bit          read_failed;
  int unsigned outstanding;
  int unsigned outstanding_max;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle         = 0;
    in_reset_prev = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      faults.delete();
      read_beat   = 0;
      read_failed = 1'b0;
      outstanding = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= '0;
      rdata   <= '0;
    end else begin

      // read address
      if (arvalid && arready) begin
        int unsigned client;
        int unsigned delay;
        read_t       read;
        client = client_of(araddr);
        if (araddr[3:0] != 4'b0000 || arlen > 15 || int'(araddr[11:4]) + int'(arlen) > 255
            || arsize != 3'd4 || arburst != 2'b01 || arid != '0 || arcache != 4'b0011
            || arlock != 1'b0 || arprot != 3'b000 || arqos != '0 || arregion != '0) begin
          fail($sformatf("illegal read burst %h len %0d", araddr, arlen));
        end
        if (flush) begin
          flush_bursts++;
        end else if (client >= Clients || want_ar[client].size() == 0) begin
          fail($sformatf("read %h without a reservation", araddr));
        end else begin
          burst_t want;
          want = want_ar[client].pop_front();
          bursts_checked++;
          if (want.addr != araddr || want.beats != int'(arlen) + 1) begin
            fail($sformatf(
                 "client %0d: read %h len %0d, expected %h len %0d",
                 client,
                 araddr,
                 arlen,
                 want.addr,
                 want.beats - 1
                 ));
          end
        end
        read.addr  = araddr;
        read.beats = int'(arlen) + 1;
        delay      = latency_min + $urandom % (latency_max - latency_min + 1);
        read.due   = cycle + {32'b0, delay};
        reads.push_back(read);
        outstanding++;
        if (outstanding > outstanding_max) begin
          outstanding_max = outstanding;
        end
        if (outstanding > RdOutstand) begin
          fail($sformatf("%0d reads outstanding", outstanding));
        end
      end

      // read data
      if (rvalid && rready) begin
        if (rresp[1] && !read_failed) begin
          fault_t fault;
          fault.addr   = reads[0].addr + AxiAddrW'(16 * read_beat);
          fault.resp   = rresp;
          fault.client = client_of(fault.addr);
          faults.push_back(fault);
          read_failed = 1'b1;
        end
        if (rlast) begin
          void'(reads.pop_front());
          read_beat   = 0;
          read_failed = 1'b0;
          outstanding--;
        end else begin
          read_beat++;
        end
      end

      arready <= coin(ar_ready_pct);
      if (!rvalid || rready) begin
        if (reads.size() != 0 && reads[0].due <= cycle && coin(r_valid_pct)) begin
          logic [AxiAddrW-1:0] addr;
          addr = reads[0].addr + AxiAddrW'(16 * read_beat);
          rvalid <= 1'b1;
          rdata  <= mem_beat(addr);
          rresp  <= mem_resp(addr);
          rlast  <= (read_beat + 1 == reads[0].beats);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Error reports and port rules
  // ===========================================================================

  logic rready_prev;
  logic live_prev;

  always @(posedge clk) begin
    in_reset_prev <= !rst_n;
    flush_prev    <= flush;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_prev <= 1'b1;
      live_prev   <= 1'b0;
    end else begin
      rready_prev <= rready;
      live_prev   <= 1'b1;
    end
  end

  always @(posedge clk) begin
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
      if (!rready && !rready_prev && live_prev) begin
        fail("rready low for two cycles");
      end
      // eu_rd's state takes the flush at the first edge, and a reservation
      // taken before it is void
      if (flush && flush_prev && rsv_valid != '0) begin
        fail("reservation offered after the first cycle of a flush");
      end
    end else if (!live_prev && in_reset_prev) begin
      if (arvalid || rready || cmd_ready != '0 || rsv_valid != '0 || data_valid != '0) begin
        fail("handshake output high in reset");
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic bit drained();
    for (int client = 0; client < Clients; client++) begin
      if (want_beat[client].size() != 0 || want_rsv[client].size() != 0 || cmd_valid[client]) begin
        return 1'b0;
      end
    end
    return idle && faults.size() == 0;
  endfunction

  task automatic settings(input int unsigned ar_pct, input int unsigned r_pct,
                          input int unsigned rsv_pct, input int unsigned lat_min,
                          input int unsigned lat_max, input int unsigned fault);
    ar_ready_pct  = ar_pct;
    r_valid_pct   = r_pct;
    rsv_ready_pct = rsv_pct;
    latency_min   = lat_min;
    latency_max   = lat_max;
    fault_pct     = fault;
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
    @(negedge clk);
    hold_flush();
  endtask

  // The flush is raised where a command or a reservation is about to be
  // taken, so that the handshake falls in its first cycle
  task automatic flush_on_handshake(input bit on_command);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (waited < HandshakeWait &&
               (on_command ? (cmd_valid & cmd_ready) : (rsv_valid & rsv_ready)) == '0);
    hold_flush();
  endtask

  task automatic hold_flush();
    int unsigned waited;
    int unsigned bursts_at_start;
    bursts_at_start = flush_bursts;
    flush           = 1'b1;
    waited          = 0;
    while (!idle && waited < DrainLimit) begin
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

  task automatic measure(input string name);
    real rate;
    throughput_mode = 1'b1;
    settings(100, 100, 100, 120, 200, 0);
    enable = '0;
    enable[RdTile] = 1'b1;
    room[RdTile] = room[RdTile] + 8192;
    @(negedge clk);
    while (tput_elems == 0) begin
      @(negedge clk);
    end
    enable = '0;
    drain(name);
    rate = real'(4 * tput_elems) / real'(last_data - first_accept + 1);
    $display("%s: %0d bytes in %0d cycles, %0.2f bytes per cycle, %0d reads outstanding at most",
             name, 4 * tput_elems, last_data - first_accept + 1, rate, outstanding_max);
    if (rate < MinRate) begin
      fail($sformatf("%s: %0.2f bytes per cycle", name, rate));
    end
    room[RdTile]    = room[RdTile] - 8192;
    throughput_mode = 1'b0;
    tput_elems      = 0;
  endtask

  // One burst whose every beat fails, offered in the first cycle after a
  // reset. The error report must name its first beat.
  task automatic first_burst_fault(input string name, input int unsigned client,
                                   input logic [RunElemW-1:0] elems);
    int unsigned         reports_before;
    logic [AxiAddrW-1:0] offset;
    reports_before = faults_checked;
    offset = AxiAddrW'(32'(64 * (1 + $urandom % 32)));
    settings(100, 100, 100, 1, 10, 100);
    directed_cmd = '{
        addr: region_base(client) | FaultZone | offset,
        run_elems: elems,
        runs1: 10'd1,
        stride1: '0,
        runs2: ChanCntW'(1),
        stride2: '0,
        gather: 1'b0
    };
    do_reset();
    directed_mode    = 1'b1;
    directed_pending = 1'b1;
    enable           = '0;
    enable[client]   = 1'b1;
    while (directed_pending) begin
      @(negedge clk);
    end
    drain(name);
    enable        = '0;
    directed_mode = 1'b0;
    if (faults_checked != reports_before + 1) begin
      fail($sformatf("%s: %0d error reports, expected 1", name, faults_checked - reports_before));
    end
  endtask

  // One clutter-map read on the window client from an unaligned range start,
  // at long latency with the room of the prefetch queue
  task automatic map_read(input string name, input int unsigned elems, input int unsigned rows);
    longint unsigned start;
    int unsigned     done_before;
    real             rate;
    settings(100, 100, 100, 120, 200, 0);
    directed_cmd = '{
        addr: region_base(RdWindow) + AxiAddrW'(8 * 237),
        run_elems: RunElemW'(elems),
        runs1: 10'(rows),
        stride1: 32'(16 * ((4 * elems + 15) / 16)),
        runs2: ChanCntW'(1),
        stride2: '0,
        gather: 1'b0
    };
    done_before      = commands_done;
    room[RdWindow]   = room[RdWindow] + 2048;
    start            = cycle;
    directed_mode    = 1'b1;
    directed_pending = 1'b1;
    enable           = '0;
    enable[RdWindow] = 1'b1;
    while (directed_pending) begin
      @(negedge clk);
    end
    drain(name);
    enable         = '0;
    directed_mode  = 1'b0;
    room[RdWindow] = room[RdWindow] - 2048;
    rate           = real'(4 * elems * rows) / real'(cycle - start);
    $display("%s: %0d rows of %0d elements, %0.2f bytes per cycle", name, rows, elems, rate);
    if (commands_done != done_before + 1) begin
      fail($sformatf("%s: %0d commands completed, expected 1", name, commands_done - done_before));
    end
  endtask

  initial begin
    rst_n           = 1'b0;
    flush           = 1'b0;
    enable          = '0;
    throughput_mode = 1'b0;
    directed_mode   = 1'b0;
    errors          = 0;
    beats_checked   = 0;
    bursts_checked  = 0;
    faults_checked  = 0;
    commands_done   = 0;
    flush_bursts    = 0;
    flush_cmds      = 0;
    flush_rsvs      = 0;
    tput_elems      = 0;
    outstanding_max = 0;
    for (int client = 0; client < Clients; client++) begin
      capacity[client] = 64 + 4 * ($urandom % 128);
    end
    settings(70, 80, 75, 1, 40, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // random traffic, clean then with error responses
    traffic(20000);
    drain("random");
    settings(60, 70, 60, 1, 60, 8);
    traffic(20000);
    drain("faults");

    // back-pressure from the clients only
    settings(100, 100, 20, 1, 10, 3);
    traffic(8000);
    drain("client stalls");

    // flush in mid-traffic
    settings(70, 80, 75, 1, 80, 5);
    for (int round = 0; round < 6; round++) begin
      enable = '1;
      repeat (500 + $urandom % 3000) @(negedge clk);
      do_flush();
    end
    traffic(5000);
    drain("after flush");

    // flushes on a command and on a reservation
    settings(90, 90, 90, 1, 20, 0);
    for (int round = 0; round < 40; round++) begin
      enable = '1;
      repeat (20 + $urandom % 300) @(negedge clk);
      flush_on_handshake(round[0]);
    end
    traffic(5000);
    drain("after flushes on handshakes");

    // reset in mid-traffic
    for (int round = 0; round < 3; round++) begin
      enable = '1;
      repeat (500 + $urandom % 3000) @(negedge clk);
      do_reset();
    end
    traffic(5000);
    drain("after reset");

    // error response in the first burst after a reset
    first_burst_fault("first burst fails, one beat", RdRow, RunElemW'(4));
    first_burst_fault("first burst fails, five beats", RdTile, RunElemW'(17));

    // clutter-map reads at the largest run and the most rows
    map_read("map rows, longest run", 2 * MaxRange, 6);
    map_read("map rows, most rows", 48, MaxChirps);

    // corner-turn stream at long latency
    outstanding_max = 0;
    measure("tile stream, first");
    measure("tile stream, second");

    $display("tb_rd: %0d errors, %0d beats, %0d bursts, %0d faults, %0d commands", errors,
             beats_checked, bursts_checked, faults_checked, commands_done);
    $display("tb_rd: %0d commands and %0d reservations taken in a flush", flush_cmds, flush_rsvs);
    if (beats_checked < MinBeats || faults_checked < MinFaults) begin
      fail("too few checks");
    end
    if (flush_cmds == 0 || flush_rsvs == 0) begin
      fail("no handshake in a flush");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
