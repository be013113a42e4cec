// =============================================================================
// eu_ring_cov.sv : descriptor ring wrap cover point
// =============================================================================

module eu_ring_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic last_slot_i
);

  // Consumer index steps from the last slot back to slot 0
  cov_ring_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i && last_slot_i);

endmodule

bind eu_job_regs eu_ring_cov u_ring_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .advance_i  (advance_i),
    .last_slot_i(cons_next == ring_size_q)
);
