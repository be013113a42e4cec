// =============================================================================
// eu_top.sv : Eupen-RSP radar detection block
// =============================================================================

`include "eu_assert.svh"

module eu_top
  import eu_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // APB4 subordinate
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [3:0]          pstrb_i,
  input  logic [2:0]          pprot_i,
  output logic                pready_o,
  output logic [ApbDataW-1:0] prdata_o,
  output logic                pslverr_o,

  // AXI4 manager, write address
  output logic [AxiIdW-1:0]   awid_o,
  output logic [AxiAddrW-1:0] awaddr_o,
  output logic [AxiLenW-1:0]  awlen_o,
  output logic [2:0]          awsize_o,
  output logic [1:0]          awburst_o,
  output logic                awlock_o,
  output logic [3:0]          awcache_o,
  output logic [2:0]          awprot_o,
  output logic [3:0]          awqos_o,
  output logic [3:0]          awregion_o,
  output logic                awvalid_o,
  input  logic                awready_i,

  // AXI4 manager, write data
  output logic [AxiDataW-1:0] wdata_o,
  output logic [AxiStrbW-1:0] wstrb_o,
  output logic                wlast_o,
  output logic                wvalid_o,
  input  logic                wready_i,

  // AXI4 manager, write response
  input  logic [AxiIdW-1:0]   bid_i,
  input  logic [1:0]          bresp_i,
  input  logic                bvalid_i,
  output logic                bready_o,

  // AXI4 manager, read address
  output logic [AxiIdW-1:0]   arid_o,
  output logic [AxiAddrW-1:0] araddr_o,
  output logic [AxiLenW-1:0]  arlen_o,
  output logic [2:0]          arsize_o,
  output logic [1:0]          arburst_o,
  output logic                arlock_o,
  output logic [3:0]          arcache_o,
  output logic [2:0]          arprot_o,
  output logic [3:0]          arqos_o,
  output logic [3:0]          arregion_o,
  output logic                arvalid_o,
  input  logic                arready_i,

  // AXI4 manager, read data
  input  logic [AxiIdW-1:0]   rid_i,
  input  logic [AxiDataW-1:0] rdata_i,
  input  logic [1:0]          rresp_i,
  input  logic                rlast_i,
  input  logic                rvalid_i,
  output logic                rready_o,

  output logic                irq_o
);

  // ===========================================================================
  // Job control
  // ===========================================================================

  cfg_t                  cfg;
  logic                  job_start;
  logic                  win_start;
  logic                  win_done;
  logic                  dop_start;
  logic                  dop_done;
  logic                  rng_start;
  logic                  rng_done;
  logic                  range_pass;
  logic                  flush;
  logic                  units_idle;
  logic                  rd_idle;
  logic                  wr_idle;
  logic [SatCntW-1:0]    fft_sat;
  logic [SatCntW-1:0]    nci_sat;
  logic [RecLimitW-1:0]  rec_count;
  logic [31:0]           dropped;
  logic                  overflow;
  logic                  fft_in_fire;
  logic                  dcfar_stall;

  logic                  ct_busy;
  logic                  fft_busy;
  logic                  nci_busy;
  logic                  cfe_busy;
  logic                  cm_busy;
  logic                  thr_busy;
  logic                  pk_busy;
  logic                  det_busy;
  logic                  dar_busy;

  // ===========================================================================
  // Angle estimation and the lent accumulator banks
  // ===========================================================================

  logic                                     loan;
  logic                                     ang_start;
  logic                                     ang_busy;
  logic      [  SatCntW-1:0]                ang_sat;
  logic                                     smp_valid;
  logic                                     smp_ready;
  ang_smp_t                                 smp;
  logic                                     res_valid;
  logic                                     res_ready;
  ang_res_t                                 res;
  bank_req_t [LoanBanks-1:0]                loan_req;
  logic      [LoanBanks-1:0][LoanWordW-1:0] loan_rdata;

  // ===========================================================================
  // Read engine clients
  // ===========================================================================

  logic     [RdClients-1:0] rd_cmd_valid;
  logic     [RdClients-1:0] rd_cmd_ready;
  rd_cmd_t  [RdClients-1:0] rd_cmd;
  logic     [RdClients-1:0] rd_rsv_valid;
  logic     [RdClients-1:0] rd_rsv_ready;
  rd_rsv_t  [RdClients-1:0] rd_rsv;
  logic     [RdClients-1:0] rd_data_valid;
  rd_beat_t                 rd_data;
  logic                     rd_err_valid;
  axi_err_t                 rd_err;

  // The window client carries the window table in the Doppler pass and the
  // channel table in the range pass
  logic                     win_cmd_valid;
  logic                     win_cmd_ready;
  rd_cmd_t                  win_cmd;
  logic                     win_rsv_valid;
  logic                     win_rsv_ready;
  logic                     win_data_valid;
  logic                     tbl_cmd_valid;
  logic                     tbl_cmd_ready;
  rd_cmd_t                  tbl_cmd;
  logic                     tbl_rsv_valid;
  logic                     tbl_rsv_ready;
  logic                     tbl_data_valid;

  // and, once the channel table is in, the clutter-map read
  logic                     map_grant_q;
  logic                     map_cmd_valid;
  logic                     map_cmd_ready;
  rd_cmd_t                  map_cmd;
  logic                     map_rsv_valid;
  logic                     map_rsv_ready;
  logic                     map_data_valid;

  // ===========================================================================
  // Write engine clients
  // ===========================================================================

  logic     [WrClients-1:0] wr_cmd_valid;
  logic     [WrClients-1:0] wr_cmd_ready;
  wr_cmd_t  [WrClients-1:0] wr_cmd;
  logic     [WrClients-1:0] wr_beat_valid;
  logic     [WrClients-1:0] wr_beat_ready;
  wr_beat_t [WrClients-1:0] wr_beat;
  logic     [WrClients-1:0] wr_ack_valid;
  logic                     wr_ack_err;
  logic                     wr_err_valid;
  axi_err_t                 wr_err;
  logic                     wr_path_idle;

  // The power-map client carries eu_nci's write-out outside the range pass
  // and the clutter-map write in it
  logic                     pm_cmd_valid;
  logic                     pm_cmd_ready;
  wr_cmd_t                  pm_cmd;
  logic                     pm_beat_valid;
  logic                     pm_beat_ready;
  wr_beat_t                 pm_beat;
  logic                     pm_ack_valid;
  logic                     map_wr_cmd_valid;
  logic                     map_wr_cmd_ready;
  wr_cmd_t                  map_wr_cmd;
  logic                     map_wr_beat_valid;
  logic                     map_wr_beat_ready;
  wr_beat_t                 map_wr_beat;
  logic                     map_wr_ack_valid;

  // ===========================================================================
  // Data streams
  // ===========================================================================

  logic     fft_in_valid;
  logic     fft_in_ready;
  fft_in_t  fft_in;
  logic     fft_out_valid;
  logic     fft_out_ready;
  fft_out_t fft_out;

  logic     nci_cfe_valid;
  logic     nci_cfe_ready;
  cfe_in_t  nci_cfe;
  logic     pk_cfe_valid;
  logic     pk_cfe_ready;
  cfe_in_t  pk_cfe;
  logic     cfe_in_valid;
  logic     cfe_in_ready;
  cfe_in_t  cfe_in;
  logic     cfe_out_valid;
  logic     cfe_out_ready;
  cfe_out_t cfe_out;
  logic     thr_in_valid;
  logic     thr_in_ready;
  thr_in_t  thr_in;

  logic     dec_valid;
  logic     dec_ready;
  dop_dec_t dec;
  logic     cand_valid;
  logic     cand_ready;
  cand_t    cand;
  logic     det_valid;
  logic     det_ready;
  det_t     det;

  // ===========================================================================
  // Estimator source, by pass
  // ===========================================================================

  assign cfe_in_valid  = range_pass ? pk_cfe_valid : nci_cfe_valid;
  assign cfe_in        = range_pass ? pk_cfe : nci_cfe;
  assign pk_cfe_ready  = range_pass & cfe_in_ready;
  assign nci_cfe_ready = ~range_pass & cfe_in_ready;

  assign units_idle = rd_idle & wr_idle & ~ct_busy & ~fft_busy & ~nci_busy & ~cfe_busy
                    & ~cm_busy & ~thr_busy & ~pk_busy & ~det_busy & ~ang_busy & ~dar_busy;

  // eu_cm can hold map words that eu_wr has not taken yet. units_idle covers
  // them for the drains, and only eu_job's assertions read this.
  assign wr_path_idle = wr_idle & ~cm_busy;

  // ===========================================================================
  // Window client, by pass
  // ===========================================================================

  // The map read waits for the channel table, whose last beat hands the
  // client over. Without ANG_EN it is eu_cm's from the range pass's second
  // cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_grant_q <= 1'b0;
    end else if (!range_pass || rng_start) begin
      map_grant_q <= 1'b0;
    end else if (!cfg.ang_en || (tbl_data_valid && rd_data.last)) begin
      map_grant_q <= 1'b1;
    end
  end

  always_comb begin
    if (!range_pass) begin
      rd_cmd_valid[RdWindow] = win_cmd_valid;
      rd_cmd[RdWindow]       = win_cmd;
      rd_rsv_ready[RdWindow] = win_rsv_ready;
    end else if (!map_grant_q) begin
      rd_cmd_valid[RdWindow] = tbl_cmd_valid;
      rd_cmd[RdWindow]       = tbl_cmd;
      rd_rsv_ready[RdWindow] = tbl_rsv_ready;
    end else begin
      rd_cmd_valid[RdWindow] = map_cmd_valid;
      rd_cmd[RdWindow]       = map_cmd;
      rd_rsv_ready[RdWindow] = map_rsv_ready;
    end
  end

  assign win_cmd_ready  = ~range_pass & rd_cmd_ready[RdWindow];
  assign win_rsv_valid  = ~range_pass & rd_rsv_valid[RdWindow];
  assign win_data_valid = ~range_pass & rd_data_valid[RdWindow];
  assign tbl_cmd_ready  = range_pass & ~map_grant_q & rd_cmd_ready[RdWindow];
  assign tbl_rsv_valid  = range_pass & ~map_grant_q & rd_rsv_valid[RdWindow];
  assign tbl_data_valid = range_pass & ~map_grant_q & rd_data_valid[RdWindow];
  assign map_cmd_ready  = range_pass & map_grant_q & rd_cmd_ready[RdWindow];
  assign map_rsv_valid  = range_pass & map_grant_q & rd_rsv_valid[RdWindow];
  assign map_data_valid = range_pass & map_grant_q & rd_data_valid[RdWindow];

  `EU_ASSERT(window_load_outside_range, win_cmd_valid |-> !range_pass)
  `EU_ASSERT(table_load_in_range, tbl_cmd_valid |-> range_pass)
  `EU_ASSERT(window_client_idle_at_switch, (range_pass != $past(range_pass)) |-> rd_idle)
  `EU_ASSERT(table_before_map, tbl_cmd_valid |-> !map_grant_q)
  `EU_ASSERT(map_read_after_table, map_cmd_valid |-> range_pass && map_grant_q)
  `EU_ASSERT(map_read_needs_map, map_cmd_valid |-> cfg.cm_en && !cfg.cm_init)
  `EU_ASSERT(table_loaded_at_handover, map_grant_q |-> !tbl_rsv_ready)

  // ===========================================================================
  // Power-map write client, by pass
  // ===========================================================================

  assign wr_cmd_valid[WrPm]  = range_pass ? map_wr_cmd_valid : pm_cmd_valid;
  assign wr_cmd[WrPm]        = range_pass ? map_wr_cmd : pm_cmd;
  assign wr_beat_valid[WrPm] = range_pass ? map_wr_beat_valid : pm_beat_valid;
  assign wr_beat[WrPm]       = range_pass ? map_wr_beat : pm_beat;
  assign pm_cmd_ready        = ~range_pass & wr_cmd_ready[WrPm];
  assign pm_beat_ready       = ~range_pass & wr_beat_ready[WrPm];
  assign pm_ack_valid        = ~range_pass & wr_ack_valid[WrPm];
  assign map_wr_cmd_ready    = range_pass & wr_cmd_ready[WrPm];
  assign map_wr_beat_ready   = range_pass & wr_beat_ready[WrPm];
  assign map_wr_ack_valid    = range_pass & wr_ack_valid[WrPm];

  `EU_ASSERT(pm_write_outside_range, (pm_cmd_valid || pm_beat_valid) |-> !range_pass)
  `EU_ASSERT(map_write_in_range, (map_wr_cmd_valid || map_wr_beat_valid) |-> range_pass)
  `EU_ASSERT(map_write_needs_map, map_wr_cmd_valid |-> cfg.cm_en)
  `EU_ASSERT(write_client_idle_at_switch, (range_pass != $past(range_pass)) |-> wr_idle)

  // ===========================================================================
  // Lent banks: 0 to AngBanks-1 to eu_ang, the snapshot holds to eu_det, the
  // clutter-map queue and writer to eu_cm
  // ===========================================================================

  bank_req_t [ AngBanks-1:0]                ang_bank_req;
  bank_req_t [HoldBanks-1:0]                hold_req;
  logic      [ AngBanks-1:0][LoanWordW-1:0] ang_bank_rdata;
  logic      [HoldBanks-1:0][LoanWordW-1:0] hold_rdata;

  bank_req_t [  CmBanks-1:0]                cm_bank_req;
  logic      [  CmBanks-1:0][LoanWordW-1:0] cm_bank_rdata;
  bank_req_t [CmWrBanks-1:0]                cm_wr_bank_req;
  logic      [CmWrBanks-1:0][LoanWordW-1:0] cm_wr_bank_rdata;

  assign loan_req[BankTable+:AngBanks] = ang_bank_req;
  assign loan_req[BankHold+:HoldBanks] = hold_req;
  assign loan_req[BankCm+:CmBanks]     = cm_bank_req;
  assign loan_req[BankCmWr+:CmWrBanks] = cm_wr_bank_req;
  assign ang_bank_rdata                = loan_rdata[BankTable+:AngBanks];
  assign hold_rdata                    = loan_rdata[BankHold+:HoldBanks];
  assign cm_bank_rdata                 = loan_rdata[BankCm+:CmBanks];
  assign cm_wr_bank_rdata              = loan_rdata[BankCmWr+:CmWrBanks];

  // ===========================================================================
  // Job control, registers and ring
  // ===========================================================================

  eu_job u_job (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .pready_o          (pready_o),
    .prdata_o          (prdata_o),
    .pslverr_o         (pslverr_o),
    .irq_o             (irq_o),
    .desc_cmd_valid_o  (rd_cmd_valid[RdDesc]),
    .desc_cmd_ready_i  (rd_cmd_ready[RdDesc]),
    .desc_cmd_o        (rd_cmd[RdDesc]),
    .desc_rsv_valid_i  (rd_rsv_valid[RdDesc]),
    .desc_rsv_ready_o  (rd_rsv_ready[RdDesc]),
    .desc_rsv_i        (rd_rsv[RdDesc]),
    .desc_data_valid_i (rd_data_valid[RdDesc]),
    .desc_data_i       (rd_data),
    .cpl_cmd_valid_o   (wr_cmd_valid[WrCpl]),
    .cpl_cmd_ready_i   (wr_cmd_ready[WrCpl]),
    .cpl_cmd_o         (wr_cmd[WrCpl]),
    .cpl_beat_valid_o  (wr_beat_valid[WrCpl]),
    .cpl_beat_ready_i  (wr_beat_ready[WrCpl]),
    .cpl_beat_o        (wr_beat[WrCpl]),
    .cpl_ack_valid_i   (wr_ack_valid[WrCpl]),
    .cpl_ack_err_i     (wr_ack_err),
    .rd_err_valid_i    (rd_err_valid),
    .rd_err_i          (rd_err),
    .wr_err_valid_i    (wr_err_valid),
    .wr_err_i          (wr_err),
    .cfg_o             (cfg),
    .job_start_o       (job_start),
    .win_start_o       (win_start),
    .win_done_i        (win_done),
    .dop_start_o       (dop_start),
    .dop_done_i        (dop_done),
    .rng_start_o       (rng_start),
    .rng_done_i        (rng_done),
    .range_pass_o      (range_pass),
    .flush_o           (flush),
    .units_idle_i      (units_idle),
    .rd_idle_i         (rd_idle),
    .wr_idle_i         (wr_path_idle),
    .loan_o            (loan),
    .ang_start_o       (ang_start),
    .ang_busy_i        (ang_busy),
    .fft_sat_i         (fft_sat),
    .nci_sat_i         (nci_sat),
    .ang_sat_i         (ang_sat),
    .rec_count_i       (rec_count),
    .dropped_i         (dropped),
    .overflow_i        (overflow),
    .fft_in_fire_i     (fft_in_fire),
    .dcfar_stall_i     (dcfar_stall)
  );

  // ===========================================================================
  // AXI read engine
  // ===========================================================================

  eu_rd u_rd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
    .arid_o       (arid_o),
    .araddr_o     (araddr_o),
    .arlen_o      (arlen_o),
    .arsize_o     (arsize_o),
    .arburst_o    (arburst_o),
    .arlock_o     (arlock_o),
    .arcache_o    (arcache_o),
    .arprot_o     (arprot_o),
    .arqos_o      (arqos_o),
    .arregion_o   (arregion_o),
    .arvalid_o    (arvalid_o),
    .arready_i    (arready_i),
    .rid_i        (rid_i),
    .rdata_i      (rdata_i),
    .rresp_i      (rresp_i),
    .rlast_i      (rlast_i),
    .rvalid_i     (rvalid_i),
    .rready_o     (rready_o),
    .cmd_valid_i  (rd_cmd_valid),
    .cmd_ready_o  (rd_cmd_ready),
    .cmd_i        (rd_cmd),
    .rsv_valid_o  (rd_rsv_valid),
    .rsv_ready_i  (rd_rsv_ready),
    .rsv_o        (rd_rsv),
    .data_valid_o (rd_data_valid),
    .data_o       (rd_data),
    .err_valid_o  (rd_err_valid),
    .err_o        (rd_err),
    .idle_o       (rd_idle)
  );

  // ===========================================================================
  // AXI write engine
  // ===========================================================================

  eu_wr u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
    .awid_o       (awid_o),
    .awaddr_o     (awaddr_o),
    .awlen_o      (awlen_o),
    .awsize_o     (awsize_o),
    .awburst_o    (awburst_o),
    .awlock_o     (awlock_o),
    .awcache_o    (awcache_o),
    .awprot_o     (awprot_o),
    .awqos_o      (awqos_o),
    .awregion_o   (awregion_o),
    .awvalid_o    (awvalid_o),
    .awready_i    (awready_i),
    .wdata_o      (wdata_o),
    .wstrb_o      (wstrb_o),
    .wlast_o      (wlast_o),
    .wvalid_o     (wvalid_o),
    .wready_i     (wready_i),
    .bid_i        (bid_i),
    .bresp_i      (bresp_i),
    .bvalid_i     (bvalid_i),
    .bready_o     (bready_o),
    .cmd_valid_i  (wr_cmd_valid),
    .cmd_ready_o  (wr_cmd_ready),
    .cmd_i        (wr_cmd),
    .beat_valid_i (wr_beat_valid),
    .beat_ready_o (wr_beat_ready),
    .beat_i       (wr_beat),
    .ack_valid_o  (wr_ack_valid),
    .ack_err_o    (wr_ack_err),
    .err_valid_o  (wr_err_valid),
    .err_o        (wr_err),
    .idle_o       (wr_idle)
  );

  // ===========================================================================
  // Corner turn
  // ===========================================================================

  eu_ct u_ct (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg),
    .start_i      (dop_start),
    .flush_i      (flush),
    .cmd_valid_o  (rd_cmd_valid[RdTile]),
    .cmd_ready_i  (rd_cmd_ready[RdTile]),
    .cmd_o        (rd_cmd[RdTile]),
    .rsv_valid_i  (rd_rsv_valid[RdTile]),
    .rsv_ready_o  (rd_rsv_ready[RdTile]),
    .rsv_i        (rd_rsv[RdTile]),
    .data_valid_i (rd_data_valid[RdTile]),
    .data_i       (rd_data),
    .out_valid_o  (fft_in_valid),
    .out_ready_i  (fft_in_ready),
    .out_o        (fft_in),
    .busy_o       (ct_busy)
  );

  // ===========================================================================
  // Window and Doppler FFT
  // ===========================================================================

  eu_fft u_fft (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .job_start_i       (job_start),
    .win_start_i       (win_start),
    .win_done_o        (win_done),
    .flush_i           (flush),
    .win_cmd_valid_o   (win_cmd_valid),
    .win_cmd_ready_i   (win_cmd_ready),
    .win_cmd_o         (win_cmd),
    .win_rsv_valid_i   (win_rsv_valid),
    .win_rsv_ready_o   (win_rsv_ready),
    .win_rsv_i         (rd_rsv[RdWindow]),
    .win_data_valid_i  (win_data_valid),
    .win_data_i        (rd_data),
    .in_valid_i        (fft_in_valid),
    .in_ready_o        (fft_in_ready),
    .in_i              (fft_in),
    .out_valid_o       (fft_out_valid),
    .out_ready_i       (fft_out_ready),
    .out_o             (fft_out),
    .dc_cmd_valid_o    (wr_cmd_valid[WrDc]),
    .dc_cmd_ready_i    (wr_cmd_ready[WrDc]),
    .dc_cmd_o          (wr_cmd[WrDc]),
    .dc_beat_valid_o   (wr_beat_valid[WrDc]),
    .dc_beat_ready_i   (wr_beat_ready[WrDc]),
    .dc_beat_o         (wr_beat[WrDc]),
    .dc_ack_valid_i    (wr_ack_valid[WrDc]),
    .dc_ack_err_i      (wr_ack_err),
    .in_fire_o         (fft_in_fire),
    .sat_count_o       (fft_sat),
    .busy_o            (fft_busy)
  );

  // ===========================================================================
  // Channel integration and Doppler CFAR sweep
  // ===========================================================================

  eu_nci u_nci (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .job_start_i     (job_start),
    .start_i         (dop_start),
    .flush_i         (flush),
    .in_valid_i      (fft_out_valid),
    .in_ready_o      (fft_out_ready),
    .in_i            (fft_out),
    .cfe_valid_o     (nci_cfe_valid),
    .cfe_ready_i     (nci_cfe_ready),
    .cfe_o           (nci_cfe),
    .dec_valid_i     (dec_valid),
    .dec_ready_o     (dec_ready),
    .dec_i           (dec),
    .pm_cmd_valid_o  (pm_cmd_valid),
    .pm_cmd_ready_i  (pm_cmd_ready),
    .pm_cmd_o        (pm_cmd),
    .pm_beat_valid_o (pm_beat_valid),
    .pm_beat_ready_i (pm_beat_ready),
    .pm_beat_o       (pm_beat),
    .pm_ack_valid_i  (pm_ack_valid),
    .pm_ack_err_i    (wr_ack_err),
    .done_o          (dop_done),
    .sat_count_o     (nci_sat),
    .stall_o         (dcfar_stall),
    .busy_o          (nci_busy),
    .loan_i          (loan),
    .loan_req_i      (loan_req),
    .loan_rdata_o    (loan_rdata)
  );

  // ===========================================================================
  // CFAR estimator
  // ===========================================================================

  eu_cfe u_cfe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg),
    .range_pass_i (range_pass),
    .flush_i      (flush),
    .in_valid_i   (cfe_in_valid),
    .in_ready_o   (cfe_in_ready),
    .in_i         (cfe_in),
    .out_valid_o  (cfe_out_valid),
    .out_ready_i  (cfe_out_ready),
    .out_o        (cfe_out),
    .busy_o       (cfe_busy)
  );

  // ===========================================================================
  // Clutter map
  // ===========================================================================

  eu_cm u_cm (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .start_i          (rng_start),
    .flush_i          (flush),
    .range_pass_i     (range_pass),
    .rd_grant_i       (map_grant_q),
    .rd_cmd_valid_o   (map_cmd_valid),
    .rd_cmd_ready_i   (map_cmd_ready),
    .rd_cmd_o         (map_cmd),
    .rd_rsv_valid_i   (map_rsv_valid),
    .rd_rsv_ready_o   (map_rsv_ready),
    .rd_rsv_i         (rd_rsv[RdWindow]),
    .rd_data_valid_i  (map_data_valid),
    .rd_data_i        (rd_data),
    .cell_valid_i     (cfe_out_valid),
    .cell_ready_o     (cfe_out_ready),
    .cell_i           (cfe_out),
    .cell_valid_o     (thr_in_valid),
    .cell_ready_i     (thr_in_ready),
    .cell_o           (thr_in),
    .wr_cmd_valid_o   (map_wr_cmd_valid),
    .wr_cmd_ready_i   (map_wr_cmd_ready),
    .wr_cmd_o         (map_wr_cmd),
    .wr_beat_valid_o  (map_wr_beat_valid),
    .wr_beat_ready_i  (map_wr_beat_ready),
    .wr_beat_o        (map_wr_beat),
    .wr_ack_valid_i   (map_wr_ack_valid),
    .wr_ack_err_i     (wr_ack_err),
    .bank_req_o       (cm_bank_req),
    .bank_rdata_i     (cm_bank_rdata),
    .wr_bank_req_o    (cm_wr_bank_req),
    .wr_bank_rdata_i  (cm_wr_bank_rdata),
    .busy_o           (cm_busy)
  );

  // ===========================================================================
  // Threshold and pass combination
  // ===========================================================================

  eu_thr u_thr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg),
    .range_pass_i (range_pass),
    .flush_i      (flush),
    .in_valid_i   (thr_in_valid),
    .in_ready_o   (thr_in_ready),
    .in_i         (thr_in),
    .dec_valid_o  (dec_valid),
    .dec_ready_i  (dec_ready),
    .dec_o        (dec),
    .cand_valid_o (cand_valid),
    .cand_ready_i (cand_ready),
    .cand_o       (cand),
    .busy_o       (thr_busy)
  );

  // ===========================================================================
  // Range-pass feed and peak confirmation
  // ===========================================================================

  eu_pk u_pk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg),
    .start_i      (rng_start),
    .flush_i      (flush),
    .cmd_valid_o  (rd_cmd_valid[RdRow]),
    .cmd_ready_i  (rd_cmd_ready[RdRow]),
    .cmd_o        (rd_cmd[RdRow]),
    .rsv_valid_i  (rd_rsv_valid[RdRow]),
    .rsv_ready_o  (rd_rsv_ready[RdRow]),
    .rsv_i        (rd_rsv[RdRow]),
    .data_valid_i (rd_data_valid[RdRow]),
    .data_i       (rd_data),
    .cfe_valid_o  (pk_cfe_valid),
    .cfe_ready_i  (pk_cfe_ready),
    .cfe_o        (pk_cfe),
    .cand_valid_i (cand_valid),
    .cand_ready_o (cand_ready),
    .cand_i       (cand),
    .det_valid_o  (det_valid),
    .det_ready_i  (det_ready),
    .det_o        (det),
    .busy_o       (pk_busy)
  );

  // ===========================================================================
  // Detection records and snapshots
  // ===========================================================================

  logic      dar_req_valid;
  logic      dar_req_ready;
  dar_req_t  dar_req;
  logic      dar_cmd_valid;
  logic      dar_cmd_ready;
  dar_cmd_t  dar_cmd;
  logic      dar_data_valid;
  rd_beat_t  dar_data;
  logic      dar_res_valid;
  logic      dar_res_ready;
  dar_res_t  dar_res;

  eu_det u_det (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .job_start_i      (job_start),
    .start_i          (rng_start),
    .flush_i          (flush),
    .loan_i           (loan),
    .det_valid_i      (det_valid),
    .det_ready_o      (det_ready),
    .det_i            (det),
    .cmd_valid_o      (rd_cmd_valid[RdGather]),
    .cmd_ready_i      (rd_cmd_ready[RdGather]),
    .cmd_o            (rd_cmd[RdGather]),
    .rsv_valid_i      (rd_rsv_valid[RdGather]),
    .rsv_ready_o      (rd_rsv_ready[RdGather]),
    .rsv_i            (rd_rsv[RdGather]),
    .data_valid_i     (rd_data_valid[RdGather]),
    .data_i           (rd_data),
    .dar_req_valid_o  (dar_req_valid),
    .dar_req_ready_i  (dar_req_ready),
    .dar_req_o        (dar_req),
    .dar_cmd_valid_i  (dar_cmd_valid),
    .dar_cmd_ready_o  (dar_cmd_ready),
    .dar_cmd_i        (dar_cmd),
    .dar_data_valid_o (dar_data_valid),
    .dar_data_o       (dar_data),
    .dar_res_valid_i  (dar_res_valid),
    .dar_res_ready_o  (dar_res_ready),
    .dar_res_i        (dar_res),
    .smp_valid_o      (smp_valid),
    .smp_ready_i      (smp_ready),
    .smp_o            (smp),
    .res_valid_i      (res_valid),
    .res_ready_o      (res_ready),
    .res_i            (res),
    .hold_req_o       (hold_req),
    .hold_rdata_i     (hold_rdata),
    .wr_cmd_valid_o   (wr_cmd_valid[WrDet]),
    .wr_cmd_ready_i   (wr_cmd_ready[WrDet]),
    .wr_cmd_o         (wr_cmd[WrDet]),
    .wr_beat_valid_o  (wr_beat_valid[WrDet]),
    .wr_beat_ready_i  (wr_beat_ready[WrDet]),
    .wr_beat_o        (wr_beat[WrDet]),
    .wr_ack_valid_i   (wr_ack_valid[WrDet]),
    .wr_ack_err_i     (wr_ack_err),
    .done_o           (rng_done),
    .rec_count_o      (rec_count),
    .dropped_o        (dropped),
    .overflow_o       (overflow),
    .busy_o           (det_busy)
  );

  // ===========================================================================
  // Doppler ambiguity resolution
  // ===========================================================================

  // Its cell reads go through eu_det's gather client, in record order with
  // the snapshot gathers.
  eu_dar u_dar (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .start_i          (rng_start),
    .flush_i          (flush),
    .req_valid_i      (dar_req_valid),
    .req_ready_o      (dar_req_ready),
    .req_i            (dar_req),
    .cmd_valid_o      (dar_cmd_valid),
    .cmd_ready_i      (dar_cmd_ready),
    .cmd_o            (dar_cmd),
    .data_valid_i     (dar_data_valid),
    .data_i           (dar_data),
    .res_valid_o      (dar_res_valid),
    .res_ready_i      (dar_res_ready),
    .res_o            (dar_res),
    .busy_o           (dar_busy)
  );

  // ===========================================================================
  // Angle estimation
  // ===========================================================================

  eu_ang u_ang (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .job_start_i      (job_start),
    .start_i          (ang_start),
    .flush_i          (flush),
    .loan_i           (loan),
    .tbl_cmd_valid_o  (tbl_cmd_valid),
    .tbl_cmd_ready_i  (tbl_cmd_ready),
    .tbl_cmd_o        (tbl_cmd),
    .tbl_rsv_valid_i  (tbl_rsv_valid),
    .tbl_rsv_ready_o  (tbl_rsv_ready),
    .tbl_rsv_i        (rd_rsv[RdWindow]),
    .tbl_data_valid_i (tbl_data_valid),
    .tbl_data_i       (rd_data),
    .smp_valid_i      (smp_valid),
    .smp_ready_o      (smp_ready),
    .smp_i            (smp),
    .res_valid_o      (res_valid),
    .res_ready_i      (res_ready),
    .res_o            (res),
    .bank_req_o       (ang_bank_req),
    .bank_rdata_i     (ang_bank_rdata),
    .sat_count_o      (ang_sat),
    .busy_o           (ang_busy)
  );

endmodule
