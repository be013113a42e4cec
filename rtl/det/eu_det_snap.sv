// =============================================================================
// eu_det_snap.sv : snapshot gather reservations and beat buffer
// =============================================================================

`include "eu_assert.svh"

module eu_det_snap
  import eu_pkg::*;
  import eu_det_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic       [ChanCntW-1:0] channels_i,
    input  logic                      rsv_valid_i,
    output logic                      rsv_ready_o,
    input  rd_rsv_t                   rsv_i,
    input  logic                      data_valid_i,
    input  rd_beat_t                  data_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output snap_beat_t                out_o,
    output logic                      busy_o
);

  // Eight beats hold the 32 single-element bursts that eu_rd can keep
  // outstanding, so a gather runs at the full read rate.
  localparam int unsigned Depth = 8;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ElemPosW = ChanCntW + 1;

  // ===========================================================================
  // Reservations
  // ===========================================================================

  // A gather packs its elements four to a beat, so element e of a snapshot
  // lands in beat e/4. Space is counted in beats, and a reservation claims
  // the beats that its elements open.

  logic [  CountW-1:0] claimed_q;
  logic [ElemPosW-1:0] elem_q;
  logic [ElemPosW-1:0] elem_end;
  logic [ElemPosW-1:0] beats_before;
  logic [ElemPosW-1:0] beats_after;
  logic [  CountW-1:0] opened;
  logic                rsv_take;
  logic                pop;

  assign elem_end     = elem_q + ElemPosW'(rsv_i.elems);
  assign beats_before = (elem_q + ElemPosW'(3)) >> 2;
  assign beats_after  = (elem_end + ElemPosW'(3)) >> 2;
  assign opened       = CountW'(beats_after - beats_before);
  assign rsv_ready_o  = !flush_i && (32'(claimed_q) + 32'(opened) <= Depth);
  assign rsv_take     = rsv_valid_i && rsv_ready_o;
  assign pop          = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      elem_q    <= '0;
    end else if (flush_i) begin
      claimed_q <= '0;
      elem_q    <= '0;
    end else begin
      claimed_q <= claimed_q + (rsv_take ? opened : '0) - CountW'(pop);
      if (rsv_take) begin
        elem_q <= (elem_end >= ElemPosW'(channels_i)) ? '0 : elem_end;
      end
    end
  end

  // ===========================================================================
  // Beat buffer
  // ===========================================================================

  logic                    buffer_ready;
  logic       [CountW-1:0] buffer_count;
  snap_beat_t              entry;

  assign entry.data = data_i.data;
  assign entry.last = data_i.last;
  assign entry.err  = data_i.err;

  eu_fifo #(
      .Width($bits(snap_beat_t)),
      .Depth(Depth)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (data_valid_i && !flush_i),
      .in_ready_o (buffer_ready),
      .in_data_i  (entry),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (buffer_count)
  );

  assign busy_o = (claimed_q != '0) || (elem_q != '0);

  // Read only by the assertions
  logic unused_checks;
  assign unused_checks = buffer_ready ^ (^buffer_count) ^ (^data_i.mask);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(data_valid_known, data_valid_i)
  `EU_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `EU_ASSERT(data_has_room, data_valid_i && !flush_i |-> buffer_ready)
  `EU_ASSERT(data_was_claimed, data_valid_i && !flush_i |-> buffer_count < claimed_q)
  `EU_ASSERT(claims_bounded, claimed_q <= CountW'(Depth))
  `EU_ASSERT(buffer_within_claims, buffer_count <= claimed_q)
  `EU_ASSERT(inner_beats_full, data_valid_i && !data_i.last |-> data_i.mask == '1)
  `EU_ASSERT(packed_from_lane0,
             data_valid_i |-> data_i.mask[0] && ((data_i.mask & (data_i.mask + 1'b1)) == '0))
  `EU_ASSERT(elements_in_snapshot, elem_q < ElemPosW'(channels_i) || channels_i == '0)

endmodule
