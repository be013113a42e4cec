// =============================================================================
// eu_det_share_cov.sv : gather client handover cover points
// =============================================================================

module eu_det_share_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic cmd_take_i,
    input logic dar_sel_i,
    input logic owed_i,
    input logic beat_i,
    input logic beat_dar_i
);

  // Owner of the last command and of the last beat. A beat owner is
  // forgotten once nothing is owed, so a handover counts only between beats
  // of one stretch of traffic.
  logic last_cmd_dar_q;
  logic last_beat_dar_q;
  logic last_beat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_cmd_dar_q    <= 1'b0;
      last_beat_dar_q   <= 1'b0;
      last_beat_valid_q <= 1'b0;
    end else if (flush_i) begin
      last_cmd_dar_q    <= 1'b0;
      last_beat_dar_q   <= 1'b0;
      last_beat_valid_q <= 1'b0;
    end else begin
      if (cmd_take_i) begin
        last_cmd_dar_q <= dar_sel_i;
      end
      if (beat_i) begin
        last_beat_dar_q   <= beat_dar_i;
        last_beat_valid_q <= 1'b1;
      end else if (!owed_i) begin
        last_beat_valid_q <= 1'b0;
      end
    end
  end

  `define EU_SHARE_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  // Commands: the select changes while the previous command's beats are
  // still owed
  `EU_SHARE_COVER(cov_cmd_snapshot_to_dar, cmd_take_i && !flush_i && owed_i
                                           && dar_sel_i && !last_cmd_dar_q)
  `EU_SHARE_COVER(cov_cmd_dar_to_snapshot, cmd_take_i && !flush_i && owed_i
                                           && !dar_sel_i && last_cmd_dar_q)

  // Beats: consecutive beats of one stretch go to different owners
  `EU_SHARE_COVER(cov_beat_snapshot_to_dar, beat_i && last_beat_valid_q
                                            && beat_dar_i && !last_beat_dar_q)
  `EU_SHARE_COVER(cov_beat_dar_to_snapshot, beat_i && last_beat_valid_q
                                            && !beat_dar_i && last_beat_dar_q)

  `undef EU_SHARE_COVER

endmodule

bind eu_det_share eu_det_share_cov u_share_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (flush_i),
    .cmd_take_i(cmd_take),
    .dar_sel_i (dar_sel_i),
    .owed_i    (data_head_valid),
    .beat_i    (data_valid_i && data_head_valid && !flush_i),
    .beat_dar_i(data_head_dar)
);
