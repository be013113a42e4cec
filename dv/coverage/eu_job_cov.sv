// =============================================================================
// eu_job_cov.sv : job configuration, error and abort cover points
// =============================================================================

// Covergroups declare members that Verilator reports as unused, and only a
// few configuration fields are sampled
/* verilator lint_off UNUSEDSIGNAL */
module eu_job_cov
  import eu_pkg::*;
#(
    parameter int unsigned Phases = 14
) (
    input logic              clk_i,
    input logic              rst_ni,
    input cfg_t              cfg_i,
    input logic              job_start_i,
    input logic [Phases-1:0] phase_i,
    input logic              abort_i,
    input logic              fetch_err_i,
    input logic              rd_err_i,
    input logic              wr_err_i,
    input axi_err_t          rd_err_info_i,
    input axi_err_t          wr_err_info_i,
    input logic              cpl_err_i,
    input logic              cpl_start_i,
    input rule_e             rule_i
);

  // Sequencer states, in the order of the bind's phase vector
  localparam int unsigned PhIdle = 0;
  localparam int unsigned PhFetchCmd = 1;
  localparam int unsigned PhFetchData = 2;
  localparam int unsigned PhValidate = 3;
  localparam int unsigned PhStart = 4;
  localparam int unsigned PhWindow = 5;
  localparam int unsigned PhDoppler = 6;
  localparam int unsigned PhDopplerDrain = 7;
  localparam int unsigned PhRange = 8;
  localparam int unsigned PhRangeDrain = 9;
  localparam int unsigned PhFlush = 10;
  localparam int unsigned PhCplCmd = 11;
  localparam int unsigned PhCplData = 12;
  localparam int unsigned PhCplWait = 13;

  // ===========================================================================
  // Job configuration
  // ===========================================================================

  covergroup cg_doppler @(posedge clk_i iff (rst_ni && job_start_i && cfg_i.pass[0]));
    cp_mode: coverpoint cfg_i.dcfar.mode {
      bins ca = {MODE_CA}; bins go = {MODE_GO}; bins so = {MODE_SO};
      bins os = {MODE_OS}; bins cm = {MODE_CM}; bins sum = {MODE_SUM};
    }
    cp_pass: coverpoint cfg_i.pass {bins doppler = {PASS_DOPPLER}; bins both = {PASS_BOTH};}
    cp_points: coverpoint cfg_i.fft_log2 {
      bins d32 = {5}; bins d64 = {6}; bins d128 = {7}; bins d256 = {8}; bins d512 = {9};
    }
    cp_group: coverpoint cfg_i.dcfar.group_log2 iff (cfg_i.dcfar.mode == MODE_SUM) {
      bins n1 = {0}; bins n2 = {1}; bins n4 = {2}; bins n8 = {3};
    }
    x_mode_pass: cross cp_mode, cp_pass;
  endgroup

  covergroup cg_range @(posedge clk_i iff (rst_ni && job_start_i && cfg_i.pass[1]));
    cp_mode: coverpoint cfg_i.rcfar.mode {
      bins ca = {MODE_CA}; bins go = {MODE_GO}; bins so = {MODE_SO};
      bins os = {MODE_OS}; bins cm = {MODE_CM}; bins sum = {MODE_SUM};
    }
    cp_pass: coverpoint cfg_i.pass {bins range = {PASS_RANGE}; bins both = {PASS_BOTH};}
    cp_edge: coverpoint cfg_i.edge_policy {bins mirrored = {EDGE_MIRRORED}; bins one_side = {EDGE_ONE_SIDE};}
    cp_combine: coverpoint cfg_i.combine {
      bins and_ = {COMBINE_AND}; bins or_ = {COMBINE_OR};
      bins doppler = {COMBINE_DOPPLER}; bins range = {COMBINE_RANGE};
    }
    cp_group: coverpoint cfg_i.rcfar.group_log2 iff (cfg_i.rcfar.mode == MODE_SUM) {
      bins n1 = {0}; bins n2 = {1}; bins n4 = {2}; bins n8 = {3};
    }
    x_mode_pass_edge_combine: cross cp_mode, cp_pass, cp_edge, cp_combine;
  endgroup

  // Validation rule of every completion that failed it
  covergroup cg_rule @(posedge clk_i iff (rst_ni && cpl_start_i && rule_i != RULE_NONE));
    cp_rule: coverpoint rule_i {
      bins pass = {RULE_PASS}; bins fft_size = {RULE_FFT_SIZE}; bins channels = {RULE_CHANNELS};
      bins range = {RULE_RANGE}; bins report = {RULE_REPORT}; bins align = {RULE_ALIGN};
      bins d_param = {RULE_D_PARAM}; bins d_window = {RULE_D_WINDOW}; bins d_rank = {RULE_D_RANK};
      bins r_param = {RULE_R_PARAM}; bins r_window = {RULE_R_WINDOW}; bins r_rank = {RULE_R_RANK};
      bins edge_rank = {RULE_EDGE_RANK};
    }
  endgroup

  cg_doppler u_cg_doppler = new();
  cg_range   u_cg_range = new();
  cg_rule    u_cg_rule = new();

  // ===========================================================================
  // Error responses by class and job phase
  // ===========================================================================

  // A data read cannot fail in a drain state, as every read of the pass has
  // returned when its last unit reports done. No write is issued before the
  // Doppler pass.

  `define EU_JOB_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `EU_JOB_COVER(cov_err_fetch, fetch_err_i && phase_i[PhFetchData])
  `EU_JOB_COVER(cov_err_read_window, rd_err_i && phase_i[PhWindow])
  `EU_JOB_COVER(cov_err_read_doppler, rd_err_i && phase_i[PhDoppler])
  `EU_JOB_COVER(cov_err_read_range, rd_err_i && phase_i[PhRange])
  `EU_JOB_COVER(cov_err_read_flush, rd_err_i && phase_i[PhFlush])
  `EU_JOB_COVER(cov_err_write_doppler, wr_err_i && phase_i[PhDoppler])
  `EU_JOB_COVER(cov_err_write_doppler_drain, wr_err_i && phase_i[PhDopplerDrain])
  `EU_JOB_COVER(cov_err_write_range, wr_err_i && phase_i[PhRange])
  `EU_JOB_COVER(cov_err_write_flush, wr_err_i && phase_i[PhFlush])

  // Without CM_EN no write error can reach RangeDrain in the whole block, so
  // that case is asserted instead. eu_det reports done only after every
  // record and snapshot write was answered without error, and DopplerDrain
  // has waited for every Doppler-pass write. With CM_EN the drain waits for
  // the last clutter-map writes, whose errors land there. tb_job drives
  // errors freely, so the check sits here, where only the top-level tests
  // bind it.
  a_no_write_err_in_range_drain: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_err_i && phase_i[PhRangeDrain] && !cfg_i.cm_en))
    else $error("%m: write error in RangeDrain without CM_EN");
  `EU_JOB_COVER(cov_err_write_range_drain_cm, wr_err_i && phase_i[PhRangeDrain] && cfg_i.cm_en)
  `EU_JOB_COVER(cov_err_completion, cpl_err_i && phase_i[PhCplWait])

  // Failing client and response
  `EU_JOB_COVER(cov_err_client_window, rd_err_i && (32'(rd_err_info_i.client) == RdWindow))
  `EU_JOB_COVER(cov_err_client_tile, rd_err_i && (32'(rd_err_info_i.client) == RdTile))
  `EU_JOB_COVER(cov_err_client_row, rd_err_i && (32'(rd_err_info_i.client) == RdRow))
  `EU_JOB_COVER(cov_err_client_gather, rd_err_i && (32'(rd_err_info_i.client) == RdGather))
  `EU_JOB_COVER(cov_err_client_dc, wr_err_i && (32'(wr_err_info_i.client) == WrDc))
  `EU_JOB_COVER(cov_err_client_pm, wr_err_i && (32'(wr_err_info_i.client) == WrPm))
  `EU_JOB_COVER(cov_err_client_det, wr_err_i && (32'(wr_err_info_i.client) == WrDet))
  `EU_JOB_COVER(cov_err_slverr, (rd_err_i && rd_err_info_i.resp == RESP_SLVERR)
                               || (wr_err_i && wr_err_info_i.resp == RESP_SLVERR))
  `EU_JOB_COVER(cov_err_decerr, (rd_err_i && rd_err_info_i.resp == RESP_DECERR)
                               || (wr_err_i && wr_err_info_i.resp == RESP_DECERR))

  // ===========================================================================
  // Abort by job phase
  // ===========================================================================

  // Aborts while idle, flushing or completing must have no effect
  `EU_JOB_COVER(cov_abort_idle, abort_i && phase_i[PhIdle])
  `EU_JOB_COVER(cov_abort_fetch_cmd, abort_i && phase_i[PhFetchCmd])
  `EU_JOB_COVER(cov_abort_fetch_data, abort_i && phase_i[PhFetchData])
  `EU_JOB_COVER(cov_abort_validate, abort_i && phase_i[PhValidate])
  `EU_JOB_COVER(cov_abort_start, abort_i && phase_i[PhStart])
  `EU_JOB_COVER(cov_abort_window, abort_i && phase_i[PhWindow])
  `EU_JOB_COVER(cov_abort_doppler, abort_i && phase_i[PhDoppler])
  `EU_JOB_COVER(cov_abort_doppler_drain, abort_i && phase_i[PhDopplerDrain])
  `EU_JOB_COVER(cov_abort_range, abort_i && phase_i[PhRange])
  `EU_JOB_COVER(cov_abort_range_drain, abort_i && phase_i[PhRangeDrain])
  `EU_JOB_COVER(cov_abort_flush, abort_i && phase_i[PhFlush])
  `EU_JOB_COVER(cov_abort_cpl_cmd, abort_i && phase_i[PhCplCmd])
  `EU_JOB_COVER(cov_abort_cpl_data, abort_i && phase_i[PhCplData])
  `EU_JOB_COVER(cov_abort_cpl_wait, abort_i && phase_i[PhCplWait])

  `undef EU_JOB_COVER

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind eu_job eu_job_cov u_job_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_o),
    .job_start_i  (job_start_o),
    .phase_i      ({
      state_q == StCplWait,
      state_q == StCplData,
      state_q == StCplCmd,
      state_q == StFlush,
      state_q == StRangeDrain,
      state_q == StRange,
      state_q == StDopplerDrain,
      state_q == StDoppler,
      state_q == StWindow,
      state_q == StStart,
      state_q == StValidate,
      state_q == StFetchData,
      state_q == StFetchCmd,
      state_q == StIdle
    }),
    .abort_i      (abort_req),
    .fetch_err_i  (rd_fetch_err),
    .rd_err_i     (rd_data_err),
    .wr_err_i     (wr_data_err),
    .rd_err_info_i(rd_err_i),
    .wr_err_info_i(wr_err_i),
    .cpl_err_i    (cpl_ack_valid_i && cpl_ack_err_i),
    .cpl_start_i  (state_q == StCplCmd && cpl_cmd_ready_i),
    .rule_i       (rule_q)
);
