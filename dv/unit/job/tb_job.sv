// =============================================================================
// tb_job.sv : eu_job registers, ring, validation and sequencing
// =============================================================================

module tb_job;
  import eu_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Batches = 400;
  localparam int unsigned MinJobs = 500;
  localparam int unsigned TimeoutCyc = 20000;
  localparam int unsigned CfgWords = 24;
  localparam int unsigned DescWords = 48;
  localparam int unsigned RunWords = 44;
  localparam int unsigned FetchBeats = RunWords / 4;
  localparam int unsigned AngWord = 32;
  localparam int unsigned CmWord = 36;
  localparam int unsigned DarWord = 44;
  localparam int unsigned DarOffset = 4 * DarWord;
  localparam int unsigned DarEnBit = 27;
  localparam int unsigned Rules = 28;

  typedef logic [31:0] desc_words_t[DescWords];

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 2_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  int                       errors;
  int                       checks;
  longint                   cycle;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic     [ ApbAddrW-1:0] paddr;
  logic     [ ApbDataW-1:0] pwdata;
  logic                     pready;
  logic     [ ApbDataW-1:0] prdata;
  logic                     pslverr;
  logic                     irq;

  logic                     desc_cmd_valid;
  logic                     desc_cmd_ready;
  rd_cmd_t                  desc_cmd;
  logic                     desc_rsv_valid;
  logic                     desc_rsv_ready;
  rd_rsv_t                  desc_rsv;
  logic                     desc_data_valid;
  rd_beat_t                 desc_data;

  logic                     cpl_cmd_valid;
  logic                     cpl_cmd_ready;
  wr_cmd_t                  cpl_cmd;
  logic                     cpl_beat_valid;
  logic                     cpl_beat_ready;
  wr_beat_t                 cpl_beat;
  logic                     cpl_ack_valid;
  logic                     cpl_ack_err;

  logic                     rd_err_valid;
  axi_err_t                 rd_err;
  logic                     wr_err_valid;
  axi_err_t                 wr_err;

  cfg_t                     cfg;
  logic                     job_start;
  logic                     win_start;
  logic                     win_done;
  logic                     dop_start;
  logic                     dop_done;
  logic                     rng_start;
  logic                     rng_done;
  logic                     range_pass;
  logic                     flush;
  logic                     units_idle;
  logic                     rd_idle;
  logic                     wr_idle;

  logic     [  SatCntW-1:0] fft_sat;
  logic     [  SatCntW-1:0] nci_sat;
  logic     [RecLimitW-1:0] rec_count;
  logic     [         31:0] dropped;
  logic                     overflow;
  logic                     fft_in_fire;
  logic                     dcfar_stall;

  logic                     loan;
  logic                     ang_start;
  logic                     ang_busy;
  logic     [  SatCntW-1:0] ang_sat;

  // Strides of the fetch command and most of the shadow fields are not checked
  logic                     unused_outputs;
  assign unused_outputs = ^{desc_cmd, cfg};

  eu_job u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .paddr_i          (paddr),
    .pwdata_i         (pwdata),
    .pstrb_i          (4'hF),
    .pprot_i          (3'b000),
    .pready_o         (pready),
    .prdata_o         (prdata),
    .pslverr_o        (pslverr),
    .irq_o            (irq),
    .desc_cmd_valid_o (desc_cmd_valid),
    .desc_cmd_ready_i (desc_cmd_ready),
    .desc_cmd_o       (desc_cmd),
    .desc_rsv_valid_i (desc_rsv_valid),
    .desc_rsv_ready_o (desc_rsv_ready),
    .desc_rsv_i       (desc_rsv),
    .desc_data_valid_i(desc_data_valid),
    .desc_data_i      (desc_data),
    .cpl_cmd_valid_o  (cpl_cmd_valid),
    .cpl_cmd_ready_i  (cpl_cmd_ready),
    .cpl_cmd_o        (cpl_cmd),
    .cpl_beat_valid_o (cpl_beat_valid),
    .cpl_beat_ready_i (cpl_beat_ready),
    .cpl_beat_o       (cpl_beat),
    .cpl_ack_valid_i  (cpl_ack_valid),
    .cpl_ack_err_i    (cpl_ack_err),
    .rd_err_valid_i   (rd_err_valid),
    .rd_err_i         (rd_err),
    .wr_err_valid_i   (wr_err_valid),
    .wr_err_i         (wr_err),
    .cfg_o            (cfg),
    .job_start_o      (job_start),
    .win_start_o      (win_start),
    .win_done_i       (win_done),
    .dop_start_o      (dop_start),
    .dop_done_i       (dop_done),
    .rng_start_o      (rng_start),
    .rng_done_i       (rng_done),
    .range_pass_o     (range_pass),
    .flush_o          (flush),
    .units_idle_i     (units_idle),
    .rd_idle_i        (rd_idle),
    .wr_idle_i        (wr_idle),
    .loan_o           (loan),
    .ang_start_o      (ang_start),
    .ang_busy_i       (ang_busy),
    .fft_sat_i        (fft_sat),
    .nci_sat_i        (nci_sat),
    .ang_sat_i        (ang_sat),
    .rec_count_i      (rec_count),
    .dropped_i        (dropped),
    .overflow_i       (overflow),
    .fft_in_fire_i    (fft_in_fire),
    .dcfar_stall_i    (dcfar_stall)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int urand(int unsigned lo, int unsigned hi);
    return int'(lo + ($urandom % (hi - lo + 1)));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Memory
  // ===========================================================================

  logic [31:0] mem[logic [39:0]];

  function automatic logic [31:0] mem_read(logic [39:0] addr);
    return mem.exists(addr) ? mem[addr] : 32'h0;
  endfunction

  // ===========================================================================
  // Validation reference, written from the rule table
  // ===========================================================================

  // The reference reads only the descriptor fields that the rules name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit ref_params_ok(logic [31:0] word);
    int p = int'(word[6:0]);
    int g = int'(word[11:8]);
    int n = 1 << word[13:12];
    int mode = int'(word[18:16]);
    if (p < 2 || p > 64 || g > 8 || mode > 5) return 0;
    if (mode == 5 && (p % n) != 0) return 0;
    return 1;
  endfunction

  function automatic bit ref_rank_ok(logic [31:0] word, int rank, int sides);
    int p = int'(word[6:0]);
    int n = 1 << word[13:12];
    int mode = int'(word[18:16]);
    if (mode == 3 || mode == 4) return rank >= 1 && rank <= sides * p;
    if (mode == 5) return rank >= 1 && rank <= sides * p / n;
    return 1;
  endfunction

  function automatic int ref_window(logic [31:0] word);
    return 2 * (int'(word[6:0]) + int'(word[11:8])) + 1;
  endfunction

  // Rule 16 on the ANG word
  function automatic bit ref_grid_ok(logic [31:0] word);
    int a_log2 = int'(word[2:0]);
    int rows = int'(word[8:4]);
    int e_log2 = int'(word[14:12]);
    if (a_log2 < 3 || a_log2 > 7 || rows < 1 || rows > 16) return 0;
    if (rows * (1 << a_log2) > 512 || e_log2 > 5) return 0;
    if (e_log2 != 0 && (1 << e_log2) < rows) return 0;
    return 1;
  endfunction

  // Rule 20 on the CM word
  function automatic bit ref_cm_ok(logic [31:0] word);
    int wlog2 = int'(word[3:0]);
    int comb = int'(word[9:8]);
    return wlog2 >= 1 && wlog2 <= 8 && comb <= 2;
  endfunction

  // Rules 25 to 28 on the DAR words
  function automatic int ref_dar_rule(desc_words_t w);
    int folds = int'(w[DarWord][2:0]);
    int log2d = int'(w[DarWord][11:8]);
    if (folds < 1 || folds > 4) return 25;
    if (w[DarWord+1] == 0 || w[DarWord+1] > 32'h000F_FFFF) return 26;
    if (log2d < 5 || log2d > 9) return 27;
    if ((w[DarWord+2] % 16) != 0 || (w[DarWord+3] % 16) != 0) return 28;
    return 0;
  endfunction

  // Words 32 to 47 read as zero with 128-byte descriptors, and words 44 to
  // 47 unless DAR_EN
  function automatic int ref_rule(desc_words_t w, bit desc256);
    int pass = int'(w[0][1:0]);
    int fft_log2 = int'(w[0][11:8]);
    int chans = int'(w[1][8:0]);
    int rs = int'(w[2][9:0]);
    int rc = int'(w[2][26:16]);
    int ps = int'(w[3][9:0]);
    int pc = int'(w[3][26:16]);
    if (pass == 0) return 1;
    if (fft_log2 < 5 || fft_log2 > 9) return 2;
    if (chans < 1 || chans > 256) return 3;
    if (rc < 1 || rc > 1024 || rs + rc > 1024) return 4;
    if (ps < rs || ps + pc > rs + rc) return 5;
    if ((w[12] % 4) != 0 || (w[13] % 4) != 0 || (w[14] % 4) != 0) return 6;
    for (int i = 15; i <= 23; i++) begin
      if ((w[i] % 16) != 0) return 6;
    end
    if (pass == 1 || pass == 3) begin
      if (!ref_params_ok(w[5])) return 7;
      if (ref_window(w[5]) > (1 << fft_log2)) return 8;
      if (!ref_rank_ok(w[5], int'(w[5][27:20]), 2)) return 9;
    end
    if (pass >= 2) begin
      if (!ref_params_ok(w[7])) return 10;
      if (rc < ref_window(w[7])) return 11;
      if (!ref_rank_ok(w[7], int'(w[7][27:20]), 2)) return 12;
      if (w[0][5] && !ref_rank_ok(w[7], int'(w[9][30:24]), 1)) return 13;
    end
    if (w[0][24]) begin
      if (!desc256) return 14;
      if (pass < 2) return 15;
      if (!ref_grid_ok(w[AngWord])) return 16;
      if ((w[AngWord+1] % 16) != 0) return 17;
    end
    if (w[0][25]) begin
      if (!desc256) return 18;
      if (pass < 2) return 19;
      if (!ref_cm_ok(w[CmWord])) return 20;
      if ((w[CmWord+2] % 16) != 0 || (w[CmWord+3] % 16) != 0 || (w[CmWord+5] % 16) != 0)
        return 21;
      if (longint'(w[CmWord+5]) < 8 * longint'(rc)) return 22;
    end
    if (w[0][DarEnBit]) begin
      if (!desc256) return 23;
      if (pass < 2) return 24;
      return ref_dar_rule(w);
    end
    return 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Descriptor generator
  // ===========================================================================

  function automatic logic [31:0] gen_cfar(int max_window, output int p_out);
    int p;
    int g;
    int mode;
    int nlog2;
    int n;
    int k;
    do begin
      p = urand(2, 64);
      g = urand(0, 8);
    end while (2 * (p + g) + 1 > max_window);
    mode  = urand(0, 5);
    nlog2 = urand(0, 3);
    while ((p % (1 << nlog2)) != 0) nlog2--;
    n = 1 << nlog2;
    if (mode == 3 || mode == 4) k = urand(1, 2 * p);
    else if (mode == 5) k = urand(1, 2 * p / n);
    else k = urand(0, 255);
    p_out = p;
    return 32'(p) | (32'(g) << 8) | (32'(nlog2) << 12) | (32'(mode) << 16) | (32'(k) << 20);
  endfunction

  function automatic desc_words_t gen_desc();
    desc_words_t w;
    int          pass = urand(1, 3);
    int          fft_log2 = urand(5, 9);
    int          rc;
    int          rs;
    int          pc;
    int          ps;
    int          p;
    int          n;
    int          mode;
    int          ke;
    int          rows;
    int          a_log2;
    for (int i = 0; i < DescWords; i++) w[i] = $urandom;
    w[0] = 32'(pass) | (32'(chance(50)) << 2) | (32'(chance(50)) << 3) | (32'(chance(50)) << 4) |
      (32'(chance(50)) << 5) | (32'(urand(0, 3)) << 6) | (32'(fft_log2) << 8) |
      (32'(urand(0, 31)) << 16) | (32'(chance(30)) << 24) | (32'(chance(25)) << 25) |
      (32'(chance(30)) << 26) | (32'(chance(25)) << DarEnBit);

    // A legal angle grid, with E = 1 or E at least ROWS
    a_log2 = urand(3, 7);
    rows = urand(1, (512 >> a_log2) < 16 ? (512 >> a_log2) : 16);
    w[AngWord] = ($urandom & 32'hE080_8E08) | 32'(a_log2) | (32'(rows) << 4)
               | (32'(chance(20) ? 0 : $clog2(rows) + urand(0, 5 - $clog2(rows))) << 12)
               | (32'(urand(0, 127)) << 16) | (32'(urand(0, 31)) << 24);
    w[AngWord+1] &= ~32'hF;
    w[1] = 32'(urand(1, 256)) | (32'(urand(0, 511)) << 16);
    rc = (pass >= 2) ? urand(150, 1024) : urand(1, 1024);
    rs = urand(0, 1024 - rc);
    pc = urand(0, rc);
    ps = rs + urand(0, rc - pc);
    w[2] = 32'(rs) | (32'(rc) << 16);
    w[3] = 32'(ps) | (32'(pc) << 16);
    w[4] = $urandom & 32'hF_FFFF;

    // Legal clutter-map words, with the row stride at or just above 8R
    w[CmWord] = ($urandom & 32'hFFFF_FCF0) | 32'(urand(1, 8)) | (32'(urand(0, 2)) << 8);
    w[CmWord+2] &= ~32'hF;
    w[CmWord+3] &= ~32'hF;
    w[CmWord+5] = chance(30) ? 32'((8 * rc + 15) / 16 * 16 + 16 * urand(0, 3))
                             : ($urandom | 32'h0000_2000) & ~32'hF;

    // Legal DAR words, ratio and log2 D_A anywhere in range
    w[DarWord] = ($urandom & 32'hFFFF_F0F8) | 32'(urand(1, 4)) | (32'(urand(5, 9)) << 8);
    w[DarWord+1] = chance(10) ? (chance(50) ? 32'h1 : 32'h000F_FFFF) : 32'(urand(1, 32'h000F_FFFF));
    w[DarWord+2] &= ~32'hF;
    w[DarWord+3] &= ~32'hF;
    w[5] = gen_cfar(1 << fft_log2, p);
    w[7] = gen_cfar((pass >= 2) ? rc : 1024, p);
    n = 1 << w[7][13:12];
    mode = int'(w[7][18:16]);
    ke = (mode == 5) ? urand(1, p / n) : urand(1, p);
    w[9] = (w[9] & 32'h00FF_FFFF) | (32'(ke) << 24);
    w[12] &= ~32'h3;
    w[13] &= ~32'h3;
    w[14] &= ~32'h3;
    for (int i = 15; i <= 23; i++) w[i] &= ~32'hF;

    // Break one field, at random
    if (chance(40)) begin
      int field = urand(0, 32);
      unique case (field)
        0:       w[0][1:0] = 2'd0;
        1:       w[0][11:8] = 4'(urand(0, 15));
        2:       w[1][8:0] = chance(50) ? 9'd0 : 9'(urand(257, 511));
        3:       w[2][26:16] = 11'(urand(0, 2047));
        4:       w[2][9:0] = 10'(urand(0, 1023));
        5:       w[3] = $urandom & 32'h07FF_03FF;
        6:       w[urand(12, 23)][urand(0, 3)] = 1'b1;
        7:       w[5] = $urandom & 32'h0FF7_3F7F;
        8:       w[7] = $urandom & 32'h0FF7_3F7F;
        9:       w[5][11:8] = 4'(urand(0, 15));
        10:      w[7][6:0] = 7'(urand(0, 127));
        11:      w[5][27:20] = 8'(urand(0, 255));
        12:      w[7][27:20] = 8'(urand(0, 255));
        13:      w[9][30:24] = 7'(urand(0, 127));
        14: begin
          w[0][1]     = 1'b1;
          w[2][26:16] = 11'(urand(1, ref_window(w[7])));
          w[3]        = 32'(w[2][9:0]);
        end
        15: begin
          int half = 1 << (fft_log2 - 1);
          int guard = urand(0, 8);
          w[0][0] = 1'b1;
          w[5]    = (w[5] & ~32'h0000_0F7F) | (32'(guard) << 8) | 32'(half - guard - urand(0, 1));
        end
        16:      w[0][24] = 1'b1;
        17:      w[0][1:0] = 2'd1;
        18:      w[AngWord][14:0] = 15'($urandom);
        19:      w[AngWord+1][3:0] = 4'(urand(1, 15));
        20:      w[AngWord][8:4] = 5'(chance(50) ? 0 : urand(17, 31));
        21:      w[0][25] = 1'b1;
        22:      w[CmWord][3:0] = chance(50) ? 4'd0 : 4'(urand(9, 15));
        23:      w[CmWord][9:8] = 2'd3;
        24:      w[CmWord+urand(2, 3)][urand(0, 3)] = 1'b1;
        25:      w[CmWord+5][urand(0, 3)] = 1'b1;
        26:      w[CmWord+5] = 32'(8 * int'(w[2][26:16]) - 16 * urand(1, 8)) & ~32'hF;
        27: begin
          w[0][DarEnBit] = 1'b1;
          w[0][1:0]      = 2'(urand(1, 3));
        end
        28:      w[DarWord][2:0] = 3'(chance(30) ? 0 : urand(5, 7));
        29:      w[DarWord+1] = chance(30) ? 32'h0 : (32'h0010_0000 | ($urandom >> urand(0, 11)));
        30:      w[DarWord][11:8] = 4'(chance(50) ? urand(0, 4) : urand(10, 15));
        31:      w[DarWord+2][urand(0, 3)] = 1'b1;
        32:      w[DarWord+3][urand(0, 3)] = 1'b1;
        default: for (int i = 0; i < DescWords; i++) w[i] = $urandom;
      endcase
    end
    return w;
  endfunction

  // ===========================================================================
  // Register model
  // ===========================================================================

  logic   [39:0] m_ring_base;
  int            m_ring_size;
  int            m_prod;
  int            m_cons;
  bit            m_enable;
  logic   [ 4:0] m_irq_status;
  logic   [ 4:0] m_irq_enable;
  logic   [39:0] m_err_addr;
  logic   [ 1:0] m_err_resp;
  int            m_err_src;
  bit            m_err_valid;
  int            m_job_count;
  int            m_perf_samples;
  int            m_perf_span;
  int            m_perf_stall;
  int            m_perf_job;
  longint        m_first_fire;
  bit            m_desc_large;

  function automatic void model_reset();
    m_ring_base    = '0;
    m_ring_size    = 0;
    m_prod         = 0;
    m_cons         = 0;
    m_enable       = 0;
    m_irq_status   = '0;
    m_irq_enable   = '0;
    m_err_addr     = '0;
    m_err_resp     = '0;
    m_err_src      = 0;
    m_err_valid    = 0;
    m_job_count    = 0;
    m_perf_samples = 0;
    m_perf_span    = 0;
    m_perf_stall   = 0;
    m_perf_job     = 0;
    m_first_fire   = -1;
    m_desc_large   = 0;
  endfunction

  function automatic void model_error(logic [39:0] addr, logic [1:0] resp, int src);
    m_err_addr  = addr;
    m_err_resp  = resp;
    m_err_src   = src;
    m_err_valid = 1;
  endfunction

  // ===========================================================================
  // Descriptor scoreboard
  // ===========================================================================

  bit                 d_active;
  logic        [39:0] d_addr;
  desc_words_t        d_words;
  bit                 d_fetched;
  int                 d_rule;
  bit                 d_fetch_err;
  logic        [39:0] d_fetch_err_addr;
  logic        [ 1:0] d_fetch_err_resp;
  bit                 d_abort;
  bit                 d_job_ran;
  bit                 d_data_err;
  logic        [39:0] d_data_err_addr;
  logic        [ 1:0] d_data_err_resp;
  bit                 d_data_err_write;
  bit                 d_cpl_issued;
  bit                 d_flush_due;
  bit                 d_flush_seen;
  bit                 d_win_done;
  bit                 d_dop_done;
  bit                 d_rng_started;
  longint             d_start_cycle;
  int                 jobs_done;
  int                 jobs_ran;
  int                 jobs_flushed;
  int                 jobs_config;
  int                 jobs_aborted;
  int                 jobs_axi;
  int                 rule_hits        [Rules+1];
  logic        [31:0] last_cpl         [8];
  bit                 d_large;
  bit                 d_ang;
  bit                 d_cm;
  int                 jobs_ang;
  int                 jobs_cm;
  int                 jobs_dar;
  int                 ang_starts;
  longint             job_start_cycle;
  int                 aborts_in_dar;

  function automatic int expected_code();
    if (d_fetch_err || d_data_err) return 3;
    if (d_rule != 0) return 2;
    if (d_abort) return 4;
    return 1;
  endfunction

  // Abort write in its access cycle, judged against the state of that cycle
  function automatic void note_abort();
    if (d_active && !d_cpl_issued && !cpl_cmd_valid && !flush) begin
      d_abort = 1;
      if (d_job_ran || job_start) d_flush_due = 1;
    end
  endfunction

  // ===========================================================================
  // APB driver
  // ===========================================================================

  bit apb_busy;

  // Called at a falling edge plus a step, drives the access and returns
  // with the bus idle at the next falling edge plus a step.
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    #0.1;
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
    end
    rdata = prdata;
    err   = pslverr;
    if (write) apply_write(addr, data);
    @(negedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // Model side effects of a write, in its access cycle
  function automatic void apply_write(logic [11:0] addr, logic [31:0] data);
    bit locked = m_enable || d_active;
    unique case (addr)
      RegCtrl: begin
        if (data[1] && u_dut.state_q inside {u_dut.StDarCmd, u_dut.StDarData}) aborts_in_dar++;
        if (data[1]) note_abort();
        m_enable = data[0];
      end
      RegRingBaseLo: if (!locked) m_ring_base[31:7] = data[31:7];
      RegRingBaseHi: if (!locked) m_ring_base[39:32] = data[7:0];
      RegRingSize: begin
        if (!locked && data >= 2 && data <= 4096) begin
          m_ring_size = int'(data);
          m_prod      = 0;
          m_cons      = 0;
        end
      end
      RegProdIdx: begin
        if (data < 32'(m_ring_size)) m_prod = int'(data);
        else m_irq_status[IrqProdErr] = 1'b1;
      end
      RegIrqStatus:  m_irq_status &= ~data[4:0];
      RegIrqEnable:  m_irq_enable = data[4:0];
      RegDescSize:   if (!locked && (data == 128 || data == 256)) m_desc_large = (data == 256);
      default:       ;
    endcase
  endfunction

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    bit          err;
    wait (!apb_busy);
    apb_busy = 1;
    @(negedge clk);
    #0.1;
    apb_access(1, addr, data, unused_rdata, err);
    apb_busy = 0;
    check(!err, $sformatf("write to 0x%03h flagged an error", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    wait (!apb_busy);
    apb_busy = 1;
    @(negedge clk);
    #0.1;
    apb_access(0, addr, '0, data, err);
    apb_busy = 0;
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value, input string name);
    logic [31:0] data;
    bit          err;
    apb_read(addr, data, err);
    check(!err && data == value, $sformatf(
          "%s read 0x%08h, expected 0x%08h%s", name, data, value, err ? " (error)" : ""));
  endtask

  // ===========================================================================
  // Bus and unit models
  // ===========================================================================

  // Descriptor fetch. f_cmds counts the commands of the descriptor, f_beat
  // its beats across both, and f_end is the beat after the command's last.
  int          f_state;
  int          f_delay;
  int          f_beat;
  int          f_end;
  int          f_first;
  int          f_cmds;
  bit          f_dar_due;
  bit          f_inject;
  int          f_fail_beat;
  int          f_pulse_delay;
  bit          f_pulse_armed;
  logic [39:0] f_addr;

  // Completion write
  int          c_state;
  int          c_beat;
  int          c_delay;
  logic [31:0] c_words       [8];

  // Units
  bit          u_doppler;
  bit          u_range;
  int          u_win_timer;
  int          u_dop_timer;
  int          u_rng_timer;
  int          u_wr_timer;
  int          u_hold_timer;
  int          u_flush_timer;
  bit          u_in_dop;
  bit          u_in_rng;
  bit          u_busy;
  int          u_err_timer;
  bit          u_in_ang;
  int          u_ang_timer;
  int          k_ang_lo;
  int          k_ang_hi;
  bit          k_quiet;

  // Directed fetch timing: fixed latency, every beat at once, and the beat
  // of the DAR command with an error when k_dar_err
  bit          k_fixed;
  int          k_latency;
  int          k_dar_latency;
  bit          k_dar_err;
  bit          k_run_err;

  function automatic void models_reset();
    desc_cmd_ready  = 0;
    desc_rsv_valid  = 0;
    desc_rsv        = '0;
    desc_data_valid = 0;
    desc_data       = '0;
    cpl_cmd_ready   = 0;
    cpl_beat_ready  = 0;
    cpl_ack_valid   = 0;
    cpl_ack_err     = 0;
    rd_err_valid    = 0;
    rd_err          = '0;
    wr_err_valid    = 0;
    wr_err          = '0;
    win_done        = 0;
    dop_done        = 0;
    rng_done        = 0;
    units_idle      = 1;
    rd_idle         = 1;
    wr_idle         = 1;
    fft_sat         = '0;
    nci_sat         = '0;
    rec_count       = '0;
    dropped         = '0;
    overflow        = 0;
    fft_in_fire     = 0;
    dcfar_stall     = 0;
    f_state         = 0;
    f_cmds          = 0;
    f_dar_due       = 0;
    f_pulse_armed   = 0;
    c_state         = 0;
    u_in_dop        = 0;
    u_in_rng        = 0;
    u_busy          = 0;
    u_win_timer     = -1;
    u_dop_timer     = -1;
    u_rng_timer     = -1;
    u_wr_timer      = 0;
    u_hold_timer    = 0;
    u_flush_timer   = -1;
    u_err_timer     = -1;
    u_in_ang        = 0;
    u_ang_timer     = -1;
    ang_busy        = 0;
    ang_sat         = '0;
    d_active        = 0;
  endfunction

  function automatic void fetch_model();
    desc_cmd_ready  = k_fixed || chance(70);
    desc_data_valid = 0;
    rd_err_valid    = 0;

    // A pending error report goes out after its delay
    if (f_pulse_armed) begin
      if (f_pulse_delay == 0) begin
        rd_err_valid     = 1;
        rd_err.addr      = f_addr + 40'(16 * int'(f_fail_beat - f_first));
        rd_err.resp      = chance(50) ? RESP_SLVERR : RESP_DECERR;
        rd_err.client    = 3'(RdDesc);
        f_pulse_armed    = 0;
        if (!d_fetch_err) begin
          d_fetch_err      = 1;
          d_fetch_err_addr = rd_err.addr;
          d_fetch_err_resp = rd_err.resp;
          model_error(rd_err.addr, rd_err.resp, 0);
        end
      end else begin
        f_pulse_delay--;
      end
    end

    unique case (f_state)
      0: begin
        if (desc_cmd_valid && desc_cmd_ready) begin
          f_addr = desc_cmd.addr;
          check(desc_cmd.runs1 == 1 && desc_cmd.runs2 == 1 && !desc_cmd.gather,
                "fetch command shape");
          if (f_cmds == 0) begin
            check(desc_cmd.addr == d_addr, $sformatf(
                  "fetch address 0x%010h, expected 0x%010h", desc_cmd.addr, d_addr));
            check(32'(desc_cmd.run_elems) == (d_large ? RunWords : CfgWords),
                  $sformatf("fetch of %0d elements", desc_cmd.run_elems));
            f_beat      = 0;
            f_end       = d_large ? FetchBeats : CfgWords / 4;
            f_inject    = k_run_err || (!k_quiet && chance(8));
            for (int i = 0; i < DescWords; i++) begin
              d_words[i] = (i < CfgWords || (d_large && i < RunWords)) ? mem_read(
                  f_addr + 40'(4 * i)) : 32'h0;
            end
          end else begin
            check(f_dar_due, "fetch command after the descriptor was fetched");
            check(desc_cmd.addr == d_addr + 40'(DarOffset), $sformatf(
                  "DAR fetch address 0x%010h, expected 0x%010h", desc_cmd.addr,
                  d_addr + 40'(DarOffset)));
            check(desc_cmd.run_elems == 4, $sformatf(
                  "DAR fetch of %0d elements", desc_cmd.run_elems));
            f_end       = FetchBeats + 1;
            f_inject    = k_dar_err || (!k_quiet && chance(8));
            f_dar_due   = 0;
            for (int i = DarWord; i < DescWords; i++) begin
              d_words[i] = mem_read(d_addr + 40'(4 * i));
            end
          end
          f_cmds++;
          f_first     = f_beat;
          f_fail_beat = urand(f_beat, f_end - 1);
          f_delay     = k_fixed ? ((f_cmds > 1) ? k_dar_latency : k_latency) : urand(0, 6);
          f_state     = 1;
        end
      end
      1: begin
        if (f_delay == 0) begin
          desc_rsv_valid = 1;
          desc_rsv.elems = 7'(4 * (f_end - f_beat));
          f_state        = 2;
        end else begin
          f_delay--;
        end
      end
      2: begin
        if (desc_rsv_ready) begin
          f_state = 3;
          if (f_inject) begin
            f_pulse_armed = 1;
            f_pulse_delay = k_fixed ? 0 : urand(0, 15);
          end
        end
      end
      3: begin
        desc_rsv_valid = 0;
        if (k_fixed || chance(70)) begin
          desc_data_valid = 1;
          desc_data.data = {
            d_words[4*f_beat+3], d_words[4*f_beat+2], d_words[4*f_beat+1], d_words[4*f_beat]
          };
          desc_data.mask = 4'hF;
          desc_data.last = (f_beat == f_end - 1);
          desc_data.err = f_inject && (f_beat >= f_fail_beat);
          f_beat++;
          if (f_beat == f_end) begin
            f_state = 0;

            // The beat at 0xB0 follows an intact first run of a 256-byte
            // descriptor with DAR_EN
            if (f_cmds == 1 && d_large && d_words[0][DarEnBit] && !f_inject) begin
              f_dar_due = 1;
            end else begin
              d_fetched = 1;
              d_rule    = (f_inject || d_fetch_err) ? 0 : ref_rule(d_words, d_large);
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void cpl_model();
    int code;
    cpl_cmd_ready  = chance(70);
    cpl_beat_ready = chance(70);
    cpl_ack_valid  = 0;
    cpl_ack_err    = 0;
    wr_err_valid   = 0;

    unique case (c_state)
      0: begin
        if (cpl_cmd_valid && cpl_cmd_ready) begin
          check(cpl_cmd.addr == d_addr + 40'h60 && cpl_cmd.beats == 2, "completion command");
          c_state = 1;
          c_beat  = 0;
        end
      end
      1: begin
        if (cpl_beat_valid && cpl_beat_ready) begin
          check(cpl_beat.strb == '1 && cpl_beat.last == (c_beat == 1), "completion beat shape");
          for (int i = 0; i < 4; i++) c_words[4*c_beat+i] = cpl_beat.data[32*i+:32];
          c_beat++;
          if (c_beat == 2) begin
            c_state = 2;
            c_delay = urand(0, 20);
            check_completion();
            last_cpl = c_words;
          end
        end
      end
      2: begin
        if (c_delay == 0) begin
          cpl_ack_valid = 1;
          if (!k_quiet && chance(6)) begin
            cpl_ack_err   = 1;
            wr_err_valid  = 1;
            wr_err.addr   = d_addr + 40'h60;
            wr_err.resp   = chance(50) ? RESP_SLVERR : RESP_DECERR;
            wr_err.client = 3'(WrCpl);
            model_error(wr_err.addr, wr_err.resp, 3);
          end
          code = expected_code();
          if (!d_fetch_err && d_words[0][2]) m_irq_status[IrqDone] = 1'b1;
          if (code != 1) m_irq_status[IrqJobErr] = 1'b1;
          if (d_fetch_err) m_irq_status[IrqFetchErr] = 1'b1;
          if (cpl_ack_err) m_irq_status[IrqCplErr] = 1'b1;
          m_cons = (m_cons + 1) % m_ring_size;
          m_job_count++;
          m_perf_job = int'(cycle - d_start_cycle + 1);
          jobs_done++;
          if (d_job_ran) jobs_ran++;
          if (d_flush_seen) jobs_flushed++;
          if (code == 2) jobs_config++;
          if (code == 2) rule_hits[d_rule]++;
          if (d_job_ran && d_ang) jobs_ang++;
          if (d_job_ran && d_cm) jobs_cm++;
          if (code == 3) jobs_axi++;
          if (code == 4) jobs_aborted++;
          d_active = 0;
          c_state  = 0;
        end else begin
          c_delay--;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void check_completion();
    int          code = expected_code();
    bit          ran = d_job_ran;
    logic [39:0] err_addr = d_fetch_err ? d_fetch_err_addr : d_data_err_addr;
    logic [ 1:0] err_resp = d_fetch_err ? d_fetch_err_resp : d_data_err_resp;
    logic [31:0] expect_words                                                [8];
    expect_words[0] = 32'h8000_0000 | 32'(code) | (32'(ran && overflow) << 8)
                    | ((code == 2) ? 32'(d_rule) << 16 : 32'h0);
    expect_words[1] = ran ? 32'(rec_count) : 32'h0;
    expect_words[2] = ran ? dropped : 32'h0;
    expect_words[3] = ran ? fft_sat : 32'h0;
    expect_words[4] = ran ? nci_sat : 32'h0;
    expect_words[5] = (code == 3) ? err_addr[31:0] : 32'h0;
    expect_words[6] = (code == 3) ? (32'(err_addr[39:32]) | (32'(d_data_err_write && !d_fetch_err) << 8)
                                     | (32'(err_resp) << 9)) : 32'h0;
    expect_words[7] = (ran && d_ang) ? ang_sat : 32'h0;
    for (int i = 0; i < 8; i++) begin
      check(c_words[i] == expect_words[i], $sformatf(
            "completion word %0d is 0x%08h, expected 0x%08h (code %0d rule %0d)",
            i,
            c_words[i],
            expect_words[i],
            code,
            d_rule
            ));
    end
  endfunction

  function automatic void unit_model();
    win_done    = 0;
    dop_done    = 0;
    rng_done    = 0;
    fft_in_fire = 0;
    dcfar_stall = 0;

    // Job control pulses
    if (job_start) begin
      check(d_fetched && !d_fetch_err && d_rule == 0 && !d_abort,
            "job_start for a descriptor that must not run");
      check(
        cfg.pass == pass_e'(d_words[0][1:0]) && cfg.fft_log2 == d_words[0][11:8]
            && cfg.channels == d_words[1][8:0] && cfg.range_start == d_words[2][9:0]
            && cfg.rec_limit == d_words[4][19:0] && cfg.dcfar.ref_cells == d_words[5][6:0]
            && cfg.rcfar.edge_rank == d_words[9][30:24]
            && cfg.cube_base == {d_words[10][7:0], d_words[12]}
            && cfg.win_base == {d_words[11][15:8], d_words[23]},
        "shadow configuration");
      check(
        cfg.ang_en == d_words[0][24] && cfg.a_log2 == d_words[AngWord][2:0]
            && cfg.rows == d_words[AngWord][8:4] && cfg.e_log2 == d_words[AngWord][14:12]
            && cfg.az_scale == d_words[AngWord][22:16] && cfg.el_scale == d_words[AngWord][28:24]
            && cfg.tbl_base == {d_words[AngWord+2][7:0], d_words[AngWord+1]},
        "shadow angle configuration");
      check(
        cfg.cm_en == d_words[0][25] && cfg.cm_init == (d_words[0][25] && d_words[0][26])
            && cfg.cm_wlog2 == d_words[CmWord][3:0] && cfg.cm_comb == d_words[CmWord][9:8]
            && cfg.cm_scale.mant == d_words[CmWord+1][15:0]
            && cfg.cm_scale.expo == d_words[CmWord+1][20:16]
            && cfg.cm_in_base == {d_words[CmWord+4][7:0], d_words[CmWord+2]}
            && cfg.cm_out_base == {d_words[CmWord+4][15:8], d_words[CmWord+3]}
            && cfg.cm_row_stride == d_words[CmWord+5],
        "shadow clutter-map configuration");
      check(
        cfg.dar_en == d_words[0][DarEnBit] && cfg.dar_folds == d_words[DarWord][2:0]
            && cfg.dar_log2d == d_words[DarWord][11:8]
            && cfg.dar_ratio == d_words[DarWord+1][19:0]
            && cfg.dar_pm_base == {d_words[DarWord][23:16], d_words[DarWord+2]}
            && cfg.dar_row_stride == d_words[DarWord+3],
        "shadow ambiguity-resolution configuration");
      if (d_words[0][DarEnBit]) jobs_dar++;
      job_start_cycle = cycle;
      d_job_ran   = 1;
      d_ang       = d_words[0][24];
      d_cm        = d_words[0][25];
      u_doppler   = d_words[0][0];
      u_range     = d_words[0][1];
      fft_sat     = $urandom;
      nci_sat     = $urandom;
      rec_count   = 20'($urandom);
      dropped     = $urandom;
      overflow    = chance(50);
      ang_sat     = $urandom;
      u_err_timer = (!k_quiet && chance(20)) ? urand(0, 600) : -1;
    end
    if (win_start) begin
      check(d_job_ran && u_doppler && !d_flush_due, "window load started out of order");
      u_win_timer = urand(1, 40);
    end
    if (dop_start) begin
      check(d_win_done && !range_pass, "Doppler pass started out of order");
      u_dop_timer    = urand(5, 300);
      u_in_dop       = 1;
      m_perf_samples = 0;
      m_perf_span    = 0;
      m_perf_stall   = 0;
      m_first_fire   = -1;
    end
    if (rng_start) begin
      check(d_job_ran && u_range && (!u_doppler || d_dop_done) && range_pass,
            "range pass started out of order");
      check(!u_doppler || (rd_idle && wr_idle), "range pass started before the Doppler writes");
      check(!u_doppler || units_idle, "range pass started while a unit held Doppler-pass work");
      u_rng_timer   = urand(5, 300);
      u_in_rng      = 1;
      d_rng_started = 1;
    end
    check(range_pass == (d_rng_started && d_active && !d_cpl_issued), "range_pass level");

    // The angle unit starts with the range pass of an ANG_EN job and holds
    // the loan until it is idle. CM_EN jobs hold the loan for the range pass.
    check(ang_start == (rng_start && d_ang), "ang_start pulse");
    check(loan == ((d_ang || d_cm) && d_rng_started && d_active && !d_cpl_issued), "loan level");
    if (ang_start) begin
      u_in_ang    = 1;
      u_ang_timer = urand(k_ang_lo, k_ang_hi);
      ang_starts++;
    end

    // Flush
    if (flush) begin
      check(d_flush_due, "flush without abort or data error");
      if (!d_flush_seen) begin
        u_flush_timer = urand(0, 40);
        u_win_timer   = -1;
        u_dop_timer   = -1;
        u_rng_timer   = -1;
      end
      d_flush_seen = 1;
    end else begin
      check(!d_flush_due || d_flush_seen || d_cpl_issued, "abort or data error did not flush");
    end

    // Passes
    if (u_win_timer == 0 && !d_flush_seen) begin
      win_done   = 1;
      d_win_done = 1;
    end
    if (u_in_dop) begin
      if (u_dop_timer == 0 && !d_flush_seen) begin
        dop_done     = 1;
        d_dop_done   = 1;
        u_in_dop     = 0;
        u_wr_timer   = urand(0, 60);
        u_hold_timer = chance(50) ? urand(1, 80) : 0;
      end else if (!dop_start) begin
        fft_in_fire = chance(60);
        dcfar_stall = chance(10);
      end
    end
    if (u_in_rng && u_rng_timer == 0 && !d_flush_seen) begin
      rng_done     = 1;
      u_in_rng     = 0;
      u_wr_timer   = urand(0, 60);
      u_hold_timer = chance(50) ? urand(1, 80) : 0;
    end
    if (u_in_ang && u_ang_timer == 0 && !d_flush_seen) u_in_ang = 0;
    if (u_win_timer >= 0) u_win_timer--;
    if (u_dop_timer >= 0) u_dop_timer--;
    if (u_rng_timer >= 0) u_rng_timer--;
    if (u_ang_timer >= 0) u_ang_timer--;

    if (d_flush_seen) begin
      if (u_flush_timer == 0) begin
        u_in_dop     = 0;
        u_in_rng     = 0;
        u_in_ang     = 0;
        u_wr_timer   = 0;
        u_hold_timer = 0;
      end
      if (u_flush_timer >= 0) u_flush_timer--;
    end

    if (fft_in_fire) begin
      m_perf_samples += 2;
      if (m_first_fire < 0) m_first_fire = cycle;
      m_perf_span = int'(cycle - m_first_fire + 1);
    end
    if (dcfar_stall) m_perf_stall++;

    rd_idle = !u_in_dop && !u_in_rng;
    if (u_wr_timer > 0) u_wr_timer--;

    // A client that still holds its last command hands it to eu_wr when the
    // hold ends, so eu_wr can be idle during the hold
    if (u_hold_timer > 0) begin
      u_hold_timer--;
      if (u_hold_timer == 0 && !d_flush_seen) u_wr_timer = urand(1, 30);
    end
    wr_idle    = !u_in_dop && !u_in_rng && (u_wr_timer == 0);
    u_busy     = u_in_dop || u_in_rng || u_in_ang || (u_hold_timer > 0)
              || (d_flush_seen && u_flush_timer >= 0);
    units_idle = rd_idle && wr_idle && !u_busy;
    ang_busy   = u_in_ang;

    // Data errors while the job runs
    if (d_job_ran && !d_cpl_issued && !cpl_cmd_valid && u_err_timer == 0) begin
      bit both = chance(10);
      bit write = chance(50);
      if (both || !write) begin
        rd_err_valid  = 1;
        rd_err.addr   = 40'({$urandom, $urandom}) & 40'hFF_FFFF_FFF0;
        rd_err.resp   = chance(50) ? RESP_SLVERR : RESP_DECERR;
        rd_err.client = 3'(urand(RdWindow, RdGather));
      end
      if (both || write) begin
        wr_err_valid  = 1;
        wr_err.addr   = 40'({$urandom, $urandom}) & 40'hFF_FFFF_FFF0;
        wr_err.resp   = chance(50) ? RESP_SLVERR : RESP_DECERR;
        wr_err.client = 3'(urand(WrDc, WrDet));
      end
      if (!d_data_err) begin
        d_data_err       = 1;
        d_data_err_addr  = rd_err_valid ? rd_err.addr : wr_err.addr;
        d_data_err_resp  = rd_err_valid ? rd_err.resp : wr_err.resp;
        d_data_err_write = !rd_err_valid;
      end
      if (rd_err_valid) model_error(rd_err.addr, rd_err.resp, 1);
      if (wr_err_valid) model_error(wr_err.addr, wr_err.resp, 2);
      d_flush_due = 1;
      u_err_timer = chance(30) ? urand(1, 30) : -1;
    end else if (u_err_timer > 0) begin
      u_err_timer--;
    end
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  bit units_idle_prev;
  bit ang_busy_prev;
  bit fetch_ok_prev;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      models_reset();
    end else begin
      check(irq == |(m_irq_status & m_irq_enable), "irq_o level");

      // A descriptor starts at the first cycle of its fetch command
      if (desc_cmd_valid && !d_active) begin
        check(fetch_ok_prev, "fetch without a pending descriptor");
        d_active         = 1;
        d_large          = m_desc_large;
        d_addr           = m_ring_base + 40'((m_desc_large ? 256 : 128) * m_cons);
        d_fetched        = 0;
        d_rule           = 0;
        d_fetch_err      = 0;
        d_abort          = 0;
        d_job_ran        = 0;
        d_data_err       = 0;
        d_data_err_write = 0;
        d_cpl_issued     = 0;
        d_flush_due      = 0;
        d_flush_seen     = 0;
        d_win_done       = 0;
        d_dop_done       = 0;
        d_rng_started    = 0;
        d_ang            = 0;
        d_cm             = 0;
        d_start_cycle    = cycle;
        f_cmds           = 0;
        f_dar_due        = 0;
      end
      if (cpl_cmd_valid && !d_cpl_issued) begin
        check(d_fetched && (!(d_flush_seen || d_job_ran) || units_idle_prev),
              "completion before the fetch ended or before the units were idle");
        check(!ang_busy_prev, "completion before the angle unit was idle");
        d_cpl_issued = 1;
      end

      fetch_model();
      cpl_model();
      unit_model();

      units_idle_prev = units_idle;
      ang_busy_prev   = ang_busy;
      fetch_ok_prev   = m_enable && m_prod != m_cons;
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(int cycles_low);
    @(negedge clk);
    #0.1;
    rst_n = 1'b0;
    model_reset();
    wait_cycles(cycles_low);
    #0.1;

    // An access in the first cycle after reset is served
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    @(negedge clk);
    #0.1;
    penable = 1'b1;
    check(pready && !pslverr && prdata == IdValue, "ID read in the first cycle after reset");
    @(negedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_registers();
    apb_expect(RegCtrl, 32'(m_enable), "CTRL");
    apb_expect(RegRingBaseLo, m_ring_base[31:0], "RING_BASE_LO");
    apb_expect(RegRingBaseHi, 32'(m_ring_base[39:32]), "RING_BASE_HI");
    apb_expect(RegRingSize, 32'(m_ring_size), "RING_SIZE");
    apb_expect(RegProdIdx, 32'(m_prod), "PROD_IDX");
    apb_expect(RegConsIdx, 32'(m_cons), "CONS_IDX");
    apb_expect(RegIrqStatus, 32'(m_irq_status), "IRQ_STATUS");
    apb_expect(RegIrqEnable, 32'(m_irq_enable), "IRQ_ENABLE");
    apb_expect(RegErrAddrLo, m_err_addr[31:0], "ERR_ADDR_LO");
    apb_expect(RegErrAddrHi, 32'(m_err_addr[39:32]), "ERR_ADDR_HI");
    apb_expect(RegErrInfo, 32'(m_err_resp) | (32'(m_err_src) << 4) | (32'(m_err_valid) << 8),
               "ERR_INFO");
    apb_expect(RegJobCount, 32'(m_job_count), "JOB_COUNT");
    apb_expect(RegPerfSamp, 32'(m_perf_samples), "PERF_SAMPLES");
    apb_expect(RegPerfSpan, 32'(m_perf_span), "PERF_SPAN");
    apb_expect(RegPerfStall, 32'(m_perf_stall), "PERF_STALL");
    apb_expect(RegPerfJob, 32'(m_perf_job), "PERF_JOB");
    apb_expect(RegDescSize, m_desc_large ? 32'd256 : 32'd128, "DESC_SIZE");
  endtask

  task automatic register_tests();
    logic [11:0] unmapped[7] = '{12'h03E, 12'h050, 12'h0FC, 12'h001, 12'h00A, 12'h800, 12'hFFC};
    logic [31:0] data;
    bit          err;

    apb_expect(RegId, IdValue, "ID");
    apb_expect(RegVersion, VersionValue, "VERSION");
    apb_expect(RegStatus, 32'h0, "STATUS");
    check_registers();

    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, err);
      check(err && data == 0, $sformatf("unmapped read of 0x%03h", unmapped[i]));
      wait (!apb_busy);
      apb_busy = 1;
      @(negedge clk);
      #0.1;
      apb_access(1, unmapped[i], 32'hFFFF_FFFF, data, err);
      apb_busy = 0;
      check(err, $sformatf("unmapped write of 0x%03h", unmapped[i]));
    end

    // Read-only registers ignore writes
    apb_write(RegId, 32'h0);
    apb_write(RegConsIdx, 32'h5);
    apb_write(RegJobCount, 32'h5);
    apb_write(RegErrInfo, 32'hFFFF);
    apb_write(RegPerfJob, 32'h7);
    apb_expect(RegId, IdValue, "ID after write");

    // Ring registers, with illegal sizes ignored
    apb_write(RegRingBaseLo, 32'hFFFF_FFFF);
    apb_write(RegRingBaseHi, 32'hFFFF_FFFF);
    apb_write(RegRingSize, 32'd1);
    apb_write(RegRingSize, 32'd4097);
    apb_write(RegRingSize, 32'd4096);
    apb_write(RegProdIdx, 32'd4095);
    apb_write(RegProdIdx, 32'd4096);
    apb_write(RegIrqEnable, 32'hFF);
    check_registers();
    check(irq, "PROD_ERR raises the interrupt");
    apb_write(RegIrqStatus, 32'h10);
    apb_write(RegIrqEnable, 32'h0);
    apb_write(RegRingSize, 32'd4096);

    // Locked while enabled
    apb_write(RegCtrl, 32'h1);
    apb_write(RegRingSize, 32'd8);
    apb_write(RegRingBaseLo, 32'h0);
    apb_write(RegCtrl, 32'h0);
    apb_write(RegRingSize, 32'd8);
    check_registers();

    // ABORT while idle does nothing and reads 0
    apb_write(RegCtrl, 32'h2);
    apb_expect(RegCtrl, 32'h0, "CTRL after abort while idle");
    apb_expect(RegStatus, 32'h0, "STATUS after abort while idle");
  endtask

  // DESC_SIZE takes 128 or 256 while neither ENABLE nor BUSY, and leaves the
  // indices alone
  task automatic desc_size_tests();
    logic [31:0] ignored[9] = '{
      32'd0, 32'd64, 32'd129, 32'd255, 32'd257, 32'd384, 32'd512, 32'h0001_0100, 32'h8000_0080
    };

    apb_write(RegRingSize, 32'd8);
    apb_write(RegDescSize, 32'd256);
    apb_expect(RegDescSize, 32'd256, "DESC_SIZE after writing 256");
    foreach (ignored[i]) begin
      apb_write(RegDescSize, ignored[i]);
      apb_expect(RegDescSize, 32'd256, $sformatf("DESC_SIZE after writing 0x%08h", ignored[i]));
    end

    apb_write(RegProdIdx, 32'd5);
    apb_write(RegDescSize, 32'd128);
    apb_expect(RegDescSize, 32'd128, "DESC_SIZE after writing 128");
    apb_expect(RegProdIdx, 32'd5, "PROD_IDX after a DESC_SIZE write");
    apb_expect(RegConsIdx, 32'd0, "CONS_IDX after a DESC_SIZE write");

    // Locked while enabled, with no descriptor pending
    apb_write(RegRingSize, 32'd8);
    apb_write(RegCtrl, 32'h1);
    apb_write(RegDescSize, 32'd256);
    apb_expect(RegDescSize, 32'd128, "DESC_SIZE written while ENABLE");
    apb_write(RegCtrl, 32'h0);
    apb_write(RegDescSize, 32'd256);
    apb_expect(RegDescSize, 32'd256, "DESC_SIZE written after ENABLE cleared");
    check_registers();
  endtask

  // ===========================================================================
  // Directed angle descriptors
  // ===========================================================================

  localparam logic [31:0] AngOk = 32'h0355_4046;  // A = 64, 4 rows, E = 16

  // Both passes legal, then the angle words set
  function automatic desc_words_t legal_desc(logic [1:0] pass, bit ang, logic [31:0] ang_word,
                                             logic [39:0] tbl_base);
    desc_words_t w;
    do w = gen_desc(); while (w[0][1:0] != 2'd3 || ref_rule(w, 1'b1) != 0 || w[0][24]);
    w[0][1:0]       = pass;
    w[0][24]        = ang;
    w[0][25]        = 1'b0;
    w[0][DarEnBit]  = 1'b0;
    w[AngWord]      = ang_word;
    w[AngWord+1]    = tbl_base[31:0];
    w[AngWord+2]    = {$urandom} & 32'hFFFF_FF00 | 32'(tbl_base[39:32]);
    w[AngWord+3]    = $urandom;
    return w;
  endfunction

  int loan_cycles;

  always @(negedge clk) if (rst_n && loan) loan_cycles++;

  task automatic run_directed(desc_words_t w, bit desc256, output logic [31:0] cpl[8]);
    bit ok;
    apb_write(RegCtrl, 32'h0);
    apb_write(RegDescSize, desc256 ? 32'd256 : 32'd128);
    put_desc(m_prod, w);
    apb_write(RegProdIdx, 32'((m_prod + 1) % m_ring_size));
    loan_cycles = 0;
    apb_write(RegCtrl, 32'h1);
    wait_idle(ok);
    check(ok, "directed descriptor did not complete");
    cpl = last_cpl;
  endtask

  task automatic expect_cpl(logic [31:0] cpl[8], int code, int rule, string what);
    check(cpl[0][7:0] == 8'(code) && cpl[0][23:16] == 8'(rule) && cpl[0][31], $sformatf(
          "%s: code %0d rule %0d, expected code %0d rule %0d", what, cpl[0][7:0], cpl[0][23:16],
          code, rule));
  endtask

  typedef struct {
    bit          desc256;
    int          pass;
    logic [31:0] ang_word;
    logic [39:0] tbl_base;
    int          rule;
  } ang_case_t;

  function automatic ang_case_t ang_case(bit desc256, int pass, logic [31:0] ang_word,
                                         logic [39:0] tbl_base, int rule);
    ang_case_t c;
    c.desc256  = desc256;
    c.pass     = pass;
    c.ang_word = ang_word;
    c.tbl_base = tbl_base;
    c.rule     = rule;
    return c;
  endfunction

  task automatic ang_tests();
    ang_case_t   cases[$];
    desc_words_t w;
    logic [31:0] cpl          [8];

    k_quiet  = 1;
    k_ang_lo = 400;
    k_ang_hi = 600;
    setup_ring();

    // Rules 14 to 17 in order, with the limits of rule 16 on both sides
    cases.push_back(ang_case(1, 2, AngOk, 40'hAB_1234_5670, 0));
    cases.push_back(ang_case(1, 3, AngOk, 40'h00_0000_0000, 0));
    cases.push_back(ang_case(0, 2, AngOk, 40'hAB_1234_5670, 14));
    cases.push_back(ang_case(0, 1, 32'h0, 40'h00_0000_0004, 14));
    cases.push_back(ang_case(1, 1, AngOk, 40'hAB_1234_5670, 15));
    cases.push_back(ang_case(1, 1, 32'h0, 40'h00_0000_0004, 15));
    cases.push_back(ang_case(1, 2, 32'h0000_0042, 40'h10, 16));  // A_LOG2 = 2
    cases.push_back(ang_case(1, 2, 32'h0000_0040, 40'h10, 16));  // A_LOG2 = 0
    cases.push_back(ang_case(1, 2, 32'h0000_0003, 40'h10, 16));  // ROWS = 0
    cases.push_back(ang_case(1, 2, 32'h0000_0113, 40'h10, 16));  // ROWS = 17
    cases.push_back(ang_case(1, 2, 32'h0000_5087, 40'h10, 16));  // 8 x 128 cells
    cases.push_back(ang_case(1, 2, 32'h0000_0105, 40'h10, 0));  // 16 x 32 cells, E = 1
    cases.push_back(ang_case(1, 2, 32'h0000_5105, 40'h10, 0));  // 16 x 32 cells, E = 32
    cases.push_back(ang_case(1, 2, 32'h0000_6013, 40'h10, 16));  // E_LOG2 = 6
    cases.push_back(ang_case(1, 2, 32'h0000_2053, 40'h10, 16));  // E = 4 below 5 rows
    cases.push_back(ang_case(1, 2, 32'h0000_3053, 40'h10, 0));  // E = 8 for 5 rows
    cases.push_back(ang_case(1, 3, 32'h1F7F_5017, 40'h10, 0));  // 1 x 128, every scale bit
    cases.push_back(ang_case(1, 2, AngOk, 40'h00_0000_0008, 17));
    cases.push_back(ang_case(1, 2, AngOk, 40'hFF_FFFF_FFF1, 17));
    cases.push_back(ang_case(1, 2, 32'h0000_0042, 40'h00_0000_0004, 16));

    foreach (cases[i]) begin
      w = legal_desc(2'(cases[i].pass), 1'b1, cases[i].ang_word, cases[i].tbl_base);
      run_directed(w, cases[i].desc256, cpl);
      expect_cpl(cpl, (cases[i].rule == 0) ? 1 : 2, cases[i].rule, $sformatf("angle case %0d", i));
      check(cpl[7] == ((cases[i].rule == 0) ? ang_sat : 32'h0), $sformatf(
            "angle case %0d: ANG_SAT 0x%08h", i, cpl[7]));
      check((cases[i].rule == 0) == (loan_cycles >= k_ang_lo), $sformatf(
            "angle case %0d: loan held %0d cycles", i, loan_cycles));
    end

    // Rule 13 comes before rule 14
    w = legal_desc(2, 1'b1, AngOk, 40'h10);
    w[0][5] = 1'b1;
    w[7] = 32'h0043_0208;  // OS, P = 8, G = 2, k = 4
    w[9][30:24] = 7'd0;
    run_directed(w, 1'b0, cpl);
    expect_cpl(cpl, 2, 13, "edge rank before the descriptor size");

    // Without ANG_EN the count reads 0 and nothing is lent
    w = legal_desc(3, 1'b0, AngOk, 40'h10);
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 1, 0, "job without ANG_EN in a 256-byte ring");
    check(cpl[7] == 32'h0 && ang_sat != 32'h0 && loan_cycles == 0, "ANG_SAT or loan without ANG_EN");

    // An abort while the angle unit is busy ends the loan only after the flush
    w = legal_desc(2, 1'b1, AngOk, 40'h10);
    apb_write(RegDescSize, 32'd256);
    put_desc(m_prod, w);
    apb_write(RegProdIdx, 32'((m_prod + 1) % m_ring_size));
    loan_cycles = 0;
    apb_write(RegCtrl, 32'h1);
    while (!loan) wait_cycles(1);
    wait_cycles(20);

    // DESC_SIZE is locked while BUSY with ENABLE cleared
    apb_write(RegCtrl, 32'h0);
    apb_write(RegDescSize, 32'd128);
    apb_expect(RegDescSize, 32'd256, "DESC_SIZE written while BUSY");
    apb_write(RegCtrl, 32'h2);
    begin
      bit ok;
      wait_idle(ok);
      check(ok, "aborted angle descriptor did not complete");
    end
    expect_cpl(last_cpl, 4, 0, "abort with the angle unit busy");
    check(last_cpl[7] == ang_sat, "ANG_SAT of an aborted angle job");

    k_quiet  = 0;
    k_ang_lo = 0;
    k_ang_hi = 400;
  endtask

  // ===========================================================================
  // Directed clutter-map descriptors
  // ===========================================================================

  localparam logic [31:0] CmOk = 32'h0000_0103;  // W = 3, OR

  typedef struct {
    bit          desc256;
    int          pass;
    bit          init;
    logic [31:0] cm_word;
    logic [39:0] in_base;
    logic [39:0] out_base;
    int          stride_over;
    int          rule;
  } cm_case_t;

  function automatic cm_case_t cm_case(bit desc256, int pass, bit init, logic [31:0] cm_word,
                                       logic [39:0] in_base, logic [39:0] out_base,
                                       int stride_over, int rule);
    cm_case_t c;
    c.desc256     = desc256;
    c.pass        = pass;
    c.init        = init;
    c.cm_word     = cm_word;
    c.in_base     = in_base;
    c.out_base    = out_base;
    c.stride_over = stride_over;
    c.rule        = rule;
    return c;
  endfunction

  // A legal job with an even R, so that a stride of exactly 8R is aligned,
  // then the clutter-map words set. The row stride is 8R + stride_over.
  function automatic desc_words_t cm_desc(cm_case_t c);
    desc_words_t w;
    int          range_count;
    do w = legal_desc(2'(c.pass), 1'b0, AngOk, 40'h10); while (w[2][16]);
    range_count  = int'(w[2][26:16]);
    w[0][25]     = 1'b1;
    w[0][26]     = c.init;
    w[CmWord]    = c.cm_word;
    w[CmWord+1]  = $urandom;
    w[CmWord+2]  = c.in_base[31:0];
    w[CmWord+3]  = c.out_base[31:0];
    w[CmWord+4]  = ($urandom & 32'hFFFF_0000) | {16'h0, c.out_base[39:32], c.in_base[39:32]};
    w[CmWord+5]  = 32'(8 * range_count + c.stride_over);
    w[CmWord+6]  = $urandom;
    w[CmWord+7]  = $urandom;
    return w;
  endfunction

  task automatic cm_tests();
    cm_case_t    cases[$];
    desc_words_t w;
    logic [31:0] cpl          [8];

    k_quiet  = 1;
    k_ang_lo = 0;
    k_ang_hi = 0;
    setup_ring();

    // Rules 18 to 22 in order, with the limits of each on both sides
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'hAB_1234_5670, 40'hCD_8765_4320, 0, 0));
    cases.push_back(cm_case(1, 3, 1, 32'h0000_0201, 40'h10, 40'h10, 16, 0));
    cases.push_back(cm_case(1, 2, 0, 32'hFFFF_FC08, 40'hFF_FFFF_FFF0, 40'h0, 4096, 0));
    cases.push_back(cm_case(0, 2, 0, CmOk, 40'h10, 40'h20, 0, 18));
    cases.push_back(cm_case(0, 1, 1, 32'h0, 40'h4, 40'h8, -16, 18));
    cases.push_back(cm_case(1, 1, 0, CmOk, 40'h10, 40'h20, 0, 19));
    cases.push_back(cm_case(1, 1, 0, 32'h0000_0300, 40'h4, 40'h8, -16, 19));
    cases.push_back(cm_case(1, 2, 0, 32'h0000_0100, 40'h10, 40'h20, 0, 20));  // W = 0
    cases.push_back(cm_case(1, 2, 0, 32'h0000_0009, 40'h10, 40'h20, 0, 20));  // W = 9
    cases.push_back(cm_case(1, 3, 1, 32'h0000_000F, 40'h10, 40'h20, 0, 20));  // W = 15
    cases.push_back(cm_case(1, 2, 0, 32'h0000_0301, 40'h10, 40'h20, 0, 20));  // COMB = 3
    cases.push_back(cm_case(1, 2, 0, 32'h0000_0300, 40'h4, 40'h8, -16, 20));
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'h08, 40'h20, 0, 21));
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'h10, 40'h2F_0000_0004, 0, 21));
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'h10, 40'h20, 8, 21));
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'h10, 40'h20, -8, 21));
    cases.push_back(cm_case(1, 2, 0, CmOk, 40'h10, 40'h20, -16, 22));
    cases.push_back(cm_case(1, 3, 1, CmOk, 40'h10, 40'h10, -16, 22));

    foreach (cases[i]) begin
      w = cm_desc(cases[i]);
      run_directed(w, cases[i].desc256, cpl);
      expect_cpl(cpl, (cases[i].rule == 0) ? 1 : 2, cases[i].rule, $sformatf("clutter-map case %0d", i));
      check((cases[i].rule == 0) == (loan_cycles > 0), $sformatf(
            "clutter-map case %0d: loan held %0d cycles", i, loan_cycles));
    end

    // A row stride of 0, and rule 17 before rule 18
    w = cm_desc(cm_case(1, 2, 0, CmOk, 40'h10, 40'h20, 0, 22));
    w[CmWord+5] = 32'h0;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 2, 22, "row stride of 0");
    w = cm_desc(cm_case(0, 2, 0, 32'h0, 40'h4, 40'h8, -16, 17));
    w[0][24] = 1'b1;
    w[AngWord+1] = 32'h8;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 2, 17, "angle table alignment before the clutter-map rules");

    // Without CM_EN, CM_INIT and the CM words are ignored and nothing is lent
    w = cm_desc(cm_case(1, 3, 1, 32'hFFFF_FFFF, 40'h4, 40'h8, -4000, 0));
    w[0][25] = 1'b0;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 1, 0, "CM_INIT and bad CM words without CM_EN");
    check(loan_cycles == 0, "loan without ANG_EN or CM_EN");

    k_quiet  = 0;
    k_ang_lo = 0;
    k_ang_hi = 400;
  endtask

  // ===========================================================================
  // Directed ambiguity-resolution descriptors
  // ===========================================================================

  typedef struct {
    bit          desc256;
    int          pass;
    int          folds;
    logic [31:0] ratio;
    int          log2d;
    logic [39:0] pm_base;
    logic [31:0] stride;
    int          rule;
  } dar_case_t;

  function automatic dar_case_t dar_case(bit desc256, int pass, int folds, logic [31:0] ratio,
                                         int log2d, logic [39:0] pm_base, logic [31:0] stride,
                                         int rule);
    dar_case_t c;
    c.desc256 = desc256;
    c.pass    = pass;
    c.folds   = folds;
    c.ratio   = ratio;
    c.log2d   = log2d;
    c.pm_base = pm_base;
    c.stride  = stride;
    c.rule    = rule;
    return c;
  endfunction

  // A legal job, then the DAR words set with random reserved bits
  function automatic desc_words_t dar_desc(dar_case_t c);
    desc_words_t w;
    w = legal_desc(2'(c.pass), 1'b0, AngOk, 40'h10);
    w[0][DarEnBit] = 1'b1;
    w[DarWord]     = ($urandom & 32'hFF00_F0F8) | 32'(c.folds) | (32'(c.log2d) << 8)
                   | (32'(c.pm_base[39:32]) << 16);
    w[DarWord+1]   = c.ratio;
    w[DarWord+2]   = c.pm_base[31:0];
    w[DarWord+3]   = c.stride;
    return w;
  endfunction

  // Cycles from the first fetch command to job_start, with fixed timing
  task automatic fetch_cycles(desc_words_t w, bit desc256, output int cycles);
    logic [31:0] cpl[8];
    k_fixed       = 1;
    k_latency     = 40;
    k_dar_latency = 40;
    run_directed(w, desc256, cpl);
    expect_cpl(cpl, 1, 0, "timed fetch");
    cycles  = int'(job_start_cycle - d_start_cycle);
    k_fixed = 0;
  endtask

  task automatic dar_tests();
    dar_case_t   cases[$];
    desc_words_t w;
    logic [31:0] cpl          [8];
    int          cycles_small;
    int          cycles_large;
    int          cycles_dar;
    int          cycles_dar_off;

    k_quiet  = 1;
    k_ang_lo = 0;
    k_ang_hi = 0;
    setup_ring();

    // Rules 23 to 28 in order, each at its limits and one past them
    cases.push_back(dar_case(1, 2, 1, 32'h0000_0001, 5, 40'h00_0000_0000, 32'h0000_0010, 0));
    cases.push_back(dar_case(1, 3, 4, 32'h000F_FFFF, 9, 40'hFF_FFFF_FFF0, 32'hFFFF_FFF0, 0));
    cases.push_back(dar_case(1, 2, 3, 32'h0000_4800, 7, 40'h12_3456_7890, 32'h0000_0400, 0));
    cases.push_back(dar_case(0, 2, 1, 32'h0000_4000, 7, 40'h10, 32'h400, 23));
    cases.push_back(dar_case(0, 1, 0, 32'h0000_0000, 0, 40'h4, 32'h4, 23));
    cases.push_back(dar_case(1, 1, 1, 32'h0000_4000, 7, 40'h10, 32'h400, 24));
    cases.push_back(dar_case(1, 1, 0, 32'h0000_0000, 0, 40'h4, 32'h4, 24));
    cases.push_back(dar_case(1, 2, 0, 32'h0000_4000, 7, 40'h10, 32'h400, 25));
    cases.push_back(dar_case(1, 2, 5, 32'h0000_4000, 7, 40'h10, 32'h400, 25));
    cases.push_back(dar_case(1, 3, 7, 32'h0000_4000, 7, 40'h10, 32'h400, 25));
    cases.push_back(dar_case(1, 2, 0, 32'h0000_0000, 0, 40'h4, 32'h4, 25));
    cases.push_back(dar_case(1, 2, 2, 32'h0000_0000, 7, 40'h10, 32'h400, 26));
    cases.push_back(dar_case(1, 2, 2, 32'h0010_0000, 7, 40'h10, 32'h400, 26));
    cases.push_back(dar_case(1, 3, 2, 32'h8000_0001, 7, 40'h10, 32'h400, 26));
    cases.push_back(dar_case(1, 2, 2, 32'h0010_4000, 7, 40'h10, 32'h400, 26));
    cases.push_back(dar_case(1, 2, 2, 32'h0000_0000, 4, 40'h4, 32'h4, 26));
    cases.push_back(dar_case(1, 2, 4, 32'h0000_8000, 4, 40'h10, 32'h400, 27));
    cases.push_back(dar_case(1, 2, 4, 32'h0000_8000, 10, 40'h10, 32'h400, 27));
    cases.push_back(dar_case(1, 3, 4, 32'h0000_8000, 0, 40'h10, 32'h400, 27));
    cases.push_back(dar_case(1, 2, 4, 32'h0000_8000, 15, 40'h10, 32'h400, 27));
    cases.push_back(dar_case(1, 2, 4, 32'h0000_8000, 4, 40'h4, 32'h4, 27));
    cases.push_back(dar_case(1, 2, 1, 32'h0000_8000, 9, 40'h08, 32'h400, 28));
    cases.push_back(dar_case(1, 2, 1, 32'h0000_8000, 9, 40'hAB_0000_0001, 32'h400, 28));
    cases.push_back(dar_case(1, 2, 1, 32'h0000_8000, 9, 40'h10, 32'h408, 28));
    cases.push_back(dar_case(1, 3, 1, 32'h0000_8000, 9, 40'h10, 32'h1, 28));
    cases.push_back(dar_case(1, 2, 1, 32'h0000_8000, 9, 40'h14, 32'h0000_0004, 28));

    foreach (cases[i]) begin
      w = dar_desc(cases[i]);
      run_directed(w, cases[i].desc256, cpl);
      expect_cpl(cpl, (cases[i].rule == 0) ? 1 : 2, cases[i].rule, $sformatf("DAR case %0d", i));
      check(f_cmds == (cases[i].desc256 ? 2 : 1), $sformatf(
            "DAR case %0d: %0d fetch commands", i, f_cmds));
    end

    // Rule 22 comes before rule 23, and DAR_EN combines with ANG_EN and CM_EN
    w = cm_desc(cm_case(1, 2, 0, CmOk, 40'h10, 40'h20, -16, 22));
    w[0][DarEnBit] = 1'b1;
    w[DarWord] = 32'h0;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 2, 22, "clutter-map stride before the DAR rules");
    w = cm_desc(cm_case(1, 3, 1, CmOk, 40'h10, 40'h20, 0, 0));
    w[0][24] = 1'b1;
    w[0][DarEnBit] = 1'b1;
    w[DarWord] = 32'h0005_0904;
    w[DarWord+1] = 32'h0000_4800;
    w[DarWord+2] = 32'h0000_1000;
    w[DarWord+3] = 32'h0000_0800;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 1, 0, "DAR_EN with ANG_EN and CM_EN");
    check(f_cmds == 2, "DAR_EN with ANG_EN and CM_EN: second fetch");

    // Without DAR_EN the DAR words are neither fetched nor checked
    w = dar_desc(dar_case(1, 1, 0, 32'hFFFF_FFFF, 15, 40'h1, 32'h1, 0));
    w[0][DarEnBit] = 1'b0;
    run_directed(w, 1'b1, cpl);
    expect_cpl(cpl, 1, 0, "bad DAR words without DAR_EN");
    check(f_cmds == 1, "DAR words fetched without DAR_EN");

    // An error on the beat at 0xB0 is a fetch error at its address
    w = dar_desc(dar_case(1, 2, 2, 32'h0000_4800, 7, 40'h10, 32'h400, 0));
    k_dar_err = 1;
    run_directed(w, 1'b1, cpl);
    k_dar_err = 0;
    expect_cpl(cpl, 3, 0, "error on the DAR beat");
    check(cpl[5] == d_addr[31:0] + DarOffset && cpl[6][7:0] == d_addr[39:32] && !cpl[6][8],
          $sformatf("error on the DAR beat: address 0x%02h_%08h", cpl[6][7:0], cpl[5]));
    check(f_cmds == 2, "error on the DAR beat: second fetch");

    // An error on the first run leaves the beat at 0xB0 unread
    k_run_err = 1;
    run_directed(w, 1'b1, cpl);
    k_run_err = 0;
    expect_cpl(cpl, 3, 0, "error on the first run of a DAR descriptor");
    check(f_cmds == 1, "DAR beat read after a failed first run");

    // An abort during the second fetch ends the descriptor without a job:
    // ABORTED when it is legal, CONFIG when it fails a DAR rule
    for (int i = 0; i < 4; i++) begin
      bit bad = (i % 2) == 1;
      bit ok;
      int aborts_before = aborts_in_dar;
      w = dar_desc(dar_case(1, 3, bad ? 5 : 4, 32'h0000_4800, 8, 40'h10, 32'h400, 0));
      k_fixed       = 1;
      k_latency     = 10;
      k_dar_latency = 60 + 40 * i;
      apb_write(RegCtrl, 32'h0);
      apb_write(RegDescSize, 32'd256);
      put_desc(m_prod, w);
      apb_write(RegProdIdx, 32'((m_prod + 1) % m_ring_size));
      apb_write(RegCtrl, 32'h1);
      while (!(u_dut.state_q inside {u_dut.StDarCmd, u_dut.StDarData})) wait_cycles(1);
      if (i >= 2) wait_cycles(20);
      apb_write(RegCtrl, 32'h3);
      wait_idle(ok);
      k_fixed = 0;
      check(ok && aborts_in_dar == aborts_before + 1, $sformatf("abort %0d not during the DAR fetch", i));
      expect_cpl(last_cpl, bad ? 2 : 4, bad ? 25 : 0, $sformatf("abort %0d during the DAR fetch", i));
      check(!d_job_ran, $sformatf("abort %0d during the DAR fetch: job started", i));
    end

    // Fetch cycles: the 1.2 fetch is kept without DAR_EN, and the beat at
    // 0xB0 costs one more command with DAR_EN
    w = dar_desc(dar_case(1, 2, 2, 32'h0000_4800, 7, 40'h10, 32'h400, 0));
    fetch_cycles(w, 1'b1, cycles_dar);
    w[0][DarEnBit] = 1'b0;
    fetch_cycles(w, 1'b1, cycles_dar_off);
    fetch_cycles(w, 1'b0, cycles_small);
    w = legal_desc(3, 1'b0, AngOk, 40'h10);
    fetch_cycles(w, 1'b1, cycles_large);
    $display("fetch to job_start at a latency of %0d: 128-byte %0d, 256-byte %0d and %0d, DAR_EN %0d cycles",
             k_latency, cycles_small, cycles_large, cycles_dar_off, cycles_dar);
    check(cycles_large == cycles_small + 5 && cycles_dar_off == cycles_large,
          "fetch cycles without DAR_EN");
    check(cycles_dar > cycles_large + k_dar_latency, "fetch cycles with DAR_EN");

    k_quiet  = 0;
    k_ang_lo = 0;
    k_ang_hi = 400;
  endtask

  // A descriptor of the ring's size in its slot, with the status words set
  function automatic void put_desc(int slot, desc_words_t w);
    logic [39:0] base = m_ring_base + 40'((m_desc_large ? 256 : 128) * slot);
    for (int i = 0; i < CfgWords; i++) mem[base+40'(4*i)] = w[i];
    for (int i = CfgWords; i < AngWord; i++) mem[base+40'(4*i)] = 32'hDEAD_BEEF;
    if (m_desc_large) begin
      for (int i = AngWord; i < DescWords; i++) mem[base+40'(4*i)] = w[i];
    end
  endfunction

  task automatic setup_ring();
    logic [39:0] base = 40'({$urandom, $urandom}) & 40'hFF_FFFF_FF80;
    int          size = chance(10) ? 4096 : urand(2, 12);
    if (chance(30)) base[39:32] = 8'h0;
    apb_write(RegCtrl, 32'h0);
    apb_write(RegDescSize, chance(50) ? 32'd256 : 32'd128);
    apb_write(RegRingBaseLo, base[31:0]);
    apb_write(RegRingBaseHi, 32'(base[39:32]));
    apb_write(RegRingSize, 32'(size));
    apb_write(RegIrqEnable, 32'(urand(0, 31)));
  endtask

  task automatic wait_idle(output bit ok);
    logic   [31:0] status;
    bit            err;
    longint        start = cycle;
    ok = 0;
    while (cycle - start < longint'(TimeoutCyc)) begin
      apb_read(RegStatus, status, err);
      check(!err && status[31:3] == '0 && (!status[2] || status[0]), "STATUS read");
      if (status[1:0] == 2'b00) begin
        ok = 1;
        return;
      end
    end
    check(0, "ring did not drain");
  endtask

  task automatic run_batch(int index);
    int          count;
    int          free;
    bit          ok;
    bit          do_abort = chance(25);
    bit          do_disable = !do_abort && chance(6);
    bit          do_reset_mid = chance(3);
    logic [31:0] data;
    bit          err;

    free  = m_ring_size - 1 - ((m_prod - m_cons + m_ring_size) % m_ring_size);
    count = urand(1, (free < 4) ? free : 4);
    for (int j = 0; j < count; j++) begin
      int slot = (m_prod + j) % m_ring_size;
      put_desc(slot, gen_desc());
    end
    apb_write(RegProdIdx, 32'((m_prod + count) % m_ring_size));
    apb_write(RegCtrl, 32'h1);

    if (do_reset_mid) begin
      wait_cycles(urand(1, 400));
      do_reset(urand(1, 4));
      setup_ring();
      return;
    end

    fork
      if (do_abort) begin
        repeat (urand(
          1, 3
        )) begin
          wait_cycles(urand(0, 500));
          apb_write(RegCtrl, 32'h3);
        end
      end
      if (do_disable) begin
        logic   [31:0] cons;
        longint        start;
        wait_cycles(urand(0, 100));
        apb_write(RegCtrl, 32'h0);
        start = cycle;
        do apb_read(RegStatus, data, err); while (data[0] && cycle - start < longint'(TimeoutCyc));
        apb_read(RegConsIdx, cons, err);
        wait_cycles(50);
        apb_read(RegStatus, data, err);
        check(
          !err && data[31:3] == '0 && !data[2] && data[1] == (m_prod != m_cons) && !data[0] && 32'(m_cons) == cons,
          "engine kept running after ENABLE was cleared");
        apb_write(RegCtrl, 32'h1);
      end
    join

    wait_idle(ok);
    if (!ok) return;
    check_registers();
    if (m_irq_status != 0 && chance(70)) begin
      apb_write(RegIrqStatus, 32'(m_irq_status));
    end
    if (index % 50 == 49) setup_ring();
  endtask

  initial begin
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    apb_busy = 0;
    psel     = 0;
    penable  = 0;
    pwrite   = 0;
    paddr    = '0;
    pwdata   = '0;
    rst_n    = 0;
    k_quiet  = 0;
    k_ang_lo = 0;
    k_ang_hi = 400;
    k_fixed  = 0;
    k_dar_err = 0;
    k_run_err = 0;
    jobs_dar = 0;
    aborts_in_dar = 0;
    model_reset();
    models_reset();
    wait_cycles(5);
    do_reset(2);

    register_tests();
    desc_size_tests();
    ang_tests();
    cm_tests();
    dar_tests();
    setup_ring();
    for (int i = 0; i < Batches; i++) run_batch(i);

    $display("descriptors %0d: ran %0d, flushed %0d, config %0d, aborted %0d, axi %0d; %0d checks",
             jobs_done, jobs_ran, jobs_flushed, jobs_config, jobs_aborted, jobs_axi, checks);
    $display("angle jobs run %0d, angle starts %0d, clutter-map jobs run %0d, DAR jobs run %0d",
             jobs_ang, ang_starts, jobs_cm, jobs_dar);
    for (int r = 1; r <= Rules; r++) check(rule_hits[r] > 0, $sformatf("rule %0d never failed", r));
    check(
      jobs_done >= MinJobs && jobs_flushed > 20 && jobs_config > 20 && jobs_aborted > 10
          && jobs_axi > 20 && jobs_ang > 20 && jobs_cm > 20 && jobs_dar > 20,
      "too few descriptors of some kind");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
