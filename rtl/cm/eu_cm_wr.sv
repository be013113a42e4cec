// =============================================================================
// eu_cm_wr.sv : clutter-map row writer
// =============================================================================

`include "eu_assert.svh"

// A command is offered only once all its beats are held here. eu_wr gives
// a client its data FIFO for a whole burst, and a burst waiting on cells that
// eu_thr cannot take until eu_det has written would never finish.

module eu_cm_wr
  import eu_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     start_i,
    input  logic     [ AxiAddrW-1:0] row_addr_i,
    input  logic     [RangeCntW-1:0] row_words_i,
    input  logic     [   DopplerW:0] rows_i,
    input  logic     [  StrideW-1:0] row_stride_i,
    input  logic                     word_valid_i,
    input  logic     [    CmMuW-1:0] word_i,
    output logic                     room_o,
    output logic                     wr_cmd_valid_o,
    input  logic                     wr_cmd_ready_i,
    output wr_cmd_t                  wr_cmd_o,
    output logic                     wr_beat_valid_o,
    input  logic                     wr_beat_ready_i,
    output wr_beat_t                 wr_beat_o,
    input  logic                     wr_ack_valid_i,
    input  logic                     wr_ack_err_i,
    output logic                     busy_o
);

  localparam int unsigned BufBeats = 8;
  localparam int unsigned IndexW = $clog2(BufBeats);
  localparam int unsigned CountW = $clog2(BufBeats + 1);
  localparam int unsigned CmdBeats = 4;
  localparam int unsigned RowBeatW = RangeCntW;  // up to 513 beats
  localparam int unsigned AckW = $clog2(WrOutstand + BufBeats + 1);
  localparam int unsigned HalfBytes = AxiStrbW / 2;

  logic                 fill_fire;
  logic                 beat_fire;
  logic                 cmd_fire;

  // ===========================================================================
  // Beat buffer fill
  // ===========================================================================

  // Words go to the low or high half of a beat by their address. A row that
  // starts at an odd range bin begins in a high half, and a row that ends in
  // a low half closes its beat there.

  logic [    CmMuW-1:0] low_q        [BufBeats];
  logic [    CmMuW-1:0] high_q       [BufBeats];
  logic [ BufBeats-1:0] low_valid_q;
  logic [ BufBeats-1:0] high_valid_q;
  logic [   IndexW-1:0] fill_ptr_q;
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
      fill_ptr_q  <= '0;
      fill_high_q <= 1'b0;
      partial_q   <= 1'b0;
      fill_left_q <= '0;
      fill_rows_q <= '0;
      odd_start_q <= 1'b0;
    end else if (flush_i) begin
      fill_ptr_q  <= '0;
      fill_high_q <= 1'b0;
      partial_q   <= 1'b0;
      fill_left_q <= '0;
      fill_rows_q <= '0;
    end else if (start_i) begin
      fill_ptr_q  <= '0;
      fill_high_q <= row_addr_i[3];
      partial_q   <= 1'b0;
      fill_left_q <= row_words_i;
      fill_rows_q <= rows_i;
      odd_start_q <= row_addr_i[3];
    end else if (fill_fire) begin
      if (beat_done) begin
        fill_ptr_q  <= fill_ptr_q + 1'b1;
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

  always_ff @(posedge clk_i) begin
    if (fill_fire) begin
      if (!partial_q) begin
        low_valid_q[fill_ptr_q]  <= !fill_high_q;
        high_valid_q[fill_ptr_q] <= fill_high_q;
      end else begin
        high_valid_q[fill_ptr_q] <= 1'b1;
      end
      if (fill_high_q) begin
        high_q[fill_ptr_q] <= word_i;
      end else begin
        low_q[fill_ptr_q] <= word_i;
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

  logic [AxiAddrW-1:0] row_base_q;
  logic [AxiAddrW-1:4] cmd_addr_q;
  logic [RowBeatW-1:0] cmd_left_q;
  logic [  DopplerW:0] cmd_rows_q;
  logic                cmd_valid_q;
  logic                cmd_row_end_q;
  logic [  CountW-1:0] cmd_beats_q;
  logic [  CountW-1:0] owed_q;
  logic [RowBeatW-1:0] row_beats;
  logic [AxiAddrW-1:0] next_row;
  logic [  CountW-1:0] eligible;
  logic [  CountW-1:0] page_room;
  logic [  CountW-1:0] row_room;
  logic [  CountW-1:0] form_beats;
  logic                form;
  logic                form_row_end;

  assign row_beats = RowBeatW'((RowBeatW'(row_addr_i[3]) + row_words_i + 1'b1) >> 1);
  assign next_row = row_base_q + AxiAddrW'(row_stride_i);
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
      row_base_q <= row_addr_i;
      cmd_addr_q <= row_addr_i[AxiAddrW-1:4];
    end else if (cmd_fire) begin
      if (cmd_row_end_q) begin
        row_base_q <= next_row;
        cmd_addr_q <= next_row[AxiAddrW-1:4];
      end else begin
        cmd_addr_q <= cmd_addr_q + (AxiAddrW - 4)'(cmd_beats_q);
      end
    end
    if (form) begin
      cmd_beats_q   <= form_beats;
      cmd_row_end_q <= form_row_end;
    end
  end

  assign wr_cmd_valid_o = cmd_valid_q && !flush_i;
  assign wr_cmd_o.addr  = {cmd_addr_q, 4'b0000};
  assign wr_cmd_o.beats = WrBeatsW'(cmd_beats_q);
  assign cmd_fire       = wr_cmd_valid_o && wr_cmd_ready_i;

  // ===========================================================================
  // Beats
  // ===========================================================================

  logic [IndexW-1:0] head_q;

  assign wr_beat_valid_o = (owed_q != '0) && !flush_i;
  assign beat_fire       = wr_beat_valid_o && wr_beat_ready_i;

  always_comb begin
    wr_beat_o      = '0;
    wr_beat_o.data = {1'b0, high_q[head_q], 1'b0, low_q[head_q]};
    wr_beat_o.strb = {{HalfBytes{high_valid_q[head_q]}}, {HalfBytes{low_valid_q[head_q]}}};
    wr_beat_o.last = (owed_q == CountW'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      complete_q <= '0;
    end else if (flush_i || start_i) begin
      head_q     <= '0;
      complete_q <= '0;
    end else begin
      if (beat_fire) begin
        head_q <= head_q + 1'b1;
      end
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
                || cmd_valid_q || (owed_q != '0) || (acks_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_signals;
  assign unused_signals = wr_ack_err_i;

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
  `EU_ASSERT(word_has_room, word_valid_i |-> room_o || flush_i)
  `EU_ASSERT(cmd_after_beats, cmd_fire |-> owed_q == '0)
  `EU_ASSERT(cmd_beats_held, cmd_valid_q |-> 32'(cmd_beats_q) + 32'(owed_q) <= 32'(complete_q))
  `EU_ASSERT(cmd_size, cmd_valid_q |-> cmd_beats_q inside {[1 : CmdBeats]})
  `EU_ASSERT(cmd_in_page,
             cmd_valid_q |-> 32'(cmd_addr_q[11:4]) + 32'(cmd_beats_q) <= PageBytes / BeatBytes)
  `EU_ASSERT(buffer_bound, 32'(complete_q) + 32'(partial_q) <= BufBeats)
  `EU_ASSERT(beat_has_strobes, wr_beat_valid_o |-> wr_beat_o.strb != '0)
  `EU_ASSERT(fill_ahead_of_commands, fill_rows_q <= cmd_rows_q)
  `EU_COVER(cmd_one_beat, cmd_fire && wr_cmd_o.beats == WrBeatsW'(1))
  `EU_COVER(cmd_full, cmd_fire && wr_cmd_o.beats == WrBeatsW'(CmdBeats))
  `EU_COVER(cmd_page_end, form && (page_room < row_room))
  `EU_COVER(buffer_full, complete_q == CountW'(BufBeats))
  `EU_COVER(beat_stalled, wr_beat_valid_o && !wr_beat_ready_i)
  `EU_COVER(low_half_only, beat_fire && wr_beat_o.strb == {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}})
  `EU_COVER(high_half_only, beat_fire && wr_beat_o.strb == {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}})

endmodule
