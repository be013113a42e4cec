// =============================================================================
// eu_det_share.sv : gather client shared with eu_dar
// =============================================================================

`include "eu_assert.svh"

module eu_det_share
  import eu_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic    [ChanCntW-1:0] channels_i,
    input  logic                   dar_sel_i,
    input  logic                   gat_valid_i,
    output logic                   gat_ready_o,
    input  rd_cmd_t                gat_cmd_i,
    input  logic                   dar_valid_i,
    output logic                   dar_ready_o,
    input  rd_cmd_t                dar_cmd_i,
    output logic                   cmd_valid_o,
    input  logic                   cmd_ready_i,
    output rd_cmd_t                cmd_o,
    input  logic                   rsv_valid_i,
    output logic                   rsv_ready_o,
    input  rd_rsv_t                rsv_i,
    output logic                   snap_rsv_valid_o,
    input  logic                   snap_rsv_ready_i,
    input  logic                   data_valid_i,
    input  logic                   data_last_i,
    input  logic                   data_err_i,
    output logic                   snap_data_valid_o,
    output logic                   dar_data_valid_o,
    output logic                   dar_err_o,
    output logic                   busy_o
);

  // eu_rd reserves one command at a time, and the owner queue covers the 32
  // bursts it keeps outstanding at three cells per command.
  localparam int unsigned OwnerDepth = 16;
  localparam int unsigned RsvDepth = 2;
  localparam int unsigned CellW = $clog2(DarCells + 1);

  typedef struct packed {
    logic             dar;
    logic [CellW-1:0] cells;
  } rsv_owner_t;

  // ===========================================================================
  // Command select
  // ===========================================================================

  logic       owner_ready;
  logic       rsv_room;
  logic       room;
  logic       cmd_take;
  rsv_owner_t rsv_entry;

  assign room            = owner_ready && rsv_room;
  assign cmd_valid_o     = (dar_sel_i ? dar_valid_i : gat_valid_i) && room;
  assign cmd_o           = dar_sel_i ? dar_cmd_i : gat_cmd_i;
  assign gat_ready_o     = !dar_sel_i && cmd_ready_i && room;
  assign dar_ready_o     = dar_sel_i && cmd_ready_i && room;
  assign cmd_take        = cmd_valid_o && cmd_ready_i;

  assign rsv_entry.dar   = dar_sel_i;
  assign rsv_entry.cells = CellW'(dar_cmd_i.runs1);

  // ===========================================================================
  // Reservation owner
  // ===========================================================================

  // A reservation belongs to the oldest command not yet fully reserved.
  // eu_dar takes every beat, so its reservations are granted at once.

  logic                                rsv_head_valid;
  rsv_owner_t                          rsv_head;
  logic                                rsv_take;
  logic                                rsv_done;
  logic       [          ChanCntW-1:0] rsv_elems_q;
  logic       [          ChanCntW-1:0] rsv_elems_next;
  logic       [          ChanCntW-1:0] rsv_total;
  logic       [$clog2(RsvDepth+1)-1:0] rsv_count;

  assign rsv_total        = rsv_head.dar ? ChanCntW'(rsv_head.cells) : channels_i;
  assign rsv_elems_next   = rsv_elems_q + ChanCntW'(rsv_i.elems);
  assign rsv_ready_o      = rsv_head_valid && (rsv_head.dar || snap_rsv_ready_i);
  assign snap_rsv_valid_o = rsv_valid_i && rsv_head_valid && !rsv_head.dar;
  assign rsv_take         = rsv_valid_i && rsv_ready_o;
  assign rsv_done         = rsv_take && (rsv_elems_next >= rsv_total);

  eu_fifo #(
      .Width($bits(rsv_owner_t)),
      .Depth(RsvDepth)
  ) u_rsv_owner (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cmd_take && !flush_i),
      .in_ready_o (rsv_room),
      .in_data_i  (rsv_entry),
      .out_valid_o(rsv_head_valid),
      .out_ready_i(rsv_done),
      .out_data_o (rsv_head),
      .count_o    (rsv_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_elems_q <= '0;
    end else if (flush_i) begin
      rsv_elems_q <= '0;
    end else if (rsv_done) begin
      rsv_elems_q <= '0;
    end else if (rsv_take) begin
      rsv_elems_q <= rsv_elems_next;
    end
  end

  // ===========================================================================
  // Beat owner
  // ===========================================================================

  logic                            data_head_valid;
  logic                            data_head_dar;
  logic                            data_done;
  logic [$clog2(OwnerDepth+1)-1:0] owner_count;

  assign data_done         = data_valid_i && data_last_i && !flush_i;
  assign snap_data_valid_o = data_valid_i && !(data_head_valid && data_head_dar);
  assign dar_data_valid_o  = data_valid_i && data_head_valid && data_head_dar;
  assign dar_err_o         = dar_data_valid_o && data_err_i;

  eu_fifo #(
      .Width(1),
      .Depth(OwnerDepth)
  ) u_data_owner (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cmd_take && !flush_i),
      .in_ready_o (owner_ready),
      .in_data_i  (dar_sel_i),
      .out_valid_o(data_head_valid),
      .out_ready_i(data_done),
      .out_data_o (data_head_dar),
      .count_o    (owner_count)
  );

  assign busy_o = data_head_valid;

  logic unused_gather;
  assign unused_gather = ^{gat_cmd_i.gather, rsv_count, owner_count};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(dar_sel_known, dar_sel_i)
  `EU_ASSERT_KNOWN(rsv_valid_known, rsv_valid_i)
  `EU_ASSERT(one_source, !(gat_valid_i && dar_valid_i))
  `EU_ASSERT(gather_when_selected, gat_valid_i |-> !dar_sel_i)
  `EU_ASSERT(dar_when_selected, dar_valid_i |-> dar_sel_i)
  `EU_ASSERT(
      dar_cells_only,
      cmd_take && dar_sel_i |-> dar_cmd_i.gather && dar_cmd_i.run_elems == RunElemW'(1) && dar_cmd_i.runs2 == ChanCntW'(1) && dar_cmd_i.runs1 != '0 && 32'(dar_cmd_i.runs1) <= DarCells)
  `EU_ASSERT(rsv_has_owner, rsv_valid_i && !flush_i |-> rsv_head_valid)
  `EU_ASSERT(rsv_single_elem, rsv_valid_i && !flush_i |-> rsv_i.elems == RsvElemW'(1))
  `EU_ASSERT(rsv_within_command, rsv_take |-> rsv_elems_next <= rsv_total)
  `EU_ASSERT(beat_has_owner, data_valid_i && !flush_i |-> data_head_valid)
  `EU_ASSERT(dar_beat_whole, dar_data_valid_o && !flush_i |-> data_last_i)
  `EU_ASSERT(owners_bounded, 32'(owner_count) <= OwnerDepth)
  `EU_ASSERT(reserved_before_beats, 32'(rsv_count) <= 32'(owner_count))

endmodule
