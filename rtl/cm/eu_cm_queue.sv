// =============================================================================
// eu_cm_queue.sv : clutter-map prefetch queue in lent banks
// =============================================================================

`include "eu_assert.svh"

// Word w of the queue sits in bank pair w mod 4 (low half in the even bank,
// high half in the odd one) at row w / 4, with no gap at row ends. A beat
// writes two neighbouring words and a read takes one, so a read meets at most
// one word of a beat, which then goes a cycle later.
//
// Read words go straight into the update pipeline, which holds the only
// copies. A word that finds the pipeline full is dropped, with the read
// behind it, and read again.

module eu_cm_queue
  import eu_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     start_i,
    input  logic                                     fetch_i,
    input  logic                                     range_pass_i,
    input  logic      [ AxiAddrW-1:0]                in_addr_i,
    input  logic      [RangeCntW-1:0]                row_words_i,
    input  logic      [   DopplerW:0]                rows_i,
    input  logic      [  StrideW-1:0]                row_stride_i,
    input  logic                                     rd_grant_i,
    output logic                                     rd_cmd_valid_o,
    input  logic                                     rd_cmd_ready_i,
    output rd_cmd_t                                  rd_cmd_o,
    input  logic                                     rd_rsv_valid_i,
    output logic                                     rd_rsv_ready_o,
    input  rd_rsv_t                                  rd_rsv_i,
    input  logic                                     rd_data_valid_i,
    input  rd_beat_t                                 rd_data_i,
    output bank_req_t [  CmBanks-1:0]                bank_req_o,
    input  logic      [  CmBanks-1:0][LoanWordW-1:0] bank_rdata_i,
    output logic                                     word_valid_o,
    input  logic                                     word_ready_i,
    output logic      [    CmMuW-1:0]                word_o,
    output logic                                     busy_o
);

  localparam int unsigned Pairs = CmBanks / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned WordW = LoanRowW + PairW;  // 1,024 words
  localparam int unsigned PtrW = WordW + 1;
  localparam int unsigned QueueWords = 2 ** WordW;
  localparam int unsigned CreditW = $clog2(QueueWords + 1);
  localparam int unsigned RsvWordW = RsvElemW - 1;
  localparam int unsigned MapWordW = 2 * LoanWordW;

  // ===========================================================================
  // Job state
  // ===========================================================================

  logic cmd_pending_q;
  logic fetch_q;
  logic cmd_fire;

  assign rd_cmd_valid_o = cmd_pending_q && rd_grant_i && !flush_i;
  assign cmd_fire       = rd_cmd_valid_o && rd_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      fetch_q       <= 1'b0;
    end else if (flush_i || !range_pass_i) begin
      cmd_pending_q <= 1'b0;
      fetch_q       <= 1'b0;
    end else if (start_i) begin
      cmd_pending_q <= fetch_i;
      fetch_q       <= fetch_i;
    end else if (cmd_fire) begin
      cmd_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Map read command
  // ===========================================================================

  // The base is registered at start, so no add on cfg_i reaches the port
  logic [AxiAddrW-1:3] rd_addr_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rd_addr_q <= in_addr_i[AxiAddrW-1:3];
    end
  end

  always_comb begin
    rd_cmd_o           = '0;
    rd_cmd_o.addr      = {rd_addr_q, 3'b000};
    rd_cmd_o.run_elems = RunElemW'({row_words_i, 1'b0});
    rd_cmd_o.runs1     = 10'(rows_i);
    rd_cmd_o.stride1   = row_stride_i;
    rd_cmd_o.runs2     = ChanCntW'(1);
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A word holds its credit until the update pipeline takes it, because a
  // word that is dropped on landing is read again from its bank.

  logic [ CreditW-1:0] used_q;
  logic [RsvWordW-1:0] rsv_words;
  logic                rsv_fire;
  logic                land;

  assign rsv_words = rd_rsv_i.elems[RsvElemW-1:1];
  assign rd_rsv_ready_o = fetch_q && range_pass_i && !flush_i
                        && (32'(used_q) + 32'(rsv_words) <= QueueWords);
  assign rsv_fire = rd_rsv_valid_i && rd_rsv_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (flush_i || start_i) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + (rsv_fire ? CreditW'(rsv_words) : '0) - CreditW'(land);
    end
  end

  // ===========================================================================
  // Beat capture
  // ===========================================================================

  // The two words of a beat go to consecutive pairs, so the first word goes
  // to the pairs of the capture pointer's parity.

  logic [    PtrW-1:0] cap_q;
  logic [   PairW-1:0] cap_pair;
  logic [   Pairs-1:0] staged;
  logic [MapWordW-1:0] stage_q     [Pairs];
  logic                capture;
  logic                capture_two;

  assign capture     = rd_data_valid_i && fetch_q && !flush_i;
  assign capture_two = rd_data_i.mask[2];
  assign cap_pair    = cap_q[PairW-1:0];

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_stage
    assign staged[pair] = capture && ((PairW'(pair) == cap_pair)
                                   || (capture_two && (PairW'(pair) == cap_pair + 1'b1)));

    always_ff @(posedge clk_i) begin
      if (staged[pair]) begin
        stage_q[pair] <= (cap_q[0] == 1'(pair % 2)) ? rd_data_i.data[MapWordW-1:0]
                                                    : rd_data_i.data[2*MapWordW-1:MapWordW];
      end
    end
  end

  // ===========================================================================
  // Bank schedule
  // ===========================================================================

  // A read wins its pair, and a staged word that meets it is written in the
  // next cycle. Successive reads are of neighbouring words, so a word is held
  // back at most once, and its pair is staged again two cycles later at the
  // earliest.

  logic [    PtrW-1:0] land_q;
  logic [    PtrW-1:0] front_q;
  logic [    PtrW-1:0] front_d;
  logic [   Pairs-1:0] held_q;
  logic [   Pairs-1:0] held_d;
  logic [   Pairs-1:0] want;
  logic [   Pairs-1:0] meet;
  logic [   Pairs-1:0] write;
  logic                read_q;
  logic                due_q;
  logic                drop;
  logic [    PtrW-1:0] rd_word;
  logic [   PairW-1:0] rd_pair;
  logic                read_go;
  logic [LoanRowW-1:0] cap_row;
  logic [LoanRowW-1:0] cap_row_next;
  logic [LoanRowW-1:0] cap_row_last;
  logic [   Pairs-1:0] req_d;
  logic [   Pairs-1:0] we_d;
  logic [LoanRowW-1:0] row_d        [Pairs];
  logic [   Pairs-1:0] req_q;
  logic [   Pairs-1:0] we_q;
  logic [LoanRowW-1:0] row_q        [Pairs];

  // The words in flight are the ones after land_q, so a dropped word and the
  // read behind it are replaced by a new read of the dropped word.
  assign drop    = word_valid_o && !word_ready_i;
  assign land    = word_valid_o && word_ready_i;
  assign rd_word = land_q + PtrW'(land) + PtrW'(read_q && !drop);
  assign rd_pair = rd_word[PairW-1:0];
  assign read_go = fetch_q && range_pass_i && !flush_i && (rd_word != front_q);

  assign want    = held_q | staged;
  assign cap_row = cap_q[WordW-1:PairW];
  assign cap_row_next = cap_row + 1'b1;
  assign cap_row_last = cap_row - 1'b1;

  always_comb begin
    for (int pair = 0; pair < Pairs; pair++) begin
      meet[pair]   = read_go && (rd_pair == PairW'(pair));
      write[pair]  = want[pair] && !meet[pair];
      held_d[pair] = want[pair] && meet[pair];
      req_d[pair]  = want[pair] || meet[pair];
      we_d[pair]   = write[pair];
      row_d[pair]  = rd_word[WordW-1:PairW];
      // A staged word is one of the two words before the capture pointer or
      // of the two from it
      if (write[pair] && staged[pair]) begin
        row_d[pair] = (PairW'(pair) < cap_pair) ? cap_row_next : cap_row;
      end else if (write[pair]) begin
        row_d[pair] = (PairW'(pair) > cap_pair) ? cap_row_last : cap_row;
      end
    end
  end

  // Words from the oldest one held back onwards are not readable yet
  always_comb begin
    front_d = cap_q + PtrW'(capture) + PtrW'(capture && capture_two);
    if (held_d[cap_pair]) begin
      front_d = cap_q;
    end else if (held_d != '0) begin
      front_d = cap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      we_q    <= '0;
      held_q  <= '0;
      read_q  <= 1'b0;
      due_q   <= 1'b0;
      cap_q   <= '0;
      front_q <= '0;
      land_q  <= '0;
    end else if (flush_i || start_i) begin
      req_q   <= '0;
      we_q    <= '0;
      held_q  <= '0;
      read_q  <= 1'b0;
      due_q   <= 1'b0;
      cap_q   <= '0;
      front_q <= '0;
      land_q  <= '0;
    end else begin
      req_q   <= req_d;
      we_q    <= we_d;
      held_q  <= held_d;
      read_q  <= read_go;
      due_q   <= read_q && !drop;
      cap_q   <= cap_q + PtrW'(capture) + PtrW'(capture && capture_two);
      front_q <= front_d;
      land_q  <= land_q + PtrW'(land);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < Pairs; pair++) begin
      row_q[pair] <= row_d[pair];
    end
  end

  for (genvar bank = 0; bank < CmBanks; bank++) begin : gen_bank
    localparam int unsigned Pair = bank / 2;
    localparam int unsigned Half = bank % 2;
    assign bank_req_o[bank].req   = req_q[Pair];
    assign bank_req_o[bank].we    = we_q[Pair];
    assign bank_req_o[bank].addr  = row_q[Pair];
    assign bank_req_o[bank].wdata = stage_q[Pair][Half*LoanWordW+:LoanWordW];
  end

  // ===========================================================================
  // Landing
  // ===========================================================================

  // The word at the bank outputs is always the one at land_q

  logic [PairW-1:0] land_pair;

  assign land_pair = land_q[PairW-1:0];
  assign word_valid_o = due_q;
  assign word_o = {bank_rdata_i[2*land_pair+1][LoanWordW-2:0], bank_rdata_i[2*land_pair]};

  assign busy_o = cmd_pending_q || (used_q != '0) || (held_q != '0) || (req_q != '0) || read_q
                || due_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [PtrW-1:0] held_words;
  assign held_words = cap_q - land_q;

  logic unused_signals;
  assign unused_signals = ^{held_words, in_addr_i[2:0], rd_data_i.last, rd_data_i.err, rd_data_i.mask[3], rd_data_i.mask[1:0],
                            rd_rsv_i.elems[0], bank_rdata_i[2*land_pair+1][LoanWordW-1]};

  `EU_ASSERT_KNOWN(rsv_valid_known, rd_rsv_valid_i)
  `EU_ASSERT_KNOWN(data_valid_known, rd_data_valid_i)
  // A flush may withdraw a request, so the rule holds only outside one
  `EU_ASSERT(cmd_stable,
             rd_cmd_valid_o && !rd_cmd_ready_i && !flush_i |=> flush_i || (rd_cmd_valid_o && $stable
             (rd_cmd_o)))
  `EU_ASSERT(rsv_even, rd_rsv_valid_i |-> !rd_rsv_i.elems[0] && (rd_rsv_i.elems != '0))
  `EU_ASSERT(credit_bound, 32'(used_q) <= QueueWords)
  `EU_ASSERT(data_when_fetching, rd_data_valid_i |-> fetch_q || flush_i)
  `EU_ASSERT(beat_mask, rd_data_valid_i |-> rd_data_i.mask inside {4'b0011, 4'b1111})
  `EU_ASSERT(stage_free, (staged & held_q) == '0)
  `EU_ASSERT(queue_within_credits, 32'(held_words) <= 32'(used_q))
  `EU_ASSERT(read_behind_front, read_go |-> 32'(PtrW'(front_q - rd_word)) <= 32'(held_words))
  `EU_ASSERT(front_behind_capture, 32'(PtrW'(cap_q - front_q)) <= 2)
  `EU_ASSERT(reads_change_pair, read_go && read_q |-> rd_pair != $past(rd_pair))
  `EU_ASSERT(held_once, (held_q & ~write) == '0)
  `EU_ASSERT(one_held, $onehot0(held_d))
  `EU_ASSERT(land_when_flowing, word_valid_o |-> range_pass_i && fetch_q)
  `EU_ASSERT(requests_in_range_pass, (req_q != '0) |-> range_pass_i)
  `EU_COVER(queue_full, rd_rsv_valid_i && fetch_q && !rd_rsv_ready_o)
  `EU_COVER(queue_empty, fetch_q && range_pass_i && word_ready_i && !word_valid_o)
  `EU_COVER(write_held, held_d != '0)
  `EU_COVER(two_writes_and_read, $countones(write) == 2 && read_go)
  `EU_COVER(half_beat, capture && !capture_two)
  `EU_COVER(word_dropped, drop && read_q)

`ifndef SYNTHESIS

  // ===========================================================================
  // Word accounting
  // ===========================================================================

  // Words received from the read engine and words handed on are counted over
  // the pass. Neither may run ahead of the reservations or of each other, and
  // no reservation may run past the end of its row.

  longint unsigned words_reserved;
  longint unsigned words_received;
  longint unsigned words_landed;
  int unsigned     row_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_reserved <= 0;
      words_received <= 0;
      words_landed   <= 0;
      row_left       <= 0;
    end else if (flush_i || start_i) begin
      words_reserved <= 0;
      words_received <= 0;
      words_landed   <= 0;
      row_left       <= int'(row_words_i);
    end else begin
      if (rsv_fire) begin
        words_reserved <= words_reserved + longint'(rsv_words);
        assert (int'(rsv_words) <= row_left)
        else $error("%m: reservation of %0d words with %0d left in the row", rsv_words, row_left);
        row_left <= (int'(rsv_words) == row_left) ? int'(row_words_i) : row_left - int'(rsv_words);
      end
      if (capture) words_received <= words_received + (capture_two ? 2 : 1);
      if (land) words_landed <= words_landed + 1;
      assert (words_received <= words_reserved)
      else $error("%m: %0d words received for %0d reserved", words_received, words_reserved);
      assert (words_landed <= words_received)
      else $error("%m: %0d words handed on, %0d received", words_landed, words_received);
    end
  end

`endif

endmodule
