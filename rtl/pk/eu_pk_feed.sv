// =============================================================================
// eu_pk_feed.sv : range-pass estimator feed from the line buffer
// =============================================================================

`include "eu_assert.svh"

module eu_pk_feed
  import eu_pkg::*;
#(
    parameter int unsigned Slots    = 3,
    parameter int unsigned SlotW    = 2,
    parameter int unsigned WordW    = 8,
    parameter int unsigned LoadCntW = 10
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cfg_t                                 cfg_i,
    input  logic                                 start_i,
    input  logic                                 flush_i,
    input  logic                                 halt_i,
    input  logic    [LoadCntW-1:0]               loads_done_i,
    output logic                                 rd_req_o,
    output logic    [   SlotW-1:0]               rd_slot_o,
    output logic    [   WordW-1:0]               rd_addr_o,
    input  logic    [   Slots-1:0][AxiDataW-1:0] rdata_i,
    output logic                                 cfe_valid_o,
    input  logic                                 cfe_ready_i,
    output cfe_in_t                              cfe_o,
    output logic                                 busy_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned PartW = 3;
  localparam int unsigned WordBits = 32;

  // Ascending cells from start, or dummy zeros
  typedef struct packed {
    logic                 dummy;
    logic [RangeW-1:0]    start;
    logic [RangeCntW-1:0] count;
    side_e                side;
    logic                 seg_end;
    logic                 final_run;
  } run_t;

  // ===========================================================================
  // Per-job geometry
  // ===========================================================================

  logic  [ LoadCntW-1:0] rows_q;
  logic  [RangeCntW-1:0] range_q;
  logic  [RangeCntW-1:0] window_q;
  logic  [RangeCntW-1:0] window2_q;
  logic  [   RangeW-1:0] mirror_lo_q;
  logic  [   RangeW-1:0] mirror_hi_q;
  logic  [   RangeW-1:0] edge_hi_q;
  edge_e                 edge_q;

  logic  [RangeCntW-1:0] ref_cells;
  logic  [RangeCntW-1:0] guard;

  assign ref_cells = RangeCntW'(cfg_i.rcfar.ref_cells);
  assign guard     = RangeCntW'(cfg_i.rcfar.guard);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rows_q      <= LoadCntW'(1) << cfg_i.fft_log2;
      range_q     <= cfg_i.range_count;
      window_q    <= ref_cells + guard;
      window2_q   <= (ref_cells + guard) << 1;
      mirror_lo_q <= RangeW'(guard + 1'b1);
      mirror_hi_q <= RangeW'(cfg_i.range_count - 1'b1 - ref_cells - (guard << 1));
      edge_hi_q   <= RangeW'(cfg_i.range_count - ((ref_cells + guard) << 1));
      edge_q      <= cfg_i.edge_policy;
    end
  end

  // ===========================================================================
  // Run table
  // ===========================================================================

  // A mirrored row is one segment of R + 2W cells, with the missing window
  // cells taken from the opposite side. A one-sided row is three segments
  // (lagging edge, body, leading edge), padded with dummy zeros where a side
  // is unused.
  function automatic run_t run_of(input logic [PartW-1:0] part);
    run_t run;
    run = '0;
    if (edge_q == EDGE_MIRRORED) begin
      run.side = SIDE_BOTH;
      unique case (part)
        3'd0: begin
          run.start = mirror_lo_q;
          run.count = window_q;
        end
        3'd1: begin
          run.count = range_q;
        end
        default: begin
          run.start     = mirror_hi_q;
          run.count     = window_q;
          run.seg_end   = 1'b1;
          run.final_run = 1'b1;
        end
      endcase
    end else begin
      unique case (part)
        3'd0: begin
          run.dummy = 1'b1;
          run.count = window_q;
          run.side  = SIDE_LAG;
        end
        3'd1: begin
          run.count   = window2_q;
          run.side    = SIDE_LAG;
          run.seg_end = 1'b1;
        end
        3'd2: begin
          run.count   = range_q;
          run.side    = SIDE_BOTH;
          run.seg_end = 1'b1;
        end
        3'd3: begin
          run.start = edge_hi_q;
          run.count = window2_q;
          run.side  = SIDE_LEAD;
        end
        default: begin
          run.dummy     = 1'b1;
          run.count     = window_q;
          run.side      = SIDE_LEAD;
          run.seg_end   = 1'b1;
          run.final_run = 1'b1;
        end
      endcase
    end
    return run;
  endfunction

  // ===========================================================================
  // Cell generator
  // ===========================================================================

  logic                 running_q;
  logic                 row_active_q;
  logic [ LoadCntW-1:0] row_q;
  logic [    SlotW-1:0] slot_q;
  logic [    PartW-1:0] part_q;
  logic [   RangeW-1:0] pos_q;
  logic [RangeCntW-1:0] left_q;
  logic                 word_valid_q;
  logic [    WordW-1:0] word_addr_q;

  run_t                 run;
  run_t                 next_run;
  logic                 row_go;
  logic                 issue;
  logic                 run_done;
  logic                 need_read;
  logic [  OutCntW-1:0] out_count;
  logic                 stage_valid_q;

  assign run = run_of(part_q);
  assign next_run = run_of(row_go ? '0 : part_q + 1'b1);
  assign run_done = (left_q == RangeCntW'(1));
  assign row_go = running_q && !row_active_q && (row_q != rows_q) && (loads_done_i > row_q + 1'b1);
  assign issue     = row_active_q && !halt_i && !flush_i
                   && (32'(out_count) + 32'(stage_valid_q) < OutDepth);
  assign need_read = !run.dummy && (!word_valid_q || (word_addr_q != pos_q[RangeW-1:2]));

  assign rd_req_o = issue && need_read;
  assign rd_slot_o = slot_q;
  assign rd_addr_o = pos_q[RangeW-1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      row_active_q <= 1'b0;
      row_q        <= '0;
      slot_q       <= '0;
      part_q       <= '0;
      word_valid_q <= 1'b0;
    end else if (flush_i) begin
      running_q    <= 1'b0;
      row_active_q <= 1'b0;
      row_q        <= '0;
      word_valid_q <= 1'b0;
    end else if (start_i) begin
      running_q    <= 1'b1;
      row_active_q <= 1'b0;
      row_q        <= '0;
      slot_q       <= SlotW'(1);
      word_valid_q <= 1'b0;
    end else if (row_go) begin
      row_active_q <= 1'b1;
      part_q       <= '0;
      word_valid_q <= 1'b0;
    end else if (issue) begin
      if (need_read) begin
        word_valid_q <= 1'b1;
      end
      if (run_done) begin
        part_q <= part_q + 1'b1;
        if (run.final_run) begin
          row_active_q <= 1'b0;
          row_q        <= row_q + 1'b1;
          slot_q       <= (slot_q == SlotW'(Slots - 1)) ? '0 : slot_q + 1'b1;
          running_q    <= (row_q + 1'b1 != rows_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_go || (issue && run_done)) begin
      pos_q  <= next_run.start;
      left_q <= next_run.count;
    end else if (issue) begin
      pos_q  <= pos_q + 1'b1;
      left_q <= left_q - 1'b1;
    end
    if (issue && need_read) begin
      word_addr_q <= pos_q[RangeW-1:2];
    end
  end

  // ===========================================================================
  // Word select
  // ===========================================================================

  // The RAM word is taken in the cycle after its read, because the peak
  // check may read the same slot in the following cycle.

  logic                   stage_read_q;
  logic                   stage_dummy_q;
  logic    [   SlotW-1:0] stage_slot_q;
  logic    [         1:0] stage_lane_q;
  cfe_in_t                stage_cell_q;
  logic    [AxiDataW-1:0] held_word_q;
  logic    [AxiDataW-1:0] word;
  logic    [WordBits-1:0] cell_word;
  cfe_in_t                out_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_read_q           <= need_read;
      stage_dummy_q          <= run.dummy;
      stage_slot_q           <= slot_q;
      stage_lane_q           <= pos_q[1:0];
      stage_cell_q.power     <= '0;
      stage_cell_q.dflag     <= 1'b0;
      stage_cell_q.idx       <= run.dummy ? '0 : pos_q;
      stage_cell_q.side      <= run.side;
      stage_cell_q.seg_last  <= run_done && run.seg_end;
      stage_cell_q.line_last <= run_done && run.final_run;
    end
    if (stage_valid_q && stage_read_q) begin
      held_word_q <= rdata_i[stage_slot_q];
    end
  end

  assign word      = stage_read_q ? rdata_i[stage_slot_q] : held_word_q;
  assign cell_word = word[stage_lane_q*WordBits+:WordBits];

  always_comb begin
    out_entry = stage_cell_q;
    if (!stage_dummy_q) begin
      out_entry.power = cell_word[PowerW-1:0];
      out_entry.dflag = cell_word[WordBits-1];
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  logic out_ready;

  eu_fifo #(
      .Width($bits(cfe_in_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (stage_valid_q && !flush_i),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(cfe_valid_o),
      .out_ready_i(cfe_ready_i),
      .out_data_o (cfe_o),
      .count_o    (out_count)
  );

  assign busy_o = running_q || stage_valid_q || cfe_valid_o;

  cfg_t unused_cfg;
  run_t unused_run;
  run_t unused_next_run;
  logic unused_out_ready;

  assign unused_cfg       = cfg_i;
  assign unused_run       = run;
  assign unused_next_run  = next_run;
  assign unused_out_ready = out_ready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(cfe_ready_known, cfe_ready_i)
  `EU_ASSERT(stage_has_room, stage_valid_q && !flush_i |-> out_ready)
  `EU_ASSERT(row_inside_loads, row_active_q |-> loads_done_i > row_q + 1'b1)
  `EU_ASSERT(cell_in_row, issue && !run.dummy |-> 11'(pos_q) < range_q)
  `EU_ASSERT(left_nonzero, row_active_q |-> left_q != '0)
  `EU_ASSERT(run_in_table,
             row_active_q |-> (edge_q == EDGE_ONE_SIDE) ? part_q <= 3'd4 : part_q <= 3'd2)
  `EU_ASSERT_STABLE_HS(cfe_stable, cfe_valid_o, cfe_ready_i || flush_i, cfe_o)

endmodule
