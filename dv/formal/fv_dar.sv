// =============================================================================
// fv_dar.sv : formal harness of eu_dar
// =============================================================================

module fv_dar
  import eu_pkg::*;
#(
    parameter int unsigned FoldsMax = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input cfg_t                    cfg_i,
    input logic                    flush_i,
    input logic                    req_valid_i,
    input dar_req_t                req_i,
    input logic                    cmd_ready_i,
    input logic                    data_valid_i,
    input logic     [AxiDataW-1:0] data_i,
    input logic                    data_err_i,
    input logic                    res_ready_i
);

  localparam int unsigned OwedDepth = 16;
  localparam int unsigned OwedPtrW = 4;
  localparam int unsigned PowerBits = 2;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == init_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic     req_ready;
  logic     cmd_valid;
  dar_cmd_t cmd;
  rd_beat_t beat;
  logic     res_valid;
  dar_res_t res;
  logic     busy;

  eu_dar u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .start_i     (1'b0),
      .flush_i     (flush_i),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req_i),
      .cmd_valid_o (cmd_valid),
      .cmd_ready_i (cmd_ready_i),
      .cmd_o       (cmd),
      .data_valid_i(data_valid_i),
      .data_i      (beat),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready_i),
      .res_o       (res),
      .busy_o      (busy)
  );

  // ===========================================================================
  // Read engine
  // ===========================================================================

  // Every command returns one beat, in command order, holding its cells in
  // the low lanes. A flush discards the beats still owed.

  logic [         1:0] owed_q       [OwedDepth];
  logic [OwedPtrW-1:0] owed_wr_q;
  logic [OwedPtrW-1:0] owed_rd_q;
  logic [OwedPtrW : 0] owed_count_q;
  logic                cmd_fire;
  logic                beat_fire;
  logic [         1:0] head_cells;

  assign cmd_fire   = cmd_valid && cmd_ready_i && !flush_i;
  assign beat_fire  = data_valid_i && !flush_i;
  assign head_cells = owed_q[owed_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_wr_q    <= '0;
      owed_rd_q    <= '0;
      owed_count_q <= '0;
    end else if (flush_i) begin
      owed_wr_q    <= '0;
      owed_rd_q    <= '0;
      owed_count_q <= '0;
    end else begin
      owed_wr_q    <= owed_wr_q + OwedPtrW'(cmd_fire);
      owed_rd_q    <= owed_rd_q + OwedPtrW'(beat_fire);
      owed_count_q <= owed_count_q + (OwedPtrW + 1)'(cmd_fire) - (OwedPtrW + 1)'(beat_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      owed_q[owed_wr_q] <= cmd.cmd.runs1[1:0];
    end
  end

  always_comb begin
    beat      = '0;
    beat.data = data_i;
    beat.mask = (head_cells == 2'd3) ? 4'b0111 : (head_cells == 2'd2) ? 4'b0011 : 4'b0001;
    beat.last = 1'b1;
    beat.err  = data_err_i;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The configuration is one job's shadow copy with DAR_EN, constant after
  // reset, and it passes validation. The proof is at small sizes: H of 2 or
  // 4 and powers of 0 to 3.
  cfg_t     cfg_q;
  logic     req_held_q;
  dar_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= req_valid_i && !req_ready && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    req_q <= req_i;
  end

  always_comb begin
    assume (cfg_i.dar_en);
    assume ((cfg_i.dar_folds >= DarFoldsW'(DarFoldsMin)) && (32'(cfg_i.dar_folds) <= FoldsMax));
    assume ((cfg_i.dar_log2d >= DarLog2W'(DarLog2Min)) && (cfg_i.dar_log2d <= DarLog2W'(DarLog2Max)));
    assume ((cfg_i.fft_log2 >= FftLog2W'(FftLog2Min)) && (cfg_i.fft_log2 <= FftLog2W'(FftLog2Max)));
    assume (cfg_i.dar_ratio != '0);
    assume (32'(req_i.doppler) < (32'd1 << cfg_i.fft_log2));
    for (int lane = 0; lane < DarCells; lane++) begin
      assume (data_i[32*lane+PowerBits+:31-PowerBits] == '0);
    end
    if (rst_ni) begin
      assume (cfg_i == cfg_q);
    end
    if (req_held_q) begin
      assume (req_valid_i && (req_i == req_q));
    end
    if (owed_count_q == '0) begin
      assume (!data_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      dar_owed_bound : assert (owed_count_q <= (OwedPtrW + 1)'(OwedDepth));
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // dar_reach_flush: a flush while a beat is owed or a record is part
  // scored, then a result, which a bounded run must reach to mean anything

  logic flush_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_seen_q <= 1'b0;
    end else if (flush_i && ((owed_count_q != '0) || u_dut.u_dar_sva.beat_q
                             || (u_dut.u_dar_sva.hyp_q != '0) || (u_dut.u_dar_sva.cells_q != '0))) begin
      flush_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      dar_reach_flush : cover (flush_seen_q && res_valid && res_ready_i && !flush_i);
    end
  end

endmodule
