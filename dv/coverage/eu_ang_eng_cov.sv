// =============================================================================
// eu_ang_eng_cov.sv : angle engine geometry, argmax and flush cover points
// =============================================================================

module eu_ang_eng_cov
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic [          8:0] state_i,
    input logic                 accept_i,
    input logic [AngALog2W-1:0] a_log2_i,
    input logic [ AngRowsW-1:0] rows_i,
    input logic [AngELog2W-1:0] e_log2_i,
    input logic                 tie_i,
    input logic                 sat_i
);

  // Engine states, in the order of the bind's state vector
  localparam int unsigned StIdle = 0;
  localparam int unsigned StAz = 1;
  localparam int unsigned StNbrP = 2;
  localparam int unsigned StLqP = 3;
  localparam int unsigned StEl = 4;
  localparam int unsigned StSelQ = 5;
  localparam int unsigned StNbrQ = 6;
  localparam int unsigned StLqQ = 7;
  localparam int unsigned StResult = 8;

  localparam int unsigned GridCells = 512;

  logic [AngRowsW+7:0] cells;

  assign cells = (AngRowsW + 8)'(rows_i) << a_log2_i;

  `define EU_ANG_ENG_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // ===========================================================================
  // Grid limits of a record taken by the engine
  // ===========================================================================

  `EU_ANG_ENG_COVER(cov_grid_a8, accept_i && a_log2_i == AngALog2W'(3))
  `EU_ANG_ENG_COVER(cov_grid_a128, accept_i && a_log2_i == AngALog2W'(7))
  `EU_ANG_ENG_COVER(cov_grid_rows1, accept_i && rows_i == AngRowsW'(1))
  `EU_ANG_ENG_COVER(cov_grid_rows16, accept_i && rows_i == AngRowsW'(16))
  `EU_ANG_ENG_COVER(cov_grid_cells512, accept_i && cells == (AngRowsW + 8)'(GridCells))
  `EU_ANG_ENG_COVER(cov_grid_e1, accept_i && e_log2_i == AngELog2W'(0))
  `EU_ANG_ENG_COVER(cov_grid_e32, accept_i && e_log2_i == AngELog2W'(5))

  // ===========================================================================
  // Argmax ties and clips
  // ===========================================================================

  // A candidate equal to the best so far, in either transform
  `EU_ANG_ENG_COVER(cov_tie_azimuth, tie_i && state_i[StAz])
  `EU_ANG_ENG_COVER(cov_tie_elevation, tie_i && state_i[StEl])

  // Clip in a butterfly
  `EU_ANG_ENG_COVER(cov_sat_engine, sat_i)

  // ===========================================================================
  // Flush by engine state
  // ===========================================================================

  `EU_ANG_ENG_COVER(cov_abort_idle, flush_i && state_i[StIdle])
  `EU_ANG_ENG_COVER(cov_abort_az, flush_i && state_i[StAz])
  `EU_ANG_ENG_COVER(cov_abort_nbr_p, flush_i && state_i[StNbrP])
  `EU_ANG_ENG_COVER(cov_abort_lq_p, flush_i && state_i[StLqP])
  `EU_ANG_ENG_COVER(cov_abort_el, flush_i && state_i[StEl])
  `EU_ANG_ENG_COVER(cov_abort_sel_q, flush_i && state_i[StSelQ])
  `EU_ANG_ENG_COVER(cov_abort_nbr_q, flush_i && state_i[StNbrQ])
  `EU_ANG_ENG_COVER(cov_abort_lq_q, flush_i && state_i[StLqQ])
  `EU_ANG_ENG_COVER(cov_abort_result, flush_i && state_i[StResult])

  `undef EU_ANG_ENG_COVER

endmodule

bind eu_ang_eng eu_ang_eng_cov u_eng_cov (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (flush_i),
    .state_i ({
      state_q == StResult,
      state_q == StLqQ,
      state_q == StNbrQ,
      state_q == StSelQ,
      state_q == StEl,
      state_q == StLqP,
      state_q == StNbrP,
      state_q == StAz,
      state_q == StIdle
    }),
    .accept_i(accept && !flush_i),
    .a_log2_i(a_log2_i),
    .rows_i  (rows_i),
    .e_log2_i(e_log2_i),
    .tie_i   (u_pow.cand_valid_q && u_pow.best_valid_q && !flush_i
              && (u_pow.cand_value == u_pow.best_q)),
    .sat_i   (sat_o != '0)
);
