// =============================================================================
// eu_ang_pow.sv : angle power sums and argmax
// =============================================================================

`include "eu_assert.svh"

module eu_ang_pow
  import eu_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    // butterfly output and its tag
    input  logic                valid_i,
    input  logic                stream_i,      // both lanes are candidate terms
    input  logic                single_i,      // lane 0 alone is a candidate
    input  logic                prev_i,        // lane 0 adds into the low sum
    input  logic                next_i,        // lane 0 adds into the high sum
    input  logic                first_i,       // first term of a sum
    input  logic                last_i,        // last term of a sum
    input  logic  [AngColW-1:0] index_lo_i,
    input  logic  [AngColW-1:0] index_hi_i,
    input  cplx_t               lane0_i,
    input  cplx_t               lane1_i,
    // argmax
    input  logic                clear_i,       // forget the best candidate
    output logic  [AngPowW-1:0] sum_lo_o,
    output logic  [AngPowW-1:0] sum_hi_o,
    output logic  [AngPowW-1:0] best_o,
    output logic  [AngColW-1:0] best_index_o,
    output logic                busy_o
);

  localparam int unsigned MagW = 2 * IqW;  // two squares of at most 2^30

  // one term of a sum
  typedef struct packed {
    logic               high;   // adds into the high sum
    logic               first;
    logic               cand;   // completes a candidate
    logic [AngColW-1:0] index;
  } term_t;

  // ===========================================================================
  // Lane order
  // ===========================================================================

  // A stream operation is followed by a free cycle, in which its lane 1 is
  // squared. Two squaring multipliers then serve both lanes.
  logic                hold_valid_q;
  logic                hold_first_q;
  logic                hold_last_q;
  logic  [AngColW-1:0] hold_index_q;
  cplx_t               hold_q;
  term_t               term;
  cplx_t               operand;
  logic                term_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (flush_i) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= valid_i && stream_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_first_q <= first_i;
    hold_last_q  <= last_i;
    hold_index_q <= index_hi_i;
    hold_q       <= lane1_i;
  end

  always_comb begin
    if (hold_valid_q) begin
      operand = hold_q;
      term_valid = 1'b1;
      term = '{high: 1'b1, first: hold_first_q, cand: hold_last_q, index: hold_index_q};
    end else begin
      operand = lane0_i;
      term_valid = valid_i && (stream_i || single_i || prev_i || next_i);
      term = '{
          high: next_i,
          first: first_i,
          cand: last_i && (stream_i || single_i),
          index: index_lo_i
      };
    end
  end

  // ===========================================================================
  // Magnitude
  // ===========================================================================

  logic             mag_valid_q;
  term_t            mag_term_q;
  logic  [MagW-1:0] mag_q;
  logic  [MagW-1:0] mag;
  logic  [ IqW-1:0] size_re;
  logic  [ IqW-1:0] size_im;

  // |x| of -32768 is 32768, which fits the unsigned 16 bits.
  assign size_re = operand.i[IqW-1] ? IqW'(-operand.i) : IqW'(operand.i);
  assign size_im = operand.q[IqW-1] ? IqW'(-operand.q) : IqW'(operand.q);

  // Both squares are summed as one tree of folded partial products: bit i of
  // m adds m_i 2^2i and, for every higher bit j, m_i m_j 2^(i+j+1).
  always_comb begin
    mag = '0;
    for (int b = 0; b < IqW; b++) begin
      mag = mag + (((MagW'(size_re >> (b + 1)) << (2 * b + 2)) | (MagW'(1) << (2 * b))) &
                   {MagW{size_re[b]}});
      mag = mag + (((MagW'(size_im >> (b + 1)) << (2 * b + 2)) | (MagW'(1) << (2 * b))) &
                   {MagW{size_im[b]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
    end else if (flush_i) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= term_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    mag_term_q <= term;
    mag_q      <= mag;
  end

  // ===========================================================================
  // Sums over rows
  // ===========================================================================

  logic [AngPowW-1:0] sum_lo_q;
  logic [AngPowW-1:0] sum_hi_q;
  logic [AngPowW-1:0] sum_base;
  logic               cand_valid_q;
  logic               cand_high_q;
  logic [AngColW-1:0] cand_index_q;

  assign sum_base = mag_term_q.first ? '0 : mag_term_q.high ? sum_hi_q : sum_lo_q;

  always_ff @(posedge clk_i) begin
    if (mag_valid_q && !mag_term_q.high) begin
      sum_lo_q <= sum_base + AngPowW'(mag_q);
    end
    if (mag_valid_q && mag_term_q.high) begin
      sum_hi_q <= sum_base + AngPowW'(mag_q);
    end
    cand_high_q  <= mag_term_q.high;
    cand_index_q <= mag_term_q.index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (flush_i) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= mag_valid_q && mag_term_q.cand;
    end
  end

  assign sum_lo_o = sum_lo_q;
  assign sum_hi_o = sum_hi_q;

  // ===========================================================================
  // Best candidate
  // ===========================================================================

  // Candidates arrive out of index order, so a tie goes to the lower index.
  logic [AngPowW-1:0] cand_value;
  logic               best_valid_q;
  logic [AngPowW-1:0] best_q;
  logic [AngColW-1:0] best_index_q;
  logic               take;

  assign cand_value = cand_high_q ? sum_hi_q : sum_lo_q;
  assign take = !best_valid_q || (cand_value > best_q) ||
      ((cand_value == best_q) && (cand_index_q < best_index_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else if (flush_i || clear_i) begin
      best_valid_q <= 1'b0;
    end else if (cand_valid_q) begin
      best_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_q && take) begin
      best_q       <= cand_value;
      best_index_q <= cand_index_q;
    end
  end

  assign best_o       = best_q;
  assign best_index_o = best_index_q;
  assign busy_o       = hold_valid_q || mag_valid_q || cand_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT(one_kind, valid_i |-> $onehot0({stream_i, single_i, prev_i, next_i}))
  `EU_ASSERT(lane_slot_free, hold_valid_q |-> !valid_i)
  `EU_ASSERT(clear_when_idle, clear_i |-> !busy_o)

endmodule
