// =============================================================================
// eu_cm_queue.sv : clutter-map prefetch queue in lent banks
// =============================================================================

`include "eu_assert.svh"

// A slot holds two map words in one bank group of four banks (word 0 low and
// high, word 1 low and high), and consecutive slots alternate between the two
// groups. A read beat fills one slot and a read takes a whole slot, so a read
// blocks at most one write, which then goes a cycle later.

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

  localparam int unsigned Groups = 2;
  localparam int unsigned SlotW = LoanRowW + 1;  // 512 slots of two words
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned QueueWords = 2 ** (SlotW + 1);
  localparam int unsigned CreditW = $clog2(QueueWords + 1);
  localparam int unsigned LandDepth = 4;
  localparam int unsigned LandCountW = $clog2(LandDepth + 1);
  localparam int unsigned RsvWordW = RsvElemW - 1;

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

  always_comb begin
    rd_cmd_o           = '0;
    rd_cmd_o.addr      = in_addr_i;
    rd_cmd_o.run_elems = RunElemW'({row_words_i, 1'b0});
    rd_cmd_o.runs1     = 10'(rows_i);
    rd_cmd_o.stride1   = row_stride_i;
    rd_cmd_o.runs2     = ChanCntW'(1);
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  // used_q counts the words reserved or held, plus one pad word per row when
  // R is odd, because the last beat of such a row fills only half a slot.

  logic [  CreditW-1:0] used_q;
  logic [RangeCntW-1:0] rsv_left_q;
  logic [ RsvWordW-1:0] rsv_words;
  logic                 rsv_row_end;
  logic [  CreditW-1:0] rsv_need;
  logic                 rsv_fire;
  logic                 read_go;

  assign rsv_words = rd_rsv_i.elems[RsvElemW-1:1];
  assign rsv_row_end = (RangeCntW'(rsv_words) == rsv_left_q);
  assign rsv_need = CreditW'(rsv_words) + CreditW'(rsv_row_end && row_words_i[0]);
  assign rd_rsv_ready_o = fetch_q && range_pass_i && !flush_i
                        && (32'(used_q) + 32'(rsv_need) <= QueueWords);
  assign rsv_fire = rd_rsv_valid_i && rd_rsv_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      rsv_left_q <= '0;
    end else if (flush_i) begin
      used_q     <= '0;
      rsv_left_q <= '0;
    end else if (start_i) begin
      used_q     <= '0;
      rsv_left_q <= row_words_i;
    end else begin
      used_q <= used_q + (rsv_fire ? rsv_need : '0) - (read_go ? CreditW'(2) : '0);
      if (rsv_fire) begin
        rsv_left_q <= rsv_row_end ? row_words_i : rsv_left_q - RangeCntW'(rsv_words);
      end
    end
  end

  // ===========================================================================
  // Beat capture
  // ===========================================================================

  // Bit 63 of word 0 is ignored on read, so it carries the half-slot mark of
  // a row's last beat through the bank.

  logic [AxiDataW-1:0] beat_q       [Groups];
  logic [    PtrW-1:0] cap_slot_q;
  logic [    PtrW-1:0] sched_slot_q;
  logic [    PtrW-1:0] rd_slot_q;
  logic [AxiDataW-1:0] beat_in;
  logic                capture;

  assign capture = rd_data_valid_i && fetch_q && !flush_i;

  always_comb begin
    beat_in     = rd_data_i.data;
    beat_in[63] = !rd_data_i.mask[2];
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      beat_q[cap_slot_q[0]] <= beat_in;
    end
  end

  // ===========================================================================
  // Bank schedule
  // ===========================================================================

  // Reads come at most every other cycle and win their group. The oldest
  // waiting slots are written in order into the groups a read leaves free.

  logic [      PtrW-1:0] pending;
  logic [           1:0] candidates;
  logic                  write_first;
  logic                  write_second;
  logic [    Groups-1:0] req_d;
  logic [    Groups-1:0] we_d;
  logic [  LoanRowW-1:0] row_d        [Groups];
  logic [    Groups-1:0] req_q;
  logic [    Groups-1:0] we_q;
  logic [  LoanRowW-1:0] row_q        [Groups];
  logic                  read_q;
  logic                  read_group_q;
  logic                  due_q;
  logic                  due_group_q;
  logic [LandCountW-1:0] land_count_q;
  logic [LandCountW-1:0] land_next;
  logic                  land_two;
  logic                  pop;
  logic [      PtrW-1:0] second_slot;
  logic                  read_group;

  assign pending = cap_slot_q - sched_slot_q;
  assign candidates = 2'(pending) + 2'(capture);
  assign second_slot = sched_slot_q + 1'b1;
  assign read_group = rd_slot_q[0];
  assign land_next    = land_count_q - LandCountW'(pop)
                      + (due_q ? (land_two ? LandCountW'(2) : LandCountW'(1)) : '0);
  assign read_go      = fetch_q && range_pass_i && !flush_i && !read_q
                      && (rd_slot_q != sched_slot_q) && (land_next <= LandCountW'(LandDepth - 2));
  assign write_first  = fetch_q && !flush_i && (candidates != '0)
                      && !(read_go && (read_group == sched_slot_q[0]));
  assign write_second = write_first && (candidates == 2'd2)
                      && !(read_go && (read_group == second_slot[0]));

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      req_d[group] = 1'b0;
      we_d[group]  = 1'b0;
      row_d[group] = rd_slot_q[SlotW-1:1];
      if (write_first && (sched_slot_q[0] == 1'(group))) begin
        req_d[group] = 1'b1;
        we_d[group]  = 1'b1;
        row_d[group] = sched_slot_q[SlotW-1:1];
      end else if (write_second && (second_slot[0] == 1'(group))) begin
        req_d[group] = 1'b1;
        we_d[group]  = 1'b1;
        row_d[group] = second_slot[SlotW-1:1];
      end else if (read_go && (read_group == 1'(group))) begin
        req_d[group] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      we_q         <= '0;
      read_q       <= 1'b0;
      due_q        <= 1'b0;
      cap_slot_q   <= '0;
      sched_slot_q <= '0;
      rd_slot_q    <= '0;
    end else if (flush_i || start_i) begin
      req_q        <= '0;
      we_q         <= '0;
      read_q       <= 1'b0;
      due_q        <= 1'b0;
      cap_slot_q   <= '0;
      sched_slot_q <= '0;
      rd_slot_q    <= '0;
    end else begin
      req_q        <= req_d;
      we_q         <= we_d;
      read_q       <= read_go;
      due_q        <= read_q;
      cap_slot_q   <= cap_slot_q + PtrW'(capture);
      sched_slot_q <= sched_slot_q + PtrW'(write_first) + PtrW'(write_second);
      rd_slot_q    <= rd_slot_q + PtrW'(read_go);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < Groups; group++) begin
      row_q[group] <= row_d[group];
    end
    if (read_go) begin
      read_group_q <= read_group;
    end
    due_group_q <= read_group_q;
  end

  for (genvar bank = 0; bank < CmBanks; bank++) begin : gen_bank
    localparam int unsigned Group = bank / 4;
    localparam int unsigned Lane = bank % 4;
    assign bank_req_o[bank].req   = req_q[Group];
    assign bank_req_o[bank].we    = we_q[Group];
    assign bank_req_o[bank].addr  = row_q[Group];
    assign bank_req_o[bank].wdata = beat_q[Group][Lane*LoanWordW+:LoanWordW];
  end

  // ===========================================================================
  // Landing buffer
  // ===========================================================================

  // Four words cover the three cycles from a read decision to its data, so
  // one word a cycle leaves the queue while reads go every other cycle.

  logic [            CmMuW-1:0] land_q     [LandDepth];
  logic [$clog2(LandDepth)-1:0] land_wr_q;
  logic [$clog2(LandDepth)-1:0] land_rd_q;
  logic [        LoanWordW-1:0] due_data   [        4];
  logic [            CmMuW-1:0] land_word0;
  logic [            CmMuW-1:0] land_word1;
  logic                         land_push;

  for (genvar lane = 0; lane < 4; lane++) begin : gen_due
    assign due_data[lane] = bank_rdata_i[due_group_q*4+lane];
  end

  assign land_word0 = {due_data[1][LoanWordW-2:0], due_data[0]};
  assign land_word1 = {due_data[3][LoanWordW-2:0], due_data[2]};
  assign land_two   = !due_data[1][LoanWordW-1];
  assign land_push  = due_q && !flush_i;
  assign pop        = word_valid_o && word_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_count_q <= '0;
      land_wr_q    <= '0;
      land_rd_q    <= '0;
    end else if (flush_i || start_i) begin
      land_count_q <= '0;
      land_wr_q    <= '0;
      land_rd_q    <= '0;
    end else begin
      land_count_q <= land_next;
      if (land_push) begin
        land_wr_q <= land_wr_q + (land_two ? 2'd2 : 2'd1);
      end
      if (pop) begin
        land_rd_q <= land_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_push) begin
      land_q[land_wr_q] <= land_word0;
      if (land_two) begin
        land_q[land_wr_q+1'b1] <= land_word1;
      end
    end
  end

  assign word_valid_o = (land_count_q != '0);
  assign word_o = land_q[land_rd_q];

  assign busy_o = cmd_pending_q || (used_q != '0) || (cap_slot_q != rd_slot_q) || (req_q != '0)
                || due_q || (land_count_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [PtrW-1:0] held_slots;
  assign held_slots = cap_slot_q - rd_slot_q;

  logic unused_signals;
  assign unused_signals = ^{held_slots, pending[PtrW-1:2], second_slot[PtrW-1], rd_data_i.last,
                            rd_data_i.err, rd_data_i.mask[3], rd_data_i.mask[1:0],
                            rd_rsv_i.elems[0]};

  `EU_ASSERT_KNOWN(rsv_valid_known, rd_rsv_valid_i)
  `EU_ASSERT_KNOWN(data_valid_known, rd_data_valid_i)
  // A flush may withdraw a request, so the rule holds only outside one
  `EU_ASSERT(cmd_stable,
             rd_cmd_valid_o && !rd_cmd_ready_i && !flush_i |=> flush_i || (rd_cmd_valid_o && $stable
             (rd_cmd_o)))
  `EU_ASSERT(rsv_even, rd_rsv_valid_i |-> !rd_rsv_i.elems[0] && (rd_rsv_i.elems != '0))
  `EU_ASSERT(rsv_in_row, rd_rsv_valid_i && fetch_q |-> RangeCntW'(rsv_words) <= rsv_left_q)
  `EU_ASSERT(credit_bound, 32'(used_q) <= QueueWords)
  `EU_ASSERT(data_when_fetching, rd_data_valid_i |-> fetch_q || flush_i)
  `EU_ASSERT(beat_mask, rd_data_valid_i |-> rd_data_i.mask inside {4'b0011, 4'b1111})
  `EU_ASSERT(capture_into_free_buffer, capture |-> pending < PtrW'(2))
  `EU_ASSERT(queue_within_credits, 32'(held_slots) * 2 <= 32'(used_q))
  `EU_ASSERT(read_written_slot, read_go |-> (sched_slot_q - rd_slot_q) != '0)
  `EU_ASSERT(read_spacing, read_q |-> !read_go)
  `EU_ASSERT(write_waits_one_cycle, !flush_i && pending == PtrW'(2) |-> write_first && write_second)
  `EU_ASSERT(land_bound, 32'(land_count_q) <= LandDepth)
  `EU_ASSERT(requests_in_range_pass, (req_q != '0) |-> range_pass_i)
  `EU_COVER(queue_full, rd_rsv_valid_i && fetch_q && !rd_rsv_ready_o)
  `EU_COVER(queue_empty, fetch_q && range_pass_i && word_ready_i && !word_valid_o)
  `EU_COVER(write_deferred, (candidates != '0) && fetch_q && !flush_i && !write_first)
  `EU_COVER(second_write_deferred, write_first && (candidates == 2'd2) && !write_second)
  `EU_COVER(two_writes, write_second)
  `EU_COVER(half_slot, land_push && !land_two)

`ifndef SYNTHESIS

  // ===========================================================================
  // Word accounting
  // ===========================================================================

  // Words received from the read engine and words handed on are counted over
  // the pass. Neither may run ahead of the reservations or of each other.

  longint unsigned words_reserved;
  longint unsigned words_received;
  longint unsigned words_popped;
  longint unsigned words_landed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_reserved <= 0;
      words_received <= 0;
      words_popped   <= 0;
      words_landed   <= 0;
    end else if (flush_i || start_i) begin
      words_reserved <= 0;
      words_received <= 0;
      words_popped   <= 0;
      words_landed   <= 0;
    end else begin
      if (rsv_fire) words_reserved <= words_reserved + longint'(rsv_words);
      if (capture) words_received <= words_received + (rd_data_i.mask[2] ? 2 : 1);
      if (land_push) words_landed <= words_landed + (land_two ? 2 : 1);
      if (pop) words_popped <= words_popped + 1;
      assert (words_received <= words_reserved)
      else $error("%m: %0d words received for %0d reserved", words_received, words_reserved);
      assert (words_landed <= words_received)
      else $error("%m: %0d words read from the banks, %0d received", words_landed, words_received);
      assert (words_popped <= words_landed)
      else $error("%m: %0d words handed on, %0d read", words_popped, words_landed);
    end
  end

`endif

endmodule
