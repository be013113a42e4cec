// =============================================================================
// eu_det_cov.sv : record overflow cover point
// =============================================================================

module eu_det_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic new_drop_i,
    input logic overflow_i
);

  // First dropped detection of a job, and later ones
  cov_overflow_first: cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_drop_i && !overflow_i);
  cov_overflow_more: cover property (@(posedge clk_i) disable iff (!rst_ni)
    new_drop_i && overflow_i);

endmodule

bind eu_det eu_det_cov u_det_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .new_drop_i(new_drop),
    .overflow_i(overflow_q)
);
