// =============================================================================
// M34.sv : eu_ang_in against its clear-done reset mutant
// =============================================================================

module miter
  import eu_pkg::*;
  import eu_fft_pkg::*;
  import eu_ang_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic      [ ChanCntW-1:0]                           channels_i,
    input logic      [ FftLog2W-1:0]                           fft_log2_i,
    input logic      [AngALog2W-1:0]                           a_log2_i,
    input logic      [ AngRowsW-1:0]                           rows_i,
    input logic      [ AxiAddrW-1:0]                           tbl_base_i,
    input logic                                                start_i,
    input logic                                                flush_i,
    input logic                                                loan_i,
    input logic                                                tbl_cmd_ready_i,
    input logic                                                tbl_rsv_valid_i,
    input rd_rsv_t                                             tbl_rsv_i,
    input logic                                                tbl_data_valid_i,
    input rd_beat_t                                            tbl_data_i,
    input logic                                                smp_valid_i,
    input ang_smp_t                                            smp_i,
    input logic                                                grid_ready_i,
    input logic                                                grid_free_i,
    input logic                                                grid_free_sel_i,
    input twiddle_t                                            tw_i,
    input logic      [TableBanks-1:0][LoanWordW-1:0]           bank_rdata_i
);

  // ===========================================================================
  // Gold and gate
  // ===========================================================================

  eu_ang_in_gold u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .channels_i      (channels_i),
      .fft_log2_i      (fft_log2_i),
      .a_log2_i        (a_log2_i),
      .rows_i          (rows_i),
      .tbl_base_i      (tbl_base_i),
      .start_i         (start_i),
      .flush_i         (flush_i),
      .loan_i          (loan_i),
      .tbl_cmd_valid_o (),
      .tbl_cmd_ready_i (tbl_cmd_ready_i),
      .tbl_cmd_o       (),
      .tbl_rsv_valid_i (tbl_rsv_valid_i),
      .tbl_rsv_ready_o (),
      .tbl_rsv_i       (tbl_rsv_i),
      .tbl_data_valid_i(tbl_data_valid_i),
      .tbl_data_i      (tbl_data_i),
      .smp_valid_i     (smp_valid_i),
      .smp_ready_o     (),
      .smp_i           (smp_i),
      .grid_valid_o    (),
      .grid_ready_i    (grid_ready_i),
      .grid_sel_o      (),
      .grid_free_i     (grid_free_i),
      .grid_free_sel_i (grid_free_sel_i),
      .tw_index_o      (),
      .tw_i            (tw_i),
      .bank_req_o      (),
      .bank_rdata_i    (bank_rdata_i),
      .sat_o           (),
      .busy_o          ()
  );

  eu_ang_in_gate u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .channels_i      (channels_i),
      .fft_log2_i      (fft_log2_i),
      .a_log2_i        (a_log2_i),
      .rows_i          (rows_i),
      .tbl_base_i      (tbl_base_i),
      .start_i         (start_i),
      .flush_i         (flush_i),
      .loan_i          (loan_i),
      .tbl_cmd_valid_o (),
      .tbl_cmd_ready_i (tbl_cmd_ready_i),
      .tbl_cmd_o       (),
      .tbl_rsv_valid_i (tbl_rsv_valid_i),
      .tbl_rsv_ready_o (),
      .tbl_rsv_i       (tbl_rsv_i),
      .tbl_data_valid_i(tbl_data_valid_i),
      .tbl_data_i      (tbl_data_i),
      .smp_valid_i     (smp_valid_i),
      .smp_ready_o     (),
      .smp_i           (smp_i),
      .grid_valid_o    (),
      .grid_ready_i    (grid_ready_i),
      .grid_sel_o      (),
      .grid_free_i     (grid_free_i),
      .grid_free_sel_i (grid_free_sel_i),
      .tw_index_o      (),
      .tw_i            (tw_i),
      .bank_req_o      (),
      .bank_rdata_i    (bank_rdata_i),
      .sat_o           (),
      .busy_o          ()
  );

  // ===========================================================================
  // Reset, then any input
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // ===========================================================================
  // Same fill enable
  // ===========================================================================

  // The first four make the proof inductive. The two copies of clear_done_q
  // may differ only while the table state is idle, and a start clears both.
  always_comb begin
    if (started) begin
      assert (u_gold.tbl_state_q == u_gate.tbl_state_q);
      assert (u_gold.clear_active_q == u_gate.clear_active_q);
      assert (u_gold.clear_addr_q == u_gate.clear_addr_q);
      if (u_gold.clear_done_q != u_gate.clear_done_q) assert (u_gold.tbl_state_q == 2'd0);
      assert (u_gold.ready_to_fill == u_gate.ready_to_fill);
    end
  end

endmodule
