// =============================================================================
// tb_cm.sv : eu_cm unit testbench
// =============================================================================

module tb_cm;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  // The model's functions give the expected values, and a second
  // implementation written here from the specification checks them.
  import "DPI-C" function longint unsigned eu_cm_update(
    input longint unsigned m,
    input int unsigned     x,
    input int              wlog2,
    input int              init
  );
  import "DPI-C" function int eu_cm_decide(
    input longint unsigned m,
    input int unsigned     x,
    input int unsigned     scale_m,
    input int unsigned     scale_e
  );
  import "DPI-C" function longint unsigned cm_ref_update(
    input longint unsigned m,
    input int unsigned     x,
    input int              wlog2,
    input int              init
  );
  import "DPI-C" function int cm_ref_decide(
    input longint unsigned m,
    input int unsigned     x,
    input int unsigned     scale_m,
    input int unsigned     scale_e
  );

  localparam int unsigned BankDepth = 256;
  localparam int unsigned AllBanks = CmBanks + CmWrBanks;
  localparam int unsigned Outstanding = 32;
  localparam int unsigned IdleLimit = 6;
  localparam longint unsigned AddrMask = (64'd1 << AxiAddrW) - 1;
  localparam longint unsigned MuMask = (64'd1 << 63) - 1;
  localparam int unsigned PowerMax = (1 << PowerW) - 1;
  localparam longint unsigned PowerLimit = longint'(PowerMax);

  typedef enum int {
    RunMap,
    RunDoppler,
    RunDisabled
  } run_e;

  typedef enum int {
    EndNormal,
    EndFlush,
    EndReset
  } end_e;

  // Phases of a map job, and what ends a case in one
  typedef enum int {
    PhaseAny,
    PhaseIdle,
    PhaseFirst,
    PhaseUpdate,
    PhaseHold,
    PhaseWait
  } phase_e;

  typedef enum int {
    CauseFlush,
    CauseReadErr,
    CauseWriteErr
  } cause_e;

  typedef struct {
    string           name;
    run_e            run;
    end_e            finish;
    bit              init;
    int unsigned     log2d;
    int unsigned     range_start;
    int unsigned     range_count;
    int unsigned     wlog2;
    int unsigned     mant;
    int unsigned     expo;
    longint unsigned in_base;
    longint unsigned out_base;
    int unsigned     stride;
    int unsigned     cells;
    int unsigned     stop_at;
    int unsigned     cell_gap;
    int unsigned     out_stall;
    int unsigned     wr_stall;
    int unsigned     rd_gap;
    int unsigned     lat_min;
    int unsigned     lat_max;
    int unsigned     grant_delay;
    int unsigned     hold_at;
    int unsigned     hold_cycles;
    bit              expect_full;
    bit              expect_clash;
    phase_e          stop_phase;
    cause_e          cause;
    int unsigned     inject_at;
  } case_t;

  typedef struct {
    int unsigned row;
    int unsigned elem_end;
    int unsigned elems;
    longint      due;
  } burst_t;

  typedef struct {
    cfe_out_t cut;
    logic     cmflag;
  } expect_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  cfg_t                                     cfg;
  logic                                     start;
  logic                                     flush;
  logic                                     range_pass;
  logic                                     rd_grant;
  logic                                     rd_cmd_valid;
  logic                                     rd_cmd_ready;
  rd_cmd_t                                  rd_cmd;
  logic                                     rd_rsv_valid;
  logic                                     rd_rsv_ready;
  rd_rsv_t                                  rd_rsv;
  logic                                     rd_data_valid;
  rd_beat_t                                 rd_data;
  logic                                     cell_valid;
  logic                                     cell_ready;
  cfe_out_t                                 cell_in;
  logic                                     out_valid;
  logic                                     out_ready;
  thr_in_t                                  out_cell;
  logic                                     wr_cmd_valid;
  logic                                     wr_cmd_ready;
  wr_cmd_t                                  wr_cmd;
  logic                                     wr_beat_valid;
  logic                                     wr_beat_ready;
  wr_beat_t                                 wr_beat;
  logic                                     wr_ack_valid;
  logic                                     wr_ack_err;
  bank_req_t [  CmBanks-1:0]                bank_req;
  logic      [  CmBanks-1:0][LoanWordW-1:0] bank_rdata;
  bank_req_t [CmWrBanks-1:0]                wr_bank_req;
  logic      [CmWrBanks-1:0][LoanWordW-1:0] wr_bank_rdata;
  logic                                     busy;

  eu_cm u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .start_i        (start),
      .flush_i        (flush),
      .range_pass_i   (range_pass),
      .rd_grant_i     (rd_grant),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready),
      .rd_cmd_o       (rd_cmd),
      .rd_rsv_valid_i (rd_rsv_valid),
      .rd_rsv_ready_o (rd_rsv_ready),
      .rd_rsv_i       (rd_rsv),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .cell_valid_i   (cell_valid),
      .cell_ready_o   (cell_ready),
      .cell_i         (cell_in),
      .cell_valid_o   (out_valid),
      .cell_ready_i   (out_ready),
      .cell_o         (out_cell),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready),
      .wr_cmd_o       (wr_cmd),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_beat_o      (wr_beat),
      .wr_ack_valid_i (wr_ack_valid),
      .wr_ack_err_i   (wr_ack_err),
      .bank_req_o     (bank_req),
      .bank_rdata_i   (bank_rdata),
      .wr_bank_req_o  (wr_bank_req),
      .wr_bank_rdata_i(wr_bank_rdata),
      .busy_o         (busy)
  );

  // ===========================================================================
  // Case state
  // ===========================================================================

  case_t           cur;
  int unsigned     rows;
  int unsigned     row_beats;
  int unsigned     total_cells;
  longint unsigned in_word        [];
  int unsigned     power          [];
  longint unsigned expect_mu      [];
  bit              expect_flag    [];
  bit              written        [];
  expect_t         expect_q       [$ ];

  longint          cycle;
  int              errors;
  bit              models_on;
  int unsigned     cells_sent;
  int unsigned     cells_out;
  int unsigned     beats_seen;
  int unsigned     rd_cmds_seen;
  int unsigned     bank_requests;
  longint unsigned cycles_in_case;
  bit              rd_err_armed;
  bit              ack_err_armed;

  task automatic fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d (%s): %s", cycle, cur.name, text);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic longint unsigned row_addr(longint unsigned base, int unsigned row);
    return (base + longint'(row) * longint'(cur.stride) + 8 * longint'(cur.range_start)) & AddrMask;
  endfunction

  // ===========================================================================
  // Cell driver and monitor
  // ===========================================================================

  function automatic cfe_out_t make_cell(int unsigned index);
    cfe_out_t c;
    c.power     = (cur.run == RunMap) ? PowerW'(power[index]) : PowerW'($urandom());
    c.dflag     = 1'($urandom());
    c.z         = {6'($urandom()), 32'($urandom())};
    c.side      = side_e'($urandom_range(2));
    c.idx       = RangeW'(index % cur.range_count);
    c.line_last = (index % cur.range_count) == cur.range_count - 1;
    return c;
  endfunction

  always @(posedge clk) begin
    if (!models_on) begin
      cell_valid <= 1'b0;
    end else begin
      if (cell_valid && cell_ready) begin
        expect_t e;
        e.cut    = cell_in;
        e.cmflag = (cur.run == RunMap) && !cur.init && expect_flag[cells_sent];
        expect_q.push_back(e);
        cells_sent = cells_sent + 1;
      end
      if (!cell_valid || cell_ready) begin
        if (cells_sent < cur.stop_at && $urandom_range(99) >= cur.cell_gap) begin
          cell_valid <= 1'b1;
          cell_in    <= make_cell(cells_sent);
        end else begin
          cell_valid <= 1'b0;
        end
      end
    end

    out_ready <= models_on && ($urandom_range(99) >= cur.out_stall);
    if (models_on && out_valid && out_ready) begin
      if (expect_q.size() == 0) begin
        fail("cell out with none sent");
      end else begin
        expect_t e;
        e = expect_q.pop_front();
        if (out_cell.cut !== e.cut) begin
          fail($sformatf("cell %0d changed on the way", cells_out));
        end
        if (out_cell.cmflag !== e.cmflag) begin
          fail($sformatf(
               "cell %0d (row %0d, bin %0d, x %0d, m %h): flag %0d, expected %0d",
               cells_out,
               cells_out / cur.range_count,
               cells_out % cur.range_count,
               e.cut.power,
               (cur.run == RunMap) ? in_word[cells_out] : 0,
               out_cell.cmflag,
               e.cmflag
               ));
        end
      end
      cells_out = cells_out + 1;
    end
  end

  // ===========================================================================
  // Read engine model
  // ===========================================================================

  // Bursts follow eu_rd's split: from the beat holding the next element to
  // the end of the run, 16 beats or the 4-KB page end. A burst is reserved
  // before it is issued, and its data returns in order after a random
  // latency, packed four elements a beat from lane 0 within each run.

  burst_t          plan_q    [$];
  burst_t          flight_q  [$];
  longint          last_due;
  longint unsigned delivered;
  int unsigned     data_row;
  int unsigned     data_beat;

  task automatic plan_bursts();
    plan_q.delete();
    for (int unsigned row = 0; row < rows; row++) begin
      longint unsigned addr = row_addr(cur.in_base, row);
      int unsigned     left = 2 * cur.range_count;
      int unsigned     done = 0;
      while (left > 0) begin
        int unsigned lane = int'(addr[3:2]);
        int unsigned cap = (addr[11:8] == 4'hF) ? 16 - int'(addr[7:4]) : 16;
        int unsigned span = left + lane;
        burst_t b;
        b.row = row;
        if (span <= 4 * cap) begin
          b.elems = left;
        end else begin
          b.elems = 4 * cap - lane;
        end
        done       = done + b.elems;
        b.elem_end = done;
        b.due      = 0;
        plan_q.push_back(b);
        left = left - b.elems;
        addr = ((addr & ~longint'(15)) + 16 * longint'(cap)) & AddrMask;
      end
    end
  endtask

  function automatic logic [63:0] map_element_word(int unsigned row, int unsigned word);
    return in_word[row*cur.range_count+word];
  endfunction

  always @(posedge clk) begin
    if (!models_on) begin
      rd_cmd_ready  <= 1'b0;
      rd_rsv_valid  <= 1'b0;
      rd_data_valid <= 1'b0;
    end else begin
      rd_cmd_ready <= ($urandom_range(3) == 0);
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_cmds_seen = rd_cmds_seen + 1;
        if (cur.run != RunMap || cur.init) fail("map read command without a map to read");
        if (rd_cmd.addr !== AxiAddrW'(row_addr(cur.in_base, 0))) fail("read command address");
        if (int'(rd_cmd.run_elems) != 2 * cur.range_count) fail("read command run length");
        if (int'(rd_cmd.runs1) != rows || rd_cmd.stride1 !== StrideW'(cur.stride)) begin
          fail("read command rows or stride");
        end
        if (rd_cmd.runs2 != 1 || rd_cmd.gather) fail("read command outer loop or gather");
        if (!rd_grant) fail("read command without the grant");
        plan_bursts();
      end

      // Reservations
      if (rd_rsv_valid && rd_rsv_ready) begin
        burst_t b;
        b = plan_q.pop_front();
        b.due = cycle + longint'($urandom_range(cur.lat_max, cur.lat_min));
        if (b.due <= last_due) b.due = last_due + 1;
        last_due = b.due;
        flight_q.push_back(b);
      end
      if (!rd_rsv_valid || rd_rsv_ready) begin
        if (plan_q.size() > 0 && flight_q.size() < Outstanding && $urandom_range(3) != 0) begin
          rd_rsv_valid <= 1'b1;
          rd_rsv.elems <= RsvElemW'(plan_q[0].elems);
        end else begin
          rd_rsv_valid <= 1'b0;
        end
      end

      // Data
      while (flight_q.size() > 0 && flight_q[0].due <= cycle) begin
        burst_t b;
        b = flight_q.pop_front();
        delivered = longint'(b.row) * 2 * cur.range_count + longint'(b.elem_end);
      end
      rd_data_valid <= 1'b0;
      if (data_row < rows && $urandom_range(99) >= cur.rd_gap) begin
        automatic int unsigned first = 2 * data_beat;
        automatic int unsigned words = (first + 2 <= cur.range_count) ? 2 : 1;
        automatic
        longint unsigned
        need = longint'(data_row) * 2 * cur.range_count + 2 * (longint'(first) + longint'(words));
        if (delivered >= need) begin
          rd_data_valid <= 1'b1;
          rd_data.data <= {
            map_element_word(data_row, first + words - 1), map_element_word(data_row, first)
          };
          if (words == 1) rd_data.data[127:64] <= {$urandom(), $urandom()};
          rd_data.mask <= (words == 2) ? 4'b1111 : 4'b0011;
          rd_data.err  <= rd_err_armed;
          rd_err_armed = 1'b0;
          rd_data.last <= (data_row == rows - 1) && (first + words == cur.range_count);
          if (first + words == cur.range_count) begin
            data_row  = data_row + 1;
            data_beat = 0;
          end else begin
            data_beat = data_beat + 1;
          end
        end
      end
    end
  end

  logic unused_stride;
  assign unused_stride = ^rd_cmd.stride2;

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  // Read data is valid only in the cycle after the request. Other cycles
  // carry noise, so data taken a cycle late is caught. Banks keep their
  // words from case to case, and a word read before the case has written it
  // is an error.

  bank_req_t [ AllBanks-1:0]                all_req;
  logic      [ AllBanks-1:0][LoanWordW-1:0] all_rdata;
  logic      [LoanWordW-1:0]                bank_mem    [AllBanks][BankDepth];
  bit                                       bank_written[AllBanks][BankDepth];

  assign all_req       = {wr_bank_req, bank_req};
  assign bank_rdata    = all_rdata[CmBanks-1:0];
  assign wr_bank_rdata = all_rdata[AllBanks-1:CmBanks];

  always @(posedge clk) begin
    for (int bank = 0; bank < AllBanks; bank++) begin
      all_rdata[bank] <= $urandom();
      if (rst_n && all_req[bank].req) begin
        bank_requests = bank_requests + 1;
        if (all_req[bank].we) begin
          bank_mem[bank][all_req[bank].addr] <= all_req[bank].wdata;
          bank_written[bank][all_req[bank].addr] = 1'b1;
        end else begin
          all_rdata[bank] <= bank_mem[bank][all_req[bank].addr];
          if (!bank_written[bank][all_req[bank].addr]) begin
            fail($sformatf(
                 "bank %0d row %0d read before it was written in the case", bank, all_req[bank].addr
                 ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Write engine model
  // ===========================================================================

  // Like eu_wr, a command is taken only when the one before has sent all its
  // beats, and each command is acknowledged after a random delay.

  bit          cmd_open;
  int unsigned beats_owed;
  int unsigned hold_left;
  int unsigned holds_done;
  bit          saw_outputs_full;
  bit          saw_writer_full;
  bit          saw_queue_full;
  int unsigned clashes;
  int unsigned wr_row;
  int unsigned wr_beat_index;
  longint      ack_due_q        [$];

  always @(posedge clk) begin
    if (!models_on) begin
      wr_cmd_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
      wr_ack_valid  <= 1'b0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        longint unsigned expect_addr;
        expect_addr = (row_addr(cur.out_base, wr_row) & ~longint'(15)) +
            16 * longint'(wr_beat_index);
        if (cur.run != RunMap) fail("map write command without a map");
        if (wr_row >= rows) fail("map write command past the last row");
        if (wr_cmd.addr !== AxiAddrW'(expect_addr)) begin
          fail($sformatf("write command at %h, expected %h", wr_cmd.addr, expect_addr));
        end
        if (wr_cmd.beats == 0 || wr_cmd.beats > WrBeatsW'(MaxBurst)) fail("write command size");
        if (int'(wr_cmd.beats) > row_beats - wr_beat_index) fail("write command past the row");
        if (int'(wr_cmd.addr[11:4]) + int'(wr_cmd.beats) > 256) fail("write command across 4 KB");
        cmd_open   = 1'b1;
        beats_owed = int'(wr_cmd.beats);
      end

      if (wr_beat_valid && wr_beat_ready) begin
        automatic int unsigned off = cur.range_start % 2;
        if (!cmd_open) fail("write beat outside a command");
        for (int half = 0; half < 2; half++) begin
          automatic int          word = 2 * int'(wr_beat_index) + half - int'(off);
          automatic bit          in_row = (word >= 0) && (word < int'(cur.range_count));
          automatic logic [ 7:0] strb = wr_beat.strb[8*half+:8];
          automatic logic [63:0] data = wr_beat.data[64*half+:64];
          if (strb !== (in_row ? 8'hFF : 8'h00)) begin
            fail($sformatf("row %0d beat %0d half %0d strobes %h", wr_row, wr_beat_index, half, strb
                 ));
          end else if (in_row) begin
            automatic int unsigned index = wr_row * cur.range_count + word;
            if (written[index]) fail($sformatf("cell %0d written twice", index));
            written[index] = 1'b1;
            if (data !== expect_mu[index]) begin
              fail($sformatf(
                   "row %0d bin %0d: m' %h, expected %h (m %h, x %0d)",
                   wr_row,
                   word,
                   data,
                   expect_mu[index],
                   in_word[index],
                   power[index]
                   ));
            end
          end
        end
        if (wr_beat.last !== (beats_owed == 1)) fail("write beat last flag");
        beats_seen = beats_seen + 1;
        beats_owed = beats_owed - 1;
        if (beats_owed == 0) begin
          cmd_open = 1'b0;
          ack_due_q.push_back(cycle + longint'($urandom_range(40, 2)));
        end
        if (wr_beat_index + 1 == row_beats) begin
          wr_row        = wr_row + 1;
          wr_beat_index = 0;
        end else begin
          wr_beat_index = wr_beat_index + 1;
        end
      end

      if (cur.hold_cycles != 0 && hold_left == 0 && holds_done < 2
          && cells_sent >= cur.hold_at + holds_done * total_cells / 2) begin
        hold_left  = cur.hold_cycles;
        holds_done = holds_done + 1;
      end
      if (hold_left != 0) begin
        hold_left = hold_left - 1;
        if (32'(u_dut.u_wr.out_count_q) == u_dut.u_wr.OutDepth) saw_outputs_full = 1'b1;
        if (!u_dut.u_wr.room_o && u_dut.u_wr.fill_rows_q != '0) saw_writer_full = 1'b1;
        if (rd_rsv_valid && !rd_rsv_ready) saw_queue_full = 1'b1;
      end
      wr_cmd_ready  <= !cmd_open && (hold_left == 0) && ($urandom_range(99) >= cur.wr_stall);
      wr_beat_ready <= (hold_left == 0) && ($urandom_range(99) >= cur.wr_stall);
      wr_ack_valid  <= 1'b0;
      wr_ack_err    <= 1'($urandom());
      if (ack_due_q.size() > 0 && ack_due_q[0] <= cycle) begin
        void'(ack_due_q.pop_front());
        wr_ack_valid <= 1'b1;
        wr_ack_err   <= ack_err_armed;
        ack_err_armed = 1'b0;
      end
    end
  end

  // A complete beat whose read yields to an arriving word, sampled between
  // clock edges where the writer's state has settled
  always @(negedge clk) begin
    if (models_on && !flush && u_dut.u_wr.read_clash
        && 32'(u_dut.u_wr.complete_q) > 32'(u_dut.u_wr.staged)
        && 32'(u_dut.u_wr.staged) < u_dut.u_wr.OutDepth + 32'(u_dut.u_wr.beat_fire)) begin
      clashes = clashes + 1;
    end
  end

  // ===========================================================================
  // Grant and traffic outside a map
  // ===========================================================================

  // The grant stands for eu_ang's channel-table load finishing
  longint grant_at;

  always @(posedge clk) begin
    rd_grant <= models_on && (cur.run == RunMap) && (cycle >= grant_at);
  end

  always @(posedge clk) begin
    if (models_on && cur.run != RunMap) begin
      if (rd_cmd_valid || rd_rsv_ready || wr_cmd_valid || wr_beat_valid) begin
        fail("map traffic without a map");
      end
    end
    if (models_on && cur.run == RunMap && cur.init && (rd_cmd_valid || rd_rsv_ready)) begin
      fail("map read with CM_INIT");
    end
  end

  // ===========================================================================
  // Errors and flushes by phase
  // ===========================================================================

  // eu_job flushes the block a few cycles after an error response, so an
  // acknowledgement or a read beat carries an error only where a case
  // injects one, and a flush follows it.

  bit     event_seen;
  phase_e event_phase;
  phase_e flush_phase;
  logic   flush_q;

  function automatic phase_e dut_phase();
    logic taking;
    logic holding;
    taking = u_dut.u_wr.fill_rows_q != '0;
    holding = u_dut.u_wr.partial_q || (u_dut.u_wr.complete_q != '0) || (u_dut.u_wr.cmd_rows_q != '0)
            || u_dut.u_wr.cmd_valid_q || (u_dut.u_wr.owed_q != '0);
    if (taking && (u_dut.u_wr.fill_rows_q == u_dut.rows)
        && (u_dut.u_wr.fill_left_q == cfg.range_count)) begin
      return PhaseFirst;
    end
    if (taking) return PhaseUpdate;
    if (holding) return PhaseHold;
    if (u_dut.u_wr.acks_q != '0) return PhaseWait;
    return PhaseIdle;
  endfunction

  always @(posedge clk) begin
    if (!flush && ((rd_data_valid && rd_data.err) || (wr_ack_valid && wr_ack_err))) begin
      if (!event_seen) event_phase = dut_phase();
      event_seen = 1'b1;
    end
    if (flush && !flush_q) flush_phase = dut_phase();
    flush_q <= flush;
  end

  // Waits for the case's phase, after inject_at cells, and injects its error.
  // The flush is left to run_case.
  task automatic provoke(longint limit);
    longint start_cycle = cycle;
    while (cycle - start_cycle < limit
           && (dut_phase() != cur.stop_phase || cells_sent < cur.inject_at)) begin
      @(posedge clk);
    end
    if (cur.stop_phase == PhaseFirst && cur.cause == CauseFlush) begin
      while (cycle - start_cycle < limit && u_dut.u_queue.held_words == '0) @(posedge clk);
    end
    if (cur.cause != CauseFlush) begin
      rd_err_armed  = (cur.cause == CauseReadErr);
      ack_err_armed = (cur.cause == CauseWriteErr);
      while (cycle - start_cycle < limit && !event_seen) @(posedge clk);
      if (!event_seen) begin
        fail($sformatf("no %s injected", cur.cause.name()));
      end else if (event_phase != cur.stop_phase) begin
        fail($sformatf(
             "%s seen in %s, wanted %s", cur.cause.name(), event_phase.name(), cur.stop_phase.name()
             ));
      end
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Case setup
  // ===========================================================================

  function automatic longint unsigned draw_mu(int unsigned x);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return longint'($urandom_range(1 << 15));
      2: return {$urandom(), $urandom()} & MuMask;
      3: return MuMask - longint'($urandom_range(3));
      4: return longint'(x) << 32;
      5: return (longint'(x) << (32 - $urandom_range(8))) + longint'($urandom());
      6: return longint'($urandom()) << $urandom_range(31);
      default: return (longint'($urandom_range(4000)) << 32) + longint'($urandom());
    endcase
  endfunction

  function automatic int unsigned draw_power();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return $urandom_range(100);
      2: return PowerMax - $urandom_range(3);
      3: return $urandom() & PowerMax;
      default: return $urandom_range(4000);
    endcase
  endfunction

  // Smallest x that passes against m, found by bisection on the reference
  function automatic int unsigned boundary_power(longint unsigned m);
    longint unsigned low = 0;
    longint unsigned high = PowerLimit + 1;
    while (low < high) begin
      longint unsigned mid = (low + high) / 2;
      if (mid <= PowerLimit && eu_cm_decide(m, int'(mid), cur.mant, cur.expo) != 0) high = mid;
      else low = mid + 1;
    end
    return (low > PowerLimit) ? PowerMax : int'(low);
  endfunction

  task automatic prepare();
    rows        = 1 << cur.log2d;
    total_cells = (cur.run == RunMap) ? rows * cur.range_count : cur.cells;
    row_beats   = (cur.range_start % 2 + cur.range_count + 1) / 2;
    if (cur.stop_at == 0 || cur.finish == EndNormal) cur.stop_at = total_cells;
    in_word     = new[total_cells];
    power       = new[total_cells];
    expect_mu   = new[total_cells];
    expect_flag = new[total_cells];
    written     = new[total_cells];
    for (int unsigned index = 0; index < total_cells; index++) begin
      int unsigned x = draw_power();
      longint unsigned m = draw_mu(x);
      if ($urandom_range(19) == 0) begin
        x = boundary_power(m);
        if ($urandom_range(1) == 0 && x > 0) x = x - 1;
      end
      in_word[index]     = m | (longint'($urandom_range(1)) << 63);
      power[index]       = x;
      expect_mu[index]   = eu_cm_update(in_word[index], x, int'(cur.wlog2), int'(cur.init));
      expect_flag[index] = eu_cm_decide(in_word[index], x, cur.mant, cur.expo) != 0;
      written[index]     = 1'b0;
      if (expect_mu[index] != cm_ref_update(
              in_word[index], x, int'(cur.wlog2), int'(cur.init)
          ) || expect_flag[index] != (cm_ref_decide(
              in_word[index], x, cur.mant, cur.expo
          ) != 0)) begin
        fail($sformatf(
             "references disagree on m %h, x %0d, W %0d, M %0d, E %0d",
             in_word[index],
             x,
             cur.wlog2,
             cur.mant,
             cur.expo
             ));
      end
    end

    cfg               = '0;
    cfg.pass          = PASS_RANGE;
    cfg.fft_log2      = FftLog2W'(cur.log2d);
    cfg.range_start   = RangeW'(cur.range_start);
    cfg.range_count   = RangeCntW'(cur.range_count);
    cfg.cm_en         = (cur.run != RunDisabled);
    cfg.cm_init       = cur.init;
    cfg.cm_wlog2      = CmWlog2W'(cur.wlog2);
    cfg.cm_comb       = 2'($urandom_range(2));
    cfg.cm_scale.mant = MantW'(cur.mant);
    cfg.cm_scale.expo = ExpW'(cur.expo);
    cfg.cm_in_base    = AxiAddrW'(cur.in_base);
    cfg.cm_out_base   = AxiAddrW'(cur.out_base);
    cfg.cm_row_stride = StrideW'(cur.stride);

    cells_sent        = 0;
    cells_out         = 0;
    beats_seen        = 0;
    rd_cmds_seen      = 0;
    bank_requests     = 0;
    expect_q.delete();
    plan_q.delete();
    flight_q.delete();
    ack_due_q.delete();
    last_due         = 0;
    delivered        = 0;
    data_row         = 0;
    data_beat        = 0;
    cmd_open         = 1'b0;
    beats_owed       = 0;
    hold_left        = 0;
    holds_done       = 0;
    saw_outputs_full = 1'b0;
    saw_writer_full  = 1'b0;
    saw_queue_full   = 1'b0;
    clashes          = 0;
    rd_err_armed     = 1'b0;
    ack_err_armed    = 1'b0;
    event_seen       = 1'b0;
    event_phase      = PhaseAny;
    flush_phase      = PhaseAny;
    foreach (bank_written[bank, row]) bank_written[bank][row] = 1'b0;
    wr_row        = 0;
    wr_beat_index = 0;
  endtask

  // ===========================================================================
  // Case run
  // ===========================================================================

  task automatic idle_check(string when);
    int unsigned waited = 0;
    while (busy && waited < IdleLimit) begin
      @(posedge clk);
      waited++;
    end
    if (busy) fail($sformatf("busy %0d cycles after %s", IdleLimit, when));
    for (int bank = 0; bank < AllBanks; bank++) begin
      if (all_req[bank].req) fail($sformatf("bank %0d requested after %s", bank, when));
    end
  endtask

  task automatic run_case(case_t c);
    longint start_cycle;
    longint limit;
    cur = c;
    prepare();
    limit = 40 * longint'(total_cells) + 20000;
    @(posedge clk);
    range_pass <= (cur.run != RunDoppler);
    models_on  <= 1'b1;
    @(posedge clk);
    if (cur.run == RunMap) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
    end
    start_cycle    = cycle;
    grant_at       = cycle + longint'(cur.grant_delay);
    cycles_in_case = 0;

    if (cur.finish == EndNormal) begin
      while (cycle - start_cycle < limit && (cells_out < total_cells
             || (cur.run == RunMap && beats_seen < rows * row_beats) || busy)) begin
        @(posedge clk);
      end
      cycles_in_case = longint'(cycle - start_cycle);
      if (cells_out != total_cells || expect_q.size() != 0) begin
        fail($sformatf("%0d of %0d cells out", cells_out, total_cells));
      end
      if (cur.run == RunMap) begin
        if (beats_seen != rows * row_beats) begin
          fail($sformatf("%0d of %0d write beats", beats_seen, rows * row_beats));
        end
        foreach (written[index]) begin
          if (!written[index]) begin
            fail($sformatf(
                 "cell %0d (row %0d, bin %0d) not written",
                 index,
                 index / cur.range_count,
                 index % cur.range_count
                 ));
            break;
          end
        end
        if (rd_cmds_seen != (cur.init ? 0 : 1)) fail($sformatf("%0d read commands", rd_cmds_seen));
        if (cur.expect_clash && clashes == 0) fail("no beat read yielded to an arriving word");
        if (cur.expect_full && !(saw_outputs_full && saw_writer_full && saw_queue_full)) begin
          fail($sformatf(
               "write stall reached full outputs %0d, full writer %0d, full queue %0d",
               saw_outputs_full,
               saw_writer_full,
               saw_queue_full
               ));
        end
      end else if (bank_requests != 0) begin
        fail("bank requests without a map");
      end
      while (ack_due_q.size() > 0) @(posedge clk);
      repeat (2) @(posedge clk);
      idle_check("the case");
    end else begin
      if (cur.stop_phase != PhaseAny) begin
        provoke(limit);
      end else begin
        while (cycle - start_cycle < limit && cells_sent < cur.stop_at) @(posedge clk);
        repeat ($urandom_range(12)) @(posedge clk);
      end
      if (cur.finish == EndFlush) begin
        flush     <= 1'b1;
        models_on <= 1'b0;
        repeat ($urandom_range(2, 1)) @(posedge clk);
        flush <= 1'b0;
        @(posedge clk);
        idle_check("the flush");
        if (cur.stop_phase != PhaseAny && flush_phase != cur.stop_phase) begin
          fail($sformatf("flush in %s, wanted %s", flush_phase.name(), cur.stop_phase.name()));
        end
      end else begin
        rst_n     <= 1'b0;
        models_on <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        if (busy || out_valid || wr_cmd_valid || wr_beat_valid || rd_cmd_valid) begin
          fail("outputs active after reset");
        end
        for (int bank = 0; bank < AllBanks; bank++) begin
          if (all_req[bank].req) fail("bank request after reset");
        end
      end
      expect_q.delete();
    end
    if (cycle - start_cycle >= limit) fail("case timed out");

    models_on <= 1'b0;
    @(posedge clk);
    range_pass <= 1'b0;
    repeat (3) @(posedge clk);
    $display("case %-14s D %3d R %4d start %4d W %0d init %0d: %0d cells in %0d cycles, %0d waits",
             cur.name, rows, cur.range_count, cur.range_start, cur.wlog2, cur.init, total_cells,
             cycles_in_case, clashes);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  function automatic case_t base_case(string name);
    case_t c;
    c.name         = name;
    c.run          = RunMap;
    c.finish       = EndNormal;
    c.init         = 1'b0;
    c.log2d        = 5;
    c.range_start  = 0;
    c.range_count  = 16;
    c.wlog2        = 3;
    c.mant         = 32'h5000;
    c.expo         = 26;
    c.in_base      = 64'h12_3450_0000;
    c.out_base     = 64'h34_5670_0000;
    c.stride       = 16 * ((8 * c.range_count + 15) / 16);
    c.cells        = 0;
    c.stop_at      = 0;
    c.cell_gap     = 20;
    c.out_stall    = 20;
    c.wr_stall     = 20;
    c.rd_gap       = 10;
    c.lat_min      = 4;
    c.lat_max      = 60;
    c.grant_delay  = 5;
    c.hold_at      = 0;
    c.hold_cycles  = 0;
    c.expect_full  = 1'b0;
    c.expect_clash = 1'b0;
    c.stop_phase   = PhaseAny;
    c.cause        = CauseFlush;
    c.inject_at    = 0;
    return c;
  endfunction

  function automatic case_t random_case(string name, int unsigned max_cells);
    case_t c = base_case(name);
    c.log2d       = $urandom_range(9, 5);
    c.range_count = $urandom_range(max_cells >> c.log2d, 1);
    if (c.range_count > 1024) c.range_count = 1024;
    c.range_start = $urandom_range(1024 - c.range_count);
    c.wlog2       = $urandom_range(8, 1);
    c.mant        = $urandom_range(32'hFFFF);
    c.expo        = $urandom_range(31);
    c.in_base     = {$urandom(), $urandom()} & AddrMask & ~longint'(15);
    c.out_base    = {$urandom(), $urandom()} & AddrMask & ~longint'(15);
    c.stride      = 16 * ((8 * c.range_count + 15) / 16 + $urandom_range(3) * $urandom_range(40));
    c.init        = ($urandom_range(5) == 0);
    c.cell_gap    = $urandom_range(50);
    c.out_stall   = $urandom_range(50);
    c.wr_stall    = $urandom_range(60);
    c.rd_gap      = $urandom_range(40);
    c.lat_max     = $urandom_range(220, 10);
    c.lat_min     = $urandom_range(c.lat_max, 2);
    c.grant_delay = $urandom_range(300);
    if ($urandom_range(3) == 0) begin
      c.hold_at     = $urandom_range((1 << c.log2d) * c.range_count / 2);
      c.hold_cycles = $urandom_range(800, 50);
    end
    return c;
  endfunction

  initial begin
    case_t c;
    cycle      = 0;
    errors     = 0;
    rst_n      = 1'b0;
    models_on  = 1'b0;
    start      = 1'b0;
    flush      = 1'b0;
    range_pass = 1'b0;
    grant_at   = 0;
    cur        = base_case("reset");
    cfg        = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed
    c             = base_case("small");
    c.range_count = 5;
    c.range_start = 3;
    c.stride      = 48;
    run_case(c);

    // Neighbouring rows share a beat, so the command address steps back
    c             = base_case("shared_beat");
    c.range_count = 6;
    c.range_start = 1;
    c.stride      = 48;
    run_case(c);

    c             = base_case("init");
    c.init        = 1'b1;
    c.range_count = 64;
    run_case(c);

    c             = base_case("full_rate");
    c.range_count = 300;
    c.range_start = 1;
    c.stride      = 2416;
    c.cell_gap    = 0;
    c.out_stall   = 0;
    c.wr_stall    = 0;
    c.rd_gap      = 0;
    c.lat_min     = 120;
    c.lat_max     = 200;
    run_case(c);
    if (cycles_in_case > 11 * longint'(rows * 300) / 10 + 400) begin
      fail($sformatf("full rate: %0d cycles for %0d cells", cycles_in_case, rows * 300));
    end

    c             = base_case("widest_row");
    c.range_count = 1024;
    c.stride      = 8192;
    c.in_base     = 64'hFF_FFFF_0008 & ~longint'(15);
    c.out_base    = 64'h00_0000_0FF0;
    run_case(c);

    c             = base_case("tall_odd");
    c.log2d       = 9;
    c.range_count = 7;
    c.range_start = 1017;
    c.stride      = 64;
    c.wlog2       = 8;
    run_case(c);

    c             = base_case("page_cross");
    c.range_count = 301;
    c.range_start = 77;
    c.in_base     = 64'h00_1000_0F00;
    c.out_base    = 64'h00_2000_0E80;
    c.stride      = 4096 + 48;
    c.wlog2       = 1;
    run_case(c);

    // eu_wr stalls long enough for the writer, its output registers and the
    // map queue to fill, once at an even and once at an odd range start
    c             = base_case("write_stall");
    c.range_count = 300;
    c.stride      = 2416;
    c.cell_gap    = 0;
    c.out_stall   = 0;
    c.wr_stall    = 0;
    c.rd_gap      = 0;
    c.lat_min     = 120;
    c.lat_max     = 200;
    c.hold_at     = 1500;
    c.hold_cycles = 1200;
    c.expect_full = 1'b1;
    run_case(c);

    c.name        = "write_stall_odd";
    c.range_start = 301;
    c.range_count = 294;
    c.wr_stall    = 10;
    c.cell_gap    = 5;
    c.hold_cycles = 700;
    run_case(c);

    // Continuous cells against a stalling eu_wr, so beat reads meet words
    // arriving on their pairs
    for (int n = 0; n < 3; n++) begin
      c              = base_case($sformatf("read_yield_%0d", n));
      c.range_count  = 150 + n;
      c.range_start  = n;
      c.stride       = 1216;
      c.cell_gap     = 0;
      c.out_stall    = 0;
      c.rd_gap       = 0;
      c.wr_stall     = 10 + 10 * n;
      c.expect_clash = 1'b1;
      run_case(c);
    end

    c = base_case("doppler_pass");
    c.run = RunDoppler;
    c.cells = 3000;
    run_case(c);

    c = base_case("disabled");
    c.run = RunDisabled;
    c.cells = 2000;
    run_case(c);

    c             = base_case("flush");
    c.finish      = EndFlush;
    c.log2d       = 6;
    c.range_count = 90;
    c.range_start = 33;
    c.stride      = 1024;
    c.stop_at     = 1000 + $urandom_range(2000);
    run_case(c);

    c             = base_case("after_flush");
    c.init        = 1'b1;
    c.log2d       = 6;
    c.range_count = 90;
    c.range_start = 33;
    c.stride      = 1024;
    run_case(c);

    c             = base_case("reset");
    c.finish      = EndReset;
    c.range_count = 200;
    c.stride      = 1600;
    c.stop_at     = 500 + $urandom_range(3000);
    run_case(c);

    c             = base_case("after_reset");
    c.range_count = 200;
    c.stride      = 1600;
    run_case(c);

    // Map errors and flushes in each phase of a map job. Cells are held back
    // in the first phase, and eu_wr stalls after the last cell for the hold.
    c            = base_case("err_read_first");
    c.finish     = EndFlush;
    c.stop_phase = PhaseFirst;
    c.cause      = CauseReadErr;
    c.cell_gap   = 100;
    run_case(c);

    c.name  = "flush_first";
    c.cause = CauseFlush;
    run_case(c);

    c             = base_case("err_read_update");
    c.finish      = EndFlush;
    c.stop_phase  = PhaseUpdate;
    c.cause       = CauseReadErr;
    c.inject_at   = 2000;
    c.range_count = 300;
    c.stride      = 2416;
    c.cell_gap    = 0;
    c.lat_min     = 120;
    c.lat_max     = 200;
    run_case(c);

    c.name  = "err_write_update";
    c.cause = CauseWriteErr;
    run_case(c);

    c.name  = "flush_update";
    c.cause = CauseFlush;
    run_case(c);

    c             = base_case("err_write_hold");
    c.finish      = EndFlush;
    c.stop_phase  = PhaseHold;
    c.cause       = CauseWriteErr;
    c.range_count = 300;
    c.stride      = 2416;
    c.cell_gap    = 0;
    c.wr_stall    = 0;
    c.hold_at     = 32 * 300;
    c.hold_cycles = 300;
    run_case(c);

    c.name  = "flush_hold";
    c.cause = CauseFlush;
    run_case(c);

    c             = base_case("err_write_wait");
    c.finish      = EndFlush;
    c.stop_phase  = PhaseWait;
    c.cause       = CauseWriteErr;
    c.range_count = 151;
    c.range_start = 1;
    c.stride      = 1216;
    run_case(c);

    c.name  = "flush_wait";
    c.cause = CauseFlush;
    run_case(c);

    c            = base_case("flush_idle");
    c.run        = RunDoppler;
    c.cells      = 3000;
    c.finish     = EndFlush;
    c.stop_phase = PhaseIdle;
    c.inject_at  = 1500;
    run_case(c);

    c             = base_case("after_errors");
    c.range_count = 151;
    c.range_start = 5;
    c.stride      = 1216;
    run_case(c);

    // Random
    for (int n = 0; n < 24; n++) begin
      c = random_case($sformatf("random_%0d", n), 12000);
      if (n % 8 == 7) begin
        c.finish  = EndFlush;
        c.stop_at = $urandom_range((1 << c.log2d) * c.range_count, 1);
      end
      run_case(c);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
