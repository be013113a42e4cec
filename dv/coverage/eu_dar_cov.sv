// =============================================================================
// eu_dar_cov.sv : ambiguity-resolution result cover points
// =============================================================================

module eu_dar_cov
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [DarFoldsW-1:0] folds_i,
    input logic                 res_push_i,
    input logic                 res_hit_i,
    input logic                 res_multi_i,
    input logic                 tie_i
);

  `define EU_DAR_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // ===========================================================================
  // Results
  // ===========================================================================

  // Several hits are multi_result in eu_dar_score, and the record queue's
  // full and empty points are eu_fifo_cov's
  `EU_DAR_COVER(cov_hits_none, res_push_i && !res_hit_i)
  `EU_DAR_COVER(cov_hits_one, res_push_i && res_hit_i && !res_multi_i)

  // tie_kept also counts the second beat of a split hypothesis that equals
  // its first, so this point asks for two hypotheses
  `EU_DAR_COVER(cov_tie_between_hypotheses, tie_i)

  // Hypothesis count
  `EU_DAR_COVER(cov_folds_h2, res_push_i && (folds_i == DarFoldsW'(1)))
  `EU_DAR_COVER(cov_folds_h16, res_push_i && (folds_i == DarFoldsW'(4)))

  `undef EU_DAR_COVER

endmodule

bind eu_dar eu_dar_cov u_dar_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .folds_i    (cfg_i.dar_folds),
    .res_push_i (res_push),
    .res_hit_i  (score_res.hit),
    .res_multi_i(score_res.multi),
    .tie_i      (u_score.step && u_score.beat_max_q[31] && (u_score.beat_max_q == u_score.best_q)
                 && (u_score.best_fold_q != u_score.fold_q))
);
