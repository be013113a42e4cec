// =============================================================================
// M38.sv : eu_cm_wr against its write-enable flush mutant
// =============================================================================

module miter
  import eu_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                flush_i,
    input logic                                start_i,
    input logic [ AxiAddrW-1:0]                row_addr_i,
    input logic [RangeCntW-1:0]                row_words_i,
    input logic [   DopplerW:0]                rows_i,
    input logic [  StrideW-1:0]                row_stride_i,
    input logic                                word_valid_i,
    input logic [    CmMuW-1:0]                word_i,
    input logic                                wr_cmd_ready_i,
    input logic                                wr_beat_ready_i,
    input logic                                wr_ack_valid_i,
    input logic                                wr_ack_err_i,
    input logic [CmWrBanks-1:0][LoanWordW-1:0] bank_rdata_i
);

  // ===========================================================================
  // Gold and gate
  // ===========================================================================

  logic                      gold_room;
  logic                      gold_cmd_valid;
  wr_cmd_t                   gold_cmd;
  logic                      gold_beat_valid;
  wr_beat_t                  gold_beat;
  bank_req_t [CmWrBanks-1:0] gold_bank_req;
  logic                      gold_busy;
  logic                      gate_room;
  logic                      gate_cmd_valid;
  wr_cmd_t                   gate_cmd;
  logic                      gate_beat_valid;
  wr_beat_t                  gate_beat;
  bank_req_t [CmWrBanks-1:0] gate_bank_req;
  logic                      gate_busy;

  eu_cm_wr_gold u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_i),
      .row_addr_i     (row_addr_i),
      .row_words_i    (row_words_i),
      .rows_i         (rows_i),
      .row_stride_i   (row_stride_i),
      .word_valid_i   (word_valid_i),
      .word_i         (word_i),
      .room_o         (gold_room),
      .wr_cmd_valid_o (gold_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (gold_cmd),
      .wr_beat_valid_o(gold_beat_valid),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (gold_beat),
      .wr_ack_valid_i (wr_ack_valid_i),
      .wr_ack_err_i   (wr_ack_err_i),
      .bank_req_o     (gold_bank_req),
      .bank_rdata_i   (bank_rdata_i),
      .busy_o         (gold_busy)
  );

  eu_cm_wr_gate u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start_i),
      .row_addr_i     (row_addr_i),
      .row_words_i    (row_words_i),
      .rows_i         (rows_i),
      .row_stride_i   (row_stride_i),
      .word_valid_i   (word_valid_i),
      .word_i         (word_i),
      .room_o         (gate_room),
      .wr_cmd_valid_o (gate_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (gate_cmd),
      .wr_beat_valid_o(gate_beat_valid),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (gate_beat),
      .wr_ack_valid_i (wr_ack_valid_i),
      .wr_ack_err_i   (wr_ack_err_i),
      .bank_req_o     (gate_bank_req),
      .bank_rdata_i   (bank_rdata_i),
      .busy_o         (gate_busy)
  );

  // ===========================================================================
  // Reset, then any input
  // ===========================================================================

  // The flops without a reset power up alike in both copies, because the
  // mutant does not touch them.

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
      assume (u_gold.issue_low_q == u_gate.issue_low_q);
      assume (u_gold.issue_high_q == u_gate.issue_high_q);
      assume (u_gold.due_low_q == u_gate.due_low_q);
      assume (u_gold.due_high_q == u_gate.due_high_q);
      assume (u_gold.addr_q[0] == u_gate.addr_q[0]);
      assume (u_gold.addr_q[1] == u_gate.addr_q[1]);
      assume (u_gold.addr_q[2] == u_gate.addr_q[2]);
      assume (u_gold.wdata_q == u_gate.wdata_q);
      assume (u_gold.out_q[0] == u_gate.out_q[0]);
      assume (u_gold.out_q[1] == u_gate.out_q[1]);
      assume (u_gold.cmd_addr_q == u_gate.cmd_addr_q);
      assume (u_gold.cmd_beats_q == u_gate.cmd_beats_q);
      assume (u_gold.cmd_row_end_q == u_gate.cmd_row_end_q);
    end
  end

  // ===========================================================================
  // Same requests as the banks see them
  // ===========================================================================

  // eu_ram_1rw and the macro models write and read only while req is high, so
  // the write enable of a bank without a request is free. The state equalities
  // make the proof inductive. The write enables may differ only in the cycle
  // after a start or flush, when neither copy requests a bank.
  always_comb begin
    assert (u_gold.fill_high_q == u_gate.fill_high_q);
    assert (u_gold.partial_q == u_gate.partial_q);
    assert (u_gold.fill_left_q == u_gate.fill_left_q);
    assert (u_gold.fill_rows_q == u_gate.fill_rows_q);
    assert (u_gold.odd_start_q == u_gate.odd_start_q);
    assert (u_gold.fill_pair_q == u_gate.fill_pair_q);
    assert (u_gold.fill_row_q == u_gate.fill_row_q);
    assert (u_gold.read_left_q == u_gate.read_left_q);
    assert (u_gold.read_high_q == u_gate.read_high_q);
    assert (u_gold.read_pair_q == u_gate.read_pair_q);
    assert (u_gold.read_row_q == u_gate.read_row_q);
    assert (u_gold.issue_q == u_gate.issue_q);
    assert (u_gold.issue_low_q == u_gate.issue_low_q);
    assert (u_gold.issue_high_q == u_gate.issue_high_q);
    assert (u_gold.due_q == u_gate.due_q);
    assert (u_gold.due_low_q == u_gate.due_low_q);
    assert (u_gold.due_high_q == u_gate.due_high_q);
    assert (u_gold.req_q == u_gate.req_q);
    assert (u_gold.addr_q[0] == u_gate.addr_q[0]);
    assert (u_gold.addr_q[1] == u_gate.addr_q[1]);
    assert (u_gold.addr_q[2] == u_gate.addr_q[2]);
    assert (u_gold.wdata_q == u_gate.wdata_q);
    assert (u_gold.out_count_q == u_gate.out_count_q);
    assert (u_gold.out_q[0] == u_gate.out_q[0]);
    assert (u_gold.out_q[1] == u_gate.out_q[1]);
    assert (u_gold.cmd_addr_q == u_gate.cmd_addr_q);
    assert (u_gold.cmd_left_q == u_gate.cmd_left_q);
    assert (u_gold.cmd_rows_q == u_gate.cmd_rows_q);
    assert (u_gold.cmd_valid_q == u_gate.cmd_valid_q);
    assert (u_gold.cmd_row_end_q == u_gate.cmd_row_end_q);
    assert (u_gold.cmd_beats_q == u_gate.cmd_beats_q);
    assert (u_gold.owed_q == u_gate.owed_q);
    assert (u_gold.complete_q == u_gate.complete_q);
    assert (u_gold.acks_q == u_gate.acks_q);
    assert ((u_gold.we_q == u_gate.we_q) || (u_gold.req_q == '0));

    assert (gold_room == gate_room);
    assert (gold_cmd_valid == gate_cmd_valid);
    assert (gold_cmd == gate_cmd);
    assert (gold_beat_valid == gate_beat_valid);
    assert (gold_beat == gate_beat);
    assert (gold_busy == gate_busy);
    for (int bank = 0; bank < CmWrBanks; bank++) begin
      assert (gold_bank_req[bank].req == gate_bank_req[bank].req);
      assert (gold_bank_req[bank].addr == gate_bank_req[bank].addr);
      assert (gold_bank_req[bank].wdata == gate_bank_req[bank].wdata);
      assert (!gold_bank_req[bank].req || (gold_bank_req[bank].we == gate_bank_req[bank].we));
    end
  end

endmodule
