// =============================================================================
// eu_dar_sva.sv : record, command and result accounting of eu_dar
// =============================================================================

// The checker sees only the ports of eu_dar. It counts the records held, the
// records whose commands are not all issued, the commands of the open record
// and the beats still owed, and clears them with a flush as eu_dar does.

module eu_dar_sva
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic [DarFoldsW-1:0] folds_i,
    input logic                 req_valid_i,
    input logic                 req_ready_i,
    input logic                 cmd_valid_i,
    input logic                 cmd_ready_i,
    input logic                 cmd_last_i,
    input logic                 data_valid_i,
    input logic                 res_valid_i,
    input logic                 res_ready_i,
    input logic                 busy_i
);

  localparam int unsigned HeldW = 4;
  localparam int unsigned CmdW = 6;
  localparam int unsigned OwedW = 8;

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
  // Properties
  // ===========================================================================

  // dar_result_has_record:  a result only for a record whose commands are all issued
  // dar_command_has_record: a command only for a record taken and not finished
  // dar_commands_per_record: H to 2H commands a record, the last one marked
  // dar_beat_has_command:   a beat only for a command issued
  // dar_beats_before_result: no beat owed once every result is out
  // dar_busy_while_held:    busy while any record is held
  // dar_quiet_after_flush:  nothing held or offered after a flush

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
    .res_valid_i (res_valid_o),
    .res_ready_i (res_ready_i),
    .busy_i      (busy_o)
);
