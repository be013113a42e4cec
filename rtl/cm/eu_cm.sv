// =============================================================================
// eu_cm.sv : clutter-map CFAR on the range-pass cell stream
// =============================================================================

`include "eu_assert.svh"

module eu_cm
  import eu_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  cfg_t                                     cfg_i,
    input  logic                                     start_i,
    input  logic                                     flush_i,
    input  logic                                     range_pass_i,
    input  logic                                     rd_grant_i,
    output logic                                     rd_cmd_valid_o,
    input  logic                                     rd_cmd_ready_i,
    output rd_cmd_t                                  rd_cmd_o,
    input  logic                                     rd_rsv_valid_i,
    output logic                                     rd_rsv_ready_o,
    input  rd_rsv_t                                  rd_rsv_i,
    input  logic                                     rd_data_valid_i,
    input  rd_beat_t                                 rd_data_i,
    input  logic                                     cell_valid_i,
    output logic                                     cell_ready_o,
    input  cfe_out_t                                 cell_i,
    output logic                                     cell_valid_o,
    input  logic                                     cell_ready_i,
    output thr_in_t                                  cell_o,
    output logic                                     wr_cmd_valid_o,
    input  logic                                     wr_cmd_ready_i,
    output wr_cmd_t                                  wr_cmd_o,
    output logic                                     wr_beat_valid_o,
    input  logic                                     wr_beat_ready_i,
    output wr_beat_t                                 wr_beat_o,
    input  logic                                     wr_ack_valid_i,
    input  logic                                     wr_ack_err_i,
    output bank_req_t [  CmBanks-1:0]                bank_req_o,
    input  logic      [  CmBanks-1:0][LoanWordW-1:0] bank_rdata_i,
    output bank_req_t [CmWrBanks-1:0]                wr_bank_req_o,
    input  logic      [CmWrBanks-1:0][LoanWordW-1:0] wr_bank_rdata_i,
    output logic                                     busy_o
);

  // ===========================================================================
  // Job geometry
  // ===========================================================================

  logic                start;
  logic [  DopplerW:0] rows;
  logic [AxiAddrW-1:0] range_offset;
  logic [AxiAddrW-1:0] in_addr;
  logic [AxiAddrW-1:0] out_addr;
  logic                map_cell;
  logic                map_word;

  assign start        = start_i && cfg_i.cm_en && !flush_i;
  assign rows         = (DopplerW + 1)'(1) << cfg_i.fft_log2;
  assign range_offset = AxiAddrW'({cfg_i.range_start, 3'b000});
  assign in_addr      = cfg_i.cm_in_base + range_offset;
  assign out_addr     = cfg_i.cm_out_base + range_offset;
  assign map_cell     = range_pass_i && cfg_i.cm_en;
  assign map_word     = map_cell && !cfg_i.cm_init;

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================

  logic             word_valid;
  logic             word_ready;
  logic [CmMuW-1:0] word;
  logic             queue_busy;

  eu_cm_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start),
      .fetch_i        (!cfg_i.cm_init),
      .range_pass_i   (range_pass_i),
      .in_addr_i      (in_addr),
      .row_words_i    (cfg_i.range_count),
      .rows_i         (rows),
      .row_stride_i   (cfg_i.cm_row_stride),
      .rd_grant_i     (rd_grant_i),
      .rd_cmd_valid_o (rd_cmd_valid_o),
      .rd_cmd_ready_i (rd_cmd_ready_i),
      .rd_cmd_o       (rd_cmd_o),
      .rd_rsv_valid_i (rd_rsv_valid_i),
      .rd_rsv_ready_o (rd_rsv_ready_o),
      .rd_rsv_i       (rd_rsv_i),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .bank_req_o     (bank_req_o),
      .bank_rdata_i   (bank_rdata_i),
      .word_valid_o   (word_valid),
      .word_ready_i   (word_ready),
      .word_o         (word),
      .busy_o         (queue_busy)
  );

  // ===========================================================================
  // Update and decision
  // ===========================================================================

  logic             entry_valid;
  logic             entry_take;
  logic             flag;
  logic [CmMuW-1:0] mu;
  logic             upd_busy;

  eu_cm_upd u_upd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (start),
      .wlog2_i      (cfg_i.cm_wlog2),
      .scale_i      (cfg_i.cm_scale),
      .init_i       (cfg_i.cm_init),
      .word_valid_i (word_valid),
      .word_ready_o (word_ready),
      .word_i       (word),
      .entry_valid_o(entry_valid),
      .entry_take_i (entry_take),
      .power_i      (cell_i.power),
      .flag_o       (flag),
      .mu_o         (mu),
      .busy_o       (upd_busy)
  );

  // ===========================================================================
  // Cell stream
  // ===========================================================================

  // A cell of the map takes the prepared word and a place in the writer in
  // the cycle it is accepted, so the cell itself is held only once.

  logic    room;
  logic    out_free;
  logic    cell_take;
  logic    out_valid_q;
  thr_in_t out_q;

  assign out_free     = !out_valid_q || cell_ready_i;
  assign cell_ready_o = out_free && !flush_i && (!map_cell || room) && (!map_word || entry_valid);
  assign cell_take    = cell_valid_i && cell_ready_o;
  assign entry_take   = cell_take && map_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= cell_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_take) begin
      out_q.cut    <= cell_i;
      out_q.cmflag <= map_word && flag;
    end
  end

  assign cell_valid_o = out_valid_q;
  assign cell_o       = out_q;

  // ===========================================================================
  // Map writer
  // ===========================================================================

  logic writer_busy;

  eu_cm_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (start),
      .row_addr_i     (out_addr),
      .row_words_i    (cfg_i.range_count),
      .rows_i         (rows),
      .row_stride_i   (cfg_i.cm_row_stride),
      .word_valid_i   (cell_take && map_cell),
      .word_i         (mu),
      .room_o         (room),
      .wr_cmd_valid_o (wr_cmd_valid_o),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (wr_cmd_o),
      .wr_beat_valid_o(wr_beat_valid_o),
      .wr_beat_ready_i(wr_beat_ready_i),
      .wr_beat_o      (wr_beat_o),
      .wr_ack_valid_i (wr_ack_valid_i),
      .wr_ack_err_i   (wr_ack_err_i),
      .bank_req_o     (wr_bank_req_o),
      .bank_rdata_i   (wr_bank_rdata_i),
      .busy_o         (writer_busy)
  );

  assign busy_o = queue_busy || upd_busy || writer_busy || out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  `EU_ASSERT_KNOWN(cell_valid_known, cell_valid_i)
  `EU_ASSERT_KNOWN(cell_ready_known, cell_ready_i)
  `EU_ASSERT_KNOWN(start_known, start_i)
  `EU_ASSERT_KNOWN(flush_known, flush_i)
  `EU_ASSERT_KNOWN(range_pass_known, range_pass_i)
  `EU_ASSERT_STABLE_HS(out_stable, cell_valid_o, cell_ready_i || flush_i, cell_o)
  `EU_ASSERT(start_in_range_pass, start |-> range_pass_i)
  `EU_ASSERT(start_when_idle, start |-> !busy_o)
  `EU_ASSERT(no_map_traffic_outside_pass,
             !range_pass_i |-> !rd_cmd_valid_o && !rd_rsv_ready_o && !wr_cmd_valid_o)
  `EU_COVER(held_for_word, cell_valid_i && map_word && out_free && room && !entry_valid)
  `EU_COVER(held_for_writer, cell_valid_i && map_cell && out_free && !room)
  `EU_COVER(held_downstream, cell_valid_o && !cell_ready_i)
  `EU_COVER(init_cell, cell_take && map_cell && cfg_i.cm_init)
  `EU_COVER(pass_through_cell, cell_take && !map_cell)

`ifndef SYNTHESIS

  // ===========================================================================
  // Map size
  // ===========================================================================

  longint unsigned cells_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_taken <= 0;
    end else if (flush_i || start) begin
      cells_taken <= 0;
    end else if (cell_take && map_cell) begin
      cells_taken <= cells_taken + 1;
      assert (cells_taken < longint'(cfg_i.range_count) * longint'(rows))
      else $error("%m: map cell beyond the %0d x %0d map", rows, cfg_i.range_count);
    end
  end

`endif

endmodule
