// =============================================================================
// fv_fifo.sv : formal harness of eu_fifo
// =============================================================================

module fv_fifo #(
    parameter int unsigned Width     = 2,
    parameter int unsigned Depth     = 3,
    parameter int unsigned FlopLimit = 4096
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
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

  logic                       in_ready;
  logic                       out_valid;
  logic [          Width-1:0] out_data;
  logic [$clog2(Depth+1)-1:0] count;

  eu_fifo #(
      .Width    (Width),
      .Depth    (Depth),
      .FlopLimit(FlopLimit)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

endmodule
