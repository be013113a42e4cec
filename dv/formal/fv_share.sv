// =============================================================================
// fv_share.sv : formal harness of eu_det_share
// =============================================================================

module fv_share
  import eu_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic    [ChanCntW-1:0] channels_i,
    input logic                   dar_sel_i,
    input logic                   gat_valid_i,
    input rd_cmd_t                gat_cmd_i,
    input logic                   dar_valid_i,
    input rd_cmd_t                dar_cmd_i,
    input logic                   cmd_ready_i,
    input logic                   rsv_valid_i,
    input rd_rsv_t                rsv_i,
    input logic                   snap_rsv_ready_i,
    input logic                   data_valid_i,
    input logic                   data_last_i,
    input logic                   data_err_i
);

  localparam int unsigned OwnerDepth = 16;
  localparam int unsigned OwnerPtrW = 4;
  localparam int unsigned OwedW = 6;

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

  logic    gat_ready;
  logic    dar_ready;
  logic    cmd_valid;
  rd_cmd_t cmd;
  logic    rsv_ready;
  logic    snap_rsv_valid;
  logic    snap_data_valid;
  logic    dar_data_valid;
  logic    dar_err;
  logic    busy;

  eu_det_share u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .channels_i       (channels_i),
      .dar_sel_i        (dar_sel_i),
      .gat_valid_i      (gat_valid_i),
      .gat_ready_o      (gat_ready),
      .gat_cmd_i        (gat_cmd_i),
      .dar_valid_i      (dar_valid_i),
      .dar_ready_o      (dar_ready),
      .dar_cmd_i        (dar_cmd_i),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (cmd_ready_i),
      .cmd_o            (cmd),
      .rsv_valid_i      (rsv_valid_i),
      .rsv_ready_o      (rsv_ready),
      .rsv_i            (rsv_i),
      .snap_rsv_valid_o (snap_rsv_valid),
      .snap_rsv_ready_i (snap_rsv_ready_i),
      .data_valid_i     (data_valid_i),
      .data_last_i      (data_last_i),
      .data_err_i       (data_err_i),
      .snap_data_valid_o(snap_data_valid),
      .dar_data_valid_o (dar_data_valid),
      .dar_err_o        (dar_err),
      .busy_o           (busy)
  );

  // ===========================================================================
  // Read engine
  // ===========================================================================

  // eu_rd returns the beats of its gather client in command order and marks
  // the last beat of each command. eu_job holds a flush until eu_rd is idle,
  // and eu_rd drops read data while it lasts, so no beat of a command taken
  // before a flush arrives after it.

  logic [OwedW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(cmd_valid && cmd_ready_i) - OwedW'(data_valid_i && data_last_i);
    end
  end

  always_comb begin
    if (!flush_i && (owed_q == '0)) begin
      assume (!data_valid_i);
    end
  end

  // ===========================================================================
  // Lemmas
  // ===========================================================================

  // share_lemma: the checker's owners are the entries of eu_det_share's
  // owner queue, oldest first, and both queues keep their pointers in step

  logic lemma_ok;

  always_comb begin
    lemma_ok = (u_dut.u_share_sva.owner_count_q == (OwnerPtrW + 2)'(u_dut.u_data_owner.count_q))
        && (u_dut.u_data_owner.count_q <= (OwnerPtrW + 1)'(OwnerDepth))
        && (u_dut.u_data_owner.write_ptr_q
            == OwnerPtrW'(u_dut.u_data_owner.gen_flops.read_ptr_q + u_dut.u_data_owner.count_q))
        && (u_dut.u_share_sva.owner_wr_q
            == 5'(u_dut.u_share_sva.owner_rd_q + u_dut.u_share_sva.owner_count_q))
        && (owed_q == OwedW'(u_dut.u_data_owner.count_q));
    for (int slot = 0; slot < OwnerDepth; slot++) begin
      if (slot < int'(u_dut.u_data_owner.count_q)) begin
        lemma_ok &= u_dut.u_share_sva.owner_q[5'(u_dut.u_share_sva.owner_rd_q + 5'(slot))]
            == u_dut.u_data_owner.gen_flops.mem_q[OwnerPtrW'(u_dut.u_data_owner.gen_flops.read_ptr_q
                                                               + OwnerPtrW'(slot))];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      share_lemma : assert (lemma_ok);
    end
  end

endmodule
