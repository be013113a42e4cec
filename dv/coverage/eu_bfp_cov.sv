// =============================================================================
// eu_bfp_cov.sv : block-floating-point cube cover points
// =============================================================================

module eu_bfp_cov
  import eu_pkg::*;
  import eu_bfp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_i,
    input logic                dc_bfp_i,
    input logic                snap_en_i,
    input logic                ang_en_i,
    input logic [FftLog2W-1:0] fft_log2_i,

    // Shared encoder of the Doppler-cube writer
    input logic                lower_word_i,
    input logic                upper_word_i,
    input logic [HalfBinW-1:0] k_i,
    input cplx_t               pair_even_i,
    input cplx_t               pair_odd_i,
    input bfp_word_t           word_i,
    input logic                writer_holds_i,

    // Gather decode and the shared gather client
    input logic decode_valid_i,
    input logic decode_odd_i,
    input logic gather_beat_i,
    input logic gather_dar_i,

    // Job stops
    input logic take_abort_i,
    input logic rd_err_i,
    input logic wr_err_i,
    input logic wr_err_dc_i
);

  // ===========================================================================
  // Words written by each stream
  // ===========================================================================

  logic                lower_written;
  logic                upper_written;
  logic [HalfBinW-1:0] last_odd;
  logic [HalfBinW-1:0] upper_k_q;

  assign lower_written = dc_bfp_i && lower_word_i && !flush_i;
  assign upper_written = dc_bfp_i && upper_word_i && !flush_i;
  assign last_odd      = (HalfBinW'(1) << (fft_log2_i - FftLog2W'(1))) - HalfBinW'(1);

  // The upper word of a block is formed one cycle after the lower word, so
  // its odd bin is the one the lower word was formed with
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_k_q <= '0;
    end else if (lower_word_i) begin
      upper_k_q <= k_i;
    end
  end

  // ===========================================================================
  // Mantissa clip
  // ===========================================================================

  // A value clips when it rounds past 63 at its exponent, which is exactly
  // when 2v >= 127 * 2^e. Exponent 0 never rounds.
  function automatic logic clips(input logic signed [IqW-1:0] value,
                                 input logic [BfpExpW-1:0] expo);
    logic signed [IqW+2:0] twice;
    logic signed [IqW+2:0] limit;
    twice = (IqW + 3)'(value) <<< 1;
    limit = (IqW + 3)'(127) <<< expo;
    return (expo != '0) && (twice >= limit);
  endfunction

  logic [3:0] value_clips;
  logic       word_clips;
  logic       clips_saturate;

  assign value_clips = {clips(pair_odd_i.q, word_i.expo), clips(pair_odd_i.i, word_i.expo),
                        clips(pair_even_i.q, word_i.expo), clips(pair_even_i.i, word_i.expo)};
  assign word_clips = |value_clips;

  assign clips_saturate = (!value_clips[0] || (word_i.even_i == BfpMantW'(63)))
                       && (!value_clips[1] || (word_i.even_q == BfpMantW'(63)))
                       && (!value_clips[2] || (word_i.odd_i == BfpMantW'(63)))
                       && (!value_clips[3] || (word_i.odd_q == BfpMantW'(63)));

  // Clipped values saturate
  a_clip_saturates: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lower_written || upper_written) |-> clips_saturate)
    else $error("%m: a value past 63.5 * 2^e was not saturated to 63");

  // ===========================================================================
  // Gather client history
  // ===========================================================================

  logic beat_q;
  logic beat_dar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= 1'b0;
      beat_dar_q <= 1'b0;
    end else begin
      beat_q     <= gather_beat_i && !flush_i;
      beat_dar_q <= gather_dar_i;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  `define EU_BFP_COVER(name, prop) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

  `define EU_BFP_EXPO_COVER(e) \
    `EU_BFP_COVER(cov_lower_expo``e, lower_written && (word_i.expo == BfpExpW'(e))) \
    `EU_BFP_COVER(cov_upper_expo``e, upper_written && (word_i.expo == BfpExpW'(e)))

  // Exponents
  `EU_BFP_EXPO_COVER(0)
  `EU_BFP_EXPO_COVER(1)
  `EU_BFP_EXPO_COVER(2)
  `EU_BFP_EXPO_COVER(3)
  `EU_BFP_EXPO_COVER(4)
  `EU_BFP_EXPO_COVER(5)
  `EU_BFP_EXPO_COVER(6)
  `EU_BFP_EXPO_COVER(7)
  `EU_BFP_EXPO_COVER(8)
  `EU_BFP_EXPO_COVER(9)

  // Clipped mantissa
  `EU_BFP_COVER(cov_lower_clip, lower_written && word_clips)
  `EU_BFP_COVER(cov_upper_clip, upper_written && word_clips)

  // First and last blocks of each half-line
  `EU_BFP_COVER(cov_lower_first_block, lower_written && (k_i == HalfBinW'(1)))
  `EU_BFP_COVER(cov_lower_last_block, lower_written && (k_i == last_odd))
  `EU_BFP_COVER(cov_upper_first_block, upper_written && (upper_k_q == HalfBinW'(1)))
  `EU_BFP_COVER(cov_upper_last_block, upper_written && (upper_k_q == last_odd))

  // Gather decode by bin parity and snapshot path
  `EU_BFP_COVER(cov_decode_even_snap, dc_bfp_i && decode_valid_i && !decode_odd_i
                                      && snap_en_i && !ang_en_i)
  `EU_BFP_COVER(cov_decode_odd_snap, dc_bfp_i && decode_valid_i && decode_odd_i
                                     && snap_en_i && !ang_en_i)
  `EU_BFP_COVER(cov_decode_even_ang, dc_bfp_i && decode_valid_i && !decode_odd_i && ang_en_i)
  `EU_BFP_COVER(cov_decode_odd_ang, dc_bfp_i && decode_valid_i && decode_odd_i && ang_en_i)

  // DAR word and snapshot element in consecutive cycles
  `EU_BFP_COVER(cov_dar_then_snapshot, dc_bfp_i && gather_beat_i && !flush_i && !gather_dar_i
                                       && beat_q && beat_dar_q)
  `EU_BFP_COVER(cov_snapshot_then_dar, dc_bfp_i && gather_beat_i && !flush_i && gather_dar_i
                                       && beat_q && !beat_dar_q)

  // Abort and error responses while the writer holds compressed writes
  `EU_BFP_COVER(cov_abort_writes, take_abort_i && !flush_i && dc_bfp_i && writer_holds_i)
  `EU_BFP_COVER(cov_err_writes, (rd_err_i || wr_err_i) && !flush_i && dc_bfp_i && writer_holds_i)
  `EU_BFP_COVER(cov_err_dc_burst, wr_err_dc_i && !flush_i && dc_bfp_i && writer_holds_i)

  `undef EU_BFP_EXPO_COVER
  `undef EU_BFP_COVER

endmodule

// The writer holds compressed writes while its buffer has beats, a beat waits
// at its output or a command is open. Words still in the lane registers and
// bursts waiting only for their responses do not count.
bind eu_top eu_bfp_cov u_bfp_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush),
    .dc_bfp_i      (cfg.dc_bfp),
    .snap_en_i     (cfg.snap_en),
    .ang_en_i      (cfg.ang_en),
    .fft_log2_i    (cfg.fft_log2),
    .lower_word_i  (u_fft.u_dcw.lower_word),
    .upper_word_i  (u_fft.u_dcw.upper_word_q),
    .k_i           (u_fft.u_dcw.k_i),
    .pair_even_i   (u_fft.u_dcw.pair_even),
    .pair_odd_i    (u_fft.u_dcw.pair_odd),
    .word_i        (u_fft.u_dcw.word),
    .writer_holds_i(u_fft.u_dcw.count_q[0] != '0 || u_fft.u_dcw.count_q[1] != '0
                    || u_fft.u_dcw.upper_pending_q || u_fft.u_dcw.held_q
                    || u_fft.u_dcw.cmd_valid_q || u_fft.u_dcw.open_q),
    .decode_valid_i(u_det.u_bfp.valid_i && !u_det.snap_raw.err),
    .decode_odd_i  (u_det.u_bfp.odd_i),
    .gather_beat_i (u_det.u_share.data_valid_i),
    .gather_dar_i  (u_det.u_share.dar_data_valid_o),
    .take_abort_i  (u_job.take_abort),
    .rd_err_i      (u_job.rd_data_err),
    .wr_err_i      (u_job.wr_data_err),
    .wr_err_dc_i   (u_job.wr_data_err && (u_job.wr_err_i.client == 3'(WrDc)))
);
