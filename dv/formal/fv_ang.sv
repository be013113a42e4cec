// =============================================================================
// fv_ang.sv : formal harness of eu_ang
// =============================================================================

module fv_ang
  import eu_pkg::*;
  import eu_fft_pkg::*;
#(
    parameter int unsigned ALog2Max = AngALog2Max,
    parameter int unsigned RowsMax  = AngRowsMax
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input cfg_t                                   cfg_i,
    input logic                                   job_start_i,
    input logic                                   start_i,
    input logic                                   flush_i,
    input logic                                   loan_i,
    input logic                                   tbl_cmd_ready_i,
    input logic                                   tbl_rsv_valid_i,
    input rd_rsv_t                                tbl_rsv_i,
    input logic                                   tbl_data_valid_i,
    input rd_beat_t                               tbl_data_i,
    input logic                                   smp_valid_i,
    input ang_smp_t                               smp_i,
    input logic                                   res_ready_i,
    input logic     [AngBanks-1:0][LoanWordW-1:0] bank_rdata_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == init_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                     tbl_cmd_valid;
  rd_cmd_t                  tbl_cmd;
  logic                     tbl_rsv_ready;
  logic                     smp_ready;
  logic                     res_valid;
  ang_res_t                 res;
  bank_req_t [AngBanks-1:0] bank_req;
  logic      [ SatCntW-1:0] sat_count;
  logic                     busy;

  eu_ang u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .job_start_i     (job_start_i),
      .start_i         (start_i),
      .flush_i         (flush_i),
      .loan_i          (loan_i),
      .tbl_cmd_valid_o (tbl_cmd_valid),
      .tbl_cmd_ready_i (tbl_cmd_ready_i),
      .tbl_cmd_o       (tbl_cmd),
      .tbl_rsv_valid_i (tbl_rsv_valid_i),
      .tbl_rsv_ready_o (tbl_rsv_ready),
      .tbl_rsv_i       (tbl_rsv_i),
      .tbl_data_valid_i(tbl_data_valid_i),
      .tbl_data_i      (tbl_data_i),
      .smp_valid_i     (smp_valid_i),
      .smp_ready_o     (smp_ready),
      .smp_i           (smp_i),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready_i),
      .res_o           (res),
      .bank_req_o      (bank_req),
      .bank_rdata_i    (bank_rdata_i),
      .sat_count_o     (sat_count),
      .busy_o          (busy)
  );

  // ===========================================================================
  // Job
  // ===========================================================================

  // The angle fields are legal and fixed
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      assume (cfg_i == $past(cfg_i));
    end
  end

  always_comb begin
    assume ((32'(cfg_i.a_log2) >= AngALog2Min) && (32'(cfg_i.a_log2) <= ALog2Max));
    assume ((cfg_i.rows != '0) && (32'(cfg_i.rows) <= RowsMax));
    assume ((32'(cfg_i.rows) << cfg_i.a_log2) <= AngGridMax);
    assume (32'(cfg_i.e_log2) <= AngELog2Max);
    assume ((cfg_i.e_log2 == '0) || ((32'd1 << cfg_i.e_log2) >= 32'(cfg_i.rows)));
    assume ((cfg_i.channels != '0) && (32'(cfg_i.channels) <= MaxChan));
  end

  // ===========================================================================
  // Loan
  // ===========================================================================

  // The angle pass starts with the loan, and the loan ends only after the
  // unit has been idle for a cycle
  logic loan_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loan_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      loan_q <= loan_i;
      busy_q <= busy;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!loan_i);
    end
    if (start_i) begin
      assume (loan_i);
    end
    if (loan_q && !loan_i) begin
      assume (!busy && !busy_q);
    end
  end

  // Gathered elements and table reads come only in the range pass, which
  // the loan spans, and eu_rd has drained when it ends
  always_comb begin
    if (!loan_i) begin
      assume (!smp_valid_i && !tbl_rsv_valid_i && !tbl_data_valid_i);
    end
  end

  // ===========================================================================
  // Helper lemma
  // ===========================================================================

  // ang_loan_idle: once the loan has been low for a cycle, the unit is idle
  // unless the angle pass starts. It is proved together with ang_loan and
  // makes that property inductive. Alone, induction can start from an
  // engine still busy after the loan, held there by res_ready_i.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ang_loan_idle : assert (loan_q || !busy || start_i);
    end
  end

  logic unused;
  assign unused = ^{tbl_cmd_valid, tbl_cmd, tbl_rsv_ready, smp_ready, res_valid, res, bank_req,
                    sat_count};

endmodule
