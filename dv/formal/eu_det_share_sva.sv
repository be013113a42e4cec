// =============================================================================
// eu_det_share_sva.sv : owner of every gather client beat
// =============================================================================

// The checker sees only the ports of eu_det_share. It notes which unit was
// told that its command went (the snapshot path or eu_dar) and expects the
// beats back in command order, each command ending with its last beat. A
// flush discards every command still owed.

module eu_det_share_sva
  import eu_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    flush_i,
    input logic    gat_valid_i,
    input logic    gat_ready_i,
    input rd_cmd_t gat_cmd_i,
    input logic    dar_valid_i,
    input logic    dar_ready_i,
    input rd_cmd_t dar_cmd_i,
    input logic    cmd_valid_i,
    input logic    cmd_ready_i,
    input rd_cmd_t cmd_i,
    input logic    data_valid_i,
    input logic    data_last_i,
    input logic    data_err_i,
    input logic    snap_data_valid_i,
    input logic    dar_data_valid_i,
    input logic    dar_err_i
);

  // Twice the 16 commands that eu_det_share lets out at once
  localparam int unsigned OwedDepth = 32;
  localparam int unsigned OwedPtrW = 5;

  logic gat_take;
  logic dar_take;
  logic cmd_take;
  logic beat;
  logic beat_end;

  assign gat_take = gat_valid_i && gat_ready_i && !flush_i;
  assign dar_take = dar_valid_i && dar_ready_i && !flush_i;
  assign cmd_take = cmd_valid_i && cmd_ready_i && !flush_i;
  assign beat     = data_valid_i && !flush_i;
  assign beat_end = beat && data_last_i;

  // ===========================================================================
  // Owners of the commands owed
  // ===========================================================================

  logic                owner_q       [OwedDepth];
  logic [OwedPtrW-1:0] owner_wr_q;
  logic [OwedPtrW-1:0] owner_rd_q;
  logic [OwedPtrW : 0] owner_count_q;
  logic                owed;
  logic                head_dar;

  assign owed     = (owner_count_q != '0);
  assign head_dar = owner_q[owner_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_wr_q    <= '0;
      owner_rd_q    <= '0;
      owner_count_q <= '0;
    end else if (flush_i) begin
      owner_wr_q    <= '0;
      owner_rd_q    <= '0;
      owner_count_q <= '0;
    end else begin
      owner_wr_q <= owner_wr_q + OwedPtrW'(cmd_take);
      owner_rd_q <= owner_rd_q + OwedPtrW'(beat_end && owed);
      owner_count_q <= owner_count_q + (OwedPtrW + 1)'(cmd_take) - (OwedPtrW + 1)'(beat_end && owed);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      owner_q[owner_wr_q] <= dar_take;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // share_cmd_source: a command taken by eu_rd is exactly one unit's, and is
  //                   that unit's command
  // share_beat_owner: a beat goes to the unit that owns the oldest command
  //                   owed, and a DAR error only with eu_dar's beat
  // share_no_stray:   no unit sees a beat that eu_rd did not return
  // share_owed_bound: the commands owed fit the checker

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      share_cmd_source :
      assert (!(cmd_take || gat_take || dar_take)
              || (cmd_take && (gat_take != dar_take) && (cmd_i == (dar_take ? dar_cmd_i : gat_cmd_i))));
      share_beat_owner :
      assert (!beat || (owed && (dar_data_valid_i == head_dar) && (snap_data_valid_i == !head_dar)
                        && (dar_err_i == (head_dar && data_err_i))));
      share_no_stray :
      assert (data_valid_i || (!snap_data_valid_i && !dar_data_valid_i && !dar_err_i));
      share_owed_bound : assert (owner_count_q <= (OwedPtrW + 1)'(OwedDepth));
    end
  end

`else

  share_cmd_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take || gat_take || dar_take |->
      cmd_take && (gat_take != dar_take) && (cmd_i == (dar_take ? dar_cmd_i : gat_cmd_i)))
  else $error("%m: share_cmd_source, gather %0d, DAR %0d", gat_take, dar_take);

  share_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat |-> owed && (dar_data_valid_i == head_dar) && (snap_data_valid_i == !head_dar)
             && (dar_err_i == (head_dar && data_err_i)))
  else $error("%m: share_beat_owner, %0d owed, head to eu_dar %0d", owner_count_q, head_dar);

  share_no_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !data_valid_i |-> !snap_data_valid_i && !dar_data_valid_i && !dar_err_i)
  else $error("%m: share_no_stray");

  share_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_count_q <= (OwedPtrW + 1)'(OwedDepth))
  else $error("%m: share_owed_bound, %0d owed", owner_count_q);

`endif

endmodule

bind eu_det_share eu_det_share_sva u_share_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
    .gat_valid_i      (gat_valid_i),
    .gat_ready_i      (gat_ready_o),
    .gat_cmd_i        (gat_cmd_i),
    .dar_valid_i      (dar_valid_i),
    .dar_ready_i      (dar_ready_o),
    .dar_cmd_i        (dar_cmd_i),
    .cmd_valid_i      (cmd_valid_o),
    .cmd_ready_i      (cmd_ready_i),
    .cmd_i            (cmd_o),
    .data_valid_i     (data_valid_i),
    .data_last_i      (data_last_i),
    .data_err_i       (data_err_i),
    .snap_data_valid_i(snap_data_valid_o),
    .dar_data_valid_i (dar_data_valid_o),
    .dar_err_i        (dar_err_o)
);
