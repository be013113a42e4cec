// =============================================================================
// eu_cm_wr.sv : clutter-map row writer in lent banks
// =============================================================================

`include "eu_assert.svh"

// A command is offered only once all its beats are held here. eu_wr gives
// a client its data FIFO for a whole burst, and a burst waiting on cells that
// eu_thr cannot take until eu_det has written would never finish.

// Words are stored packed, one slot each, in three bank pairs taken in turn
// (slot s in pair s mod 3), so a beat read uses at most two pairs. Only the
// slots of map words exist, so the empty half of a row-end or odd-start beat
// is never read.

module eu_cm_wr
  import eu_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     start_i,
    input  logic      [ AxiAddrW-1:0]                row_addr_i,
    input  logic      [RangeCntW-1:0]                row_words_i,
    input  logic      [   DopplerW:0]                rows_i,
    input  logic      [  StrideW-1:0]                row_stride_i,
    input  logic                                     word_valid_i,
    input  logic      [    CmMuW-1:0]                word_i,
    output logic                                     room_o,
    output logic                                     wr_cmd_valid_o,
    input  logic                                     wr_cmd_ready_i,
    output wr_cmd_t                                  wr_cmd_o,
    output logic                                     wr_beat_valid_o,
    input  logic                                     wr_beat_ready_i,
    output wr_beat_t                                 wr_beat_o,
    input  logic                                     wr_ack_valid_i,
    input  logic                                     wr_ack_err_i,
    output bank_req_t [CmWrBanks-1:0]                bank_req_o,
    input  logic      [CmWrBanks-1:0][LoanWordW-1:0] bank_rdata_i,
    output logic                                     busy_o
);

  localparam int unsigned BufBeats = 8;
  localparam int unsigned CountW = $clog2(BufBeats + 1);
  localparam int unsigned CmdBeats = 4;
  localparam int unsigned RowBeatW = RangeCntW;  // up to 513 beats
  localparam int unsigned AckW = $clog2(WrOutstand + BufBeats + 1);
  localparam int unsigned HalfBytes = AxiStrbW / 2;
  localparam int unsigned Pairs = CmWrBanks / 2;
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned SlotRows = 8;  // 24 slots hold 2 * BufBeats + 1 words
  localparam int unsigned SlotRowW = $clog2(SlotRows);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned HighW = CmMuW - LoanWordW;

  typedef struct packed {
    logic             high_valid;
    logic             low_valid;
    logic [CmMuW-1:0] high;
    logic [CmMuW-1:0] low;
  } out_beat_t;

  logic                 fill_fire;
  logic                 beat_fire;
  logic                 cmd_fire;

  // ===========================================================================
  // Beat accounting
  // ===========================================================================

  // A row that starts at an odd range bin begins its first beat in the high
  // half, and a row that ends in a low half closes its beat there.

  logic                 fill_high_q;
  logic                 partial_q;
  logic [RangeCntW-1:0] fill_left_q;
  logic [   DopplerW:0] fill_rows_q;
  logic [   CountW-1:0] complete_q;
  logic                 odd_start_q;
  logic                 row_last;
  logic                 beat_done;

  assign room_o    = (fill_rows_q != '0) && (partial_q || (complete_q != CountW'(BufBeats)));
  assign fill_fire = word_valid_i && room_o && !flush_i;
  assign row_last  = (fill_left_q == RangeCntW'(1));
  assign beat_done = fill_high_q || row_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_high_q <= 1'b0;
      partial_q   <= 1'b0;
      fill_left_q <= '0;
      fill_rows_q <= '0;
      odd_start_q <= 1'b0;
    end else if (flush_i) begin
      fill_high_q <= 1'b0;
      partial_q   <= 1'b0;
      fill_left_q <= '0;
      fill_rows_q <= '0;
    end else if (start_i) begin
      fill_high_q <= row_addr_i[3];
      partial_q   <= 1'b0;
      fill_left_q <= row_words_i;
      fill_rows_q <= rows_i;
      odd_start_q <= row_addr_i[3];
    end else if (fill_fire) begin
      if (beat_done) begin
        partial_q   <= 1'b0;
        fill_high_q <= row_last && odd_start_q;
      end else begin
        partial_q   <= 1'b1;
        fill_high_q <= 1'b1;
      end
      if (row_last) begin
        fill_left_q <= row_words_i;
        fill_rows_q <= fill_rows_q - 1'b1;
      end else begin
        fill_left_q <= fill_left_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Word slots
  // ===========================================================================

  logic [   PairW-1:0] fill_pair_q;
  logic [SlotRowW-1:0] fill_row_q;
  logic [   Pairs-1:0] arrive;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_pair_q <= '0;
      fill_row_q  <= '0;
    end else if (flush_i || start_i) begin
      fill_pair_q <= '0;
      fill_row_q  <= '0;
    end else if (fill_fire) begin
      if (fill_pair_q == PairW'(Pairs - 1)) begin
        fill_pair_q <= '0;
        fill_row_q  <= fill_row_q + 1'b1;
      end else begin
        fill_pair_q <= fill_pair_q + 1'b1;
      end
    end
  end

  always_comb begin
    arrive = '0;
    arrive[fill_pair_q] = fill_fire;
  end

  // ===========================================================================
  // Beat reads
  // ===========================================================================

  // A beat is read as soon as it is complete and a place in the output
  // registers is free, counting the reads in flight. Two places let beats
  // leave at two in three cycles, above the fill's one beat in two.

  logic [RangeCntW-1:0] read_left_q;
  logic                 read_high_q;
  logic [    PairW-1:0] read_pair_q;
  logic [ SlotRowW-1:0] read_row_q;
  logic                 issue_q;
  logic [    Pairs-1:0] issue_low_q;
  logic [    Pairs-1:0] issue_high_q;
  logic                 due_q;
  logic [    Pairs-1:0] due_low_q;
  logic [    Pairs-1:0] due_high_q;
  logic [OutCountW-1:0] out_count_q;
  logic                 read_two;
  logic [    PairW-1:0] second_pair;
  logic [ SlotRowW-1:0] second_row;
  logic [    Pairs-1:0] first_mask;
  logic [    Pairs-1:0] second_mask;
  logic [    Pairs-1:0] read_use;
  logic [OutCountW+1:0] staged;
  logic                 read_clash;
  logic                 read_go;

  assign read_two = !read_high_q && (read_left_q != RangeCntW'(1));
  assign second_pair = (read_pair_q == PairW'(Pairs - 1)) ? '0 : read_pair_q + 1'b1;
  assign second_row = (read_pair_q == PairW'(Pairs - 1)) ? read_row_q + 1'b1 : read_row_q;
  assign staged      = (OutCountW + 2)'(out_count_q) + (OutCountW + 2)'(issue_q)
                     + (OutCountW + 2)'(due_q);

  always_comb begin
    first_mask = '0;
    first_mask[read_pair_q] = 1'b1;
    second_mask = '0;
    second_mask[second_pair] = read_two;
  end

  // A read yields to a word arriving on one of its pairs
  assign read_clash = ((first_mask | second_mask) & arrive) != '0;
  assign read_go = !flush_i && (32'(complete_q) > 32'(staged))
                 && (32'(staged) < OutDepth + 32'(beat_fire)) && !read_clash;
  assign read_use = read_go ? (first_mask | second_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_left_q <= '0;
      read_high_q <= 1'b0;
      read_pair_q <= '0;
      read_row_q  <= '0;
      issue_q     <= 1'b0;
      due_q       <= 1'b0;
    end else if (flush_i) begin
      read_left_q <= '0;
      read_high_q <= 1'b0;
      read_pair_q <= '0;
      read_row_q  <= '0;
      issue_q     <= 1'b0;
      due_q       <= 1'b0;
    end else if (start_i) begin
      read_left_q <= row_words_i;
      read_high_q <= row_addr_i[3];
      read_pair_q <= '0;
      read_row_q  <= '0;
      issue_q     <= 1'b0;
      due_q       <= 1'b0;
    end else begin
      issue_q <= read_go;
      due_q   <= issue_q;
      if (read_go) begin
        if (read_two) begin
          read_pair_q <= (second_pair == PairW'(Pairs - 1)) ? '0 : second_pair + 1'b1;
          read_row_q  <= (second_pair == PairW'(Pairs - 1)) ? second_row + 1'b1 : second_row;
        end else begin
          read_pair_q <= second_pair;
          read_row_q  <= second_row;
        end
        if (read_left_q == (read_two ? RangeCntW'(2) : RangeCntW'(1))) begin
          read_left_q <= row_words_i;
          read_high_q <= odd_start_q;
        end else begin
          read_left_q <= read_left_q - (read_two ? RangeCntW'(2) : RangeCntW'(1));
          read_high_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      issue_low_q  <= read_high_q ? '0 : first_mask;
      issue_high_q <= read_high_q ? first_mask : second_mask;
    end
    due_low_q  <= issue_low_q;
    due_high_q <= issue_high_q;
  end

  // ===========================================================================
  // Bank schedule
  // ===========================================================================

  // A word is written in the cycle after it arrives. The read that waits for
  // it goes once the fill has moved to a third pair, at most two cycles later.

  logic [   Pairs-1:0] req_q;
  logic [   Pairs-1:0] we_q;
  logic [SlotRowW-1:0] addr_q  [Pairs];
  logic [   CmMuW-1:0] wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      we_q  <= '0;
    end else if (flush_i || start_i) begin
      req_q <= '0;
      we_q  <= '0;
    end else begin
      req_q <= read_use | arrive;
      we_q  <= arrive;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_fire) begin
      wdata_q <= word_i;
    end
    for (int pair = 0; pair < Pairs; pair++) begin
      if (arrive[pair]) begin
        addr_q[pair] <= fill_row_q;
      end else if (PairW'(pair) == read_pair_q) begin
        addr_q[pair] <= read_row_q;
      end else begin
        addr_q[pair] <= second_row;
      end
    end
  end

  for (genvar bank = 0; bank < CmWrBanks; bank++) begin : gen_bank
    localparam int unsigned Pair = bank / 2;
    assign bank_req_o[bank].req  = req_q[Pair];
    assign bank_req_o[bank].we   = we_q[Pair];
    assign bank_req_o[bank].addr = LoanRowW'(addr_q[Pair]);
    if (bank % 2 == 0) begin : gen_low
      assign bank_req_o[bank].wdata = wdata_q[LoanWordW-1:0];
    end else begin : gen_high
      assign bank_req_o[bank].wdata = {1'b0, wdata_q[CmMuW-1:LoanWordW]};
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  // The beat at the head drives eu_wr. Bank data lands behind the beats that
  // stay, so the places shift down as beats leave.

  out_beat_t                 out_q     [OutDepth];
  out_beat_t                 landed;
  logic      [    CmMuW-1:0] pair_word [   Pairs];
  logic      [    CmMuW-1:0] low_word;
  logic      [    CmMuW-1:0] high_word;
  logic                      land;
  logic      [OutCountW-1:0] land_slot;

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_pair_word
    assign pair_word[pair] = {bank_rdata_i[2*pair+1][HighW-1:0], bank_rdata_i[2*pair]};
  end

  always_comb begin
    low_word  = '0;
    high_word = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      low_word  = low_word | ({CmMuW{due_low_q[pair]}} & pair_word[pair]);
      high_word = high_word | ({CmMuW{due_high_q[pair]}} & pair_word[pair]);
    end
    landed.low        = low_word;
    landed.high       = high_word;
    landed.low_valid  = |due_low_q;
    landed.high_valid = |due_high_q;
  end

  assign land      = due_q && !flush_i;
  assign land_slot = out_count_q - OutCountW'(beat_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else if (flush_i || start_i) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(land) - OutCountW'(beat_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int place = 0; place < OutDepth; place++) begin
      if (land && (land_slot == OutCountW'(place))) begin
        out_q[place] <= landed;
      end else if (beat_fire && (place < OutDepth - 1)) begin
        out_q[place] <= out_q[place+1];
      end
    end
  end

  // ===========================================================================
  // Command formation
  // ===========================================================================

  // Commands walk the rows in the order of the fill, four complete beats each,
  // or fewer at a row's end or a 4-KB boundary. Two-beat commands would leave
  // the map writes short of eu_wr's 32 outstanding bursts at long write
  // latencies. With eight beats held, the fill goes on while a command waits.

  localparam int unsigned StepW = StrideW - 3;

  logic [AxiAddrW-1:4] cmd_addr_q;
  logic [RowBeatW-1:0] cmd_left_q;
  logic [  DopplerW:0] cmd_rows_q;
  logic                cmd_valid_q;
  logic                cmd_row_end_q;
  logic [  CountW-1:0] cmd_beats_q;
  logic [  CountW-1:0] owed_q;
  logic [RowBeatW-1:0] row_beats;
  logic [   StepW-1:0] cmd_step;
  logic [  CountW-1:0] eligible;
  logic [  CountW-1:0] page_room;
  logic [  CountW-1:0] row_room;
  logic [  CountW-1:0] form_beats;
  logic                form;
  logic                form_row_end;

  assign row_beats = RowBeatW'((RowBeatW'(row_addr_i[3]) + row_words_i + 1'b1) >> 1);
  // A row of even length from an odd bin shares a beat with the next row
  // when the stride is 8 * R, so the step can fall a beat short of the
  // command and the stride less the row's beats is taken as signed.
  assign cmd_step = cmd_row_end_q ? StepW'(row_stride_i[StrideW-1:4]) - StepW'(row_beats)
                                    + StepW'(cmd_beats_q)
                                  : StepW'(cmd_beats_q);
  assign eligible = complete_q - owed_q - (cmd_valid_q ? cmd_beats_q : '0);
  assign page_room = (cmd_addr_q[11:6] == 6'h3F) ? CountW'(CmdBeats) - CountW'(cmd_addr_q[5:4])
                                                 : CountW'(CmdBeats);
  assign row_room = (cmd_left_q < RowBeatW'(CmdBeats)) ? CountW'(cmd_left_q) : CountW'(CmdBeats);
  assign form_beats = (page_room < row_room) ? page_room : row_room;
  assign form = !cmd_valid_q && !flush_i && (cmd_rows_q != '0) && (eligible >= form_beats);
  assign form_row_end = (RowBeatW'(form_beats) == cmd_left_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_rows_q  <= '0;
      cmd_left_q  <= '0;
      cmd_valid_q <= 1'b0;
      owed_q      <= '0;
    end else if (flush_i) begin
      cmd_rows_q  <= '0;
      cmd_left_q  <= '0;
      cmd_valid_q <= 1'b0;
      owed_q      <= '0;
    end else if (start_i) begin
      cmd_rows_q  <= rows_i;
      cmd_left_q  <= row_beats;
      cmd_valid_q <= 1'b0;
      owed_q      <= '0;
    end else begin
      if (form) begin
        cmd_valid_q <= 1'b1;
        if (form_row_end) begin
          cmd_rows_q <= cmd_rows_q - 1'b1;
          cmd_left_q <= row_beats;
        end else begin
          cmd_left_q <= cmd_left_q - RowBeatW'(form_beats);
        end
      end else if (cmd_fire) begin
        cmd_valid_q <= 1'b0;
      end
      owed_q <= owed_q + (cmd_fire ? cmd_beats_q : '0) - CountW'(beat_fire);
    end
  end

  // The command address moves on when the command is taken
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_addr_q <= row_addr_i[AxiAddrW-1:4];
    end else if (cmd_fire) begin
      cmd_addr_q <= cmd_addr_q + {{(AxiAddrW - 4 - StepW) {cmd_step[StepW-1]}}, cmd_step};
    end
    if (form) begin
      cmd_beats_q   <= form_beats;
      cmd_row_end_q <= form_row_end;
    end
  end

  // Both valids are due early, so flush_i stays out of them. In the first
  // cycle of a flush eu_wr takes no command and drops any beat it takes, and
  // the flush clears every count here that a handshake would move.
  assign wr_cmd_valid_o  = cmd_valid_q;
  assign wr_cmd_o.addr   = {cmd_addr_q, 4'b0000};
  assign wr_cmd_o.beats  = WrBeatsW'(cmd_beats_q);
  assign cmd_fire        = wr_cmd_valid_o && wr_cmd_ready_i;

  // ===========================================================================
  // Beats
  // ===========================================================================

  assign wr_beat_valid_o = (owed_q != '0) && (out_count_q != '0);
  assign beat_fire       = wr_beat_valid_o && wr_beat_ready_i;

  always_comb begin
    wr_beat_o      = '0;
    wr_beat_o.data = {1'b0, out_q[0].high, 1'b0, out_q[0].low};
    wr_beat_o.strb = {{HalfBytes{out_q[0].high_valid}}, {HalfBytes{out_q[0].low_valid}}};
    wr_beat_o.last = (owed_q == CountW'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else if (flush_i || start_i) begin
      complete_q <= '0;
    end else begin
      complete_q <= complete_q + CountW'(fill_fire && beat_done) - CountW'(beat_fire);
    end
  end

  // ===========================================================================
  // Acknowledgements
  // ===========================================================================

  // Acknowledgements of commands cut short by a flush may still arrive, and
  // are ignored once the count is zero.

  logic [AckW-1:0] acks_q;
  logic            ack_take;

  assign ack_take = wr_ack_valid_i && (acks_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acks_q <= '0;
    end else if (flush_i || start_i) begin
      acks_q <= '0;
    end else begin
      acks_q <= acks_q + AckW'(cmd_fire) - AckW'(ack_take);
    end
  end

  assign busy_o = (fill_rows_q != '0) || partial_q || (complete_q != '0) || (cmd_rows_q != '0)
                || cmd_valid_q || (owed_q != '0) || (acks_q != '0) || (req_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_signals;
  assign unused_signals = ^{wr_ack_err_i, row_addr_i[2:0], row_stride_i[3:0], bank_rdata_i[1][LoanWordW-1],
                            bank_rdata_i[3][LoanWordW-1], bank_rdata_i[5][LoanWordW-1]};

  `EU_ASSERT_INIT(three_pairs, (CmWrBanks == 6) && (Pairs * SlotRows >= 2 * BufBeats + 1))
  `EU_ASSERT_KNOWN(cmd_ready_known, wr_cmd_ready_i)
  `EU_ASSERT_KNOWN(beat_ready_known, wr_beat_ready_i)
  `EU_ASSERT_KNOWN(ack_valid_known, wr_ack_valid_i)
  // A flush may withdraw a request, so the rule holds only outside one
  `EU_ASSERT(cmd_stable,
             wr_cmd_valid_o && !wr_cmd_ready_i && !flush_i |=> flush_i || (wr_cmd_valid_o && $stable
             (wr_cmd_o)))
  `EU_ASSERT(
      beat_stable,
      wr_beat_valid_o && !wr_beat_ready_i && !flush_i |=> flush_i || (wr_beat_valid_o && $stable
      (wr_beat_o)))
  `EU_ASSERT(flush_withdraws, flush_i |=> !wr_cmd_valid_o && !wr_beat_valid_o)
  `EU_ASSERT(word_has_room, word_valid_i |-> room_o || flush_i)
  `EU_ASSERT(cmd_after_beats, cmd_fire |-> owed_q == '0)
  `EU_ASSERT(cmd_beats_held, cmd_valid_q |-> 32'(cmd_beats_q) + 32'(owed_q) <= 32'(complete_q))
  `EU_ASSERT(cmd_size, cmd_valid_q |-> cmd_beats_q inside {[1 : CmdBeats]})
  `EU_ASSERT(cmd_in_page,
             cmd_valid_q |-> 32'(cmd_addr_q[11:4]) + 32'(cmd_beats_q) <= PageBytes / BeatBytes)
  `EU_ASSERT(buffer_bound, 32'(complete_q) + 32'(partial_q) <= BufBeats)
  `EU_ASSERT(staged_bound, 32'(staged) <= OutDepth)
  `EU_ASSERT(staged_complete, 32'(staged) <= 32'(complete_q))
  `EU_ASSERT(owed_staged, wr_beat_valid_o |-> 32'(owed_q) <= 32'(complete_q))
  `EU_ASSERT(beat_has_strobes, wr_beat_valid_o |-> wr_beat_o.strb != '0)
  `EU_ASSERT(fill_ahead_of_commands, fill_rows_q <= cmd_rows_q)
  `EU_ASSERT(one_bank_use, (arrive & read_use) == '0)
  `EU_ASSERT(yield_two_cycles, !flush_i && !start_i && $past(read_clash)
                               && read_clash |=> !read_clash || flush_i)
  `EU_COVER(cmd_one_beat, cmd_fire && wr_cmd_o.beats == WrBeatsW'(1))
  `EU_COVER(cmd_full, cmd_fire && wr_cmd_o.beats == WrBeatsW'(CmdBeats))
  `EU_COVER(cmd_page_end, form && (page_room < row_room))
  `EU_COVER(buffer_full, complete_q == CountW'(BufBeats))
  `EU_COVER(outputs_full, staged == (OutCountW + 2)'(OutDepth))
  `EU_COVER(beat_stalled, wr_beat_valid_o && !wr_beat_ready_i)
  `EU_COVER(beat_pair, beat_fire && $past(beat_fire))
  `EU_COVER(read_yields, !flush_i && read_clash && (32'(complete_q) > 32'(staged)))
  `EU_COVER(low_half_only, beat_fire && wr_beat_o.strb == {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}})
  `EU_COVER(high_half_only, beat_fire && wr_beat_o.strb == {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}})

`ifndef SYNTHESIS

  // ===========================================================================
  // Bank word shadow
  // ===========================================================================

  // Every bank word read in a job must have been written in it, and the
  // slots held never exceed the 24 of the ring.

  bit              [2**LoanRowW-1:0] written      [CmWrBanks];
  longint unsigned                   words_filled;
  longint unsigned                   words_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < CmWrBanks; bank++) written[bank] <= '0;
      words_filled <= 0;
      words_read   <= 0;
    end else if (flush_i || start_i) begin
      for (int bank = 0; bank < CmWrBanks; bank++) written[bank] <= '0;
      words_filled <= 0;
      words_read   <= 0;
    end else begin
      for (int bank = 0; bank < CmWrBanks; bank++) begin
        if (bank_req_o[bank].req && bank_req_o[bank].we) begin
          written[bank][bank_req_o[bank].addr] <= 1'b1;
        end
        if (bank_req_o[bank].req && !bank_req_o[bank].we) begin
          assert (written[bank][bank_req_o[bank].addr])
          else
            $error("%m: bank %0d row %0d read before it was written", bank, bank_req_o[bank].addr);
        end
      end
      if (fill_fire) words_filled <= words_filled + 1;
      if (read_go) words_read <= words_read + (read_two ? 2 : 1);
      assert (words_read <= words_filled && words_filled - words_read <= Pairs * SlotRows)
      else $error("%m: %0d words filled, %0d read", words_filled, words_read);
    end
  end

`endif

endmodule
