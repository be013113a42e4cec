// =============================================================================
// M01.sv : eu_rd_pack against its held-error reset mutant
// =============================================================================

module miter
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 in_valid_i,
    input logic [ AxiDataW-1:0] in_data_i,
    input logic [          1:0] in_lane_i,
    input logic [          2:0] in_count_i,
    input logic [RdClientW-1:0] in_client_i,
    input logic                 in_group_end_i,
    input logic                 in_cmd_last_i,
    input logic                 in_err_i
);

  logic                 gold_ready;
  logic                 gate_ready;
  logic [RdClients-1:0] gold_valid;
  logic [RdClients-1:0] gate_valid;
  rd_beat_t             gold_data;
  rd_beat_t             gate_data;
  logic                 gold_busy;
  logic                 gate_busy;

  eu_rd_pack_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (gold_ready),
      .in_data_i     (in_data_i),
      .in_lane_i     (in_lane_i),
      .in_count_i    (in_count_i),
      .in_client_i   (in_client_i),
      .in_group_end_i(in_group_end_i),
      .in_cmd_last_i (in_cmd_last_i),
      .in_err_i      (in_err_i),
      .data_valid_o  (gold_valid),
      .data_o        (gold_data),
      .busy_o        (gold_busy)
  );

  eu_rd_pack_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (gate_ready),
      .in_data_i     (in_data_i),
      .in_lane_i     (in_lane_i),
      .in_count_i    (in_count_i),
      .in_client_i   (in_client_i),
      .in_group_end_i(in_group_end_i),
      .in_cmd_last_i (in_cmd_last_i),
      .in_err_i      (in_err_i),
      .data_valid_o  (gate_valid),
      .data_o        (gate_data),
      .busy_o        (gate_busy)
  );

  // Reset in the first cycle, then inputs as eu_rd_pack asserts them
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_ni);
    if (in_valid_i) begin
      assume ((in_count_i != '0) && (in_count_i <= 3'(BeatElems)));
      assume (32'(in_lane_i) + 32'(in_count_i) <= BeatElems);
      assume (32'(in_client_i) < RdClients);
    end
  end

  // Same outputs, payload compared while valid
  always_comb begin
    if (started) begin
      assert (gold_ready == gate_ready);
      assert (gold_busy == gate_busy);
      assert (gold_valid == gate_valid);
      if (gold_valid != '0) assert (gold_data == gate_data);
    end
  end

endmodule
