// =============================================================================
// eu_drain_check.sv : write clients empty at every pass end
// =============================================================================

module eu_drain_check
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 job_start_i,
    input logic                 dop_start_i,
    input logic                 dop_done_i,
    input logic                 rng_start_i,
    input logic                 range_pass_i,
    input logic                 flush_i,
    input logic                 wr_idle_i,
    input logic                 fft_busy_i,
    input logic                 nci_busy_i,
    input logic                 det_busy_i,
    input logic                 cm_busy_i,
    input logic                 ang_busy_i,
    input logic [WrClients-1:0] cmd_valid_i,
    input logic [WrClients-1:0] cmd_ready_i,
    input logic [WrClients-1:0] beat_valid_i
);

  localparam int unsigned CountW = 32;
  localparam logic [CountW-1:0] NoMargin = '1;

  // ===========================================================================
  // Pass ends
  // ===========================================================================

  // The first cycle of the range pass or of the completion command is the
  // first cycle after a drain or a flush. A range pass that follows a
  // Doppler pass ends that pass's drain.

  logic cpl_valid_q;
  logic range_pass_q;
  logic flush_q;
  logic doppler_q;
  logic cpl_start;
  logic dop_end;
  logic rng_end;
  logic flush_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      range_pass_q <= 1'b0;
      flush_q      <= 1'b0;
      doppler_q    <= 1'b0;
    end else begin
      cpl_valid_q  <= cmd_valid_i[WrCpl];
      range_pass_q <= range_pass_i;
      flush_q      <= flush_i;
      if (job_start_i || dop_end) begin
        doppler_q <= 1'b0;
      end else if (dop_start_i) begin
        doppler_q <= 1'b1;
      end
    end
  end

  assign cpl_start = cmd_valid_i[WrCpl] && !cpl_valid_q;
  assign flush_end = cpl_start && flush_q;
  assign rng_end   = cpl_start && !flush_q && range_pass_q;
  assign dop_end   = doppler_q && !flush_q && (rng_start_i || (cpl_start && !range_pass_q));

  // ===========================================================================
  // Held work
  // ===========================================================================

  logic dop_held;
  logic all_held;

  assign dop_held = fft_busy_i || nci_busy_i || cmd_valid_i[WrDc] || beat_valid_i[WrDc]
                 || (!range_pass_i && (cmd_valid_i[WrPm] || beat_valid_i[WrPm]));
  assign all_held = dop_held || det_busy_i || cm_busy_i || ang_busy_i
                 || ((cmd_valid_i | beat_valid_i) & ~(WrClients'(1) << WrCpl)) != '0;

  drain_doppler_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dop_end |-> !dop_held && wr_idle_i)
  else
    $error(
        "%m: drain_doppler_end, eu_fft busy %0b, eu_nci busy %0b, write commands %b, beats %b, eu_wr idle %0b",
        fft_busy_i,
        nci_busy_i,
        cmd_valid_i,
        beat_valid_i,
        wr_idle_i
    );

  drain_range_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rng_end |-> !all_held && wr_idle_i)
  else
    $error(
        "%m: drain_range_end, eu_det busy %0b, eu_cm busy %0b, eu_ang busy %0b, write commands %b, beats %b, eu_wr idle %0b",
        det_busy_i,
        cm_busy_i,
        ang_busy_i,
        cmd_valid_i,
        beat_valid_i,
        wr_idle_i
    );

  drain_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_start |-> !all_held && wr_idle_i)
  else
    $error(
        "%m: drain_completion, after a flush %0b, eu_fft busy %0b, eu_nci busy %0b, eu_det busy %0b, eu_cm busy %0b, eu_ang busy %0b, write commands %b, beats %b, eu_wr idle %0b",
        flush_q,
        fft_busy_i,
        nci_busy_i,
        det_busy_i,
        cm_busy_i,
        ang_busy_i,
        cmd_valid_i,
        beat_valid_i,
        wr_idle_i
    );

  // ===========================================================================
  // Margin of the Doppler-cube writer
  // ===========================================================================

  // Cycles from the last Doppler-cube command taken by eu_wr to dop_done, the
  // smallest over the test, and the Doppler passes that ended with eu_fft
  // still busy. A command taken after dop_done leaves the margin at zero.

  logic [CountW-1:0] since_cmd_q;
  logic [CountW-1:0] margin_q;
  logic [CountW-1:0] dop_ends_q;
  logic [CountW-1:0] rng_ends_q;
  logic [CountW-1:0] flush_ends_q;
  logic [CountW-1:0] busy_at_done_q;
  logic              dc_take;
  logic              done_seen_q;

  assign dc_take = cmd_valid_i[WrDc] && cmd_ready_i[WrDc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_cmd_q    <= '0;
      margin_q       <= NoMargin;
      dop_ends_q     <= '0;
      rng_ends_q     <= '0;
      flush_ends_q   <= '0;
      busy_at_done_q <= '0;
      done_seen_q    <= 1'b0;
    end else begin
      since_cmd_q <= (dc_take || job_start_i) ? '0 : since_cmd_q + CountW'(1);
      if (job_start_i) begin
        done_seen_q <= 1'b0;
      end else if (dop_done_i) begin
        done_seen_q <= 1'b1;
      end
      if (dop_done_i && since_cmd_q < margin_q) begin
        margin_q <= since_cmd_q;
      end
      if (dc_take && done_seen_q) begin
        margin_q <= '0;
      end
      if (dop_done_i && fft_busy_i) begin
        busy_at_done_q <= busy_at_done_q + CountW'(1);
      end
      dop_ends_q   <= dop_ends_q + CountW'(dop_end);
      rng_ends_q   <= rng_ends_q + CountW'(rng_end);
      flush_ends_q <= flush_ends_q + CountW'(flush_end);
    end
  end

  final begin
    $display(
        "DRAIN CHECK Doppler ends %0d, range ends %0d, flush ends %0d, eu_fft busy at dop_done %0d, least cycles from the last Doppler-cube command to dop_done %0d",
        dop_ends_q, rng_ends_q, flush_ends_q, busy_at_done_q,
        (margin_q == NoMargin) ? 0 : margin_q);
  end

endmodule

bind eu_top eu_drain_check u_drain_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_start_i (job_start),
    .dop_start_i (dop_start),
    .dop_done_i  (dop_done),
    .rng_start_i (rng_start),
    .range_pass_i(range_pass),
    .flush_i     (flush),
    .wr_idle_i   (wr_idle),
    .fft_busy_i  (fft_busy),
    .nci_busy_i  (nci_busy),
    .det_busy_i  (det_busy),
    .cm_busy_i   (cm_busy),
    .ang_busy_i  (ang_busy),
    .cmd_valid_i (wr_cmd_valid),
    .cmd_ready_i (wr_cmd_ready),
    .beat_valid_i(wr_beat_valid)
);
