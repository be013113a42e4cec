// =============================================================================
// eu_dar_sva.sv : record, command and result accounting of eu_dar
// =============================================================================

// The checker sees only the ports of eu_dar. It counts the records held, the
// records whose commands are not all issued, the commands of the open record
// and the beats still owed, and clears them with a flush as eu_dar does.
// It also scores the returned cells itself, hypothesis by hypothesis in
// visiting order, and expects each record's result, in record order.

module eu_dar_sva
  import eu_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_i,
    input logic     [DarFoldsW-1:0] folds_i,
    input logic                     req_valid_i,
    input logic                     req_ready_i,
    input logic                     cmd_valid_i,
    input logic                     cmd_ready_i,
    input logic                     cmd_last_i,
    input logic                     data_valid_i,
    input rd_beat_t                 data_i,
    input logic                     res_valid_i,
    input logic                     res_ready_i,
    input dar_res_t                 res_i,
    input logic                     busy_i
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned CmdW = 6;
  localparam int unsigned OwedW = 8;
  localparam int unsigned WordW = 32;
  localparam int unsigned HypW = 5;
  localparam int unsigned ExpDepth = 8;
  localparam int unsigned ExpPtrW = 3;

  logic            req_fire;
  logic            cmd_fire;
  logic            res_fire;
  logic            beat;
  logic [CmdW-1:0] hyps;

  assign req_fire = req_valid_i && req_ready_i && !flush_i;
  assign cmd_fire = cmd_valid_i && cmd_ready_i && !flush_i;
  assign res_fire = res_valid_i && res_ready_i && !flush_i;
  assign beat     = data_valid_i && !flush_i;
  assign hyps     = CmdW'(1) << folds_i;

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic [HeldW-1:0] held_q;
  logic [HeldW-1:0] open_q;
  logic [ CmdW-1:0] cmds_q;
  logic [OwedW-1:0] owed_q;
  logic             flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      open_q  <= '0;
      cmds_q  <= '0;
      owed_q  <= '0;
      flush_q <= 1'b0;
    end else if (flush_i) begin
      held_q  <= '0;
      open_q  <= '0;
      cmds_q  <= '0;
      owed_q  <= '0;
      flush_q <= 1'b1;
    end else begin
      held_q  <= held_q + HeldW'(req_fire) - HeldW'(res_fire);
      open_q  <= open_q + HeldW'(req_fire) - HeldW'(cmd_fire && cmd_last_i);
      owed_q  <= owed_q + OwedW'(cmd_fire) - OwedW'(beat);
      flush_q <= 1'b0;
      if (cmd_fire) begin
        cmds_q <= cmd_last_i ? '0 : cmds_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reference scoring
  // ===========================================================================

  // A hypothesis is three cells, returned over one or two beats. Its score
  // is the largest power among its hits, and it replaces the best so far
  // only when strictly greater. Visiting index h gives n = h/2 for even h
  // and -(h+1)/2 for odd h. Each beat is scored in the cycle after it
  // arrives, unless a flush falls in that cycle.

  logic                beat_q;
  logic [DarCells-1:0] beat_mask_q;
  logic [   WordW-1:0] beat_word_q [DarCells];
  logic                score;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else begin
      beat_q <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      beat_mask_q <= data_i.mask[DarCells-1:0];
      for (int lane = 0; lane < DarCells; lane++) begin
        beat_word_q[lane] <= data_i.data[WordW*lane+:WordW];
      end
    end
  end

  assign score = beat_q && !flush_i;

  // Error bits are eu_det's to act on
  logic unused_beat;
  assign unused_beat = data_i.last ^ data_i.err;

  logic     [         1:0] beat_cells;
  logic     [  PowerW-1:0] beat_power;
  logic                    beat_hit;
  logic     [         1:0] hyp_cells;
  logic                    hyp_end;
  logic                    hyp_hit;
  logic     [  PowerW-1:0] hyp_power;
  logic                    record_end;
  logic                    better;
  logic     [DarFoldW-1:0] hyp_fold;
  dar_res_t                expect_res;

  logic     [         1:0] cells_q;
  logic                    part_hit_q;
  logic     [  PowerW-1:0] part_power_q;
  logic     [    HypW-1:0] hyp_q;
  logic                    best_hit_q;
  logic     [  PowerW-1:0] best_power_q;
  logic     [DarFoldW-1:0] best_fold_q;
  logic     [         1:0] hits_q;

  always_comb begin
    beat_cells = 2'(beat_mask_q[0]) + 2'(beat_mask_q[1]) + 2'(beat_mask_q[2]);
    beat_hit   = 1'b0;
    beat_power = '0;
    for (int lane = 0; lane < DarCells; lane++) begin
      if (beat_mask_q[lane] && beat_word_q[lane][WordW-1]
          && (!beat_hit || (beat_word_q[lane][PowerW-1:0] > beat_power))) begin
        beat_hit   = 1'b1;
        beat_power = beat_word_q[lane][PowerW-1:0];
      end
    end
  end

  assign hyp_cells = cells_q + beat_cells;
  assign hyp_end = (hyp_cells == 2'(DarCells));
  assign hyp_hit = part_hit_q || beat_hit;
  assign hyp_power  = (part_hit_q && (!beat_hit || (part_power_q >= beat_power))) ? part_power_q
                    : beat_power;
  assign record_end = hyp_end && (hyp_q == HypW'(hyps - 1'b1));
  assign better = hyp_hit && (!best_hit_q || (hyp_power > best_power_q));
  assign hyp_fold = hyp_q[0] ? DarFoldW'(0) - DarFoldW'((hyp_q + 1'b1) >> 1) : DarFoldW'(hyp_q >> 1);

  assign expect_res.hit = best_hit_q || hyp_hit;
  assign expect_res.fold = better ? hyp_fold : best_fold_q;
  assign expect_res.multi = (hits_q + 2'(hyp_hit)) > 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q      <= '0;
      part_hit_q   <= 1'b0;
      part_power_q <= '0;
      hyp_q        <= '0;
      best_hit_q   <= 1'b0;
      best_power_q <= '0;
      best_fold_q  <= '0;
      hits_q       <= '0;
    end else if (flush_i || (score && record_end)) begin
      cells_q      <= '0;
      part_hit_q   <= 1'b0;
      part_power_q <= '0;
      hyp_q        <= '0;
      best_hit_q   <= 1'b0;
      best_power_q <= '0;
      best_fold_q  <= '0;
      hits_q       <= '0;
    end else if (score && hyp_end) begin
      cells_q      <= '0;
      part_hit_q   <= 1'b0;
      part_power_q <= '0;
      hyp_q        <= hyp_q + 1'b1;
      if (better) begin
        best_hit_q   <= 1'b1;
        best_power_q <= hyp_power;
        best_fold_q  <= hyp_fold;
      end
      if (hyp_hit && (hits_q != 2'd2)) begin
        hits_q <= hits_q + 1'b1;
      end
    end else if (score) begin
      cells_q      <= hyp_cells;
      part_hit_q   <= hyp_hit;
      part_power_q <= hyp_power;
    end
  end

  // ===========================================================================
  // Expected results
  // ===========================================================================

  // A record's result is due from the cycle it is scored, and the records
  // scored but not yet returned are never more than the four result credits.

  dar_res_t               expect_q       [ExpDepth];
  logic     [ExpPtrW-1:0] expect_wr_q;
  logic     [ExpPtrW-1:0] expect_rd_q;
  logic     [ExpPtrW : 0] expect_count_q;
  logic     [  HeldW-1:0] scored_open_q;
  logic                   record_scored;
  dar_res_t               expect_head;

  assign record_scored = score && record_end;
  assign expect_head   = expect_q[expect_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_wr_q    <= '0;
      expect_rd_q    <= '0;
      expect_count_q <= '0;
      scored_open_q  <= '0;
    end else if (flush_i) begin
      expect_wr_q    <= '0;
      expect_rd_q    <= '0;
      expect_count_q <= '0;
      scored_open_q  <= '0;
    end else begin
      expect_wr_q    <= expect_wr_q + ExpPtrW'(record_scored);
      expect_rd_q    <= expect_rd_q + ExpPtrW'(res_fire);
      expect_count_q <= expect_count_q + (ExpPtrW + 1)'(record_scored) - (ExpPtrW + 1)'(res_fire);
      scored_open_q  <= scored_open_q + HeldW'(cmd_fire && cmd_last_i) - HeldW'(record_scored);
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_scored) begin
      expect_q[expect_wr_q] <= expect_res;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // dar_result_has_record:  a result only for a record whose commands are all issued
  // dar_command_has_record: a command only for a record taken and not finished
  // dar_commands_per_record: H to 2H commands a record, the last one marked
  // dar_beat_has_command:   a beat only for a command issued
  // dar_beats_before_result: no beat owed once every result is out
  // dar_busy_while_held:    busy while any record is held
  // dar_quiet_after_flush:  nothing held or offered after a flush
  // dar_result_order:       each result is the next record's own, in order
  // dar_result_in_time:     a scored record's result is offered from the next cycle
  // dar_scored_issued:      a record is scored only once its last command is out
  // dar_expect_bounded:     no more scored records than result credits

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      dar_result_has_record : assert (!res_fire || (held_q != open_q));
      dar_command_has_record : assert (!cmd_fire || (open_q != '0));
      dar_commands_per_record :
      assert (!cmd_fire || ((cmds_q < 2 * hyps) && (!cmd_last_i || (cmds_q + 1'b1 >= hyps))));
      dar_beat_has_command : assert (!beat || (owed_q != '0));
      dar_beats_before_result : assert ((held_q != '0) || (owed_q == '0));
      dar_busy_while_held : assert ((held_q == '0) || busy_i);
      dar_quiet_after_flush : assert (!flush_q || (!busy_i && !cmd_valid_i && !res_valid_i));
      dar_result_order : assert (!res_fire || ((expect_count_q != '0) && (res_i == expect_head)));
      dar_result_in_time : assert (flush_i || (expect_count_q == '0) || res_valid_i);
      dar_scored_issued : assert (!record_scored || (scored_open_q != '0));
      dar_expect_bounded : assert (expect_count_q <= (ExpPtrW + 1)'(4));
    end
  end

`else

  dar_result_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_fire |-> (held_q != open_q))
  else $error("%m: dar_result_has_record");

  dar_command_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |-> (open_q != '0))
  else $error("%m: dar_command_has_record");

  dar_commands_per_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_fire |-> (cmds_q < 2 * hyps) && (!cmd_last_i || (cmds_q + 1'b1 >= hyps)))
  else $error("%m: dar_commands_per_record, %0d before this one", cmds_q);

  dar_beat_has_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> (owed_q != '0))
  else $error("%m: dar_beat_has_command");

  dar_beats_before_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_q == '0) |-> (owed_q == '0))
  else $error("%m: dar_beats_before_result, %0d owed", owed_q);

  dar_busy_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_q != '0) |-> busy_i)
  else $error("%m: dar_busy_while_held");

  dar_quiet_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_q |-> !busy_i && !cmd_valid_i && !res_valid_i)
  else $error("%m: dar_quiet_after_flush");

  dar_result_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_fire |-> (expect_count_q != '0) && (res_i == expect_head))
  else
    $error("%m: dar_result_order, got %h, expected %h of %0d", res_i, expect_head, expect_count_q);

  dar_result_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && (expect_count_q != '0) |-> res_valid_i)
  else $error("%m: dar_result_in_time, %0d expected", expect_count_q);

  dar_scored_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_scored |-> (scored_open_q != '0))
  else $error("%m: dar_scored_issued");

  dar_expect_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_count_q <= (ExpPtrW + 1)'(4))
  else $error("%m: dar_expect_bounded, %0d expected", expect_count_q);

`endif

endmodule

bind eu_dar eu_dar_sva u_dar_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .folds_i     (cfg_i.dar_folds),
    .req_valid_i (req_valid_i),
    .req_ready_i (req_ready_o),
    .cmd_valid_i (cmd_valid_o),
    .cmd_ready_i (cmd_ready_i),
    .cmd_last_i  (cmd_o.last),
    .data_valid_i(data_valid_i),
    .data_i      (data_i),
    .res_valid_i (res_valid_o),
    .res_ready_i (res_ready_i),
    .res_i       (res_o),
    .busy_i      (busy_o)
);
