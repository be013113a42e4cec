// =============================================================================
// eu_ang_in_cov.sv : angle input path cover points
// =============================================================================

module eu_ang_in_cov (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic [3:0] table_state_i,
    input logic       table_err_i,
    input logic       smp_waiting_i,
    input logic       grid_full_i,
    input logic       sat_i
);

  // Table load states, in the order of the bind's state vector
  localparam int unsigned TblIdle = 0;
  localparam int unsigned TblCmd = 1;
  localparam int unsigned TblData = 2;
  localparam int unsigned TblLoaded = 3;

  `define EU_ANG_IN_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // ===========================================================================
  // Table, grid and arithmetic
  // ===========================================================================

  // Error response on a beat of the channel table
  `EU_ANG_IN_COVER(cov_table_err, table_err_i && table_state_i[TblData])

  // An element waits because both grid pairs are filled or with the engine
  `EU_ANG_IN_COVER(cov_grid_full, smp_waiting_i && grid_full_i)

  // Clip in the calibration or the rotation
  `EU_ANG_IN_COVER(cov_sat_input, sat_i)

  // ===========================================================================
  // Flush by table load state
  // ===========================================================================

  `EU_ANG_IN_COVER(cov_abort_table_idle, flush_i && table_state_i[TblIdle])
  `EU_ANG_IN_COVER(cov_abort_table_cmd, flush_i && table_state_i[TblCmd])
  `EU_ANG_IN_COVER(cov_abort_table_data, flush_i && table_state_i[TblData])
  `EU_ANG_IN_COVER(cov_abort_table_loaded, flush_i && table_state_i[TblLoaded])

  `undef EU_ANG_IN_COVER

endmodule

bind eu_ang_in eu_ang_in_cov u_in_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .table_state_i({
      tbl_state_q == TblLoaded,
      tbl_state_q == TblData,
      tbl_state_q == TblCmd,
      tbl_state_q == TblIdle
    }),
    .table_err_i  (tbl_data_valid_i && tbl_data_i.err && !flush_i),
    .smp_waiting_i(smp_valid_i && ready_to_fill && !flush_i),
    .grid_full_i  ((~owned_q | closed_q) == '1),
    .sat_i        (sat_o != '0)
);
