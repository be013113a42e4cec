// =============================================================================
// eu_fifo_cov.sv : FIFO full and empty cover points
// =============================================================================

// Width is not used. It keeps FIFOs of equal depth apart, because Verilator
// merges the cover points of instances that share all their parameters.
/* verilator lint_off UNUSEDPARAM */
module eu_fifo_cov #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [$clog2(Depth+1)-1:0] count_i,
    input logic                       push_i,
    input logic                       pop_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Full, and drained to empty by a pop
  cov_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    count_i == CountWidth'(Depth));
  cov_empty: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && !push_i && (count_i == CountWidth'(1)));

endmodule
/* verilator lint_on UNUSEDPARAM */

bind eu_fifo eu_fifo_cov #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .count_i(count_q),
    .push_i (push),
    .pop_i  (pop)
);
