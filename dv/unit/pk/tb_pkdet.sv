// =============================================================================
// tb_pkdet.sv : eu_pk and eu_det unit testbench
// =============================================================================

module tb_pkdet;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CaseTimeout = 3_000_000;
  localparam int unsigned CandLimit = 6;
  localparam int unsigned RowClient = 0;
  localparam int unsigned GatherClient = 1;
  localparam longint unsigned AddrMask = (64'd1 << AxiAddrW) - 1;

  typedef enum int {
    FaultNone,
    FaultGather,
    FaultWrite,
    FaultRow,
    FaultAbort,
    FaultReset,
    FaultHeldSnap,
    FaultDar
  } fault_e;

  typedef struct {
    int unsigned log2d;
    int unsigned range_start;
    int unsigned range_count;
    int unsigned rep_start;
    int unsigned rep_count;
    int unsigned rec_limit;
    int unsigned p;
    int unsigned g;
    int unsigned chan;
    bit          edge_one;
    bit          peak;
    bit          snap;
    int unsigned level;
    int unsigned pct;
    int unsigned power_max;
    fault_e      fault;
    int unsigned fault_at;
    int unsigned stall;
    bit          ang;
    int unsigned res_min;
    int unsigned res_max;
    int unsigned ang_cap;
    int unsigned ang_stall;
    int unsigned loan_delay;
    bit          dar;
    int unsigned dar_cmds;
    int unsigned dar_cap;
    int unsigned dar_stall;
    int unsigned dar_res_max;
  } case_t;

  // one expected estimator input
  typedef struct {
    int unsigned bin;
    bit          dummy;
    side_e       side;
    bit          seg_last;
    bit          line_last;
  } feed_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned due;
    bit              brk;
    bit              last;
    bit              err;
  } elem_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } wcmd_t;

  typedef struct {
    longint unsigned due;
    bit              err;
    longint unsigned addr;
  } ack_t;

  // Cell reads of the ambiguity stand-in lie in their own region
  localparam longint unsigned DarRegion = 64'h50_0000_0000;

  function automatic bit is_dar_addr(longint unsigned addr);
    return (addr >> 36) == (DarRegion >> 36);
  endfunction

  // ===========================================================================
  // Read client model
  // ===========================================================================

  // Splits each command into bursts as eu_rd does, reserves them in order,
  // delivers the elements after a random latency and packs them into beats.
  class RdModel;
    rd_cmd_t         cmds      [$];
    longint unsigned addrs     [$];
    bit              brks      [$];
    int unsigned     bursts    [$];
    elem_t           elems     [$];
    bit              active;
    int              cmd_no;
    int              err_cmd;
    int              err_elem;
    bit              err_addr_on;
    longint unsigned err_addr;
    bit              cur_dar;
    longint unsigned last_due;
    int unsigned     lat_min;
    int unsigned     lat_max;
    int unsigned     rsv_index;

    function void clear();
      cmds.delete();
      addrs.delete();
      brks.delete();
      bursts.delete();
      elems.delete();
      active    = 1'b0;
      last_due  = 0;
      rsv_index = 0;
    endfunction

    function void reset_job();
      clear();
      cmd_no      = 0;
      err_cmd     = -1;
      err_elem    = -1;
      err_addr_on = 1'b0;
      err_addr    = 0;
      lat_min  = 3;
      lat_max  = 40;
    endfunction

    function void expand();
      rd_cmd_t         c;
      longint unsigned start;
      longint unsigned cur;
      longint unsigned stop;
      longint unsigned beat;
      longint unsigned limit;
      longint unsigned bend;
      c = cmds.pop_front();
      cur_dar = is_dar_addr(longint'(c.addr));
      addrs.delete();
      brks.delete();
      bursts.delete();
      for (int r2 = 0; r2 < int'(c.runs2); r2++) begin
        for (int r1 = 0; r1 < int'(c.runs1); r1++) begin
          start = (longint'(c.addr) + longint'(r2) * c.stride2 + longint'(r1) * c.stride1)
                  & AddrMask;
          for (int e = 0; e < int'(c.run_elems); e++) begin
            addrs.push_back((start + 4 * e) & AddrMask);
            brks.push_back(
                c.gather ? (r1 == int'(c.runs1) - 1 && r2 == int'(c.runs2) - 1
                                       && e == int'(c.run_elems) - 1)
                                    : (e == int'(c.run_elems) - 1));
          end
          cur  = start;
          stop = start + 4 * c.run_elems;
          while (cur < stop) begin
            beat  = cur & ~64'hF;
            limit = beat + 256;
            if ((limit >> 12) != (beat >> 12)) limit = (beat | 64'hFFF) + 1;
            bend = (limit < stop) ? limit : stop;
            bursts.push_back(int'((bend - cur) / 4));
            cur = bend;
          end
        end
      end
      active    = 1'b1;
      rsv_index = 0;
    endfunction

    // Push the elements of the next burst, return their count
    function bit busy();
      return active;
    endfunction

    // The command being reserved is a cell read
    function bit cell_read();
      return active && cur_dar;
    endfunction

    function void reserve(longint unsigned now);
      int unsigned     n;
      int unsigned     jitter;
      longint unsigned due;
      elem_t           el;
      n = bursts.pop_front();
      jitter = $urandom % (lat_max - lat_min + 1);
      due = now + longint'(lat_min) + longint'(jitter);
      if (due < last_due) due = last_due;
      last_due = due;
      for (int unsigned i = 0; i < n; i++) begin
        el.addr = addrs.pop_front();
        el.brk  = brks.pop_front();
        el.due  = due;
        el.last = (addrs.size() == 0);
        el.err  = ((cmd_no == err_cmd) && (int'(rsv_index + i) == err_elem))
                || (err_addr_on && el.addr == err_addr);
        elems.push_back(el);
      end
      rsv_index += n;
      if (bursts.size() == 0) begin
        active = 1'b0;
        cmd_no++;
      end
    endfunction

    // Number of elements of the next beat, 0 when it is not complete yet
    function int unsigned beat_ready(longint unsigned now);
      int unsigned n;
      bit          whole;
      n     = 0;
      whole = 1'b0;
      for (int unsigned i = 0; i < 4 && i < elems.size(); i++) begin
        n++;
        if (elems[i].brk) begin
          whole = 1'b1;
          break;
        end
      end
      if (n == 4) whole = 1'b1;
      if (!whole || elems[n-1].due > now) return 0;
      return n;
    endfunction
  endclass

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 4_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  cfg_t                                     cfg;
  logic                                     job_start;
  logic                                     start;
  logic                                     flush;

  logic                                     row_cmd_valid;
  logic                                     row_cmd_ready;
  rd_cmd_t                                  row_cmd;
  logic                                     row_rsv_valid;
  logic                                     row_rsv_ready;
  rd_rsv_t                                  row_rsv;
  logic                                     row_data_valid;
  rd_beat_t                                 row_data;

  logic                                     gat_cmd_valid;
  logic                                     gat_cmd_ready;
  rd_cmd_t                                  gat_cmd;
  logic                                     gat_rsv_valid;
  logic                                     gat_rsv_ready;
  rd_rsv_t                                  gat_rsv;
  logic                                     gat_data_valid;
  rd_beat_t                                 gat_data;

  logic                                     cfe_valid;
  logic                                     cfe_ready;
  cfe_in_t                                  cfe;
  logic                                     cand_valid;
  logic                                     cand_ready;
  cand_t                                    cand;
  logic                                     det_valid;
  logic                                     det_ready;
  det_t                                     det;
  logic                                     pk_busy;

  logic                                     wr_cmd_valid;
  logic                                     wr_cmd_ready;
  wr_cmd_t                                  wr_cmd;
  logic                                     wr_beat_valid;
  logic                                     wr_beat_ready;
  wr_beat_t                                 wr_beat;
  logic                                     wr_ack_valid;
  logic                                     wr_ack_err;
  logic                                     done;
  logic      [RecLimitW-1:0]                rec_count;
  logic      [         31:0]                dropped;
  logic                                     overflow;
  logic                                     det_busy;

  logic                                     loan;
  logic                                     smp_valid;
  logic                                     smp_ready;
  ang_smp_t                                 smp;
  logic                                     res_valid;
  logic                                     res_ready;
  ang_res_t                                 res;
  bank_req_t [HoldBanks-1:0]                hold_req;
  logic      [HoldBanks-1:0][LoanWordW-1:0] hold_rdata;

  logic                                     dar_req_valid;
  logic                                     dar_req_ready;
  dar_req_t                                 dar_req;
  logic                                     dar_cmd_valid;
  logic                                     dar_cmd_ready;
  dar_cmd_t                                 dar_cmd;
  logic                                     dar_data_valid;
  rd_beat_t                                 dar_data;
  logic                                     dar_res_valid;
  logic                                     dar_res_ready;
  dar_res_t                                 dar_res;

  eu_pk u_pk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .start_i     (start),
      .flush_i     (flush),
      .cmd_valid_o (row_cmd_valid),
      .cmd_ready_i (row_cmd_ready),
      .cmd_o       (row_cmd),
      .rsv_valid_i (row_rsv_valid),
      .rsv_ready_o (row_rsv_ready),
      .rsv_i       (row_rsv),
      .data_valid_i(row_data_valid),
      .data_i      (row_data),
      .cfe_valid_o (cfe_valid),
      .cfe_ready_i (cfe_ready),
      .cfe_o       (cfe),
      .cand_valid_i(cand_valid),
      .cand_ready_o(cand_ready),
      .cand_i      (cand),
      .det_valid_o (det_valid),
      .det_ready_i (det_ready),
      .det_o       (det),
      .busy_o      (pk_busy)
  );

  eu_det u_det (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .job_start_i    (job_start),
      .start_i        (start),
      .flush_i        (flush),
      .loan_i         (loan),
      .det_valid_i    (det_valid),
      .det_ready_o    (det_ready),
      .det_i          (det),
      .cmd_valid_o    (gat_cmd_valid),
      .cmd_ready_i    (gat_cmd_ready),
      .cmd_o          (gat_cmd),
      .rsv_valid_i    (gat_rsv_valid),
      .rsv_ready_o    (gat_rsv_ready),
      .rsv_i          (gat_rsv),
      .data_valid_i   (gat_data_valid),
      .data_i         (gat_data),
      .dar_req_valid_o (dar_req_valid),
      .dar_req_ready_i (dar_req_ready),
      .dar_req_o       (dar_req),
      .dar_cmd_valid_i (dar_cmd_valid),
      .dar_cmd_ready_o (dar_cmd_ready),
      .dar_cmd_i       (dar_cmd),
      .dar_data_valid_o(dar_data_valid),
      .dar_data_o      (dar_data),
      .dar_res_valid_i (dar_res_valid),
      .dar_res_ready_o (dar_res_ready),
      .dar_res_i       (dar_res),
      .smp_valid_o    (smp_valid),
      .smp_ready_i    (smp_ready),
      .smp_o          (smp),
      .res_valid_i    (res_valid),
      .res_ready_o    (res_ready),
      .res_i          (res),
      .hold_req_o     (hold_req),
      .hold_rdata_i   (hold_rdata),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready),
      .wr_cmd_o       (wr_cmd),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_beat_o      (wr_beat),
      .wr_ack_valid_i (wr_ack_valid),
      .wr_ack_err_i   (wr_ack_err),
      .done_o         (done),
      .rec_count_o    (rec_count),
      .dropped_o      (dropped),
      .overflow_o     (overflow),
      .busy_o         (det_busy)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  case_t                  tc;
  int unsigned            dsize;
  int unsigned            errors;
  longint unsigned        now;
  bit                     running;
  bit                     fault_seen;
  int unsigned            done_count;

  logic            [31:0] pm_mem          [longint unsigned];
  logic            [ 7:0] wr_mem          [longint unsigned];
  bit                     ack_ok          [longint unsigned];

  det_t                   exp_det         [$];
  det_t                   exp_rec         [$];
  int unsigned            exp_dropped;
  longint unsigned        exp_rows        [$];
  longint unsigned        exp_gather      [$];
  rd_cmd_t                exp_client      [$];
  wcmd_t                  exp_wcmd        [$];

  // coverage of the checks
  int unsigned            dets_checked;
  int unsigned            records_checked;
  int unsigned            cells_checked;
  int unsigned            peaks_rejected;
  int unsigned            faults_done;
  int unsigned            cand_stalls;
  int unsigned            jobs_done;
  int unsigned            ang_jobs;
  int unsigned            holds_full_jobs;
  int unsigned            bp_jobs;
  int unsigned            held_checked;

  RdModel                 row_model;
  RdModel                 gat_model;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", now, text);
  endtask

  function automatic int unsigned rand_below(int unsigned limit);
    return $urandom % limit;
  endfunction

  function automatic bit coin(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [31:0] mix(longint unsigned value);
    longint unsigned h;
    h = value * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  function automatic logic [31:0] dc_value(longint unsigned addr);
    return mix(addr ^ 64'h00C0_FFEE);
  endfunction

  function automatic longint unsigned pm_addr(int unsigned k, int unsigned r);
    int unsigned bin;
    bin = tc.range_start + r;
    return (longint'(cfg.pm_base) + longint'(k) * cfg.pm_row_stride + 4 * longint'(bin)) & AddrMask;
  endfunction

  function automatic logic [31:0] pm_word(int unsigned k, int unsigned r);
    return pm_mem[pm_addr(k, r)];
  endfunction

  function automatic logic [30:0] pw(int unsigned k, int unsigned r);
    return 31'(pm_word(k, r));
  endfunction

  function automatic logic [31:0] hash3(int unsigned a, int unsigned b, logic [7:0] salt);
    return mix({a, b} ^ {salt, 56'h0});
  endfunction

  // ===========================================================================
  // Reference: candidates, peak rule, records
  // ===========================================================================

  function automatic bit is_cand(int unsigned k, int unsigned r);
    return ({1'b0, pw(k, r)} >= tc.level) || ((hash3(k, r, 8'h5C) % 100) < tc.pct);
  endfunction

  function automatic bit one_sided_of(int unsigned r);
    int unsigned w;
    w = tc.p + tc.g;
    return tc.edge_one && (r < w || r + w > tc.range_count - 1);
  endfunction

  function automatic cand_t cand_of(int unsigned k, int unsigned r);
    cand_t c;
    c.cand      = 1'b1;
    c.idx       = RangeW'(r);
    c.power     = pw(k, r);
    c.z         = {6'(hash3(k, r, 8'hA7)), hash3(r, k, 8'h3B)};
    c.margin    = 16'(hash3(k, r, 8'hA8));
    c.dflag     = pm_word(k, r) [31];
    c.rflag     = 1'(hash3(k, r, 8'hA9));
    c.one_sided = one_sided_of(r);
    return c;
  endfunction

  function automatic det_t det_of(int unsigned k, int unsigned r);
    det_t d;
    d           = '0;
    d.det       = 1'b1;
    d.doppler   = DopplerW'(k);
    d.range_bin = RangeW'(tc.range_start + r);
    d.power     = pw(k, r);
    d.z         = {6'(hash3(k, r, 8'hA7)), hash3(r, k, 8'h3B)};
    d.margin    = 16'(hash3(k, r, 8'hA8));
    d.dflag     = pm_word(k, r) [31];
    d.rflag     = 1'(hash3(k, r, 8'hA9));
    d.one_sided = one_sided_of(r);
    return d;
  endfunction

  // Section 11.1, written out neighbour by neighbour
  function automatic bit is_peak(int unsigned k, int unsigned r);
    logic        [30:0] x;
    logic        [30:0] y;
    int                 rr;
    int unsigned        kk;
    bit                 strict;
    x = pw(k, r);
    for (int dk = -1; dk <= 1; dk++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        if (dk == 0 && dr == 0) continue;
        rr = int'(r) + dr;
        if (rr < 0 || rr >= int'(tc.range_count)) continue;
        kk     = (k + dsize + dk) % dsize;
        y      = pw(kk, rr);
        strict = (dk == -1) || (dk == 0 && dr == -1);
        if (strict && !(x > y)) return 1'b0;
        if (!strict && !(x >= y)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [127:0] record_of(det_t d);
    logic [127:0] w;
    w = '0;
    if (!d.det || d.last) $fatal(1, "record from a marker");
    w[9:0]     = d.range_bin;
    w[24:16]   = d.doppler;
    w[28]      = d.dflag;
    w[29]      = d.rflag;
    w[30]      = d.one_sided;
    w[31]      = tc.snap;
    w[62:32]   = d.power;
    w[95:64]   = d.z[31:0];
    w[101:96]  = d.z[37:32];
    w[127:112] = d.margin;
    return w;
  endfunction

  function automatic longint unsigned gather_addr(logic [RangeW-1:0] r, logic [DopplerW-1:0] k);
    return (longint'(cfg.dc_base) + longint'(r) * cfg.dc_range_stride + 4 * longint'(k)) & AddrMask;
  endfunction

  function automatic longint unsigned snap_addr(int unsigned i);
    return (longint'(cfg.snap_base) + longint'(i) * cfg.snap_stride) & AddrMask;
  endfunction

  function automatic longint unsigned rec_addr(int unsigned i);
    return (longint'(cfg.rec_base) + (tc.ang ? 32 : 16) * longint'(i)) & AddrMask;
  endfunction

  task automatic build_expected();
    det_t        d;
    int unsigned index;
    int unsigned rep_end;
    exp_det.delete();
    exp_rec.delete();
    exp_rows.delete();
    exp_gather.delete();
    exp_client.delete();
    exp_wcmd.delete();
    exp_dropped = 0;
    for (int unsigned k = 0; k < dsize; k++) begin
      for (int unsigned r = 0; r < tc.range_count; r++) begin
        if (!is_cand(k, r)) continue;
        if (tc.peak && !is_peak(k, r)) begin
          peaks_rejected++;
          continue;
        end
        d = det_of(k, r);
        exp_det.push_back(d);
      end
    end
    d      = '0;
    d.last = 1'b1;
    exp_det.push_back(d);

    index   = 0;
    rep_end = tc.rep_start + tc.rep_count;
    foreach (exp_det[i]) begin
      if (!exp_det[i].det) continue;
      if (int'(exp_det[i].range_bin) < int'(tc.rep_start) || int'(exp_det[i].range_bin) >= int'(rep_end))
        continue;
      if (index < tc.rec_limit) begin
        exp_rec.push_back(exp_det[i]);
        if ((tc.snap || tc.ang) && !tc.dar) begin
          exp_gather.push_back(gather_addr(exp_det[i].range_bin, exp_det[i].doppler));
        end
        if (tc.snap) begin
          exp_wcmd.push_back('{snap_addr(index), (tc.chan + 3) / 4});
        end
        exp_wcmd.push_back('{rec_addr(index), tc.ang ? 2 : 1});
      end else begin
        exp_dropped++;
      end
      index++;
    end

    for (int unsigned j = 0; j < dsize + 2; j++) begin
      exp_rows.push_back(pm_addr((j + dsize - 1) % dsize, 0));
    end
  endtask

  // Estimator input of row k, from the window definition
  task automatic build_feed(output feed_t row[$]);
    int w;
    int r;
    int c;
    row.delete();
    w = int'(tc.p + tc.g);
    r = int'(tc.range_count);
    if (!tc.edge_one) begin
      for (int i = -w; i < r + w; i++) begin
        if (i < 0) c = int'(tc.p) + 2 * int'(tc.g) + 1 + i;
        else if (i > r - 1) c = r - 2 - int'(tc.p) - 2 * int'(tc.g) + (i - (r - 1));
        else c = i;
        row.push_back('{c, 1'b0, SIDE_BOTH, i == r + w - 1, i == r + w - 1});
      end
    end else begin
      for (int i = 0; i < w; i++) row.push_back('{0, 1'b1, SIDE_LAG, 1'b0, 1'b0});
      for (int i = 0; i < 2 * w; i++) row.push_back('{i, 1'b0, SIDE_LAG, i == 2 * w - 1, 1'b0});
      for (int i = 0; i < r; i++) row.push_back('{i, 1'b0, SIDE_BOTH, i == r - 1, 1'b0});
      for (int i = r - 2 * w; i < r; i++) row.push_back('{i, 1'b0, SIDE_LEAD, 1'b0, 1'b0});
      for (int i = 0; i < w; i++) row.push_back('{0, 1'b1, SIDE_LEAD, i == w - 1, i == w - 1});
    end
  endtask

  // ===========================================================================
  // Estimator and threshold stand-in
  // ===========================================================================

  // Checks every cell eu_pk sends, and releases the candidate of a CUT once
  // W further cells of its segment have gone in, as the estimator would.

  feed_t       feed_row [$];
  int unsigned feed_k;
  int unsigned seg_pos;
  int unsigned seg_cells[$];
  cand_t       cand_q   [$];

  always @(posedge clk) begin
    feed_t       exp;
    int unsigned w;
    int unsigned r;
    cand_t       marker;
    if (!rst_n || flush || !running) begin
      feed_row.delete();
      seg_cells.delete();
      cand_q.delete();
      feed_k  = 0;
      seg_pos = 0;
      cfe_ready  <= 1'b0;
      cand_valid <= 1'b0;
    end else begin
      w = tc.p + tc.g;
      if (cfe_valid && cfe_ready) begin
        if (feed_row.size() == 0) begin
          build_feed(feed_row);
          seg_pos = 0;
          seg_cells.delete();
        end
        if (feed_k >= dsize) begin
          fail($sformatf("cell after the last row"));
        end
        exp = feed_row.pop_front();
        cells_checked++;
        if (cfe.side != exp.side || cfe.seg_last != exp.seg_last
            || cfe.line_last != exp.line_last
            || (exp.dummy ? (cfe.power != '0 || cfe.dflag)
                          : (cfe.power != pw(
                feed_k, exp.bin
            ) || cfe.dflag != pm_word(
                feed_k, exp.bin
            ) [31] || cfe.idx != RangeW'(exp.bin)))) begin
          fail($sformatf(
               "row %0d cell %0d: got power %0d idx %0d side %0d seg %0b line %0b, want cell %0d dummy %0b side %0d seg %0b line %0b",
               feed_k,
               seg_pos,
               cfe.power,
               cfe.idx,
               cfe.side,
               cfe.seg_last,
               cfe.line_last,
               exp.bin,
               exp.dummy,
               exp.side,
               exp.seg_last,
               exp.line_last
               ));
        end
        seg_cells.push_back(exp.bin);
        if (seg_pos >= 2 * w) begin
          r = seg_cells[seg_pos-w];
          if (is_cand(feed_k, r)) cand_q.push_back(cand_of(feed_k, r));
        end
        if (exp.seg_last) begin
          seg_pos = 0;
          seg_cells.delete();
        end else begin
          seg_pos++;
        end
        if (exp.line_last) begin
          marker = '0;
          cand_q.push_back(marker);
          feed_k++;
          if (feed_row.size() != 0) begin
            fail($sformatf("line end %0d cells early", feed_row.size()));
          end
        end
      end

      if (cand_valid && cand_ready) begin
        void'(cand_q.pop_front());
      end
      if (cand_valid && !cand_ready) begin
        cand_stalls++;
      end else if (cand_q.size() > 0 && coin(100 - tc.stall)) begin
        cand_valid <= 1'b1;
        cand       <= cand_q[0];
      end else begin
        cand_valid <= 1'b0;
      end
      cfe_ready <= (cand_q.size() < CandLimit) && coin(100 - tc.stall);
    end
  end

  // ===========================================================================
  // Detection stream monitor
  // ===========================================================================

  int unsigned det_index;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      det_index = 0;
    end else if (det_valid && det_ready) begin
      if (det_index >= exp_det.size()) begin
        fail($sformatf("detection beyond the expected list"));
      end else if (det != exp_det[det_index]) begin
        fail($sformatf(
             "detection %0d: got k %0d r %0d det %0b last %0b, want k %0d r %0d det %0b last %0b",
             det_index,
             det.doppler,
             det.range_bin,
             det.det,
             det.last,
             exp_det[det_index].doppler,
             exp_det[det_index].range_bin,
             exp_det[det_index].det,
             exp_det[det_index].last
             ));
      end
      det_index++;
      dets_checked++;
    end
  end

  // ===========================================================================
  // Read engine stand-in
  // ===========================================================================

  task automatic read_client(input int unsigned client, RdModel m, input logic cmd_valid_i,
                             input rd_cmd_t cmd_i, input logic cmd_ready_q, input logic rsv_valid_q,
                             input logic rsv_ready_i, output logic cmd_ready_d,
                             output logic rsv_valid_d, output rd_rsv_t rsv_d,
                             output logic data_valid_d, output rd_beat_t data_d);
    int unsigned n;
    rd_cmd_t     want;
    elem_t       el;
    cmd_ready_d  = 1'b0;
    data_valid_d = 1'b0;
    data_d       = '0;
    rsv_valid_d  = rsv_valid_q;
    rsv_d.elems  = m.bursts.size() > 0 ? RsvElemW'(m.bursts[0]) : '0;

    // Command
    if (cmd_valid_i && cmd_ready_q) begin
      want = '0;
      if (client == RowClient) begin
        if (exp_rows.size() == 0) begin
          fail($sformatf("row fetch beyond D + 2 rows"));
        end else begin
          want.addr      = AxiAddrW'(exp_rows.pop_front());
          want.run_elems = RunElemW'(tc.range_count);
          want.runs1     = 10'd1;
          want.runs2     = ChanCntW'(1);
        end
      end else if (tc.dar) begin
        // Cell reads of record i, its gather, then record i+1
        if (exp_client.size() == 0) begin
          fail($sformatf("gather client command beyond the expected ones"));
        end else begin
          want = exp_client.pop_front();
          if (is_dar_addr(longint'(want.addr))) dar_cmds_checked++;
          else interleave_checked++;
        end
      end else begin
        if (exp_gather.size() == 0) begin
          fail($sformatf("gather beyond the expected records"));
        end else begin
          want.addr      = AxiAddrW'(exp_gather.pop_front());
          want.run_elems = RunElemW'(1);
          want.runs1     = 10'(tc.chan);
          want.stride1   = cfg.dc_chan_stride;
          want.runs2     = ChanCntW'(1);
          want.gather    = 1'b1;
        end
      end
      if (cmd_i != want) begin
        fail($sformatf(
             "client %0d command: got addr %h elems %0d runs1 %0d, want addr %h elems %0d runs1 %0d",
             client,
             cmd_i.addr,
             cmd_i.run_elems,
             cmd_i.runs1,
             want.addr,
             want.run_elems,
             want.runs1
             ));
      end
      m.cmds.push_back(cmd_i);
    end
    cmd_ready_d = (m.cmds.size() < 2) && coin(100 - tc.stall);

    // Reservation
    if (!m.busy() && m.cmds.size() > 0) begin
      m.expand();
    end
    if (rsv_valid_q && rsv_ready_i) begin
      m.reserve(now);
      rsv_valid_d = 1'b0;
      if (!m.busy() && m.cmds.size() > 0) begin
        m.expand();
      end
    end
    if (rsv_valid_q && !rsv_ready_i && m.cell_read()) begin
      fail($sformatf("cell read reservation not granted at once"));
    end
    if (!rsv_valid_d && m.busy() && m.elems.size() < 128 && coin(100 - tc.stall)) begin
      rsv_valid_d = 1'b1;
    end
    rsv_d.elems = m.busy() ? RsvElemW'(m.bursts[0]) : '0;

    // Data
    n = m.beat_ready(now);
    if (n != 0 && coin(100 - tc.stall / 2)) begin
      data_valid_d = 1'b1;
      for (int unsigned i = 0; i < n; i++) begin
        el = m.elems.pop_front();
        data_d.mask[i] = 1'b1;
        if (client == RowClient) begin
          data_d.data[32*i+:32] = pm_mem.exists(el.addr) ? pm_mem[el.addr] : mix(el.addr);
        end else begin
          data_d.data[32*i+:32] = el.err ? 32'hDEAD_0000 : dc_value(el.addr);
        end
        data_d.err  = data_d.err | el.err;
        data_d.last = el.last;
        if (el.err) fault_seen = 1'b1;
      end
    end
  endtask

  logic     row_cmd_ready_d;
  logic     row_rsv_valid_d;
  rd_rsv_t  row_rsv_d;
  logic     row_data_valid_d;
  rd_beat_t row_data_d;
  logic     gat_cmd_ready_d;
  logic     gat_rsv_valid_d;
  rd_rsv_t  gat_rsv_d;
  logic     gat_data_valid_d;
  rd_beat_t gat_data_d;

  always @(posedge clk) begin
    if (!rst_n || flush || !running) begin
      row_model.clear();
      gat_model.clear();
      row_cmd_ready  <= 1'b0;
      row_rsv_valid  <= 1'b0;
      row_data_valid <= 1'b0;
      gat_cmd_ready  <= 1'b0;
      gat_rsv_valid  <= 1'b0;
      gat_data_valid <= 1'b0;
    end else begin
      read_client(RowClient, row_model, row_cmd_valid, row_cmd, row_cmd_ready, row_rsv_valid,
                  row_rsv_ready, row_cmd_ready_d, row_rsv_valid_d, row_rsv_d, row_data_valid_d,
                  row_data_d);
      read_client(GatherClient, gat_model, gat_cmd_valid, gat_cmd, gat_cmd_ready, gat_rsv_valid,
                  gat_rsv_ready, gat_cmd_ready_d, gat_rsv_valid_d, gat_rsv_d, gat_data_valid_d,
                  gat_data_d);
      row_cmd_ready  <= row_cmd_ready_d;
      row_rsv_valid  <= row_rsv_valid_d;
      row_rsv        <= row_rsv_d;
      row_data_valid <= row_data_valid_d;
      row_data       <= row_data_d;
      gat_cmd_ready  <= gat_cmd_ready_d;
      gat_rsv_valid  <= gat_rsv_valid_d;
      gat_rsv        <= gat_rsv_d;
      gat_data_valid <= gat_data_valid_d;
      gat_data       <= gat_data_d;
    end
  end

  // ===========================================================================
  // Write engine stand-in
  // ===========================================================================

  bit              wr_active;
  wcmd_t           wr_cur;
  int unsigned     wr_beat_no;
  int unsigned     wr_cmd_no;
  ack_t            ack_q        [$];
  longint unsigned last_ack_due;

  always @(posedge clk) begin
    wcmd_t           want;
    longint unsigned addr;
    ack_t            ack;
    int unsigned     delay;
    if (!rst_n || !running) begin
      wr_active = 1'b0;
      ack_q.delete();
      last_ack_due = 0;
      wr_cmd_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
      wr_ack_valid  <= 1'b0;
      wr_ack_err    <= 1'b0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        if (wr_active) begin
          fail($sformatf("write command before the last beat of the previous one"));
        end
        want = '{0, 0};
        if (exp_wcmd.size() > 0) want = exp_wcmd.pop_front();
        if (wr_cmd.addr != AxiAddrW'(want.addr) || int'(wr_cmd.beats) != int'(want.beats)) begin
          fail($sformatf(
               "write command %0d: got %h x %0d, want %h x %0d",
               wr_cmd_no,
               wr_cmd.addr,
               wr_cmd.beats,
               want.addr,
               want.beats
               ));
        end
        wr_active  = 1'b1;
        wr_cur     = '{longint'(wr_cmd.addr), int'(wr_cmd.beats)};
        wr_beat_no = 0;
        if (tc.ang && wr_cmd.addr == AxiAddrW'(rec_addr(rec_cmd_time.size()))) begin
          rec_cmd_time.push_back(now);
        end
      end
      if (wr_beat_valid && wr_beat_ready && !flush) begin
        if (!wr_active) begin
          fail($sformatf("write beat without a command"));
        end else begin
          if (wr_beat.last != (wr_beat_no == wr_cur.beats - 1)) begin
            fail($sformatf("write beat %0d of %0d: last %0b", wr_beat_no, wr_cur.beats, wr_beat.last
                 ));
          end
          addr = wr_cur.addr + 16 * wr_beat_no;
          for (int b = 0; b < 16; b++) begin
            if (wr_beat.strb[b]) wr_mem[addr+longint'(b)] = wr_beat.data[8*b+:8];
          end
          wr_beat_no++;
          if (wr_beat_no == wr_cur.beats) begin
            wr_active = 1'b0;
            delay     = $urandom % 60;
            ack.due   = now + 4 + longint'(delay);
            if (ack.due < last_ack_due) ack.due = last_ack_due;
            last_ack_due = ack.due;
            ack.err = ((tc.fault == FaultWrite) && (wr_cmd_no == tc.fault_at))
                   || ((tc.fault == FaultHeldSnap) && (wr_cmd_no == 2 * tc.fault_at));
            ack.addr = wr_cur.addr;
            ack_q.push_back(ack);
            wr_cmd_no++;
          end
        end
      end
      // A flush drops a command whose beats are not all in
      if (flush) wr_active = 1'b0;

      wr_ack_valid <= 1'b0;
      wr_ack_err   <= 1'b0;
      if (ack_q.size() > 0 && ack_q[0].due <= now) begin
        ack = ack_q.pop_front();
        wr_ack_valid <= 1'b1;
        wr_ack_err   <= ack.err;
        if (ack.err) fault_seen = 1'b1;
        else ack_ok[ack.addr] = 1'b1;
      end
      wr_cmd_ready  <= !flush && !wr_active && coin(100 - tc.stall);
      wr_beat_ready <= flush || (wr_active && coin(100 - tc.stall));
    end
  end

  // ===========================================================================
  // Angle unit stand-in
  // ===========================================================================

  // Checks every element eu_det sends against the gather of its record, and
  // returns one known result per record after a random delay, in order. It
  // takes at most ang_cap records ahead of the results eu_det has taken.

  typedef struct {
    int unsigned     rec;
    longint unsigned due;
  } pending_t;

  int unsigned            ang_rec;
  int unsigned            ang_chan;
  int unsigned            res_taken;
  longint unsigned        last_res_due;
  pending_t               res_q           [$];
  longint unsigned        smp_last_time   [$];
  longint unsigned        rec_cmd_time    [$];
  ang_res_t               res_log         [$];
  logic            [31:0] res_salt;
  int unsigned            samples_checked;
  int unsigned            results_sent;

  function automatic ang_res_t res_of(int unsigned j);
    logic [$bits(ang_res_t)-1:0] h;
    h = $bits(
        ang_res_t
    )'({
      mix({res_salt, j} ^ 64'h1),
      mix({res_salt, j} ^ 64'h2),
      mix({res_salt, j} ^ 64'h3),
      mix({res_salt, j} ^ 64'h4)
    });
    return ang_res_t'(h);
  endfunction

  always @(posedge clk) begin
    logic            [  RangeW-1:0] range_bin;
    logic            [DopplerW-1:0] doppler;
    longint unsigned                addr;
    logic            [        31:0] want;
    pending_t                       p;
    if (!rst_n || flush || !running || !tc.ang) begin
      ang_rec      = 0;
      ang_chan     = 0;
      res_taken    = 0;
      last_res_due = 0;
      res_q.delete();
      smp_ready <= 1'b0;
      res_valid <= 1'b0;
      res       <= '0;
    end else begin
      if (smp_valid && smp_ready) begin
        if (ang_rec >= exp_rec.size()) begin
          fail($sformatf("angle sample beyond the expected records"));
        end else begin
          range_bin = exp_rec[ang_rec].range_bin;
          doppler = exp_rec[ang_rec].doppler;
          addr = (gather_addr(range_bin, doppler) + longint'(ang_chan) * cfg.dc_chan_stride) &
              AddrMask;
          want = dc_value(addr);
          if (smp.sample != want || int'(smp.chan) != int'(ang_chan) || smp.doppler != doppler
              || smp.last != (ang_chan == tc.chan - 1)) begin
            fail($sformatf(
                 "record %0d element %0d: got %h chan %0d k %0d last %0b, want %h k %0d",
                 ang_rec,
                 ang_chan,
                 smp.sample,
                 smp.chan,
                 smp.doppler,
                 smp.last,
                 want,
                 doppler
                 ));
          end
          samples_checked++;
              if (!tc.dar && smp.fold != '0) begin
            fail($sformatf("record %0d element %0d: fold %0d without DAR_EN", ang_rec, ang_chan,
                           smp.fold));
          end else if (tc.dar && dar_res_taken <= ang_rec) begin
            fail($sformatf("record %0d element %0d sent before its fold was known", ang_rec,
                           ang_chan));
          end else if (tc.dar && 4'(smp.fold) != 4'(dar_res_of(ang_rec).fold)) begin
            fail($sformatf("record %0d element %0d: fold %h, want %h", ang_rec, ang_chan,
                           4'(smp.fold), 4'(dar_res_of(ang_rec).fold)));
          end else if (tc.dar && ang_chan == 0) begin
            dar_held_checked++;
          end
        end
        if (ang_chan == tc.chan - 1) begin
          p.rec = ang_rec;
          p.due = now + longint'(tc.res_min) + longint'(rand_below(tc.res_max - tc.res_min + 1));
          if (p.due < last_res_due) p.due = last_res_due;
          last_res_due = p.due;
          res_q.push_back(p);
          smp_last_time.push_back(now);
          ang_rec++;
          ang_chan = 0;
        end else begin
          ang_chan++;
        end
      end

      if (res_valid && res_ready) begin
        res_log.push_back(res);
        res_taken++;
        results_sent++;
        res_valid <= 1'b0;
      end else if (!res_valid && res_q.size() > 0 && res_q[0].due <= now) begin
        p = res_q.pop_front();
        res_valid <= 1'b1;
        res       <= res_of(p.rec);
      end
      smp_ready <= (ang_rec - res_taken < tc.ang_cap) && coin(100 - tc.ang_stall);
    end
  end

  // ===========================================================================
  // Ambiguity unit stand-in
  // ===========================================================================

  // Takes each record's cell in order, checks it, and plans one to dar_cmds
  // read commands of one to three cells for it, the last one marked. The
  // plan goes into the expected order of the gather client together with the
  // record's own gather. Every beat routed here is checked against the
  // oldest command issued, and the record's result follows its last beat
  // after a random delay, in order. It holds at most dar_cap records from
  // their cell to the result eu_det takes.

  typedef struct {
    int unsigned     rec;
    longint unsigned addr [3];
    int unsigned     cells;
    bit              last;
  } dar_read_t;

  dar_cmd_t               dar_issue       [$];
  dar_read_t              dar_plan        [$];
  dar_read_t              dar_wait        [$];
  pending_t               dar_res_q       [$];
  int unsigned            dar_reqs;
  int unsigned            dar_res_taken;
  longint unsigned        dar_last_due;
  logic            [31:0] dar_salt;
  int unsigned            dar_cmds_checked;
  int unsigned            dar_beats_checked;
  int unsigned            dar_results_sent;
  int unsigned            interleave_checked;
  int unsigned            dar_jobs;
  int unsigned            dar_held_checked;

  function automatic dar_res_t dar_res_of(int unsigned j);
    logic [7:0] h;
    dar_res_t   r;
    h       = 8'(mix({dar_salt, j} ^ 64'h5));
    r.hit   = h[0] | h[1];
    r.multi = r.hit & h[2] & !h[3];
    r.fold  = r.hit ? h[7:4] : '0;
    return r;
  endfunction

  task automatic plan_dar(int unsigned j);
    int unsigned     count;
    dar_cmd_t        c;
    dar_read_t       rd;
    longint unsigned base;
    count = 1 + rand_below(tc.dar_cmds);
    for (int unsigned n = 0; n < count; n++) begin
      base              = DarRegion + 64'h100_0000 * (longint'(j) % 64) + 64'h1_0000 * longint'(n)
                        + 4 * longint'(rand_below(4096));
      c                 = '0;
      c.cmd.addr        = AxiAddrW'(base);
      c.cmd.run_elems   = RunElemW'(1);
      c.cmd.runs1       = 10'(1 + rand_below(3));
      c.cmd.stride1     = StrideW'(16 * (1 + rand_below(64)));
      c.cmd.runs2       = ChanCntW'(1);
      c.cmd.gather      = 1'b1;
      c.last            = (n == count - 1);
      rd.rec            = j;
      rd.cells          = int'(c.cmd.runs1);
      rd.last           = c.last;
      for (int unsigned e = 0; e < 3; e++) begin
        rd.addr[e] = (base + longint'(e) * c.cmd.stride1) & AddrMask;
      end
      dar_issue.push_back(c);
      dar_plan.push_back(rd);
      exp_client.push_back(c.cmd);
      if (tc.fault == FaultDar && j == tc.fault_at && n == count - 1) begin
        gat_model.err_addr_on = 1'b1;
        gat_model.err_addr    = rd.addr[rd.cells-1];
      end
    end
  endtask

  always @(posedge clk) begin
    rd_cmd_t   g;
    dar_read_t rd;
    pending_t  p;
    int unsigned j;
    if (!rst_n || flush || !running || !tc.dar) begin
      dar_issue.delete();
      dar_plan.delete();
      dar_wait.delete();
      dar_res_q.delete();
      dar_reqs      = 0;
      dar_res_taken = 0;
      dar_last_due  = 0;
      dar_req_ready <= 1'b0;
      dar_cmd_valid <= 1'b0;
      dar_cmd       <= '0;
      dar_res_valid <= 1'b0;
      dar_res       <= '0;
    end else begin
      // Record cells
      if (dar_req_valid && dar_req_ready) begin
        j = dar_reqs;
        if (j >= exp_rec.size()) begin
          fail($sformatf("cell of record %0d beyond the expected records", j));
        end else if (dar_req.doppler != exp_rec[j].doppler
                     || dar_req.range_bin != exp_rec[j].range_bin) begin
          fail($sformatf("cell of record %0d: got k %0d r %0d, want k %0d r %0d", j,
                         dar_req.doppler, dar_req.range_bin, exp_rec[j].doppler,
                         exp_rec[j].range_bin));
        end
        plan_dar(j);
        if (tc.snap || tc.ang) begin
          g           = '0;
          g.addr      = AxiAddrW'(gather_addr(exp_rec[j].range_bin, exp_rec[j].doppler));
          g.run_elems = RunElemW'(1);
          g.runs1     = 10'(tc.chan);
          g.stride1   = cfg.dc_chan_stride;
          g.runs2     = ChanCntW'(1);
          g.gather    = 1'b1;
          exp_client.push_back(g);
        end
        dar_reqs++;
      end

      // Commands, held until taken
      if (dar_cmd_valid && dar_cmd_ready) begin
        void'(dar_issue.pop_front());
        dar_wait.push_back(dar_plan.pop_front());
      end
      if (!dar_cmd_valid || dar_cmd_ready) begin
        if (dar_issue.size() > 0 && coin(100 - tc.dar_stall)) begin
          dar_cmd_valid <= 1'b1;
          dar_cmd       <= dar_issue[0];
        end else begin
          dar_cmd_valid <= 1'b0;
        end
      end

      // Beats, taken the cycle they arrive
      if (dar_data_valid) begin
        if (dar_wait.size() == 0) begin
          fail($sformatf("cell beat without a cell command"));
        end else begin
          rd = dar_wait.pop_front();
          if (!dar_data.last || dar_data.mask != 4'((1 << rd.cells) - 1)) begin
            fail($sformatf("cell beat of record %0d: last %0b mask %b, want %0d cells", rd.rec,
                           dar_data.last, dar_data.mask, rd.cells));
          end
          for (int unsigned e = 0; e < rd.cells; e++) begin
            if (!dar_data.err && dar_data.data[32*e+:32] != dc_value(rd.addr[e])) begin
              fail($sformatf("cell beat of record %0d element %0d: got %h, want %h", rd.rec, e,
                             dar_data.data[32*e+:32], dc_value(rd.addr[e])));
            end
          end
          dar_beats_checked++;
          if (rd.last) begin
            p.rec = rd.rec;
            p.due = now + longint'(rand_below(tc.dar_res_max + 1));
            if (p.due < dar_last_due) p.due = dar_last_due;
            dar_last_due = p.due;
            dar_res_q.push_back(p);
          end
        end
      end

      // Results, in order
      if (dar_res_valid && dar_res_ready) begin
        dar_res_taken++;
        dar_results_sent++;
        dar_res_valid <= 1'b0;
      end else if (!dar_res_valid && dar_res_q.size() > 0 && dar_res_q[0].due <= now) begin
        p = dar_res_q.pop_front();
        dar_res_valid <= 1'b1;
        dar_res       <= dar_res_of(p.rec);
      end
      dar_req_ready <= (dar_reqs - dar_res_taken < tc.dar_cap) && coin(100 - tc.dar_stall);
    end
  end

  // ===========================================================================
  // Lent hold banks
  // ===========================================================================

  // Single-port 256 x 32 banks with one cycle of read latency, and garbage on
  // the read port in every other cycle. Each bank must be written at
  // addresses 0 to C-1 in turn, then read back at 0 to C-1 in turn, before
  // it is written again.

  localparam int unsigned HoldWords = 256;

  logic            [31:0] hold_mem       [HoldBanks] [HoldWords];
  int unsigned            hold_written   [HoldBanks];
  int unsigned            hold_read      [HoldBanks];
  int unsigned            holds_started;
  int unsigned            holds_released;
  int unsigned            holds_max;
  int unsigned            bp_cycles;
  bit                     loan_on;
  longint unsigned        loan_at;

  always @(posedge clk) begin
    int unsigned in_use;
    bit          all_full;
    if (!rst_n || flush || !running) begin
      for (int b = 0; b < HoldBanks; b++) begin
        hold_written[b] = 0;
        hold_read[b]    = 0;
      end
      holds_started  = 0;
      holds_released = 0;
    end
    for (int b = 0; b < HoldBanks; b++) begin
      hold_rdata[b] <= mix(now * HoldBanks + longint'(b));
      if (rst_n && !flush && hold_req[b].req) begin
        if (!loan) fail($sformatf("hold %0d requested without the loan", b));
        if (!tc.ang || !tc.snap)
          fail($sformatf("hold %0d requested without ANG_EN and SNAP_EN", b));
        if (hold_req[b].we) begin
          if (hold_written[b] == 0) holds_started++;
          if (hold_written[b] >= tc.chan) begin
            fail($sformatf("hold %0d written while it holds a snapshot", b));
          end else if (int'(hold_req[b].addr) != int'(hold_written[b])) begin
            fail($sformatf("hold %0d write at %0d, want %0d", b, hold_req[b].addr, hold_written[b]
                 ));
          end
          hold_mem[b][hold_req[b].addr] = hold_req[b].wdata;
          hold_written[b]++;
        end else begin
          if (hold_written[b] != tc.chan) begin
            fail($sformatf("hold %0d read with %0d of %0d elements", b, hold_written[b], tc.chan));
          end else if (int'(hold_req[b].addr) != int'(hold_read[b])) begin
            fail($sformatf("hold %0d read at %0d, want %0d", b, hold_req[b].addr, hold_read[b]));
          end
          hold_rdata[b] <= hold_mem[b][hold_req[b].addr];
          hold_read[b]++;
          if (hold_read[b] == tc.chan) begin
            hold_written[b] = 0;
            hold_read[b]    = 0;
            holds_released++;
          end
        end
      end
    end

    // Holds in use, and cycles in which all four hold a snapshot while the
    // angle unit is ready and a detection is held back
    if (rst_n && !flush && running && tc.ang && tc.snap) begin
      in_use   = holds_started - holds_released;
      all_full = 1'b1;
      for (int b = 0; b < HoldBanks; b++) begin
        if (hold_written[b] != tc.chan) all_full = 1'b0;
      end
      if (in_use > HoldBanks) fail($sformatf("%0d holds in use", in_use));
      if (in_use > holds_max) holds_max = in_use;
      if (all_full && smp_ready && det_valid && !det_ready) bp_cycles++;
    end

    loan <= rst_n && running && tc.ang && loan_on && now >= loan_at;
  end

  // ===========================================================================
  // Checks after a job
  // ===========================================================================

  task automatic check_records(input int unsigned count, input bit exact);
    logic            [127:0] rec;
    longint unsigned         addr;
    logic            [  7:0] want   [longint unsigned];
    int unsigned             offset;
    for (int unsigned i = 0; i < count && i < exp_rec.size(); i++) begin
      rec = record_of(exp_rec[i]);
      if (tc.dar) begin
        rec[13:10] = dar_res_of(i).fold;
        rec[14]    = dar_res_of(i).hit;
        rec[15]    = dar_res_of(i).multi;
      end
      for (int b = 0; b < 16; b++) want[rec_addr(i)+longint'(b)] = rec[8*b+:8];
      if (tc.ang) begin
        if (i >= res_log.size()) begin
          fail($sformatf("record %0d counted before its angle result was taken", i));
        end else begin
          if (res_log[i] != res_of(i)) fail($sformatf("result %0d taken out of order", i));
          rec = angle_words(res_log[i]);
          for (int b = 0; b < 16; b++) want[rec_addr(i)+16+longint'(b)] = rec[8*b+:8];
        end
      end
      if (tc.snap) begin
        for (int unsigned c = 0; c < tc.chan; c++) begin
          addr = (gather_addr(exp_rec[i].range_bin, exp_rec[i].doppler) +
                  longint'(c) * cfg.dc_chan_stride) & AddrMask;
          for (int unsigned b = 0; b < 4; b++) begin
            offset = 4 * c + b;
            want[snap_addr(i)+longint'(offset)] = dc_value(addr) [8*b+:8];
          end
        end
      end
      records_checked++;
    end
    foreach (want[a]) begin
      if (!wr_mem.exists(a)) begin
        fail($sformatf("byte %h not written", a));
        break;
      end else if (wr_mem[a] != want[a]) begin
        fail($sformatf("byte %h: got %h, want %h", a, wr_mem[a], want[a]));
        break;
      end
    end
    if (exact) begin
      foreach (wr_mem[a]) begin
        if (!want.exists(a)) begin
          fail($sformatf("byte %h written outside the records and snapshots", a));
          break;
        end
      end
    end
  endtask

  // Record words 4 to 7
  function automatic logic [127:0] angle_words(ang_res_t r);
    logic [127:0] w;
    w        = '0;
    w[6:0]   = r.az_bin;
    w[20:16] = r.el_bin;
    w[31]    = r.valid;
    for (int n = 0; n < AngLqCount; n++) w[32+16*n+:16] = r.lq[n];
    return w;
  endfunction

  function automatic int unsigned acked_prefix();
    int unsigned n;
    n = 0;
    while (n < exp_rec.size() && ack_ok.exists(
        rec_addr(n)
    ) && (!tc.snap || ack_ok.exists(
        snap_addr(n)
    ))) begin
      n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // Case setup
  // ===========================================================================

  task automatic setup_case();
    int unsigned span;
    int unsigned pm_slot;
    int unsigned row_pad;
    int unsigned dc_slot;
    int unsigned range_step;
    int unsigned chan_step;
    int unsigned rec_slot;
    int unsigned snap_slot;
    int unsigned snap_pad;
    dsize = 1 << tc.log2d;
    pm_mem.delete();
    wr_mem.delete();
    ack_ok.delete();

    // Draw every random value into a variable before it goes into cfg.
    // A field of a wide packed struct that crosses a 32-bit word boundary
    // has its right-hand side evaluated once per word in Verilator 5.052, so
    // a $urandom there mixes the bits of two draws (a snapshot stride of 0).
    pm_slot             = rand_below(4096);
    row_pad             = $urandom % 3;
    dc_slot             = rand_below(4096);
    range_step          = 1 + $urandom % 700;
    chan_step           = 1 + $urandom % 5000;
    rec_slot            = rand_below(4096);
    snap_slot           = rand_below(4096);
    snap_pad            = $urandom % 2;

    cfg                 = '0;
    cfg.pass            = PASS_RANGE;
    cfg.snap_en         = tc.snap;
    cfg.peak_en         = tc.peak;
    cfg.edge_policy     = tc.edge_one ? EDGE_ONE_SIDE : EDGE_MIRRORED;
    cfg.fft_log2        = FftLog2W'(tc.log2d);
    cfg.channels        = ChanCntW'(tc.chan);
    cfg.range_start     = RangeW'(tc.range_start);
    cfg.range_count     = RangeCntW'(tc.range_count);
    cfg.rep_start       = RangeW'(tc.rep_start);
    cfg.rep_count       = RangeCntW'(tc.rep_count);
    cfg.rec_limit       = RecLimitW'(tc.rec_limit);
    cfg.rcfar.ref_cells = RefW'(tc.p);
    cfg.rcfar.guard     = GuardW'(tc.g);
    cfg.pm_base         = 40'h10_0000_0000 + AxiAddrW'(16 * pm_slot);
    span                = ((4 * (tc.range_start + tc.range_count) + 15) / 16) * 16;
    cfg.pm_row_stride   = span + 16 * row_pad;
    cfg.dc_base         = 40'h40_0000_0000 + AxiAddrW'(16 * dc_slot);
    cfg.dc_range_stride = 16 * range_step;
    cfg.dc_chan_stride  = 16 * chan_step;
    cfg.rec_base        = 40'h20_0000_0000 + AxiAddrW'(16 * rec_slot);
    cfg.snap_base       = 40'h30_0000_0000 + AxiAddrW'(16 * snap_slot);
    cfg.snap_stride     = ((4 * tc.chan + 15) / 16) * 16 + 16 * snap_pad;
    cfg.ang_en          = tc.ang;
    cfg.dar_en          = tc.dar;

    for (int unsigned k = 0; k < dsize; k++) begin
      for (int unsigned r = 0; r < tc.range_count; r++) begin
        pm_mem[pm_addr(k, r)] = {coin(30), 31'($urandom % (tc.power_max + 1))};
      end
    end
    build_expected();

    row_model.reset_job();
    gat_model.reset_job();
    row_model.lat_min = 3;
    row_model.lat_max = 40 + tc.stall;
    gat_model.lat_min = 3;
    gat_model.lat_max = 60;
    if (tc.fault == FaultGather && !tc.dar) begin
      gat_model.err_cmd  = int'(tc.fault_at);
      gat_model.err_elem = int'(tc.fault_at % tc.chan);
    end
    // Cell reads come between the gathers, so the failing element is named
    // by its address
    if (tc.fault == FaultGather && tc.dar && tc.fault_at < exp_rec.size()) begin
      gat_model.err_addr_on = 1'b1;
      gat_model.err_addr = (gather_addr(exp_rec[tc.fault_at].range_bin,
                                        exp_rec[tc.fault_at].doppler)
                            + longint'(tc.fault_at) % longint'(tc.chan) * cfg.dc_chan_stride) & AddrMask;
    end
    if (tc.fault == FaultRow) begin
      row_model.err_cmd  = int'(tc.fault_at);
      row_model.err_elem = 3;
    end
    wr_cmd_no  = 0;
    fault_seen = 1'b0;
    done_count = 0;
    smp_last_time.delete();
    rec_cmd_time.delete();
    res_log.delete();
    holds_max = 0;
    bp_cycles = 0;
    if (tc.ang) res_salt = $urandom;
    if (tc.dar) dar_salt = $urandom;
  endtask

  always @(posedge clk) begin
    now++;
    if (done) done_count++;
  end

  // ===========================================================================
  // Case run
  // ===========================================================================

  task automatic run_case(input string name);
    longint unsigned t0;
    bit              faulted;
    int unsigned     want_count;
    setup_case();

    // The job starts in the first cycle after the previous case, or after a
    // reset is released
    running   <= 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (2) @(posedge clk);
    loan_on = 1'b1;
    loan_at = now + longint'(tc.loan_delay);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    t0      = now;
    faulted = 1'b0;

    while (!(done_count > 0) && now - t0 < longint'(CaseTimeout)) begin
      @(posedge clk);
      if (tc.fault == FaultAbort && now - t0 == longint'(tc.fault_at)) begin
        faulted = 1'b1;
        break;
      end
      if (tc.fault == FaultReset && now - t0 == longint'(tc.fault_at)) begin
        faulted = 1'b1;
        break;
      end
      if (fault_seen && !faulted) begin
        faulted = 1'b1;
        repeat (1 + $urandom % 30) @(posedge clk);
        break;
      end
    end

    if (tc.fault == FaultReset && faulted) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      if (pk_busy || det_busy || row_cmd_valid || gat_cmd_valid || wr_cmd_valid
          || wr_beat_valid || det_valid || cfe_valid || smp_valid || res_ready || dar_req_valid
          || dar_cmd_ready || dar_data_valid || dar_res_ready) begin
        fail($sformatf("%s: outputs active in reset", name));
      end
      for (int b = 0; b < HoldBanks; b++) begin
        if (hold_req[b].req) fail($sformatf("%s: hold %0d requested in reset", name, b));
      end
      loan_on = 1'b0;
      running <= 1'b0;
      rst_n   <= 1'b1;
      faults_done++;
      $display("case %-12s reset at cycle %0d, %0d rows fetched", name, tc.fault_at,
               dsize + 2 - exp_rows.size());
      return;
    end

    if (tc.fault != FaultNone) begin
      if (!faulted) begin
        if (done_count == 0) begin
          fail($sformatf("%s: fault never triggered", name));
        end
      end
      // Flush as the job controller would, until every unit is idle and
      // every issued write has its response
      flush <= 1'b1;
      repeat (2) @(posedge clk);
      while (pk_busy || det_busy || ack_q.size() > 0 || wr_ack_valid) @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      want_count = acked_prefix();
      if (rec_count != RecLimitW'(want_count)) begin
        fail($sformatf("%s: record count %0d after the fault, want %0d", name, rec_count, want_count
             ));
      end
      check_records(int'(rec_count), 1'b0);
      if (tc.fault == FaultHeldSnap) check_held(name);
      if (tc.fault == FaultDar && rec_count > RecLimitW'(tc.fault_at)) begin
        fail($sformatf("%s: record %0d counted after its cell read failed", name, tc.fault_at));
      end
      faults_done++;
      loan_on = 1'b0;
      running <= 1'b0;
      @(posedge clk);
      $display("case %-12s fault %0d handled, %0d of %0d records counted", name, tc.fault,
               rec_count, exp_rec.size());
      return;
    end

    if (done_count != 1) begin
      fail($sformatf("%s: done seen %0d times", name, done_count));
    end
    if (det_index != exp_det.size()) begin
      fail($sformatf("%s: %0d of %0d detections seen", name, det_index, exp_det.size()));
    end
    if (ack_q.size() != 0 || wr_active) begin
      fail($sformatf("%s: done before every write was acknowledged", name));
    end
    if (exp_rows.size() != 0 || exp_gather.size() != 0 || exp_wcmd.size() != 0
        || exp_client.size() != 0) begin
      fail($sformatf(
           "%s: %0d rows, %0d gathers, %0d writes missing",
           name,
           exp_rows.size(),
           exp_gather.size(),
           exp_wcmd.size()
           ));
    end
    repeat (2) @(posedge clk);
    if (pk_busy || det_busy) begin
      fail($sformatf("%s: busy after done", name));
    end
    if (rec_count != RecLimitW'(exp_rec.size()) || dropped != exp_dropped
        || overflow != (exp_dropped != 0)) begin
      fail($sformatf(
           "%s: count %0d dropped %0d overflow %0b, want %0d %0d %0b",
           name,
           rec_count,
           dropped,
           overflow,
           exp_rec.size(),
           exp_dropped,
           exp_dropped != 0
           ));
    end
    check_records(exp_rec.size(), 1'b1);
    if (tc.ang) check_angle(name);
    if (tc.dar) begin
      if (dar_reqs != exp_rec.size() || dar_res_taken != exp_rec.size() || dar_issue.size() != 0
          || dar_wait.size() != 0 || dar_res_q.size() != 0) begin
        fail($sformatf(
             "%s: %0d cells and %0d results taken, %0d commands, %0d beats, %0d results left, want %0d",
             name, dar_reqs, dar_res_taken, dar_issue.size(), dar_wait.size(), dar_res_q.size(),
             exp_rec.size()));
      end
      dar_jobs++;
    end
    jobs_done++;
    loan_on = 1'b0;
    running <= 1'b0;
    @(posedge clk);
    $display("case %-12s %0d cycles, %0d detections, %0d records, %0d dropped", name, now - t0,
             exp_det.size() - 1, exp_rec.size(), exp_dropped);
  endtask

  // Every record went through the angle unit and, with snapshots, through
  // one hold
  task automatic check_angle(input string name);
    if (ang_rec != exp_rec.size() || res_log.size() != exp_rec.size() || res_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d records sampled, %0d results taken, %0d left, want %0d",
           name,
           ang_rec,
           res_log.size(),
           res_q.size(),
           exp_rec.size()
           ));
    end
    if (tc.snap && holds_released != exp_rec.size()) begin
      fail($sformatf("%s: %0d holds read back, want %0d", name, holds_released, exp_rec.size()));
    end
    if (!tc.snap && holds_started != 0) begin
      fail($sformatf("%s: holds used without snapshots", name));
    end
    ang_jobs++;
    if (holds_max == HoldBanks) holds_full_jobs++;
    if (bp_cycles > 0) bp_jobs++;
    $display("case %-12s angle: %0d holds at most, %0d cycles held back with all holds full", name,
             holds_max, bp_cycles);
  endtask

  // An error on snapshot j, written after record j-1 that waited for its
  // angle while snapshot j was already gathered, leaves REC_COUNT at j
  task automatic check_held(input string name);
    int unsigned j;
    j = tc.fault_at;
    if (rec_count != RecLimitW'(j)) begin
      fail($sformatf(
           "%s: record count %0d after the snapshot %0d error, want %0d", name, rec_count, j, j));
    end
    if (smp_last_time.size() <= j || rec_cmd_time.size() < j) begin
      fail($sformatf("%s: snapshot %0d never gathered or record %0d never issued", name, j, j - 1));
    end else if (smp_last_time[j] >= rec_cmd_time[j-1]) begin
      fail($sformatf("%s: record %0d did not wait for its angle behind snapshot %0d", name, j - 1, j
           ));
    end else begin
      held_checked++;
    end
  endtask

  function automatic case_t base_case();
    case_t c;
    c.log2d       = 5;
    c.range_start = 5;
    c.range_count = 40;
    c.rep_start   = 5;
    c.rep_count   = 40;
    c.rec_limit   = 100000;
    c.p           = 4;
    c.g           = 1;
    c.chan        = 5;
    c.edge_one    = 1'b0;
    c.peak        = 1'b1;
    c.snap        = 1'b1;
    c.level       = 6;
    c.pct         = 3;
    c.power_max   = 7;
    c.fault       = FaultNone;
    c.fault_at    = 0;
    c.stall       = 30;
    c.ang         = 1'b0;
    c.res_min     = 0;
    c.res_max     = 0;
    c.ang_cap     = 3;
    c.ang_stall   = 0;
    c.loan_delay  = 0;
    c.dar         = 1'b0;
    c.dar_cmds    = 4;
    c.dar_cap     = 3;
    c.dar_stall   = 0;
    c.dar_res_max = 20;
    return c;
  endfunction

  function automatic case_t angle_case();
    case_t c;
    c           = random_case();
    c.ang       = 1'b1;
    c.res_min   = $urandom % 200;
    c.res_max   = c.res_min + $urandom % 1500;
    c.ang_cap   = 2 + $urandom % 6;
    c.ang_stall = $urandom % 70;
    c.chan      = coin(20) ? 1 + $urandom % 256 : 1 + $urandom % 24;
    c.rec_limit = coin(50) ? $urandom % 40 : 60;
    return c;
  endfunction

  function automatic case_t dar_case();
    case_t c;
    c             = coin(50) ? angle_case() : random_case();
    c.dar         = 1'b1;
    c.dar_cmds    = coin(30) ? 17 : 1 + $urandom % 6;
    c.dar_cap     = 1 + $urandom % 6;
    c.dar_stall   = $urandom % 50;
    c.dar_res_max = coin(30) ? 400 : $urandom % 40;
    return c;
  endfunction

  function automatic case_t random_case();
    case_t       c;
    int unsigned w;
    c             = base_case();
    c.log2d       = 5 + $urandom % 2;
    c.p           = 2 + $urandom % 12;
    c.g           = $urandom % 9;
    w             = c.p + c.g;
    c.range_count = 2 * w + 1 + $urandom % 90;
    c.range_start = $urandom % (MaxRange - c.range_count + 1);
    c.rep_start   = c.range_start + $urandom % (c.range_count / 3 + 1);
    c.rep_count   = $urandom % (c.range_start + c.range_count - c.rep_start + 1);
    c.rec_limit   = coin(30) ? $urandom % 40 : 100000;
    c.chan        = 1 + $urandom % 24;
    c.edge_one    = coin(50);
    c.peak        = coin(70);
    c.snap        = coin(60);
    c.power_max   = coin(50) ? 3 : 1000;
    c.level       = coin(50) ? c.power_max : c.power_max - c.power_max / 8;
    c.pct         = $urandom % 6;
    c.stall       = $urandom % 60;
    return c;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    case_t c;
    errors          = 0;
    now             = 0;
    dets_checked    = 0;
    records_checked = 0;
    cells_checked   = 0;
    peaks_rejected  = 0;
    faults_done     = 0;
    cand_stalls     = 0;
    jobs_done       = 0;
    ang_jobs        = 0;
    holds_full_jobs = 0;
    bp_jobs         = 0;
    held_checked    = 0;
    samples_checked = 0;
    results_sent    = 0;
    dar_cmds_checked   = 0;
    dar_beats_checked  = 0;
    dar_results_sent   = 0;
    interleave_checked = 0;
    dar_jobs           = 0;
    dar_held_checked   = 0;
    loan_on         = 1'b0;
    loan_at         = 0;
    row_model       = new();
    gat_model       = new();
    row_model.reset_job();
    gat_model.reset_job();
    tc        = base_case();
    cfg       = '0;
    running   = 1'b0;
    job_start = 1'b0;
    start     = 1'b0;
    flush     = 1'b0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Mirrored edge, ties everywhere, snapshots
    tc = base_case();
    run_case("mirrored");

    // One-sided edge, no snapshots, dense candidates
    tc             = base_case();
    tc.edge_one    = 1'b1;
    tc.snap        = 1'b0;
    tc.p           = 3;
    tc.g           = 2;
    tc.range_count = 64;
    tc.rep_count   = 64;
    tc.level       = 4;
    run_case("one-sided");

    // Full row, unaligned start, no stalls
    tc             = base_case();
    tc.range_start = 0;
    tc.range_count = 1024;
    tc.rep_start   = 100;
    tc.rep_count   = 800;
    tc.p           = 16;
    tc.g           = 4;
    tc.chan        = 3;
    tc.stall       = 0;
    tc.power_max   = 100000;
    tc.level       = 99000;
    tc.pct         = 0;
    run_case("full-row");

    // Record limit in the middle of a row
    tc             = base_case();
    tc.log2d       = 6;
    tc.range_start = 700;
    tc.range_count = 37;
    tc.rep_start   = 702;
    tc.rep_count   = 30;
    tc.p           = 8;
    tc.g           = 2;
    tc.edge_one    = 1'b1;
    tc.peak        = 1'b0;
    tc.rec_limit   = 23;
    tc.chan        = 8;
    run_case("limit");

    // Wide snapshots across several write bursts
    tc       = base_case();
    tc.chan  = 203;
    tc.level = 7;
    tc.pct   = 0;
    tc.stall = 10;
    run_case("wide-snap");

    // Nothing to report
    tc           = base_case();
    tc.rep_count = 0;
    run_case("no-report");

    for (int i = 0; i < 14; i++) begin
      tc = random_case();
      run_case($sformatf("random-%0d", i));
    end

    // Faults, each followed by a clean job
    for (int i = 0; i < 12; i++) begin
      c = random_case();
      c.rec_limit = 100000;
      c.rep_start = c.range_start;
      c.rep_count = c.range_count;
      c.power_max = 3;
      c.level = 3;
      c.fault = fault_e'(1 + i % 5);
      c.snap = (c.fault == FaultGather) ? 1'b1 : c.snap;
      c.fault_at    = (c.fault == FaultRow) ? $urandom % 20
                    : (c.fault == FaultAbort || c.fault == FaultReset) ? 200 + $urandom % 3000
                    : 1 + $urandom % 12;
      tc = c;
      run_case($sformatf("fault-%0d", i));
      tc = random_case();
      run_case($sformatf("after-%0d", i));
    end

    // Angle jobs: records held for their result, snapshot holds, the loan
    tc         = base_case();
    tc.ang     = 1'b1;
    tc.res_max = 300;
    run_case("ang-snap");

    tc           = base_case();
    tc.ang       = 1'b1;
    tc.snap      = 1'b0;
    tc.chan      = 13;
    tc.res_min   = 100;
    tc.res_max   = 900;
    tc.ang_stall = 40;
    run_case("ang-only");

    tc           = base_case();
    tc.ang       = 1'b1;
    tc.chan      = 203;
    tc.level     = 7;
    tc.pct       = 0;
    tc.stall     = 10;
    tc.res_max   = 500;
    tc.ang_stall = 20;
    run_case("ang-wide");

    tc           = base_case();
    tc.ang       = 1'b1;
    tc.chan      = 256;
    tc.level     = 7;
    tc.pct       = 0;
    tc.rec_limit = 12;
    tc.res_max   = 800;
    tc.ang_cap   = 8;
    run_case("ang-256");

    // All four holds full behind a record that waits for its angle
    tc           = base_case();
    tc.ang       = 1'b1;
    tc.chan      = 9;
    tc.stall     = 0;
    tc.rec_limit = 16;
    tc.res_min   = 2500;
    tc.res_max   = 3000;
    tc.ang_cap   = 8;
    run_case("ang-holds");
    if (holds_max != HoldBanks || bp_cycles == 0) begin
      fail($sformatf("ang-holds: %0d holds at most, %0d cycles held back", holds_max, bp_cycles));
    end

    // Wide snapshots, so the next gather arrives while the oldest hold is
    // still being written out
    tc           = base_case();
    tc.ang       = 1'b1;
    tc.chan      = 160;
    tc.stall     = 0;
    tc.rec_limit = 14;
    tc.res_min   = 2500;
    tc.res_max   = 3000;
    tc.ang_cap   = 8;
    run_case("ang-holds-wide");
    if (holds_max != HoldBanks || bp_cycles == 0) begin
      fail($sformatf("ang-holds-wide: %0d holds at most, %0d cycles held back", holds_max, bp_cycles
           ));
    end

    // Loan granted late
    tc            = base_case();
    tc.ang        = 1'b1;
    tc.res_max    = 200;
    tc.loan_delay = 700;
    run_case("ang-loan");

    tc             = base_case();
    tc.ang         = 1'b1;
    tc.log2d       = 6;
    tc.range_start = 700;
    tc.range_count = 37;
    tc.rep_start   = 702;
    tc.rep_count   = 30;
    tc.p           = 8;
    tc.g           = 2;
    tc.edge_one    = 1'b1;
    tc.peak        = 1'b0;
    tc.rec_limit   = 23;
    tc.chan        = 8;
    tc.res_max     = 400;
    run_case("ang-limit");

    // Error on the snapshot that follows a record held for its angle
    for (int i = 0; i < 3; i++) begin
      tc           = base_case();
      tc.ang       = 1'b1;
      tc.chan      = 1 + $urandom % 30;
      tc.rec_limit = 100000;
      tc.res_min   = 2000;
      tc.res_max   = 2500;
      tc.ang_cap   = 8;
      tc.fault     = FaultHeldSnap;
      tc.fault_at  = 1 + i * 2;
      run_case($sformatf("ang-held-%0d", i));
    end

    for (int i = 0; i < 8; i++) begin
      tc = angle_case();
      run_case($sformatf("ang-random-%0d", i));
    end

    for (int i = 0; i < 8; i++) begin
      c = angle_case();
      c.rec_limit = 100000;
      c.rep_start = c.range_start;
      c.rep_count = c.range_count;
      c.power_max = 3;
      c.level = 3;
      c.res_max = c.res_min + $urandom % 300;
      c.fault = fault_e'(1 + i % 5);
      c.fault_at    = (c.fault == FaultRow) ? $urandom % 20
                    : (c.fault == FaultAbort || c.fault == FaultReset) ? 200 + $urandom % 3000
                    : 1 + $urandom % 12;
      tc = c;
      run_case($sformatf("ang-fault-%0d", i));
      tc = angle_case();
      run_case($sformatf("ang-after-%0d", i));
    end

    // Ambiguity resolution: cell reads ahead of each gather, results merged
    tc     = base_case();
    tc.dar = 1'b1;
    run_case("dar-snap");

    tc      = base_case();
    tc.dar  = 1'b1;
    tc.snap = 1'b0;
    run_case("dar-only");

    tc             = base_case();
    tc.dar         = 1'b1;
    tc.snap        = 1'b0;
    tc.dar_cmds    = 17;
    tc.dar_cap     = 6;
    tc.dar_res_max = 300;
    tc.stall       = 0;
    tc.level       = 5;
    run_case("dar-ahead");

    tc             = base_case();
    tc.dar         = 1'b1;
    tc.ang         = 1'b1;
    tc.res_max     = 300;
    tc.dar_res_max = 200;
    run_case("dar-ang-snap");

    tc             = base_case();
    tc.dar         = 1'b1;
    tc.ang         = 1'b1;
    tc.snap        = 1'b0;
    tc.chan        = 13;
    tc.res_min     = 100;
    tc.res_max     = 900;
    tc.dar_cmds    = 17;
    tc.dar_res_max = 400;
    run_case("dar-ang-only");

    // All holds full with cell reads ahead
    tc             = base_case();
    tc.dar         = 1'b1;
    tc.ang         = 1'b1;
    tc.chan        = 9;
    tc.stall       = 0;
    tc.rec_limit   = 16;
    tc.res_min     = 2500;
    tc.res_max     = 3000;
    tc.ang_cap     = 8;
    tc.dar_cap     = 6;
    tc.dar_cmds    = 8;
    run_case("dar-ang-holds");

    tc           = base_case();
    tc.dar       = 1'b1;
    tc.log2d     = 6;
    tc.rec_limit = 7;
    tc.dar_cap   = 1;
    run_case("dar-limit");

    for (int i = 0; i < 12; i++) begin
      tc = dar_case();
      run_case($sformatf("dar-random-%0d", i));
    end

    for (int i = 0; i < 12; i++) begin
      c = dar_case();
      c.rec_limit = 100000;
      c.rep_start = c.range_start;
      c.rep_count = c.range_count;
      c.power_max = 3;
      c.level = 3;
      c.res_max = c.res_min + $urandom % 300;
      c.fault = (i % 6 == 5) ? FaultDar : fault_e'(1 + i % 6);
      c.snap = (c.fault == FaultGather) ? 1'b1 : c.snap;
      c.fault_at    = (c.fault == FaultRow) ? $urandom % 20
                    : (c.fault == FaultAbort || c.fault == FaultReset) ? 200 + $urandom % 3000
                    : (c.fault == FaultDar) ? $urandom % 8
                    : 1 + $urandom % 12;
      tc = c;
      run_case($sformatf("dar-fault-%0d", i));
      tc = dar_case();
      run_case($sformatf("dar-after-%0d", i));
    end

    for (int i = 0; i < 4; i++) begin
      c = dar_case();
      c.rec_limit = 100000;
      c.rep_start = c.range_start;
      c.rep_count = c.range_count;
      c.power_max = 3;
      c.level = 3;
      c.fault = FaultDar;
      c.fault_at = 1 + $urandom % 10;
      tc = c;
      run_case($sformatf("dar-cell-error-%0d", i));
    end

    // Release 1.0 job after the angle jobs
    tc = random_case();
    run_case("plain-after");

    $display(
        "%0d jobs, %0d faults, %0d cells, %0d detections, %0d records, %0d peaks rejected, %0d candidate stalls",
        jobs_done, faults_done, cells_checked, dets_checked, records_checked, peaks_rejected,
        cand_stalls);
    $display(
        "%0d angle jobs, %0d samples, %0d results, holds full in %0d, held back in %0d, %0d held",
        ang_jobs, samples_checked, results_sent, holds_full_jobs, bp_jobs, held_checked);
    if (jobs_done < 30 || faults_done < 12 || records_checked < 500 || peaks_rejected < 100
        || cand_stalls == 0) begin
      fail($sformatf("too little was checked"));
    end
    if (ang_jobs < 20 || samples_checked < 5000 || holds_full_jobs == 0 || bp_jobs == 0
        || held_checked != 3) begin
      fail($sformatf("too little of the angle path was checked"));
    end
    $display(
        "%0d DAR jobs, %0d cell commands, %0d cell beats, %0d results, %0d gathers after cell reads, %0d records held for their fold",
        dar_jobs, dar_cmds_checked, dar_beats_checked, dar_results_sent, interleave_checked,
        dar_held_checked);
    if (dar_jobs < 20 || dar_cmds_checked < 2000 || interleave_checked < 200
        || dar_held_checked < 100) begin
      fail($sformatf("too little of the ambiguity path was checked"));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
