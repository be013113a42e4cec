// =============================================================================
// eu_cm.sv : clutter-map pass-through for top-level builds
// =============================================================================

module eu_cm
  import eu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic start_i,
    input logic flush_i,
    input logic range_pass_i,

    // Map read on eu_rd's window client
    input  logic     rd_grant_i,
    output logic     rd_cmd_valid_o,
    input  logic     rd_cmd_ready_i,
    output rd_cmd_t  rd_cmd_o,
    input  logic     rd_rsv_valid_i,
    output logic     rd_rsv_ready_o,
    input  rd_rsv_t  rd_rsv_i,
    input  logic     rd_data_valid_i,
    input  rd_beat_t rd_data_i,

    // Cells from eu_cfe to eu_thr
    input  logic     cell_valid_i,
    output logic     cell_ready_o,
    input  cfe_out_t cell_i,
    output logic     cell_valid_o,
    input  logic     cell_ready_i,
    output thr_in_t  cell_o,

    // Map write on eu_wr's power-map client
    output logic     wr_cmd_valid_o,
    input  logic     wr_cmd_ready_i,
    output wr_cmd_t  wr_cmd_o,
    output logic     wr_beat_valid_o,
    input  logic     wr_beat_ready_i,
    output wr_beat_t wr_beat_o,
    input  logic     wr_ack_valid_i,
    input  logic     wr_ack_err_i,

    // Lent accumulator banks
    output bank_req_t [CmBanks-1:0]                bank_req_o,
    input  logic      [CmBanks-1:0][LoanWordW-1:0] bank_rdata_i,

    output logic busy_o
);

  assign cell_valid_o    = cell_valid_i;
  assign cell_ready_o    = cell_ready_i;
  assign cell_o.cut      = cell_i;
  assign cell_o.cmflag   = 1'b0;

  assign rd_cmd_valid_o  = 1'b0;
  assign rd_cmd_o        = '0;
  assign rd_rsv_ready_o  = 1'b0;

  assign wr_cmd_valid_o  = 1'b0;
  assign wr_cmd_o        = '0;
  assign wr_beat_valid_o = 1'b0;
  assign wr_beat_o       = '0;

  assign bank_req_o      = '0;
  assign busy_o          = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, cfg_i, start_i, flush_i, range_pass_i, rd_grant_i, rd_cmd_ready_i,
                           rd_rsv_valid_i, rd_rsv_i, rd_data_valid_i, rd_data_i, wr_cmd_ready_i,
                           wr_beat_ready_i, wr_ack_valid_i, wr_ack_err_i, bank_rdata_i};

endmodule
