// =============================================================================
// eu_pk_peak.sv : candidate queue and 3 by 3 peak confirmation
// =============================================================================

`include "eu_assert.svh"

module eu_pk_peak
  import eu_pkg::*;
#(
    parameter int unsigned Slots    = 3,
    parameter int unsigned SlotW    = 2,
    parameter int unsigned WordW    = 8,
    parameter int unsigned LoadCntW = 10
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  cfg_t                               cfg_i,
    input  logic                               start_i,
    input  logic                               flush_i,
    input  logic                               halt_i,
    input  logic  [LoadCntW-1:0]               loads_done_i,
    input  logic                               grant_i,
    output logic                               rd_req_o,
    output logic  [   WordW-1:0]               rd_addr_o,
    input  logic  [   Slots-1:0][AxiDataW-1:0] rdata_i,
    input  logic                               cand_valid_i,
    output logic                               cand_ready_o,
    input  cand_t                              cand_i,
    output logic                               det_valid_o,
    input  logic                               det_ready_i,
    output det_t                               det_o,
    output logic                               marker_o,
    output logic                               busy_o
);

  localparam int unsigned CandDepth = 4;
  localparam int unsigned CandCntW = $clog2(CandDepth + 1);
  localparam int unsigned WordBits = 32;
  localparam int unsigned Rows = 3;  // k-1, k, k+1
  localparam int unsigned Offsets = 3;  // r-1, r, r+1

  typedef enum logic [2:0] {
    StIdle,
    StReadLow,
    StReadHigh,
    StTail,
    StEmit
  } state_e;

  // ===========================================================================
  // Candidate queue
  // ===========================================================================

  logic                 head_valid;
  cand_t                head;
  logic                 head_pop;
  logic  [CandCntW-1:0] cand_count;

  eu_fifo #(
      .Width($bits(cand_t)),
      .Depth(CandDepth)
  ) u_cand (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cand_valid_i),
      .in_ready_o (cand_ready_o),
      .in_data_i  (cand_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (cand_count)
  );

  // ===========================================================================
  // Per-job values
  // ===========================================================================

  logic [ LoadCntW-1:0] last_row_q;
  logic [RangeCntW-1:0] range_q;
  logic [   RangeW-1:0] range_start_q;
  logic                 peak_en_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      last_row_q    <= (LoadCntW'(1) << cfg_i.fft_log2) - 1'b1;
      range_q       <= cfg_i.range_count;
      range_start_q <= cfg_i.range_start;
      peak_en_q     <= cfg_i.peak_en;
    end
  end

  // ===========================================================================
  // Row position
  // ===========================================================================

  // Slot base + 0, 1 and 2 (modulo 3) hold rows k-1, k and k+1, because the
  // row loaded j-th (D-1, 0, 1, ...) is placed in slot j modulo 3.

  logic                running_q;
  logic [LoadCntW-1:0] row_q;
  logic [   SlotW-1:0] base_q;
  logic                rows_ready;
  logic                is_marker;
  logic                last_marker;

  assign rows_ready  = (loads_done_i > row_q + LoadCntW'(2));
  assign is_marker   = !head.cand;
  assign last_marker = is_marker && (row_q == last_row_q);

  // ===========================================================================
  // Check sequence
  // ===========================================================================

  state_e                           state_q;
  logic                             det_free;
  logic                             emit;
  logic                             emit_end;
  logic                             take_marker;
  logic                             begin_check;
  logic                             pass_q;
  logic                             pass_now;
  logic   [Offsets-1:0]             present_q;
  logic   [Offsets-1:0][RangeW-1:0] pos_q;
  logic                             two_words_q;
  logic                             read_pending_q;
  logic   [  WordW-1:0]             read_word_q;
  logic   [ RangeW-1:0]             low_pos;
  logic   [ RangeW-1:0]             high_pos;
  logic                             low_present;
  logic                             high_present;

  assign det_free     = !det_valid_o || det_ready_i;
  assign low_present  = (head.idx != '0);
  assign high_present = (RangeCntW'(head.idx) + 1'b1 < range_q);
  assign low_pos      = low_present ? head.idx - 1'b1 : head.idx;
  assign high_pos     = high_present ? head.idx + 1'b1 : head.idx;

  always_comb begin
    take_marker = 1'b0;
    begin_check = 1'b0;
    emit        = 1'b0;
    emit_end    = 1'b0;
    if (head_valid && !halt_i && !flush_i) begin
      if (state_q == StIdle) begin
        if (is_marker) begin
          if (!last_marker) begin
            take_marker = 1'b1;
          end else if (rows_ready && det_free) begin
            take_marker = 1'b1;
            emit_end    = 1'b1;
          end
        end else if (!peak_en_q) begin
          emit = det_free;
        end else if (rows_ready) begin
          begin_check = 1'b1;
        end
      end else if (state_q == StEmit) begin
        emit = pass_q && det_free;
      end
    end
  end

  assign head_pop  = take_marker || emit || (state_q == StEmit && !pass_q && !halt_i && !flush_i);
  assign marker_o  = take_marker;

  assign rd_req_o  = grant_i && !flush_i && (state_q == StReadLow || state_q == StReadHigh);
  assign rd_addr_o = (state_q == StReadLow) ? pos_q[0][RangeW-1:2] : pos_q[2][RangeW-1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      running_q      <= 1'b0;
      row_q          <= '0;
      base_q         <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      state_q        <= StIdle;
      running_q      <= 1'b0;
      row_q          <= '0;
      base_q         <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= rd_req_o;
      if (start_i) begin
        running_q <= 1'b1;
        row_q     <= '0;
        base_q    <= '0;
      end else if (take_marker) begin
        row_q     <= row_q + 1'b1;
        base_q    <= (base_q == SlotW'(Slots - 1)) ? '0 : base_q + 1'b1;
        running_q <= !emit_end;
      end
      unique case (state_q)
        StIdle: begin
          if (begin_check) begin
            state_q <= StReadLow;
          end
        end
        StReadLow: begin
          if (rd_req_o) begin
            state_q <= two_words_q ? StReadHigh : StTail;
          end
        end
        StReadHigh: begin
          if (rd_req_o) begin
            state_q <= StTail;
          end
        end
        StTail: begin
          state_q <= StEmit;
        end
        default: begin
          if (head_pop) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_check) begin
      present_q   <= {high_present, 1'b1, low_present};
      pos_q       <= {high_pos, head.idx, low_pos};
      two_words_q <= (low_pos[RangeW-1:2] != high_pos[RangeW-1:2]);
    end
    if (rd_req_o) begin
      read_word_q <= rd_addr_o;
    end
  end

  // ===========================================================================
  // Neighbour compare
  // ===========================================================================

  // Row k-1 and the earlier range neighbour of row k must be strictly lower,
  // the other five neighbours lower or equal, so of two equal neighbours
  // exactly one survives.

  logic [Rows-1:0][AxiDataW-1:0] row_word;

  always_comb begin
    logic [SlotW:0] slot;
    for (int unsigned row = 0; row < Rows; row++) begin
      slot = {1'b0, base_q} + (SlotW + 1)'(row);
      if (slot >= (SlotW + 1)'(Slots)) begin
        slot = slot - (SlotW + 1)'(Slots);
      end
      row_word[row] = rdata_i[slot[SlotW-1:0]];
    end
  end

  always_comb begin
    logic [PowerW-1:0] neighbour;
    logic              strict;
    pass_now = 1'b1;
    for (int unsigned row = 0; row < Rows; row++) begin
      for (int unsigned offset = 0; offset < Offsets; offset++) begin
        neighbour = row_word[row][pos_q[offset][1:0]*WordBits+:PowerW];
        strict    = (row == 0) || (row == 1 && offset == 0);
        if (present_q[offset] && !(row == 1 && offset == 1)
            && pos_q[offset][RangeW-1:2] == read_word_q) begin
          if (strict ? (head.power <= neighbour) : (head.power < neighbour)) begin
            pass_now = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_check) begin
      pass_q <= 1'b1;
    end else if (read_pending_q && !pass_now) begin
      pass_q <= 1'b0;
    end else if (state_q == StIdle) begin
      pass_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Detection output
  // ===========================================================================

  logic det_valid_q;
  det_t det_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q <= 1'b0;
    end else if (flush_i) begin
      det_valid_q <= 1'b0;
    end else if (emit || emit_end) begin
      det_valid_q <= 1'b1;
    end else if (det_ready_i) begin
      det_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_end) begin
      det_q      <= '0;
      det_q.last <= 1'b1;
    end else if (emit) begin
      det_q.det       <= 1'b1;
      det_q.last      <= 1'b0;
      det_q.doppler   <= row_q[DopplerW-1:0];
      det_q.range_bin <= range_start_q + head.idx;
      det_q.power     <= head.power;
      det_q.z         <= head.z;
      det_q.margin    <= head.margin;
      det_q.dflag     <= head.dflag;
      det_q.rflag     <= head.rflag;
      det_q.one_sided <= head.one_sided;
    end
  end

  assign det_valid_o = det_valid_q;
  assign det_o       = det_q;
  assign busy_o      = running_q || head_valid || det_valid_q || (state_q != StIdle);

  cfg_t unused_cfg;
  logic unused_cand_count;

  assign unused_cfg        = cfg_i;
  assign unused_cand_count = ^cand_count;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(cand_valid_known, cand_valid_i)
  `EU_ASSERT_KNOWN(det_ready_known, det_ready_i)
  `EU_ASSERT(candidate_in_row, head_valid && head.cand |-> RangeCntW'(head.idx) < range_q)
  `EU_ASSERT(candidates_while_running, head_valid |-> running_q)
  `EU_ASSERT(check_only_on_candidate, state_q != StIdle |-> head_valid && head.cand)
  `EU_ASSERT(emit_when_free, emit || emit_end |-> det_free)
  `EU_ASSERT(row_in_pass, running_q |-> row_q <= last_row_q)
  `EU_ASSERT(check_rows_loaded, rd_req_o |-> rows_ready)
  `EU_ASSERT_STABLE_HS(det_stable, det_valid_o, det_ready_i || flush_i, det_o)

endmodule
