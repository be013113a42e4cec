// =============================================================================
// eu_fft_pkg.sv : FFT datapath types, rounding and pipeline depths
// =============================================================================

package eu_fft_pkg;

  import eu_pkg::*;
  import eu_math_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned SumW = 32;  // exact butterfly and window sums
  localparam int unsigned FracW = TwiddleQ;
  localparam int unsigned HighW = SumW - FracW;
  localparam int unsigned TwiddleIdxW = 8;
  localparam int unsigned TimeW = HalfBinW;
  localparam int unsigned LaneSatW = 4;  // I and Q of both lanes
  localparam int unsigned SatSources = FftStages + 1;  // window and every stage

  // ===========================================================================
  // Pipeline depths
  // ===========================================================================

  // Depth counts pipeline advances from the input register, which is depth 0.
  // The window product sits at depth 2 and the windowed pair at depth 3.
  localparam int unsigned WindowDepth = 3;
  localparam int unsigned PlainStages = 2;  // stages 0 and 1 have no multiplier
  localparam int unsigned PlainLatency = 1;
  localparam int unsigned MultLatency = 4;
  localparam int unsigned DepthW = 10;
  localparam int unsigned RamDelayMinBits = 512;  // commutators from this size use a RAM

  function automatic int unsigned stage_latency(input int unsigned stage);
    return (stage < PlainStages) ? PlainLatency : MultLatency;
  endfunction

  // depth of the output register of a stage
  function automatic int unsigned stage_depth(input int unsigned stage);
    int unsigned depth;
    depth = WindowDepth;
    for (int unsigned s = 0; s <= stage; s++) begin
      if (s > 0) begin
        depth += 1 << (s - 1);
      end
      depth += stage_latency(s);
    end
    return depth;
  endfunction

  // depth of the pair presented to a stage, after the commutator before it
  function automatic int unsigned stage_input_depth(input int unsigned stage);
    return stage_depth(stage) - stage_latency(stage);
  endfunction

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [TwiddleW-1:0] re;    // c
    logic signed [TwiddleW-1:0] sum;   // c + d
    logic signed [TwiddleW-1:0] diff;  // d - c
  } twiddle_t;

  // exact sum reduced to what the rounding needs
  typedef struct packed {
    logic signed [HighW-1:0] high;        // bits 31:14
    logic                    above_half;
    logic                    at_half;
    logic                    zero;        // bits 13:0 are zero
  } pre_round_t;

  // ===========================================================================
  // Rounding
  // ===========================================================================

  // The pipeline registers keep 32-bit sums, which are sign-extended to the
  // width of eu_math_pkg's rounder.
  function automatic pre_round_t pre_round(input logic signed [SumW-1:0] value);
    wide_pre_round_t wide;
    pre_round_t      result;
    wide              = wide_pre_round(WideSumW'(value));
    result.high       = HighW'(wide.high);
    result.above_half = wide.above_half;
    result.at_half    = wide.at_half;
    result.zero       = wide.zero;
    return result;
  endfunction

  // pre_round of value * 2^14
  function automatic pre_round_t pre_round_whole(input logic signed [IqW+1:0] value);
    pre_round_t result;
    result.high       = HighW'(value);
    result.above_half = 1'b0;
    result.at_half    = 1'b0;
    result.zero       = 1'b1;
    return result;
  endfunction

  function automatic rounded_t round_sat(input pre_round_t pre, input logic halve);
    wide_pre_round_t wide;
    wide.high       = {{(WideHighW - HighW) {pre.high[HighW-1]}}, pre.high};
    wide.above_half = pre.above_half;
    wide.at_half    = pre.at_half;
    wide.zero       = pre.zero;
    return wide_round_sat(wide, halve);
  endfunction

endpackage
