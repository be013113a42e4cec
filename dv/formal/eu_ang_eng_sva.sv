// =============================================================================
// eu_ang_eng_sva.sv : bank conflict check of the angle engine
// =============================================================================

// Word w of a grid or scratch pair sits in bank parity(w) of the pair. The
// engine makes up to four accesses a cycle: the upper and lower reads of an
// operation and the two writes of a butterfly result. Both words of a
// butterfly, read or written, must fall in different banks of their pair,
// and no bank may be requested twice. The engine drives its requests from
// registers, so the accesses are taken a cycle ahead (the operation formed
// and the result one stage before the output tail) and the banks requested
// in the next cycle must be exactly theirs, unless a flush came between.

module eu_ang_eng_sva
  import eu_pkg::*;
#(
    parameter int unsigned WordW = 9,
    parameter int unsigned PairW = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,
    // operation formed this cycle
    input logic                      op_read_i,
    input logic                      op_bfly_i,
    input logic      [    PairW-1:0] op_src_i,
    input logic                      op_upper_odd_i,
    input logic      [    WordW-1:0] read_p_i,
    input logic      [    WordW-1:0] read_q_i,
    // butterfly results one stage before the output
    input logic                      next_valid_i,
    input logic                      next_write0_i,
    input logic                      next_write1_i,
    input logic      [    PairW-1:0] next_dst_i,
    input logic      [    WordW-1:0] next_word0_i,
    input logic      [    WordW-1:0] next_word1_i,
    // requests as driven
    input bank_req_t [ AngBanks-1:0] bank_req_i,
    // sequencing counters
    input logic                      fft_i,
    input logic                      between_i,
    input logic                      issuing_i,
    input logic                      pipe_busy_i,
    input logic      [          2:0] stage_i,
    input logic      [          2:0] log2_i,
    input logic      [  AngColW-2:0] col_i,
    input logic      [  AngColW-2:0] last_col_i,
    input logic      [AngElBinW-1:0] row_i,
    input logic      [AngElBinW-1:0] rows_i
);

  localparam int unsigned Pairs = 5;
  localparam int unsigned PairGrid0 = 3;
  localparam int unsigned CountW = 3;

  // ===========================================================================
  // Bank of each access
  // ===========================================================================

  // scratch pairs 0 to 2 from BankScr, grid pairs 3 and 4 from BankGrid
  function automatic int unsigned first_bank(input logic [PairW-1:0] pair);
    if (int'(pair) >= PairGrid0) begin
      return BankGrid + 2 * (int'(pair) - PairGrid0);
    end
    return BankScr + 2 * int'(pair);
  endfunction

  logic [AngBanks-1:0][CountW-1:0] uses;
  logic [AngBanks-1:0]             accessed_d;
  logic [AngBanks-1:0]             twice_d;
  logic                            pairs_known_d;
  logic                            write_split_d;

  // the lower word of a read takes the other bank of the pair
  always_comb begin
    uses = '0;
    if (op_read_i) begin
      uses[first_bank(op_src_i)+int'(op_upper_odd_i)] += 1'b1;
    end
    if (op_bfly_i) begin
      uses[first_bank(op_src_i)+int'(!op_upper_odd_i)] += 1'b1;
    end
    if (next_valid_i && next_write0_i) begin
      uses[first_bank(next_dst_i)+int'(^next_word0_i)] += 1'b1;
    end
    if (next_valid_i && next_write1_i) begin
      uses[first_bank(next_dst_i)+int'(^next_word1_i)] += 1'b1;
    end
    for (int bank = 0; bank < AngBanks; bank++) begin
      twice_d[bank]    = uses[bank] > CountW'(1);
      accessed_d[bank] = (uses[bank] != '0);
    end
  end

  assign pairs_known_d = (!op_read_i || (int'(op_src_i) < Pairs))
                      && (!(next_valid_i && (next_write0_i || next_write1_i))
                          || (int'(next_dst_i) < Pairs));
  assign write_split_d = !(next_valid_i && next_write1_i) || (!next_write0_i)
                      || ((^next_word0_i) != (^next_word1_i));

  // accesses of the next cycle
  logic [AngBanks-1:0] accessed_q;
  logic [AngBanks-1:0] twice_q;
  logic                pairs_known_q;
  logic                write_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accessed_q    <= '0;
      twice_q       <= '0;
      pairs_known_q <= 1'b1;
      write_split_q <= 1'b1;
    end else if (flush_i) begin
      accessed_q    <= '0;
      twice_q       <= '0;
      pairs_known_q <= 1'b1;
      write_split_q <= 1'b1;
    end else begin
      accessed_q    <= accessed_d;
      twice_q       <= twice_d;
      pairs_known_q <= pairs_known_d;
      write_split_q <= write_split_d;
    end
  end

  logic [AngBanks-1:0] requested;

  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_bank
    assign requested[bank] = bank_req_i[bank].req;
  end

  logic read_split;
  logic write_split;
  logic pairs_known;

  assign read_split  = !op_bfly_i || ((^read_p_i) != (^read_q_i));
  assign write_split = write_split_q;
  assign pairs_known = pairs_known_q;

  // Stage, butterfly and row counters stay within the transform, idle
  // counters are zero, and nothing is in flight between the steps
  logic counts_ok;

  assign counts_ok = (fft_i ? (stage_i < log2_i) : (stage_i == '0))
                  && (!between_i || (!issuing_i && !pipe_busy_i))
                  && (issuing_i || ((col_i == '0) && (row_i == '0)))
                  && (!(issuing_i && fft_i) || ((col_i <= last_col_i) && (row_i < rows_i)));

  // ===========================================================================
  // Properties
  // ===========================================================================

  // eng_banks: both words of every butterfly read and write in different
  //   banks of the pair, every access on a pair, no bank twice a cycle,
  //   and the requests driven are those of the accesses
  // eng_counts: the counters above, a lemma that makes eng_banks inductive

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      eng_banks :
      assert (read_split && write_split && pairs_known && (twice_q == '0) &&
              (requested == accessed_q));
      eng_counts : assert (counts_ok);
    end
  end

`else

  eng_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_split && write_split)
  else $error("%m: eng_banks, butterfly words in one bank");

  eng_banks_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pairs_known)
  else $error("%m: eng_banks_pair, pair out of range");

  eng_banks_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) twice_q == '0)
  else $error("%m: eng_banks_once, banks %h requested twice", twice_q);

  eng_banks_driven :
  assert property (@(posedge clk_i) disable iff (!rst_ni) requested == accessed_q)
  else $error("%m: eng_banks_driven, requested %h for accesses %h", requested, accessed_q);

  eng_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok)
  else $error("%m: eng_counts, stage %0d col %0d row %0d", stage_i, col_i, row_i);

`endif

endmodule

bind eu_ang_eng eu_ang_eng_sva #(
    .WordW(WordW),
    .PairW(PairW)
) u_eng_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush_i),
    .op_read_i     (op_read.read),
    .op_bfly_i     (op_read.bfly),
    .op_src_i      (op_read.src),
    .op_upper_odd_i(op_read.upper_odd),
    .read_p_i      (read_p),
    .read_q_i      (read_q),
    .next_valid_i  (next_tail.valid),
    .next_write0_i (next_tail.write0),
    .next_write1_i (next_tail.write1),
    .next_dst_i    (next_tail.dst),
    .next_word0_i  (next_tail.word0),
    .next_word1_i  (next_tail.word1),
    .bank_req_i    (bank_req_o),
    .fft_i         ((state_q == StAz) || (state_q == StEl)),
    .between_i     (state_q inside {StIdle, StLqP, StLqQ, StResult}),
    .issuing_i     (issuing_q),
    .pipe_busy_i   (pipe_busy),
    .stage_i       (stage_q),
    .log2_i        (run_log2),
    .col_i         (col_q),
    .last_col_i    (run_last_col),
    .row_i         (row_q),
    .rows_i        (run_rows)
);
