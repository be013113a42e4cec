// =============================================================================
// eu_det_hold.sv : angle sample stream and snapshot holds
// =============================================================================

`include "eu_assert.svh"

module eu_det_hold
  import eu_pkg::*;
  import eu_det_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      ang_en_i,
    input  logic                                      snap_en_i,
    input  logic       [ ChanCntW-1:0]                channels_i,
    input  logic                                      loan_i,
    input  logic                                      rec_valid_i,
    output logic                                      rec_ready_o,
    input  logic       [ DopplerW-1:0]                rec_doppler_i,
    input  logic                                      fold_valid_i,
    input  logic       [ DarFoldW-1:0]                fold_i,
    output logic                                      rec_done_o,
    output logic                                      rec_odd_o,
    input  logic                                      beat_valid_i,
    output logic                                      beat_ready_o,
    input  snap_beat_t                                beat_i,
    output logic                                      smp_valid_o,
    input  logic                                      smp_ready_i,
    output ang_smp_t                                  smp_o,
    output logic                                      full_o,
    output logic                                      out_valid_o,
    input  logic                                      out_ready_i,
    output logic       [ AxiDataW-1:0]                out_data_o,
    output logic                                      out_last_o,
    output bank_req_t  [HoldBanks-1:0]                hold_req_o,
    input  logic       [HoldBanks-1:0][LoanWordW-1:0] hold_rdata_i,
    output logic                                      busy_o
);

  localparam int unsigned RecDepth = HoldBanks + 1;
  localparam int unsigned HoldIdxW = $clog2(HoldBanks);
  localparam int unsigned HoldCntW = $clog2(HoldBanks + 1);
  localparam int unsigned LaneW = $clog2(BeatElems);
  localparam int unsigned ElemW = 32;

  // ===========================================================================
  // Doppler bins of the records in gather
  // ===========================================================================

  logic                          doppler_valid;
  logic [          DopplerW-1:0] doppler;
  logic                          doppler_pop;
  logic [$clog2(RecDepth+1)-1:0] doppler_count;

  eu_fifo #(
      .Width(DopplerW),
      .Depth(RecDepth)
  ) u_doppler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rec_valid_i && !flush_i),
      .in_ready_o (rec_ready_o),
      .in_data_i  (rec_doppler_i),
      .out_valid_o(doppler_valid),
      .out_ready_i(doppler_pop),
      .out_data_o (doppler),
      .count_o    (doppler_count)
  );

  // ===========================================================================
  // Element stream
  // ===========================================================================

  // Each gathered beat is split into its elements, one per cycle. An element
  // goes to eu_ang and, with snapshots, into the hold being filled. The first
  // element of a record claims a hold, so a record waits here only when no
  // hold is free. A beat that carries a read error is never split, so its
  // record never completes and the flush that follows clears it. With DAR_EN
  // a record's elements also wait for its fold, which eu_dar settles a few
  // cycles after the record's last cell read returns.

  logic [   LaneW-1:0] lane_q;
  logic [   ChanW-1:0] chan_q;
  logic [HoldIdxW-1:0] fill_q;
  logic [HoldIdxW-1:0] out_q;
  logic [HoldCntW-1:0] used_q;
  logic [HoldCntW-1:0] full_q;
  logic [   LaneW-1:0] last_lane;
  logic                lane_last;
  logic                elem_last;
  logic                hold_free;
  logic                hold_ok;
  logic                rec_ok;
  logic                smp_take;
  logic                claim;
  logic                release_hold;
  logic                fill_done;

  assign last_lane     = beat_i.last ? LaneW'(channels_i - 1'b1) : LaneW'(BeatElems - 1);
  assign lane_last     = (lane_q == last_lane);
  assign elem_last     = beat_i.last && lane_last;
  assign hold_free     = (used_q != HoldCntW'(HoldBanks));
  assign hold_ok       = !snap_en_i || (loan_i && (chan_q != '0 || hold_free));
  assign rec_ok        = doppler_valid && fold_valid_i;
  assign smp_valid_o   = ang_en_i && beat_valid_i && !beat_i.err && rec_ok && hold_ok;
  assign smp_take      = smp_valid_o && smp_ready_i;
  assign claim         = smp_take && snap_en_i && (chan_q == '0);
  assign beat_ready_o  = smp_take && lane_last;
  assign doppler_pop   = smp_take && elem_last;
  assign rec_done_o    = doppler_pop;
  assign rec_odd_o     = doppler[0];

  assign smp_o.sample  = beat_i.data[ElemW*lane_q+:ElemW];
  assign smp_o.chan    = chan_q;
  assign smp_o.doppler = doppler;
  assign smp_o.fold    = fold_i;
  assign smp_o.last    = elem_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      chan_q <= '0;
      fill_q <= '0;
    end else if (flush_i) begin
      lane_q <= '0;
      chan_q <= '0;
      fill_q <= '0;
    end else if (smp_take) begin
      lane_q <= lane_last ? '0 : lane_q + 1'b1;
      chan_q <= elem_last ? '0 : chan_q + 1'b1;
      if (elem_last && snap_en_i) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Hold writes
  // ===========================================================================

  // Writes leave one cycle after the element, so no path runs from eu_ang's
  // ready into the lent banks. A hold counts as full once its last write has
  // left.

  logic                 write_q;
  logic [ LoanRowW-1:0] write_addr_q;
  logic [LoanWordW-1:0] write_data_q;
  logic                 write_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else if (flush_i) begin
      write_q <= 1'b0;
    end else begin
      write_q <= smp_take && snap_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_take) begin
      write_addr_q <= LoanRowW'(chan_q);
      write_data_q <= smp_o.sample;
      write_last_q <= elem_last;
    end
  end

  assign fill_done = write_q && write_last_q;

  // ===========================================================================
  // Hold occupancy
  // ===========================================================================

  // Holds are claimed and released in record order, so the oldest full hold
  // is out_q and the one being filled is out_q + full_q.

  logic [HoldCntW-1:0] used_d;
  logic [HoldCntW-1:0] full_d;
  logic [HoldIdxW-1:0] out_d;

  assign used_d = used_q + HoldCntW'(claim) - HoldCntW'(release_hold);
  assign full_d = full_q + HoldCntW'(fill_done) - HoldCntW'(release_hold);
  assign out_d  = out_q + HoldIdxW'(release_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      full_q <= '0;
      out_q  <= '0;
    end else if (flush_i) begin
      used_q <= '0;
      full_q <= '0;
      out_q  <= '0;
    end else begin
      used_q <= used_d;
      full_q <= full_d;
      out_q  <= out_d;
    end
  end

  assign full_o = (full_q != '0);

  // ===========================================================================
  // Snapshot read-back
  // ===========================================================================

  // The oldest full hold is read four words to a beat into one beat
  // register, ahead of its write command. Words of a partial last beat past
  // the record are zero. Each read is decided a cycle ahead from the next
  // state, so read_q is the read of this cycle and elem_q its element.

  logic [    ChanW-1:0]            elem_q;
  logic                            elem_final;
  logic                            elem_beat_end;
  logic                            beat_done_q;
  logic                            beat_done_d;
  logic                            hold_done_q;
  logic                            read_q;
  logic                            read_d;
  logic                            pending_q;
  logic                            pending_last_q;
  logic [    LaneW-1:0]            slot_q;
  logic [BeatElems-1:0][ElemW-1:0] assembly_q;
  logic                            ready_q;
  logic                            ready_d;
  logic                            out_take;

  assign elem_final    = (ChanCntW'(elem_q) == channels_i - 1'b1);
  assign elem_beat_end = elem_final || (elem_q[LaneW-1:0] == LaneW'(BeatElems - 1));
  assign out_take      = out_valid_o && out_ready_i;
  assign release_hold  = out_take && hold_done_q;

  always_comb begin
    beat_done_d = beat_done_q;
    ready_d     = ready_q;
    if (read_q) begin
      beat_done_d = elem_beat_end;
    end
    if (pending_q && pending_last_q) begin
      ready_d = 1'b1;
    end
    if (out_take) begin
      beat_done_d = 1'b0;
      ready_d     = 1'b0;
    end
  end

  assign read_d = loan_i && (full_d != '0) && !ready_d && !beat_done_d && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q      <= '0;
      beat_done_q <= 1'b0;
      hold_done_q <= 1'b0;
      read_q      <= 1'b0;
      pending_q   <= 1'b0;
      ready_q     <= 1'b0;
    end else if (flush_i) begin
      elem_q      <= '0;
      beat_done_q <= 1'b0;
      hold_done_q <= 1'b0;
      read_q      <= 1'b0;
      pending_q   <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      read_q      <= read_d;
      pending_q   <= read_q;
      beat_done_q <= beat_done_d;
      ready_q     <= ready_d;
      if (read_q) begin
        elem_q      <= elem_final ? '0 : elem_q + 1'b1;
        hold_done_q <= elem_final;
      end
      if (out_take) begin
        hold_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      slot_q         <= elem_q[LaneW-1:0];
      pending_last_q <= elem_beat_end;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned word = 0; word < BeatElems; word++) begin
      if (pending_q && LaneW'(word) == slot_q) begin
        assembly_q[word] <= hold_rdata_i[out_q];
      end else if (pending_q && pending_last_q && LaneW'(word) > slot_q) begin
        assembly_q[word] <= '0;
      end
    end
  end

  assign out_valid_o = ready_q;
  assign out_data_o  = assembly_q;
  assign out_last_o  = hold_done_q;

  // ===========================================================================
  // Bank requests
  // ===========================================================================

  // Every field reaches the lent banks from a flop or through a select by a
  // flop, because the banks sit behind eu_nci's own pin timing.

  logic [HoldBanks-1:0] req_q;
  logic [HoldBanks-1:0] we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      we_q  <= '0;
    end else if (flush_i) begin
      req_q <= '0;
      we_q  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < HoldBanks; bank++) begin
        we_q[bank] <= smp_take && snap_en_i && (fill_q == HoldIdxW'(bank));
        req_q[bank] <= (smp_take && snap_en_i && (fill_q == HoldIdxW'(bank))) ||
                       (read_d && (out_d == HoldIdxW'(bank)));
      end
    end
  end

  for (genvar bank = 0; bank < HoldBanks; bank++) begin : gen_req
    assign hold_req_o[bank].req   = req_q[bank];
    assign hold_req_o[bank].we    = we_q[bank];
    assign hold_req_o[bank].addr  = we_q[bank] ? write_addr_q : LoanRowW'(elem_q);
    assign hold_req_o[bank].wdata = write_data_q;
  end

  assign busy_o = doppler_valid || (chan_q != '0) || (used_q != '0) || write_q || read_q ||
                  pending_q;

  logic unused_count;
  assign unused_count = ^doppler_count;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [ HoldIdxW-1:0] filling;
  logic [HoldBanks-1:0] read_banks;
  logic                 any_req;

  assign filling    = out_q + HoldIdxW'(full_q);
  assign read_banks = req_q & ~we_q;
  assign any_req    = (req_q != '0);
`endif

  `EU_ASSERT_KNOWN(smp_ready_known, smp_ready_i)
  `EU_ASSERT_KNOWN(beat_valid_known, beat_valid_i)
  `EU_ASSERT_STABLE_HS(smp_stable, smp_valid_o, smp_ready_i || flush_i, smp_o)
  `EU_ASSERT_STABLE_HS(out_stable, out_valid_o, out_ready_i || flush_i, out_data_o)
  `EU_ASSERT(record_has_room, rec_valid_i |-> rec_ready_o)
  `EU_ASSERT(beat_has_record, ang_en_i && beat_valid_i |-> doppler_valid)
  `EU_ASSERT(record_ends_at_last,
             smp_take |-> smp_o.last == (ChanCntW'(chan_q) == channels_i - 1'b1))
  `EU_ASSERT(smp_only_angle, smp_valid_o |-> ang_en_i)
  `EU_ASSERT(hold_only_snapshots, any_req |-> ang_en_i && snap_en_i)
  `EU_ASSERT(hold_only_on_loan, any_req |-> loan_i)
  `EU_ASSERT(holds_bounded, used_q <= HoldCntW'(HoldBanks) && full_q <= used_q)
  `EU_ASSERT(write_to_filling, we_q == (write_q ? HoldBanks'(1) << filling : '0))
  `EU_ASSERT(write_to_claimed, write_q |-> used_q > full_q)
  `EU_ASSERT(write_requested, (we_q & ~req_q) == '0)
  `EU_ASSERT(read_from_oldest, read_banks == (read_q ? HoldBanks'(1) << out_q : '0))
  `EU_ASSERT(read_from_full, read_q |-> full_q != '0)
  `EU_ASSERT(claim_when_free, claim |-> hold_free)
  `EU_ASSERT(release_when_full, release_hold |-> full_q != '0)
  `EU_ASSERT(read_inside_record, read_q |-> ChanCntW'(elem_q) < channels_i)

endmodule
