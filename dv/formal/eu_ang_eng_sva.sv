// =============================================================================
// eu_ang_eng_sva.sv : bank conflict check of the angle engine
// =============================================================================

// Word w of a grid or scratch pair sits in bank parity(w) of the pair. The
// engine makes up to four accesses a cycle: the upper and lower reads of an
// operation and the two writes of a butterfly result. Both words of a
// butterfly, read or written, must fall in different banks of their pair,
// and no bank may be requested twice, so the banks requested are exactly
// the banks of the accesses. The operation words, the issue register and
// the output tail are internal signals.

module eu_ang_eng_sva
  import eu_pkg::*;
#(
    parameter int unsigned WordW = 9,
    parameter int unsigned PairW = 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    // operation formed this cycle
    input logic                     op_bfly_i,
    input logic      [   WordW-1:0] read_p_i,
    input logic      [   WordW-1:0] read_q_i,
    // bank requests of the reads formed last cycle
    input logic                     issue_read_i,
    input logic                     issue_bfly_i,
    input logic      [   PairW-1:0] issue_src_i,
    input logic                     issue_upper_odd_i,
    // butterfly results
    input logic                     out_valid_i,
    input logic                     out_write0_i,
    input logic                     out_write1_i,
    input logic      [   PairW-1:0] out_dst_i,
    input logic      [   WordW-1:0] out_word0_i,
    input logic      [   WordW-1:0] out_word1_i,
    // requests as driven
    input bank_req_t [AngBanks-1:0] bank_req_i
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

  logic                            upper_bank;
  logic                            lower_bank;
  logic [AngBanks-1:0][CountW-1:0] uses;
  logic [AngBanks-1:0]             twice;
  logic                            pairs_known;

  // the lower word of a read takes the other bank of the pair
  assign upper_bank = issue_upper_odd_i;
  assign lower_bank = !issue_upper_odd_i;

  always_comb begin
    uses = '0;
    if (issue_read_i) begin
      uses[first_bank(issue_src_i)+int'(upper_bank)] += 1'b1;
    end
    if (issue_bfly_i) begin
      uses[first_bank(issue_src_i)+int'(lower_bank)] += 1'b1;
    end
    if (out_valid_i && out_write0_i) begin
      uses[first_bank(out_dst_i)+int'(^out_word0_i)] += 1'b1;
    end
    if (out_valid_i && out_write1_i) begin
      uses[first_bank(out_dst_i)+int'(^out_word1_i)] += 1'b1;
    end
    for (int bank = 0; bank < AngBanks; bank++) begin
      twice[bank] = uses[bank] > CountW'(1);
    end
  end

  assign pairs_known = (!issue_read_i || (int'(issue_src_i) < Pairs))
                    && (!(out_valid_i && (out_write0_i || out_write1_i)) || (int'(out_dst_i) < Pairs));

  logic [AngBanks-1:0] requested;
  logic [AngBanks-1:0] accessed;

  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_bank
    assign requested[bank] = bank_req_i[bank].req;
    assign accessed[bank]  = (uses[bank] != '0);
  end

  logic read_split;
  logic write_split;

  assign read_split = !op_bfly_i || ((^read_p_i) != (^read_q_i));
  assign write_split = !(out_valid_i && out_write1_i) || (!out_write0_i)
                    || ((^out_word0_i) != (^out_word1_i));

  // ===========================================================================
  // Properties
  // ===========================================================================

  // eng_banks: both words of every butterfly read and write in different
  //   banks of the pair, every access on a pair, no bank twice a cycle,
  //   and the requests driven are those of the accesses

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      eng_banks :
      assert (read_split && write_split && pairs_known && (twice == '0) && (requested == accessed));
    end
  end

`else

  eng_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_split && write_split)
  else $error("%m: eng_banks, butterfly words in one bank");

  eng_banks_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pairs_known)
  else $error("%m: eng_banks_pair, source %0d destination %0d", issue_src_i, out_dst_i);

  eng_banks_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) twice == '0)
  else $error("%m: eng_banks_once, banks %h requested twice", twice);

  eng_banks_driven :
  assert property (@(posedge clk_i) disable iff (!rst_ni) requested == accessed)
  else $error("%m: eng_banks_driven, requested %h for accesses %h", requested, accessed);

`endif

endmodule

bind eu_ang_eng eu_ang_eng_sva #(
    .WordW(WordW),
    .PairW(PairW)
) u_eng_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .op_bfly_i        (op_read.bfly),
    .read_p_i         (read_p),
    .read_q_i         (read_q),
    .issue_read_i     (issue_read),
    .issue_bfly_i     (issue_bfly),
    .issue_src_i      (issue_q.src),
    .issue_upper_odd_i(issue_q.upper_odd),
    .out_valid_i      (out_tail.valid),
    .out_write0_i     (out_tail.write0),
    .out_write1_i     (out_tail.write1),
    .out_dst_i        (out_tail.dst),
    .out_word0_i      (out_tail.word0),
    .out_word1_i      (out_tail.word1),
    .bank_req_i       (bank_req_o)
);
