// =============================================================================
// eu_ang.sv : angle estimation unit
// =============================================================================

`include "eu_assert.svh"

module eu_ang
  import eu_pkg::*;
  import eu_fft_pkg::*;
  import eu_ang_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic job_start_i,
    input logic start_i,
    input logic flush_i,
    input logic loan_i,

    // Channel-table read client
    output logic     tbl_cmd_valid_o,
    input  logic     tbl_cmd_ready_i,
    output rd_cmd_t  tbl_cmd_o,
    input  logic     tbl_rsv_valid_i,
    output logic     tbl_rsv_ready_o,
    input  rd_rsv_t  tbl_rsv_i,
    input  logic     tbl_data_valid_i,
    input  rd_beat_t tbl_data_i,

    // Gathered elements
    input  logic     smp_valid_i,
    output logic     smp_ready_o,
    input  ang_smp_t smp_i,

    // Results in record order
    output logic     res_valid_o,
    input  logic     res_ready_i,
    output ang_res_t res_o,

    // Lent banks 0 to AngBanks-1
    output bank_req_t [AngBanks-1:0]                bank_req_o,
    input  logic      [AngBanks-1:0][LoanWordW-1:0] bank_rdata_i,

    output logic [SatCntW-1:0] sat_count_o,
    output logic               busy_o
);

  localparam int unsigned InBanks  = TableBanks + GridBanks;
  localparam int unsigned SatStepW = AngSatW + 1;

  // ===========================================================================
  // Input path
  // ===========================================================================

  logic                                      grid_valid;
  logic                                      grid_ready;
  logic                                      grid_sel;
  logic                                      grid_free;
  logic                                      grid_free_sel;
  logic      [    ThetaW-1:0]                in_twiddle_index;
  twiddle_t                                  in_twiddle;
  bank_req_t [   InBanks-1:0]                in_req;
  logic      [TableBanks-1:0][LoanWordW-1:0] table_rdata;
  logic      [   AngSatW-1:0]                in_sat;
  logic                                      in_busy;

  assign table_rdata = bank_rdata_i[BankTable+:TableBanks];

  eu_ang_in u_in (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .channels_i      (cfg_i.channels),
      .fft_log2_i      (cfg_i.fft_log2),
      .a_log2_i        (cfg_i.a_log2),
      .rows_i          (cfg_i.rows),
      .tbl_base_i      (cfg_i.tbl_base),
      .start_i         (start_i),
      .flush_i         (flush_i),
      .loan_i          (loan_i),
      .tbl_cmd_valid_o (tbl_cmd_valid_o),
      .tbl_cmd_ready_i (tbl_cmd_ready_i),
      .tbl_cmd_o       (tbl_cmd_o),
      .tbl_rsv_valid_i (tbl_rsv_valid_i),
      .tbl_rsv_ready_o (tbl_rsv_ready_o),
      .tbl_rsv_i       (tbl_rsv_i),
      .tbl_data_valid_i(tbl_data_valid_i),
      .tbl_data_i      (tbl_data_i),
      .smp_valid_i     (smp_valid_i),
      .smp_ready_o     (smp_ready_o),
      .smp_i           (smp_i),
      .grid_valid_o    (grid_valid),
      .grid_ready_i    (grid_ready),
      .grid_sel_o      (grid_sel),
      .grid_free_i     (grid_free),
      .grid_free_sel_i (grid_free_sel),
      .tw_index_o      (in_twiddle_index),
      .tw_i            (in_twiddle),
      .bank_req_o      (in_req),
      .bank_rdata_i    (table_rdata),
      .sat_o           (in_sat),
      .busy_o          (in_busy)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic      [TwiddleIdxW-1:0] eng_twiddle_index;
  twiddle_t                    eng_twiddle;
  bank_req_t [   AngBanks-1:0] eng_req;
  logic      [    AngSatW-1:0] eng_sat;
  logic                        eng_busy;

  eu_ang_eng u_eng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .loan_i         (loan_i),
      .a_log2_i       (cfg_i.a_log2),
      .rows_i         (cfg_i.rows),
      .e_log2_i       (cfg_i.e_log2),
      .az_scale_i     (cfg_i.az_scale),
      .el_scale_i     (cfg_i.el_scale),
      .grid_valid_i   (grid_valid),
      .grid_ready_o   (grid_ready),
      .grid_sel_i     (grid_sel),
      .grid_free_o    (grid_free),
      .grid_free_sel_o(grid_free_sel),
      .twiddle_index_o(eng_twiddle_index),
      .twiddle_i      (eng_twiddle),
      .bank_req_o     (eng_req),
      .bank_rdata_i   (bank_rdata_i),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i),
      .res_o          (res_o),
      .sat_o          (eng_sat),
      .busy_o         (eng_busy)
  );

  // ===========================================================================
  // Twiddle ROM
  // ===========================================================================

  // The input path rotates while the engine runs butterflies, so each has
  // its own read port.
  eu_ang_twiddle u_twiddle (
      .rot_index_i   (in_twiddle_index),
      .rot_twiddle_o (in_twiddle),
      .bfly_index_i  (eng_twiddle_index),
      .bfly_twiddle_o(eng_twiddle)
  );

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  // The input path owns the table banks and writes the grid pairs it holds,
  // the engine reads the grid pairs it holds and owns the scratch pairs.
  // Both build each request as a one-hot select among their own flops with
  // idle requests all zero, so the grid banks merge the two by OR and stay
  // one select deep.
  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_bank
    if (bank < BankGrid) begin : gen_table
      assign bank_req_o[bank] = in_req[bank];
    end else if (bank < InBanks) begin : gen_grid
      assign bank_req_o[bank] = in_req[bank] | eng_req[bank];
    end else begin : gen_engine
      assign bank_req_o[bank] = eng_req[bank];
    end
  end

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [SatStepW-1:0] sat_step_q;
  logic [ SatCntW-1:0] sat_count_q;
  logic [   SatCntW:0] sat_sum;

  assign sat_sum = {1'b0, sat_count_q} + (SatCntW + 1)'(sat_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_step_q  <= '0;
      sat_count_q <= '0;
    end else if (job_start_i) begin
      sat_step_q  <= '0;
      sat_count_q <= '0;
    end else begin
      sat_step_q  <= SatStepW'(in_sat) + SatStepW'(eng_sat);
      sat_count_q <= sat_sum[SatCntW] ? '1 : sat_sum[SatCntW-1:0];
    end
  end

  // A clip of the last cycle of work is still on its way to the count.
  assign sat_count_o = sat_count_q;
  assign busy_o      = in_busy || eng_busy || (sat_step_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The unit reads only the angle fields and the FFT size of the job.
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // The engine never requests a table bank.
  logic unused_eng_table;
  assign unused_eng_table = ^eng_req[BankTable+:TableBanks];

`ifndef SYNTHESIS

  logic [AngBanks-1:0] in_active;
  logic [AngBanks-1:0] eng_active;
  logic [AngBanks-1:0] any_active;

  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_active
    if (bank < InBanks) begin : gen_shared
      assign in_active[bank] = in_req[bank].req;
    end else begin : gen_engine
      assign in_active[bank] = 1'b0;
    end
    assign eng_active[bank] = eng_req[bank].req;
    assign any_active[bank] = bank_req_o[bank].req;
  end

  `EU_ASSERT(bank_one_user, (in_active & eng_active) == '0)
  `EU_ASSERT(engine_off_table, eng_active[BankTable+:TableBanks] == '0)
  `EU_ASSERT(request_on_loan, any_active != '0 |-> loan_i)
  `EU_ASSERT(no_request_when_idle, !busy_o && !start_i |-> any_active == '0)
  `EU_ASSERT_STABLE_HS(res_stable, res_valid_o, res_ready_i || flush_i, res_o)
  `EU_ASSERT_KNOWN(res_ready_known, res_ready_i)

  for (genvar bank = BankGrid; bank < InBanks; bank++) begin : gen_idle_zero
    `EU_ASSERT(in_idle_zero, !in_req[bank].req |-> in_req[bank] == '0)
    `EU_ASSERT(eng_idle_zero, !eng_req[bank].req |-> eng_req[bank] == '0)
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  localparam int unsigned FlushBound = 8;

  logic [3:0] flush_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_cycles_q <= '0;
    end else if (!flush_i) begin
      flush_cycles_q <= '0;
    end else if (flush_cycles_q != '1) begin
      flush_cycles_q <= flush_cycles_q + 1'b1;
    end
  end

  `EU_ASSERT(idle_after_flush, 32'(flush_cycles_q) >= FlushBound |-> !busy_o)

`endif

endmodule
