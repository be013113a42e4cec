// =============================================================================
// fv_cm.sv : formal harness of eu_cm
// =============================================================================

module fv_cm
  import eu_pkg::*;
#(
    parameter int unsigned RowWordsMax = 9,
    parameter int unsigned FftLog2Max  = 2,
    parameter int unsigned RsvWordsMax = 63
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input cfg_t                                    cfg_i,
    input logic                                    start_i,
    input logic                                    flush_i,
    input logic                                    range_pass_i,
    input logic                                    rd_grant_i,
    input logic                                    rd_cmd_ready_i,
    input logic                                    rd_rsv_valid_i,
    input rd_rsv_t                                 rd_rsv_i,
    input logic                                    rd_data_valid_i,
    input rd_beat_t                                rd_data_i,
    input logic                                    cell_valid_i,
    input cfe_out_t                                cell_i,
    input logic                                    cell_ready_i,
    input logic                                    wr_cmd_ready_i,
    input logic                                    wr_beat_ready_i,
    input logic                                    wr_ack_valid_i,
    input logic                                    wr_ack_err_i,
    input logic     [  CmBanks-1:0][LoanWordW-1:0] bank_rdata_i,
    input logic     [CmWrBanks-1:0][LoanWordW-1:0] wr_bank_rdata_i
);

  localparam int unsigned CountW = 12;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == init_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                      rd_cmd_valid;
  rd_cmd_t                   rd_cmd;
  logic                      rd_rsv_ready;
  logic                      cell_ready;
  logic                      cell_valid;
  thr_in_t                   cell_out;
  logic                      wr_cmd_valid;
  wr_cmd_t                   wr_cmd;
  logic                      wr_beat_valid;
  wr_beat_t                  wr_beat;
  bank_req_t [  CmBanks-1:0] bank_req;
  bank_req_t [CmWrBanks-1:0] wr_bank_req;
  logic                      busy;

  eu_cm u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .start_i        (start_i),
      .flush_i        (flush_i),
      .range_pass_i   (range_pass_i),
      .rd_grant_i     (rd_grant_i),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready_i),
      .rd_cmd_o       (rd_cmd),
      .rd_rsv_valid_i (rd_rsv_valid_i),
      .rd_rsv_ready_o (rd_rsv_ready),
      .rd_rsv_i       (rd_rsv_i),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .cell_valid_i   (cell_valid_i),
      .cell_ready_o   (cell_ready),
      .cell_i         (cell_i),
      .cell_valid_o   (cell_valid),
      .cell_ready_i   (cell_ready_i),
      .cell_o         (cell_out),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (wr_cmd),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat),
      .wr_ack_valid_i (wr_ack_valid_i),
      .wr_ack_err_i   (wr_ack_err_i),
      .bank_req_o     (bank_req),
      .bank_rdata_i   (bank_rdata_i),
      .wr_bank_req_o  (wr_bank_req),
      .wr_bank_rdata_i(wr_bank_rdata_i),
      .busy_o         (busy)
  );

  // ===========================================================================
  // Job and range pass
  // ===========================================================================

  // The range pass starts with start_i and ends, as eu_job ends it, only
  // once the unit is idle. The configuration is the job's shadow copy, so
  // it changes only between range passes, CM_INIT comes only with CM_EN, as
  // eu_job decodes it, and the geometry is kept small.
  logic range_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_pass_q <= 1'b0;
    end else begin
      range_pass_q <= range_pass_i;
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!range_pass_i);
    end
    if (range_pass_i && !range_pass_q) begin
      assume (start_i);
    end
    if (start_i) begin
      assume (range_pass_i && !range_pass_q);
    end
    if (range_pass_q && !range_pass_i) begin
      assume (!busy);
    end
    assume (!cfg_i.cm_init || cfg_i.cm_en);
    assume ((cfg_i.range_count != '0) && (32'(cfg_i.range_count) <= RowWordsMax));
    assume (32'(cfg_i.fft_log2) <= FftLog2Max);
  end

  always_ff @(posedge clk_i) begin
    if (init_q && (range_pass_i || range_pass_q || busy)) begin
      assume (cfg_i == $past(cfg_i));
    end
  end

  // ===========================================================================
  // Map reads
  // ===========================================================================

  // eu_rd reserves whole words of one burst and returns exactly the words
  // reserved, one or two to a beat, in the low lanes first. A flush makes it
  // discard the data of its outstanding reads, so none arrives after one.
  logic [CountW-1:0] pending_q;
  logic [CountW-1:0] beat_words;

  assign beat_words = rd_data_i.mask[2] ? CountW'(2) : CountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i || u_dut.start) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + ((rd_rsv_valid_i && rd_rsv_ready) ? CountW'(rd_rsv_i.elems >> 1) : '0)
                 - (rd_data_valid_i ? beat_words : '0);
    end
  end

  always_comb begin
    if (rd_rsv_valid_i) begin
      assume (!rd_rsv_i.elems[0] && (rd_rsv_i.elems != '0)
              && (32'(rd_rsv_i.elems) <= 2 * RsvWordsMax));
    end
    if (rd_data_valid_i) begin
      assume (rd_data_i.mask inside {4'b0011, 4'b1111});
      assume (flush_i || (beat_words <= pending_q));
      assume (range_pass_i);
    end
  end

  // ===========================================================================
  // Loan lemma
  // ===========================================================================

  // cm_loan_lemma: the queue and the writer are busy only in a range pass
  // with CM_EN, and the queue fetches only then or in the cycle after it. It
  // is proved with cm_loan and makes it inductive.
  //
  // The lemmas read eu_cm's registers and the checker's counts by
  // hierarchical name, which read_slang accepts, because they belong to the
  // proof alone and relate the harness's own counts to them.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cm_loan_lemma :
      assert ((!(u_dut.u_queue.busy_o || u_dut.u_wr.busy_o)
                               || (range_pass_i && cfg_i.cm_en))
                              && (!u_dut.u_queue.fetch_q
                                  || ((range_pass_i || range_pass_q) && cfg_i.cm_en)));
    end
  end

  // ===========================================================================
  // Queue lemma
  // ===========================================================================

  // cm_queue_lemma ties the checker's counts to the queue's pointers and
  // says where the tracked word is: in its staging register until its bank
  // write, then in its bank, and read only from there. It is proved with
  // the queue's properties and makes them inductive.
  localparam int unsigned QueuePtrW = LoanRowW + 3;

  typedef logic [QueuePtrW-1:0] queue_ptr_t;

  queue_ptr_t       queue_track;
  queue_ptr_t       queue_read_word;
  logic       [1:0] queue_pair;
  logic             queue_recent;
  logic             queue_pending;
  logic             queue_window;
  logic             queue_rows_ok;
  queue_ptr_t       queue_held;

  assign queue_track = u_dut.u_cm_sva.queue_track_q;
  assign queue_pair = queue_track[1:0];
  assign queue_read_word = u_dut.u_queue.land_q + QueuePtrW'(u_dut.u_queue.due_q);
  assign queue_recent    = (queue_ptr_t'(u_dut.u_queue.cap_q - queue_track) != '0)
                        && (queue_ptr_t'(u_dut.u_queue.cap_q - queue_track) <= QueuePtrW'(4));
  assign queue_pending   = queue_recent && (u_dut.u_queue.held_q[queue_pair]
                           || (u_dut.u_queue.req_q[queue_pair] && u_dut.u_queue.we_q[queue_pair]));
  assign queue_held = u_dut.u_queue.cap_q - u_dut.u_queue.land_q;
  assign queue_window = queue_ptr_t'(queue_track - u_dut.u_queue.land_q) < queue_held;

  // A pair is written only with the latest word staged on it
  always_comb begin
    queue_rows_ok = 1'b1;
    for (int pair = 0; pair < 4; pair++) begin
      queue_ptr_t latest;
      latest = u_dut.u_queue.cap_q - 1'b1
             - queue_ptr_t'(queue_ptr_t'(u_dut.u_queue.cap_q - 1'b1 - QueuePtrW'(pair)) & 3);
      if (u_dut.u_queue.we_q[pair]) begin
        queue_rows_ok &= u_dut.u_queue.req_q[pair]
                      && (u_dut.u_queue.row_q[pair] == latest[QueuePtrW-2:2])
                      && (queue_ptr_t'(latest - u_dut.u_queue.land_q)
                          < queue_ptr_t'(u_dut.u_queue.cap_q - u_dut.u_queue.land_q));
      end
    end
  end

  logic queue_counts_ok;
  logic queue_front_ok;
  logic queue_reads_ok;
  logic queue_word_ok;

  assign queue_counts_ok = (u_dut.u_cm_sva.received_q == u_dut.u_queue.cap_q)
                        && (u_dut.u_cm_sva.landed_q == u_dut.u_queue.land_q)
                        && (32'(u_dut.u_cm_sva.credit_q) == 32'(u_dut.u_queue.used_q))
                        && (32'(pending_q) + 32'(queue_held) == 32'(u_dut.u_queue.used_q))
                        && ((u_dut.u_queue.used_q == '0) || u_dut.u_queue.fetch_q);

  // The word held back, if any, is the front, one or two words behind the
  // capture
  assign queue_front_ok = ((u_dut.u_queue.held_q & (u_dut.u_queue.held_q - 1'b1)) == '0)
                       && ((u_dut.u_queue.held_q == '0)
                           ? (u_dut.u_queue.front_q == u_dut.u_queue.cap_q)
                           : (u_dut.u_queue.held_q[u_dut.u_queue.front_q[1:0]]
                              && (queue_ptr_t'(u_dut.u_queue.cap_q - u_dut.u_queue.front_q)
                                  inside {1, 2})))
                       && (queue_ptr_t'(u_dut.u_queue.front_q - u_dut.u_queue.land_q)
                           <= queue_held)
                       && queue_rows_ok;

  // The read at the banks is of the word after the one landing, and both
  // lie before the front
  assign queue_reads_ok = (!u_dut.u_queue.due_q
                           || (u_dut.u_queue.land_q != u_dut.u_queue.front_q))
                       && (!u_dut.u_queue.read_q
                           || (u_dut.u_queue.req_q[queue_read_word[1:0]]
                               && !u_dut.u_queue.we_q[queue_read_word[1:0]]
                               && (u_dut.u_queue.row_q[queue_read_word[1:0]]
                                   == queue_read_word[QueuePtrW-2:2])
                               && (queue_ptr_t'(queue_read_word - u_dut.u_queue.land_q)
                                   < queue_ptr_t'(u_dut.u_queue.front_q - u_dut.u_queue.land_q))))
                       && (!(u_dut.u_queue.due_q && (u_dut.u_queue.land_q == queue_track))
                           || u_dut.u_cm_sva.queue_read_q);

  // The tracked word is in its staging register until it is written, and
  // in its bank from then on
  assign queue_word_ok = (u_dut.u_cm_sva.queue_have_q == queue_window)
                      && (!(u_dut.u_cm_sva.queue_have_q && queue_recent)
                          || (u_dut.u_queue.stage_q[queue_pair][u_dut.u_cm_sva.queue_bit_q]
                              == u_dut.u_cm_sva.queue_value_q))
                      && (!u_dut.u_cm_sva.queue_have_q || queue_pending
                          || (u_dut.u_cm_sva.queue_store_q == u_dut.u_cm_sva.queue_value_q));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cm_queue_lemma_counts : assert (queue_counts_ok);
      cm_queue_lemma_front : assert (queue_front_ok);
      cm_queue_lemma_reads : assert (queue_reads_ok);
      cm_queue_lemma_word : assert (queue_word_ok);
    end
  end

  // ===========================================================================
  // Writer lemma
  // ===========================================================================

  // cm_wr_lemma ties the checker's counts to the writer's slots, beats and
  // output places, walks the words between the read and the fill positions
  // to check that both sides agree on the beats, and says where the tracked
  // word is. It is proved with the writer's properties.
  localparam int unsigned WrapWords = 48;
  localparam int unsigned IndexW = 6;
  localparam int unsigned WalkWords = 17;

  typedef logic [IndexW-1:0] index_t;

  function automatic index_t index_add(input index_t index, input int unsigned step);
    int unsigned sum;
    sum = (int'(index) + step) % WrapWords;
    return index_t'(sum);
  endfunction

  function automatic index_t index_sub(input index_t later, input index_t earlier);
    return (later >= earlier) ? later - earlier : index_t'(WrapWords) - earlier + later;
  endfunction

  function automatic logic [4:0] slot_of(input index_t index);
    return 5'((int'(index) >= 24) ? int'(index) - 24 : int'(index));
  endfunction

  function automatic logic [1:0] pair_of(input index_t index);
    logic [1:0] pair;
    pair = '0;
    for (int slot = 0; slot < 24; slot++) begin
      if (slot_of(index) == 5'(slot)) pair = 2'(slot % 3);
    end
    return pair;
  endfunction

  function automatic logic [2:0] row_of(input index_t index);
    logic [2:0] row;
    row = '0;
    for (int slot = 0; slot < 24; slot++) begin
      if (slot_of(index) == 5'(slot)) row = 3'(slot / 3);
    end
    return row;
  endfunction

  index_t       wr_filled;
  index_t       wr_emptied;
  index_t       wr_track;
  index_t       wr_read;
  index_t       wr_issue_first;
  index_t       wr_due_first;
  index_t       wr_place_first [2];
  logic   [1:0] wr_place_words [2];
  logic   [1:0] wr_due_words;
  logic   [1:0] wr_issue_words;
  logic   [4:0] wr_out_words;
  logic         wr_have;
  logic         wr_pending;
  logic         wr_walk_ok;
  logic         wr_places_ok;
  logic         wr_reads_ok;

  assign wr_filled  = u_dut.u_cm_sva.filled_q;
  assign wr_emptied = u_dut.u_cm_sva.emptied_q;
  assign wr_track   = u_dut.u_cm_sva.writer_track_q;
  assign wr_have    = u_dut.u_cm_sva.writer_have_q;

  // Words in the output places, then the landing beat, then the beat read
  always_comb begin
    wr_out_words = '0;
    for (int place = 0; place < 2; place++) begin
      wr_place_first[place] = index_add(wr_emptied, int'(wr_out_words));
      wr_place_words[place] = 2'(u_dut.u_wr.out_q[place].low_valid)
                            + 2'(u_dut.u_wr.out_q[place].high_valid);
      if (place < int'(u_dut.u_wr.out_count_q)) begin
        wr_out_words = wr_out_words + 5'(wr_place_words[place]);
      end
    end
    wr_due_words = u_dut.u_wr.due_q ?
        2'($countones(u_dut.u_wr.due_low_q)) + 2'($countones(u_dut.u_wr.due_high_q)) : '0;
    wr_issue_words = u_dut.u_wr.issue_q ?
        2'($countones(u_dut.u_wr.issue_low_q)) + 2'($countones(u_dut.u_wr.issue_high_q)) : '0;
    wr_due_first = index_add(wr_emptied, int'(wr_out_words));
    wr_issue_first = index_add(wr_due_first, int'(wr_due_words));
    wr_read = index_add(wr_issue_first, int'(wr_issue_words));
  end

  // Beats of the fill's row not yet complete
  logic [RangeCntW:0] fill_row_beats;

  assign fill_row_beats = ((RangeCntW + 1)'(u_dut.u_wr.fill_left_q) + u_dut.u_wr.fill_high_q + 1'b1) >> 1;

  // The words from the read position to the fill position, walked through
  // the rows, end where the fill stands and hold the complete beats not yet
  // read
  always_comb begin
    logic [RangeCntW-1:0] left;
    logic                 high;
    logic [          4:0] beats;
    logic [          4:0] words;
    logic                 row_end;
    left  = u_dut.u_wr.read_left_q;
    high  = u_dut.u_wr.read_high_q;
    beats = '0;
    words = 5'(index_sub(wr_filled, wr_read));
    for (int step = 0; step < WalkWords; step++) begin
      if (5'(step) < words) begin
        row_end = (left == RangeCntW'(1));
        if (high || row_end) beats = beats + 1'b1;
        if (row_end) begin
          left = cfg_i.range_count;
          high = u_dut.u_wr.odd_start_q;
        end else begin
          left = left - 1'b1;
          high = !high;
        end
      end
    end
    // An idle writer is set up again at the next start
    wr_walk_ok = !u_dut.u_wr.busy_o || ((words <= 5'(WalkWords)) && (left == u_dut.u_wr.fill_left_q)
              && (u_dut.u_wr.read_left_q != '0) && (u_dut.u_wr.read_left_q <= cfg_i.range_count)
              && (u_dut.u_wr.fill_left_q != '0) && (u_dut.u_wr.fill_left_q <= cfg_i.range_count)
              && (u_dut.u_wr.odd_start_q == u_dut.u_wr.row_addr_i[3])
              && (u_dut.u_wr.fill_rows_q <= u_dut.u_wr.cmd_rows_q)
              && (u_dut.u_wr.cmd_rows_q <= u_dut.u_wr.rows_i)
              && (32'(u_dut.u_wr.cmd_left_q)
                  + 32'(u_dut.u_wr.cmd_rows_q - u_dut.u_wr.fill_rows_q) * 32'(u_dut.u_wr.row_beats)
                  == 32'(u_dut.u_wr.eligible) + 32'(fill_row_beats))
              && (high == u_dut.u_wr.fill_high_q)
              && (u_dut.u_wr.partial_q == (high && (left != cfg_i.range_count)))
              && (32'(beats) + 32'(u_dut.u_wr.staged) == 32'(u_dut.u_wr.complete_q)));
  end

  // Positions of the fill, the read, the last word filled, the issued and
  // landing beats' high words, and the ages of words since the oldest held
  index_t       wr_last;
  index_t       wr_issue_high;
  index_t       wr_due_high;
  index_t       wr_place_high      [2];
  index_t       wr_track_age;
  index_t       wr_fill_age;
  index_t       wr_read_age;
  logic   [1:0] wr_fill_pair;
  logic   [2:0] wr_fill_row;
  logic   [1:0] wr_read_pair;
  logic   [2:0] wr_read_row;
  logic   [1:0] wr_last_pair;
  logic   [2:0] wr_last_row;
  logic   [1:0] wr_issue_low_pair;
  logic   [2:0] wr_issue_low_row;
  logic   [1:0] wr_issue_high_pair;
  logic   [2:0] wr_issue_high_row;
  logic   [1:0] wr_due_low_pair;
  logic   [1:0] wr_due_high_pair;
  logic         wr_store_ok;
  logic         wr_bit_store;

  assign wr_last            = index_sub(wr_filled, index_t'(1));
  assign wr_issue_high      = index_add(wr_issue_first, int'(u_dut.u_wr.issue_low_q != '0));
  assign wr_due_high        = index_add(wr_due_first, int'(u_dut.u_wr.due_low_q != '0));
  assign wr_place_high[0]   = index_add(wr_place_first[0], int'(u_dut.u_wr.out_q[0].low_valid));
  assign wr_place_high[1]   = index_add(wr_place_first[1], int'(u_dut.u_wr.out_q[1].low_valid));
  assign wr_track_age       = index_sub(wr_track, wr_emptied);
  assign wr_fill_age        = index_sub(wr_filled, wr_emptied);
  assign wr_read_age        = index_sub(wr_read, wr_emptied);
  assign wr_fill_pair       = pair_of(wr_filled);
  assign wr_fill_row        = row_of(wr_filled);
  assign wr_read_pair       = pair_of(wr_read);
  assign wr_read_row        = row_of(wr_read);
  assign wr_last_pair       = pair_of(wr_last);
  assign wr_last_row        = row_of(wr_last);
  assign wr_issue_low_pair  = pair_of(wr_issue_first);
  assign wr_issue_low_row   = row_of(wr_issue_first);
  assign wr_issue_high_pair = pair_of(wr_issue_high);
  assign wr_issue_high_row  = row_of(wr_issue_high);
  assign wr_due_low_pair    = pair_of(wr_due_first);
  assign wr_due_high_pair   = pair_of(wr_due_high);
  assign wr_bit_store       = u_dut.u_cm_sva.writer_store_q;
  assign wr_store_ok        = wr_have && (wr_bit_store == u_dut.u_cm_sva.writer_value_q);

  // Every output place in use holds a word, and the tracked word keeps its
  // value in the place that holds it
  always_comb begin
    logic low_bit;
    logic high_bit;
    wr_places_ok = 1'b1;
    for (int place = 0; place < 2; place++) begin
      low_bit  = u_dut.u_wr.out_q[place].low[u_dut.u_cm_sva.writer_bit_q];
      high_bit = u_dut.u_wr.out_q[place].high[u_dut.u_cm_sva.writer_bit_q];
      if (place < int'(u_dut.u_wr.out_count_q)) begin
        wr_places_ok &= (wr_place_words[place] != '0);
        if (u_dut.u_wr.out_q[place].low_valid && (wr_place_first[place] == wr_track)) begin
          wr_places_ok &= wr_have && (low_bit == u_dut.u_cm_sva.writer_value_q);
        end
        if (u_dut.u_wr.out_q[place].high_valid && (wr_place_high[place] == wr_track)) begin
          wr_places_ok &= wr_have && (high_bit == u_dut.u_cm_sva.writer_value_q);
        end
      end
    end
  end

  // The issued beat reads the rows of its words at the banks in this cycle,
  // and the landing beat takes the pairs that were read in the last
  always_comb begin
    wr_reads_ok = 1'b1;
    if (u_dut.u_wr.issue_q) begin
      wr_reads_ok &= (u_dut.u_wr.issue_high_q != '0) || (u_dut.u_wr.issue_low_q != '0);
      if (u_dut.u_wr.issue_low_q != '0) begin
        wr_reads_ok &= (u_dut.u_wr.issue_low_q == 3'(1 << wr_issue_low_pair));
        wr_reads_ok &= u_dut.u_wr.req_q[wr_issue_low_pair] && !u_dut.u_wr.we_q[wr_issue_low_pair];
        wr_reads_ok &= (u_dut.u_wr.addr_q[wr_issue_low_pair] == wr_issue_low_row);
        if (wr_issue_first == wr_track) wr_reads_ok &= wr_store_ok && !wr_pending;
      end
      if (u_dut.u_wr.issue_high_q != '0) begin
        wr_reads_ok &= (u_dut.u_wr.issue_high_q == 3'(1 << wr_issue_high_pair));
        wr_reads_ok &= u_dut.u_wr.req_q[wr_issue_high_pair] && !u_dut.u_wr.we_q[wr_issue_high_pair];
        wr_reads_ok &= (u_dut.u_wr.addr_q[wr_issue_high_pair] == wr_issue_high_row);
        if (wr_issue_high == wr_track) wr_reads_ok &= wr_store_ok && !wr_pending;
      end
    end
    if (u_dut.u_wr.due_q) begin
      wr_reads_ok &= (u_dut.u_wr.due_high_q != '0) || (u_dut.u_wr.due_low_q != '0);
      if (u_dut.u_wr.due_low_q != '0) begin
        wr_reads_ok &= (u_dut.u_wr.due_low_q == 3'(1 << wr_due_low_pair));
        if (wr_due_first == wr_track) wr_reads_ok &= wr_store_ok && u_dut.u_cm_sva.writer_read_q;
      end
      if (u_dut.u_wr.due_high_q != '0) begin
        wr_reads_ok &= (u_dut.u_wr.due_high_q == 3'(1 << wr_due_high_pair));
        if (wr_due_high == wr_track) wr_reads_ok &= wr_store_ok && u_dut.u_cm_sva.writer_read_q;
      end
    end
  end

  // The word filled in the last cycle is written in this one
  assign wr_pending = wr_have && (u_dut.u_wr.we_q != '0) && (wr_track == wr_last);

  logic wr_counts_ok;
  logic wr_banks_ok;
  logic wr_word_ok;
  logic [2:0] wr_issued_pairs;

  assign wr_counts_ok = (32'(wr_filled) < WrapWords) && (32'(wr_emptied) < WrapWords)
                     && (u_dut.u_wr.fill_pair_q == wr_fill_pair)
                     && (u_dut.u_wr.fill_row_q == wr_fill_row)
                     && (u_dut.u_wr.read_pair_q == wr_read_pair)
                     && (u_dut.u_wr.read_row_q == wr_read_row)
                     && (wr_read_age <= wr_fill_age) && (32'(wr_fill_age) <= 2 * 8)
                     && (u_dut.u_wr.out_count_q <= 2'd2)
                     && (u_dut.u_wr.owed_q <= u_dut.u_wr.complete_q)
                     && (!u_dut.u_wr.cmd_valid_q || (u_dut.u_wr.cmd_beats_q inside {[1 : 4]}))
                     && ((u_dut.u_wr.cmd_rows_q == '0) || ((u_dut.u_wr.cmd_left_q != '0)
                         && (u_dut.u_wr.cmd_left_q <= u_dut.u_wr.row_beats)));

  // The bank write of the last word filled, and the reads of the issued beat
  assign wr_issued_pairs = u_dut.u_wr.issue_q ? (u_dut.u_wr.issue_low_q | u_dut.u_wr.issue_high_q)
                                              : '0;
  assign wr_banks_ok = ((u_dut.u_wr.we_q == '0)
                        || ((u_dut.u_wr.we_q == 3'(1 << wr_last_pair))
                            && ((u_dut.u_wr.req_q & u_dut.u_wr.we_q) == u_dut.u_wr.we_q)
                            && (u_dut.u_wr.addr_q[wr_last_pair] == wr_last_row)
                            && (wr_filled != wr_emptied)))
                    && ((u_dut.u_wr.req_q & ~u_dut.u_wr.we_q) == wr_issued_pairs);

  // The tracked word is held from its fill until it is written out, in the
  // write register until its bank write, and in its bank until it is read
  assign wr_word_ok = (wr_have == (wr_track_age < wr_fill_age))
                   && (!wr_pending
                       || (u_dut.u_wr.wdata_q[u_dut.u_cm_sva.writer_bit_q]
                           == u_dut.u_cm_sva.writer_value_q))
                   && (!wr_have || wr_pending || (wr_track_age < wr_read_age) || wr_store_ok);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cm_wr_lemma_counts : assert (wr_counts_ok);
      cm_wr_lemma_walk : assert (wr_walk_ok);
      cm_wr_lemma_places : assert (wr_places_ok);
      cm_wr_lemma_reads : assert (wr_reads_ok);
      cm_wr_lemma_banks : assert (wr_banks_ok);
      cm_wr_lemma_word : assert (wr_word_ok);
    end
  end

  // ===========================================================================
  // Write engine
  // ===========================================================================

  // Acknowledgements, command and beat readiness are free

  logic unused;
  assign unused = ^{rd_cmd_valid, rd_cmd, cell_ready, cell_valid, cell_out, wr_cmd_valid, wr_cmd,
                    wr_beat_valid, wr_beat, bank_req, wr_bank_req};

endmodule
