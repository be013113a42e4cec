// =============================================================================
// eu_pk.sv : range-pass row fetch, line buffer and peak confirmation
// =============================================================================

`include "eu_assert.svh"

module eu_pk
  import eu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  logic     start_i,
    input  logic     flush_i,
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output rd_cmd_t  cmd_o,
    input  logic     rsv_valid_i,
    output logic     rsv_ready_o,
    input  rd_rsv_t  rsv_i,
    input  logic     data_valid_i,
    input  rd_beat_t data_i,
    output logic     cfe_valid_o,
    input  logic     cfe_ready_i,
    output cfe_in_t  cfe_o,
    input  logic     cand_valid_i,
    output logic     cand_ready_o,
    input  cand_t    cand_i,
    output logic     det_valid_o,
    input  logic     det_ready_i,
    output det_t     det_o,
    output logic     busy_o
);

  // Each row slot of the line buffer is one 256 x 128 RAM with four range
  // cells per word. A row is written only into a slot that the feed and the
  // peak check have both left, and the check starts only when every issued
  // row is loaded, so a row write never meets a read. The feed and the check
  // share the slot of the row being fed. The feed reads a word once per four
  // cells and has priority. The check reads the same word of all three slots
  // together and uses the cycles in between.

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned LineWords = MaxRange / BeatElems;
  localparam int unsigned WordW = $clog2(LineWords);
  localparam int unsigned LoadCntW = 10;  // D + 2 row loads

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StRun
  } state_e;

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  state_e                state_q;
  logic                  halt_q;
  logic                  feed_busy;
  logic                  peak_busy;
  logic                  marker;
  logic   [LoadCntW-1:0] loads_issued_q;
  logic   [LoadCntW-1:0] loads_done_q;
  logic   [LoadCntW-1:0] markers_q;
  logic   [LoadCntW-1:0] loads_total_q;
  logic   [AxiAddrW-1:0] row_first_q;
  logic   [AxiAddrW-1:0] span_q;
  logic   [AxiAddrW-1:0] row_addr_q;
  logic                  cmd_take;
  logic                  running;

  assign running  = (state_q == StRun);
  assign cmd_take = cmd_valid_o && cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (flush_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StSetup;
          end
        end
        StSetup: begin
          state_q <= StRun;
        end
        default: begin
          if (!peak_busy && !feed_busy && (loads_done_q == loads_issued_q)) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Row fetch
  // ===========================================================================

  // Rows are fetched in the order D-1, 0, 1, ..., D-1, 0. Fetch j goes to
  // slot j modulo 3 and may start once the row-end marker of row j-3 has
  // been checked, which frees the slot of row j-4.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_issued_q <= '0;
      markers_q      <= '0;
    end else if (flush_i || start_i) begin
      loads_issued_q <= '0;
      markers_q      <= '0;
    end else begin
      if (cmd_take) begin
        loads_issued_q <= loads_issued_q + 1'b1;
      end
      if (marker) begin
        markers_q <= markers_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      loads_total_q <= (LoadCntW'(1) << cfg_i.fft_log2) + LoadCntW'(2);
      row_first_q <= cfg_i.pm_base + AxiAddrW'({cfg_i.range_start, 2'b00});
      span_q <= (AxiAddrW'(cfg_i.pm_row_stride) << cfg_i.fft_log2) - AxiAddrW'(cfg_i.pm_row_stride);
    end
    if (state_q == StSetup) begin
      row_addr_q <= row_first_q + span_q;
    end else if (cmd_take) begin
      if (loads_issued_q == '0 || loads_issued_q == loads_total_q - LoadCntW'(2)) begin
        row_addr_q <= row_first_q;
      end else begin
        row_addr_q <= row_addr_q + AxiAddrW'(cfg_i.pm_row_stride);
      end
    end
  end

  assign cmd_valid_o = running && (loads_issued_q != loads_total_q)
                     && (loads_issued_q < markers_q + LoadCntW'(Slots));

  always_comb begin
    cmd_o           = '0;
    cmd_o.addr      = row_addr_q;
    cmd_o.run_elems = RunElemW'(cfg_i.range_count);
    cmd_o.runs1     = 10'd1;
    cmd_o.runs2     = ChanCntW'(1);
  end

  // ===========================================================================
  // Row write
  // ===========================================================================

  // Every reservation fits, because a row is fetched only into a free slot.

  logic [SlotW-1:0] write_slot_q;
  logic [WordW-1:0] write_word_q;
  logic             write_beat;

  assign rsv_ready_o = running && (loads_issued_q != loads_done_q);
  assign write_beat  = data_valid_i && running && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      write_word_q <= '0;
      loads_done_q <= '0;
      halt_q       <= 1'b0;
    end else if (flush_i || start_i) begin
      write_slot_q <= '0;
      write_word_q <= '0;
      loads_done_q <= '0;
      halt_q       <= 1'b0;
    end else if (write_beat) begin
      // A row with an error response is never used, so the pass stops here
      // and waits for the flush.
      halt_q <= halt_q || data_i.err;
      if (data_i.last) begin
        write_word_q <= '0;
        write_slot_q <= (write_slot_q == SlotW'(Slots - 1)) ? '0 : write_slot_q + 1'b1;
        loads_done_q <= loads_done_q + 1'b1;
      end else begin
        write_word_q <= write_word_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  logic                           feed_req;
  logic [SlotW-1:0]               feed_slot;
  logic [WordW-1:0]               feed_addr;
  logic                           peak_req;
  logic [WordW-1:0]               peak_addr;
  logic [Slots-1:0][AxiDataW-1:0] slot_rdata;
  logic [Slots-1:0]               slot_write;
  logic [Slots-1:0]               slot_feed;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    logic             req;
    logic [WordW-1:0] addr;

    assign slot_write[slot] = write_beat && (write_slot_q == SlotW'(slot));
    assign slot_feed[slot] = feed_req && (feed_slot == SlotW'(slot));
    assign req = slot_write[slot] || slot_feed[slot] || peak_req;
    assign addr = slot_write[slot] ? write_word_q : slot_feed[slot] ? feed_addr : peak_addr;

    eu_ram_1rw #(
        .Width(AxiDataW),
        .Depth(LineWords)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (slot_write[slot]),
        .addr_i (addr),
        .wdata_i(data_i.data),
        .rdata_o(slot_rdata[slot])
    );
  end

  // ===========================================================================
  // Estimator feed
  // ===========================================================================

  eu_pk_feed #(
      .Slots   (Slots),
      .SlotW   (SlotW),
      .WordW   (WordW),
      .LoadCntW(LoadCntW)
  ) u_feed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .start_i     (state_q == StSetup),
      .flush_i     (flush_i),
      .halt_i      (halt_q),
      .loads_done_i(loads_done_q),
      .rd_req_o    (feed_req),
      .rd_slot_o   (feed_slot),
      .rd_addr_o   (feed_addr),
      .rdata_i     (slot_rdata),
      .cfe_valid_o (cfe_valid_o),
      .cfe_ready_i (cfe_ready_i),
      .cfe_o       (cfe_o),
      .busy_o      (feed_busy)
  );

  // ===========================================================================
  // Peak confirmation
  // ===========================================================================

  eu_pk_peak #(
      .Slots   (Slots),
      .SlotW   (SlotW),
      .WordW   (WordW),
      .LoadCntW(LoadCntW)
  ) u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .start_i     (state_q == StSetup),
      .flush_i     (flush_i),
      .halt_i      (halt_q),
      .loads_done_i(loads_done_q),
      .grant_i     (!feed_req),
      .rd_req_o    (peak_req),
      .rd_addr_o   (peak_addr),
      .rdata_i     (slot_rdata),
      .cand_valid_i(cand_valid_i),
      .cand_ready_o(cand_ready_o),
      .cand_i      (cand_i),
      .det_valid_o (det_valid_o),
      .det_ready_i (det_ready_i),
      .det_o       (det_o),
      .marker_o    (marker),
      .busy_o      (peak_busy)
  );

  assign busy_o = (state_q != StIdle) || feed_busy || peak_busy;

  // Read only by the assertions
  logic unused_rsv;
  logic unused_mask;

  assign unused_rsv  = rsv_valid_i ^ (^rsv_i);
  assign unused_mask = ^data_i.mask;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(cmd_ready_known, cmd_ready_i)
  `EU_ASSERT_KNOWN(data_valid_known, data_valid_i)
  `EU_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `EU_ASSERT(reservation_expected, rsv_valid_i |-> loads_issued_q != loads_done_q || flush_i)
  `EU_ASSERT(data_expected, data_valid_i && !flush_i |-> running && loads_issued_q != loads_done_q)
  `EU_ASSERT(row_fits, write_beat |-> 32'(write_word_q) * BeatElems < 32'(cfg_i.range_count))
  `EU_ASSERT(loads_ordered, loads_done_q <= loads_issued_q)
  `EU_ASSERT(loads_bounded, loads_issued_q <= loads_total_q || state_q != StRun)
  `EU_ASSERT(slots_bounded, loads_issued_q <= markers_q + LoadCntW'(Slots))
  `EU_ASSERT(write_alone, write_beat |-> !peak_req && !(|(slot_write & slot_feed)))
  `EU_ASSERT(feed_wins, feed_req |-> !peak_req)
  `EU_ASSERT(marker_after_loads, marker |-> markers_q < loads_done_q)
  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)

endmodule
