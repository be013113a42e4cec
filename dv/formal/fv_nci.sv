// =============================================================================
// fv_nci.sv : formal harness of the eu_nci bank loan
// =============================================================================

module fv_nci
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input cfg_t                      cfg_i,
    input logic                      job_start_i,
    input logic                      start_i,
    input logic                      flush_i,
    input logic                      in_valid_i,
    input fft_out_t                  in_i,
    input logic                      cfe_ready_i,
    input logic                      dec_valid_i,
    input dop_dec_t                  dec_i,
    input logic                      pm_cmd_ready_i,
    input logic                      pm_beat_ready_i,
    input logic                      pm_ack_valid_i,
    input logic                      pm_ack_err_i,
    input logic                      loan_i,
    input bank_req_t [LoanBanks-1:0] loan_req_i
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

  logic                                    in_ready;
  logic                                    cfe_valid;
  cfe_in_t                                 cfe;
  logic                                    dec_ready;
  logic                                    pm_cmd_valid;
  wr_cmd_t                                 pm_cmd;
  logic                                    pm_beat_valid;
  wr_beat_t                                pm_beat;
  logic                                    done;
  logic     [  SatCntW-1:0]                sat_count;
  logic                                    stall;
  logic                                    busy;
  logic     [LoanBanks-1:0][LoanWordW-1:0] loan_rdata;

  eu_nci u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .job_start_i    (job_start_i),
      .start_i        (start_i),
      .flush_i        (flush_i),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready),
      .in_i           (in_i),
      .cfe_valid_o    (cfe_valid),
      .cfe_ready_i    (cfe_ready_i),
      .cfe_o          (cfe),
      .dec_valid_i    (dec_valid_i),
      .dec_ready_o    (dec_ready),
      .dec_i          (dec_i),
      .pm_cmd_valid_o (pm_cmd_valid),
      .pm_cmd_ready_i (pm_cmd_ready_i),
      .pm_cmd_o       (pm_cmd),
      .pm_beat_valid_o(pm_beat_valid),
      .pm_beat_ready_i(pm_beat_ready_i),
      .pm_beat_o      (pm_beat),
      .pm_ack_valid_i (pm_ack_valid_i),
      .pm_ack_err_i   (pm_ack_err_i),
      .done_o         (done),
      .sat_count_o    (sat_count),
      .stall_o        (stall),
      .busy_o         (busy),
      .loan_i         (loan_i),
      .loan_req_i     (loan_req_i),
      .loan_rdata_o   (loan_rdata)
  );

  // ===========================================================================
  // Loan
  // ===========================================================================

  // The loan starts only with the unit idle, and no Doppler pass starts or
  // feeds it while the loan lasts
  logic loan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loan_q <= 1'b0;
    end else begin
      loan_q <= loan_i;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!loan_i);
    end
    if (loan_i && !loan_q) begin
      assume (!busy);
    end
    if (loan_i) begin
      assume (!start_i && !in_valid_i);
    end
  end

  // ===========================================================================
  // CFAR decisions
  // ===========================================================================

  // The Doppler CFAR answers only lines that the sweep has sent
  always_comb begin
    if (dec_valid_i) begin
      assume (busy);
    end
  end

  logic unused;
  assign unused = ^{in_ready, cfe_valid, cfe, dec_ready, pm_cmd_valid, pm_cmd, pm_beat_valid,
                    pm_beat, done, sat_count, stall, loan_rdata};

endmodule
