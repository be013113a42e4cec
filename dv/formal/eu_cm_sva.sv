// =============================================================================
// eu_cm_sva.sv : word order, credit and bank checks of eu_cm
// =============================================================================

// The queue keeps word w of a pass in bank pair w mod 4 at row (w / 4) mod
// 256, and the writer keeps word w in slot w mod 24, which is bank pair
// slot mod 3 at row slot / 3. The proof models the banks at one tracked
// word only, so these maps are part of the checks.

module eu_cm_sva
  import eu_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       flush_i,
    input logic                                       start_i,
    input logic                                       range_pass_i,
    input logic                                       cm_en_i,
    // map reads
    input logic                                       rsv_fire_i,
    input logic      [   RsvElemW-1:0]                rsv_elems_i,
    input logic                                       data_valid_i,
    input rd_beat_t                                   data_i,
    // queue banks and output
    input bank_req_t [    CmBanks-1:0]                queue_req_i,
    input logic      [    CmBanks-1:0][LoanWordW-1:0] queue_rdata_i,
    input logic                                       word_valid_i,
    input logic                                       word_ready_i,
    input logic      [      CmMuW-1:0]                word_i,
    input logic      [  CmBanks/2-1:0]                queue_staged_i,
    input logic      [  CmBanks/2-1:0]                queue_held_i,
    input logic      [  CmBanks/2-1:0]                queue_write_i,
    // writer input, banks and output
    input logic                                       fill_i,
    input logic      [      CmMuW-1:0]                fill_word_i,
    input bank_req_t [  CmWrBanks-1:0]                writer_req_i,
    input logic      [  CmWrBanks-1:0][LoanWordW-1:0] writer_rdata_i,
    input logic                                       cmd_fire_i,
    input wr_cmd_t                                    cmd_i,
    input logic                                       beat_valid_i,
    input logic                                       beat_fire_i,
    input wr_beat_t                                   beat_i,
    input logic      [CmWrBanks/2-1:0]                writer_arrive_i,
    input logic      [CmWrBanks/2-1:0]                writer_read_i,
    input logic                                       writer_clash_i,
    input logic      [            3:0]                writer_complete_i,
    input logic                                       writer_partial_i,
    input logic      [            3:0]                writer_owed_i,
    input logic                                       writer_cmd_valid_i,
    input logic      [            3:0]                writer_cmd_beats_i,
    input logic      [            3:0]                writer_staged_i
);

  localparam int unsigned QueuePairs = CmBanks / 2;
  localparam int unsigned QueuePairW = $clog2(QueuePairs);
  localparam int unsigned QueueWordW = LoanRowW + QueuePairW;
  localparam int unsigned QueuePtrW = QueueWordW + 1;
  localparam int unsigned QueueWords = 2 ** QueueWordW;
  localparam int unsigned CreditW = QueuePtrW + 1;
  localparam int unsigned WaitW = 4;
  localparam int unsigned LandBound = 4;

  localparam int unsigned WriterPairs = CmWrBanks / 2;
  localparam int unsigned WriterRows = 8;
  localparam int unsigned WriterSlots = WriterPairs * WriterRows;
  localparam int unsigned WriterBeats = 8;
  localparam int unsigned WriterPlaces = 2;
  localparam int unsigned WriterWrap = 2 * WriterSlots;
  localparam int unsigned WriterCountW = $clog2(WriterWrap);
  localparam int unsigned BeatCountW = WrBeatsW + 1;
  localparam int unsigned YieldBound = 2;

  localparam int unsigned MapWordW = 2 * LoanWordW;
  localparam int unsigned HalfBytes = AxiStrbW / 2;
  logic restart;

  assign restart = flush_i || start_i;

  // The bank data is read only by the proof, which models the banks
  logic unused;
  assign unused = ^{data_i.last, data_i.err, queue_rdata_i, writer_rdata_i, cmd_i.addr, beat_i.last};

  // ===========================================================================
  // Queue words received and handed on
  // ===========================================================================

  logic                 second_word;
  logic [QueuePtrW-1:0] received_q;
  logic [QueuePtrW-1:0] landed_q;
  logic [  CreditW-1:0] credit_q;
  logic                 capture;
  logic                 land;
  logic [QueuePtrW-1:0] queue_held;

  assign capture     = data_valid_i && !flush_i;
  assign second_word = data_i.mask[2];
  assign land        = word_valid_i && word_ready_i;
  assign queue_held  = received_q - landed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      landed_q   <= '0;
      credit_q   <= '0;
    end else if (restart) begin
      received_q <= '0;
      landed_q   <= '0;
      credit_q   <= '0;
    end else begin
      received_q <= received_q + QueuePtrW'(capture) + QueuePtrW'(capture && second_word);
      landed_q   <= landed_q + QueuePtrW'(land);
      credit_q   <= credit_q + (rsv_fire_i ? CreditW'(rsv_elems_i >> 1) : '0) - CreditW'(land);
    end
  end

  // Cycles that a held word waits with the update pipeline ready
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (restart || land || !word_ready_i || (queue_held == '0)) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Writer words taken and written out
  // ===========================================================================

  logic                    beat_low;
  logic                    beat_high;
  logic [WriterCountW-1:0] filled_q;
  logic [WriterCountW-1:0] emptied_q;
  logic [WriterCountW-1:0] emptied_high;
  logic [WriterCountW-1:0] writer_held;
  logic [  BeatCountW-1:0] owed_q;
  logic [       WaitW-1:0] yield_q;

  function automatic logic [WriterCountW-1:0] writer_next(input logic [WriterCountW-1:0] count,
                                                          input logic step);
    logic [WriterCountW:0] sum;
    sum = (WriterCountW + 1)'(count) + (WriterCountW + 1)'(step);
    return (sum >= (WriterCountW + 1)'(WriterWrap)) ? WriterCountW'(sum - WriterWrap)
                                                    : WriterCountW'(sum);
  endfunction

  assign beat_low = beat_i.strb[0];
  assign beat_high = beat_i.strb[HalfBytes];
  assign emptied_high = writer_next(emptied_q, beat_low);
  assign writer_held  = (filled_q >= emptied_q) ? filled_q - emptied_q
                                                : WriterCountW'(WriterWrap) - emptied_q + filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q  <= '0;
      emptied_q <= '0;
      owed_q    <= '0;
    end else if (restart) begin
      filled_q  <= '0;
      emptied_q <= '0;
      owed_q    <= '0;
    end else begin
      filled_q <= writer_next(filled_q, fill_i);
      if (beat_fire_i) begin
        emptied_q <= writer_next(emptied_high, beat_high);
      end
      owed_q <= owed_q + (cmd_fire_i ? BeatCountW'(cmd_i.beats) : '0) - BeatCountW'(beat_fire_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q <= '0;
    end else if (restart || !writer_clash_i) begin
      yield_q <= '0;
    end else if (yield_q != '1) begin
      yield_q <= yield_q + 1'b1;
    end
  end

  // ===========================================================================
  // Requests outside the loan
  // ===========================================================================

  logic [  CmBanks-1:0] queue_requests;
  logic [CmWrBanks-1:0] writer_requests;

  for (genvar bank = 0; bank < CmBanks; bank++) begin : gen_queue_request
    assign queue_requests[bank] = queue_req_i[bank].req;
  end

  for (genvar bank = 0; bank < CmWrBanks; bank++) begin : gen_writer_request
    assign writer_requests[bank] = writer_req_i[bank].req;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // cm_loan: eu_cm requests its lent banks only in a range pass with CM_EN,
  //   which the loan spans
  // cm_queue_order: every word handed on is the next word received, with
  //   its data, and a held word waits at most LandBound cycles while the
  //   update pipeline is ready
  // cm_queue_credit: the words reserved and not yet handed on never exceed
  //   the queue's 1,024 words
  // cm_queue_banks: a word that meets a read on its pair is held for one
  //   cycle only, and no word is staged on a pair that holds one
  // cm_wr_order: the words written out, low half before high half, are the
  //   words taken, with their data, and every half beat is whole
  // cm_wr_credit: at most eight beats and two output places are used, the
  //   words held fit the 24 slots, a command is offered only with its beats
  //   held, and no beat goes out that no command has asked for
  // cm_wr_banks: a word write and a beat read never share a pair, and a
  //   read yields to the fill at most two cycles in a row

  logic cm_loan_ok;
  logic cm_queue_credit_ok;
  logic cm_queue_banks_ok;
  logic cm_queue_wait_ok;
  logic cm_wr_credit_ok;
  logic cm_wr_banks_ok;
  logic cm_wr_shape_ok;

  assign cm_loan_ok = (range_pass_i && cm_en_i) || ((queue_requests == '0) && (writer_requests == '0));
  assign cm_queue_credit_ok = 32'(credit_q) <= QueueWords;
  assign cm_queue_banks_ok = ((queue_staged_i & queue_held_i) == '0)
                          && ((queue_held_i & ~queue_write_i) == '0);
  assign cm_queue_wait_ok = (wait_q < WaitW'(LandBound)) && (!land || (queue_held != '0));
  assign cm_wr_credit_ok = (32'(writer_complete_i) + 32'(writer_partial_i) <= WriterBeats)
                        && (32'(writer_staged_i) <= WriterPlaces)
                        && (32'(writer_held) <= 2 * WriterBeats)
                        && (!writer_cmd_valid_i
                            || (32'(writer_cmd_beats_i) + 32'(writer_owed_i) <= 32'(writer_complete_i)))
                        && (!beat_valid_i || (owed_q != '0)) && (32'(owed_q) == 32'(writer_owed_i));
  assign cm_wr_banks_ok = ((writer_arrive_i & writer_read_i) == '0) && (yield_q <= WaitW'(YieldBound));
  assign cm_wr_shape_ok = !beat_fire_i
                       || ((beat_low || beat_high)
                           && (beat_i.strb[HalfBytes-1:0] == {HalfBytes{beat_low}})
                           && (beat_i.strb[AxiStrbW-1:HalfBytes] == {HalfBytes{beat_high}})
                           && (32'(writer_held) >= 32'(beat_low) + 32'(beat_high)));

`ifdef FORMAL

  // ===========================================================================
  // Tracked words
  // ===========================================================================

  // One word of each store and one bit of it are chosen freely and held, so
  // a proof for them holds for every word and bit. The registers have no
  // reset and no initial value, which makes them free constants.
  localparam int unsigned BitW = $clog2(CmMuW);

  logic [   QueuePtrW-1:0] queue_track_q;
  logic [        BitW-1:0] queue_bit_q;
  logic [WriterCountW-1:0] writer_track_q;
  logic [        BitW-1:0] writer_bit_q;

  always_ff @(posedge clk_i) begin
    queue_track_q  <= queue_track_q;
    queue_bit_q    <= queue_bit_q;
    writer_track_q <= writer_track_q;
    writer_bit_q   <= writer_bit_q;
  end

  always_comb begin
    assume (32'(queue_bit_q) < CmMuW);
    assume (32'(writer_bit_q) < CmMuW);
    assume (32'(writer_track_q) < WriterWrap);
  end

  // Queue word and its bank bit
  logic [       QueuePairW-1:0] queue_pair;
  logic [         LoanRowW-1:0] queue_row;
  logic [  $clog2(CmBanks)-1:0] queue_bank;
  logic [$clog2(LoanWordW)-1:0] queue_bank_bit;
  logic                         queue_have_q;
  logic                         queue_value_q;

  assign queue_pair     = queue_track_q[QueuePairW-1:0];
  assign queue_row      = queue_track_q[QueueWordW-1:QueuePairW];
  assign queue_bank     = {queue_pair, queue_bit_q >= BitW'(LoanWordW)};
  assign queue_bank_bit = queue_bit_q[$clog2(LoanWordW)-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_have_q <= 1'b0;
    end else if (restart) begin
      queue_have_q <= 1'b0;
    end else if (capture && (received_q == queue_track_q)) begin
      queue_have_q  <= 1'b1;
      queue_value_q <= data_i.data[queue_bit_q];
    end else if (capture && second_word && (received_q + 1'b1 == queue_track_q)) begin
      queue_have_q  <= 1'b1;
      queue_value_q <= data_i.data[MapWordW+queue_bit_q];
    end else if (land && (landed_q == queue_track_q)) begin
      queue_have_q <= 1'b0;
    end
  end

  // Writer word and its bank bit
  logic [     WriterCountW-1:0] writer_slot;
  logic [                  1:0] writer_pair;
  logic [                  2:0] writer_row;
  logic [                  2:0] writer_bank;
  logic [$clog2(LoanWordW)-1:0] writer_bank_bit;
  logic                         writer_have_q;
  logic                         writer_value_q;

  assign writer_slot = (writer_track_q >= WriterCountW'(WriterSlots))
                     ? writer_track_q - WriterCountW'(WriterSlots) : writer_track_q;

  always_comb begin
    writer_pair = '0;
    writer_row  = '0;
    for (int slot = 0; slot < WriterSlots; slot++) begin
      if (writer_slot == WriterCountW'(slot)) begin
        writer_pair = 2'(slot % WriterPairs);
        writer_row  = 3'(slot / WriterPairs);
      end
    end
  end

  assign writer_bank     = {writer_pair, writer_bit_q >= BitW'(LoanWordW)};
  assign writer_bank_bit = writer_bit_q[$clog2(LoanWordW)-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_have_q <= 1'b0;
    end else if (restart) begin
      writer_have_q <= 1'b0;
    end else if (fill_i && (filled_q == writer_track_q)) begin
      writer_have_q  <= 1'b1;
      writer_value_q <= fill_word_i[writer_bit_q];
    end else if (beat_fire_i && ((beat_low && (emptied_q == writer_track_q))
                                 || (beat_high && (emptied_high == writer_track_q)))) begin
      writer_have_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Banks at the tracked words
  // ===========================================================================

  // Each bank is a RAM whose read data follows the request by a cycle. That
  // is assumed at the tracked bit only, and every other read returns free
  // data, so a word read from anywhere but its own place is caught.

  logic queue_store_q;
  logic queue_read_q;
  logic writer_store_q;
  logic writer_read_q;
  bank_req_t queue_at;
  bank_req_t writer_at;

  assign queue_at  = queue_req_i[queue_bank];
  assign writer_at = writer_req_i[writer_bank];

  always_ff @(posedge clk_i) begin
    queue_read_q  <= queue_at.req && !queue_at.we && (queue_at.addr == queue_row);
    writer_read_q <= writer_at.req && !writer_at.we && (writer_at.addr == LoanRowW'(writer_row));
    if (queue_at.req && queue_at.we && (queue_at.addr == queue_row)) begin
      queue_store_q <= queue_at.wdata[queue_bank_bit];
    end
    if (writer_at.req && writer_at.we && (writer_at.addr == LoanRowW'(writer_row))) begin
      writer_store_q <= writer_at.wdata[writer_bank_bit];
    end
  end

  always_comb begin
    if (queue_read_q) begin
      assume (queue_rdata_i[queue_bank][queue_bank_bit] == queue_store_q);
    end
    if (writer_read_q) begin
      assume (writer_rdata_i[writer_bank][writer_bank_bit] == writer_store_q);
    end
  end

  logic queue_data_ok;
  logic writer_data_ok;

  assign queue_data_ok = !land || (landed_q != queue_track_q)
                      || (queue_have_q && (word_i[queue_bit_q] == queue_value_q));
  assign writer_data_ok = !beat_fire_i
                       || (!(beat_low && (emptied_q == writer_track_q))
                           || (writer_have_q && (beat_i.data[writer_bit_q] == writer_value_q)))
                       && (!(beat_high && (emptied_high == writer_track_q))
                           || (writer_have_q
                               && (beat_i.data[MapWordW+writer_bit_q] == writer_value_q)));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cm_loan : assert (cm_loan_ok);
      cm_queue_order : assert (queue_data_ok && cm_queue_wait_ok);
      cm_queue_credit : assert (cm_queue_credit_ok);
      cm_queue_banks : assert (cm_queue_banks_ok);
      cm_wr_order : assert (writer_data_ok && cm_wr_shape_ok);
      cm_wr_credit : assert (cm_wr_credit_ok);
      cm_wr_banks : assert (cm_wr_banks_ok);
    end
  end

`else

  // ===========================================================================
  // Words in flight
  // ===========================================================================

  // Simulation checks every word against a copy of the stores in order

  logic [CmMuW-1:0] queue_words    [$];
  logic [CmMuW-1:0] writer_words   [$];
  logic             queue_data_ok;
  logic             writer_data_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_words.delete();
      writer_words.delete();
      queue_data_ok  <= 1'b1;
      writer_data_ok <= 1'b1;
    end else if (restart) begin
      queue_words.delete();
      writer_words.delete();
      queue_data_ok  <= 1'b1;
      writer_data_ok <= 1'b1;
    end else begin
      if (land) begin
        queue_data_ok <= (queue_words.size() != 0) && (word_i == queue_words[0]);
        if (queue_words.size() != 0) void'(queue_words.pop_front());
      end else begin
        queue_data_ok <= 1'b1;
      end
      if (capture) begin
        queue_words.push_back(CmMuW'(data_i.data[MapWordW-1:0]));
        if (second_word) queue_words.push_back(CmMuW'(data_i.data[2*MapWordW-1:MapWordW]));
      end
      writer_data_ok <= 1'b1;
      if (beat_fire_i && beat_low) begin
        if ((writer_words.size() == 0) || (beat_i.data[CmMuW-1:0] != writer_words[0])) begin
          writer_data_ok <= 1'b0;
        end
        if (writer_words.size() != 0) void'(writer_words.pop_front());
      end
      if (beat_fire_i && beat_high) begin
        if ((writer_words.size() == 0) || (beat_i.data[MapWordW+:CmMuW] != writer_words[0])) begin
          writer_data_ok <= 1'b0;
        end
        if (writer_words.size() != 0) void'(writer_words.pop_front());
      end
      if (fill_i) writer_words.push_back(fill_word_i);
    end
  end

  cm_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_loan_ok)
  else
    $error(
        "%m: cm_loan, banks %h and %h requested outside the loan", queue_requests, writer_requests
    );

  cm_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_data_ok)
  else $error("%m: cm_queue_order, word %0d handed on is not the one received", landed_q - 1'b1);

  cm_queue_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_queue_wait_ok)
  else $error("%m: cm_queue_wait, a held word waited %0d cycles", wait_q);

  cm_queue_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_queue_credit_ok)
  else $error("%m: cm_queue_credit, %0d words reserved and %0d held", credit_q, queue_held);

  cm_queue_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_queue_banks_ok)
  else $error("%m: cm_queue_banks, staged %b held %b", queue_staged_i, queue_held_i);

  cm_wr_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writer_data_ok)
  else $error("%m: cm_wr_order, a word written out is not the one taken");

  cm_wr_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_wr_shape_ok)
  else $error("%m: cm_wr_shape, strobes %h with %0d words held", beat_i.strb, writer_held);

  cm_wr_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_wr_credit_ok)
  else $error("%m: cm_wr_credit, %0d beats complete, %0d owed", writer_complete_i, writer_owed_i);

  cm_wr_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_wr_banks_ok)
  else
    $error(
        "%m: cm_wr_banks, pairs %b written and %b read, yield %0d",
        writer_arrive_i,
        writer_read_i,
        yield_q
    );

`endif

endmodule

bind eu_cm eu_cm_sva u_cm_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .start_i(start),
    .range_pass_i(range_pass_i),
    .cm_en_i(cfg_i.cm_en),
    .rsv_fire_i(rd_rsv_valid_i && rd_rsv_ready_o),
    .rsv_elems_i(rd_rsv_i.elems),
    .data_valid_i(rd_data_valid_i),
    .data_i(rd_data_i),
    .queue_req_i(bank_req_o),
    .queue_rdata_i(bank_rdata_i),
    .word_valid_i(word_valid),
    .word_ready_i(word_ready),
    .word_i(word),
    .queue_staged_i(u_queue.staged),
    .queue_held_i(u_queue.held_q),
    .queue_write_i(u_queue.write),
    .fill_i(cell_take && map_cell),
    .fill_word_i(mu),
    .writer_req_i(wr_bank_req_o),
    .writer_rdata_i(wr_bank_rdata_i),
    .cmd_fire_i(wr_cmd_valid_o && wr_cmd_ready_i),
    .cmd_i(wr_cmd_o),
    .beat_valid_i(wr_beat_valid_o),
    .beat_fire_i(wr_beat_valid_o && wr_beat_ready_i),
    .beat_i(wr_beat_o),
    .writer_arrive_i(u_wr.arrive),
    .writer_read_i(u_wr.read_use),
    .writer_clash_i    (u_wr.read_clash && (32'(u_wr.complete_q) > 32'(u_wr.staged))
                        && (32'(u_wr.staged) < 2 + 32'(u_wr.beat_fire))),
    .writer_complete_i(u_wr.complete_q),
    .writer_partial_i(u_wr.partial_q),
    .writer_owed_i(u_wr.owed_q),
    .writer_cmd_valid_i(u_wr.cmd_valid_q),
    .writer_cmd_beats_i(u_wr.cmd_beats_q),
    .writer_staged_i(u_wr.staged)
);
