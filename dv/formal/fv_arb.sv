// =============================================================================
// fv_arb.sv : formal harness of eu_rr_arb
// =============================================================================

module fv_arb #(
    parameter int unsigned Clients = 5
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [Clients-1:0] req_i,
    input logic               advance_i
);

  // Reset in the first cycle, free afterwards
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
  end

  logic [        Clients-1:0] grant;
  logic [$clog2(Clients)-1:0] index;
  logic                       valid;

  eu_rr_arb #(
      .Clients(Clients)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .grant_o  (grant),
      .index_o  (index),
      .valid_o  (valid)
  );

endmodule
