// =============================================================================
// eu_det_hold_cov.sv : angle sample stream cover points
// =============================================================================

module eu_det_hold_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic record_taken_i,
    input logic snap_en_i,
    input logic waiting_i,
    input logic hold_free_i
);

  // Record sent to eu_ang without a snapshot hold
  cov_ang_without_snap: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_taken_i && !snap_en_i);

  // First element of a record waits because every hold is claimed
  cov_holds_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_i && snap_en_i && !hold_free_i);

endmodule

bind eu_det_hold eu_det_hold_cov u_hold_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_taken_i(smp_take && elem_last && !flush_i),
    .snap_en_i     (snap_en_i),
    .waiting_i     (ang_en_i && beat_valid_i && !beat_i.err && doppler_valid && loan_i &&
                    (chan_q == '0) && !flush_i),
    .hold_free_i   (hold_free)
);
