// =============================================================================
// eu_nci.sv : channel integration, Doppler CFAR sweep and power-map write-out
// =============================================================================

`include "eu_assert.svh"

module eu_nci
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  cfg_t                                     cfg_i,
    input  logic                                     job_start_i,
    input  logic                                     start_i,
    input  logic                                     flush_i,
    input  logic                                     in_valid_i,
    output logic                                     in_ready_o,
    input  fft_out_t                                 in_i,
    output logic                                     cfe_valid_o,
    input  logic                                     cfe_ready_i,
    output cfe_in_t                                  cfe_o,
    input  logic                                     dec_valid_i,
    output logic                                     dec_ready_o,
    input  dop_dec_t                                 dec_i,
    output logic                                     pm_cmd_valid_o,
    input  logic                                     pm_cmd_ready_i,
    output wr_cmd_t                                  pm_cmd_o,
    output logic                                     pm_beat_valid_o,
    input  logic                                     pm_beat_ready_i,
    output wr_beat_t                                 pm_beat_o,
    input  logic                                     pm_ack_valid_i,
    input  logic                                     pm_ack_err_i,
    output logic                                     done_o,
    output logic      [  SatCntW-1:0]                sat_count_o,
    output logic                                     stall_o,
    output logic                                     busy_o,
    input  logic                                     loan_i,
    input  bank_req_t [LoanBanks-1:0]                loan_req_i,
    output logic      [LoanBanks-1:0][LoanWordW-1:0] loan_rdata_o
);

  localparam int unsigned RegionW = 5;
  localparam int unsigned RowAddrStep = 4 * TileBins;

  // ===========================================================================
  // Job constants
  // ===========================================================================

  logic                active_q;
  logic [HalfBinW-1:0] half_mask_q;
  logic [ RegionW-1:0] regions_q;
  logic [   SpanW-1:0] span_q;
  logic [  RangeW-1:0] start_bin_q;
  logic [HalfBinW-1:0] base_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      half_mask_q <= '0;
      regions_q   <= '0;
      span_q      <= '0;
      start_bin_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q    <= 1'b1;
      half_mask_q <= HalfBinW'((9'd1 << (cfg_i.fft_log2 - 4'd1)) - 9'd1);
      regions_q   <= RegionW'(5'd1 << (4'd9 - cfg_i.fft_log2));
      span_q      <= SpanW'(cfg_i.dcfar.ref_cells) + SpanW'(cfg_i.dcfar.guard);
      start_bin_q <= cfg_i.range_start;
    end else if (done_o) begin
      active_q <= 1'b0;
    end
  end

  // Region bases step by D/2 pairs and wrap in 256
  assign base_step = half_mask_q + 1'b1;

  // ===========================================================================
  // Accumulation rows
  // ===========================================================================

  logic                acc_take;
  logic                row_open_q;
  logic [HalfBinW-1:0] acc_base_q;
  logic [HalfBinW-1:0] next_base_q;
  logic [ RegionW-1:0] regions_used_q;
  logic [ RegionW-1:0] rows_ready_q;
  logic                region_free;
  logic                row_end_in;
  logic [HalfBinW-1:0] take_base;
  logic                acc_filled;
  logic                row_freed;
  logic                sweep_start;

  assign region_free = (regions_used_q < regions_q);
  assign in_ready_o  = flush_i || (active_q && (row_open_q || region_free));
  assign acc_take    = in_valid_i && in_ready_o && !flush_i;
  assign row_end_in  = in_i.tag.last_chan && in_i.tag.last_bin && in_i.last;
  assign take_base   = row_open_q ? acc_base_q : next_base_q;
  assign stall_o     = active_q && !flush_i && in_valid_i && !in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_open_q     <= 1'b0;
      acc_base_q     <= '0;
      next_base_q    <= '0;
      regions_used_q <= '0;
    end else if (flush_i || start_i) begin
      row_open_q     <= 1'b0;
      acc_base_q     <= '0;
      next_base_q    <= '0;
      regions_used_q <= '0;
    end else begin
      if (acc_take) begin
        row_open_q <= !row_end_in;
        if (!row_open_q) begin
          acc_base_q  <= next_base_q;
          next_base_q <= next_base_q + base_step;
        end
      end
      regions_used_q <= regions_used_q + RegionW'(acc_take && !row_open_q) - RegionW'(row_freed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_ready_q <= '0;
    end else if (flush_i || start_i) begin
      rows_ready_q <= '0;
    end else begin
      rows_ready_q <= rows_ready_q + RegionW'(acc_filled) - RegionW'(sweep_start);
    end
  end

  // ===========================================================================
  // Sweep rows
  // ===========================================================================

  logic                 sweep_q;
  logic [ HalfBinW-1:0] sweep_base_q;
  logic [RangeCntW-1:0] sweep_left_q;
  logic [ AxiAddrW-1:0] sweep_addr_q;
  logic                 sweep_fix_q;
  logic [ AxiAddrW-1:0] sweep_step;
  logic [ AxiAddrW-1:0] sweep_addr_next;
  logic [   LinesW-1:0] sweep_lines;
  logic                 sweep_final;

  assign sweep_start = active_q && !flush_i && !sweep_q && (rows_ready_q != '0);
  assign sweep_lines = (sweep_left_q >= RangeCntW'(TileBins)) ? LinesW'(TileBins)
                                                              : LinesW'(sweep_left_q);
  assign sweep_final = (sweep_left_q <= RangeCntW'(TileBins));

  // The map address is the base at start_i and gains the range start in the
  // next cycle, from registers, so no configuration input feeds the adder.
  // One adder serves that step and the row steps.
  assign sweep_step = sweep_fix_q ? AxiAddrW'({start_bin_q, 2'b00}) : AxiAddrW'(RowAddrStep);
  assign sweep_addr_next = sweep_addr_q + sweep_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b0;
      sweep_fix_q  <= 1'b0;
      sweep_base_q <= '0;
      sweep_left_q <= '0;
      sweep_addr_q <= '0;
    end else if (flush_i) begin
      sweep_q     <= 1'b0;
      sweep_fix_q <= 1'b0;
    end else if (start_i) begin
      sweep_q      <= 1'b0;
      sweep_fix_q  <= 1'b1;
      sweep_base_q <= '0;
      sweep_left_q <= cfg_i.range_count;
      sweep_addr_q <= cfg_i.pm_base;
    end else if (sweep_fix_q) begin
      sweep_fix_q  <= 1'b0;
      sweep_addr_q <= sweep_addr_next;
    end else if (sweep_start) begin
      sweep_q <= 1'b1;
    end else if (row_freed) begin
      sweep_q      <= 1'b0;
      sweep_base_q <= sweep_base_q + base_step;
      sweep_left_q <= sweep_left_q - RangeCntW'(TileBins);
      sweep_addr_q <= sweep_addr_next;
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  bank_words_t                          bank_rdata;
  bank_mask_t                           acc_next;
  bank_mask_t                           acc_rd_mask;
  logic        [NciRowW-1:0]            acc_rd_row;
  bank_mask_t                           acc_wr_mask;
  logic        [NciRowW-1:0]            acc_wr_row;
  logic        [        1:0][WordW-1:0] acc_wr_data;
  logic                                 acc_busy;
  bank_mask_t                           flag_rd_mask;
  logic        [NciRowW-1:0]            flag_rd_row;
  bank_mask_t                           flag_wr_mask;
  logic        [NciRowW-1:0]            flag_wr_row;
  logic        [  WordW-1:0]            flag_wr_data;
  bank_mask_t                           stream_mask;
  logic        [NciRowW-1:0]            stream_row;
  logic        [     BinW:0]            flag_bins;
  bank_mask_t                           sweep_next;
  logic                                 sweep_busy;
  bank_mask_t                           wout_mask;
  group_rows_t                          wout_rows;
  logic                                 wout_busy;
  bank_mask_t                           wout_busy_banks;

  eu_nci_acc u_acc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .job_start_i (job_start_i),
      .shift_i     (cfg_i.nci_shift),
      .take_i      (acc_take),
      .in_i        (in_i),
      .base_i      (take_base),
      .bank_rdata_i(bank_rdata),
      .next_mask_o (acc_next),
      .rd_mask_o   (acc_rd_mask),
      .rd_row_o    (acc_rd_row),
      .wr_mask_o   (acc_wr_mask),
      .wr_row_o    (acc_wr_row),
      .wr_data_o   (acc_wr_data),
      .filled_o    (acc_filled),
      .sat_count_o (sat_count_o),
      .busy_o      (acc_busy)
  );

  eu_nci_sweep u_sweep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .row_start_i   (sweep_start),
      .half_mask_i   (half_mask_q),
      .span_i        (span_q),
      .lines_i       (sweep_lines),
      .base_i        (sweep_base_q),
      .busy_i        (acc_next),
      .bank_rdata_i  (bank_rdata),
      .next_mask_o   (sweep_next),
      .cfe_valid_o   (cfe_valid_o),
      .cfe_ready_i   (cfe_ready_i),
      .cfe_o         (cfe_o),
      .dec_valid_i   (dec_valid_i),
      .dec_ready_o   (dec_ready_o),
      .dec_i         (dec_i),
      .flag_rd_mask_o(flag_rd_mask),
      .flag_rd_row_o (flag_rd_row),
      .flag_wr_mask_o(flag_wr_mask),
      .flag_wr_row_o (flag_wr_row),
      .flag_wr_data_o(flag_wr_data),
      .stream_mask_o (stream_mask),
      .stream_row_o  (stream_row),
      .flag_bins_o   (flag_bins),
      .busy_o        (sweep_busy)
  );

  assign wout_busy_banks = acc_next | sweep_next;

  eu_nci_wout u_wout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .row_start_i    (sweep_start),
      .half_mask_i    (half_mask_q),
      .lines_i        (sweep_lines),
      .base_i         (sweep_base_q),
      .offset_i       (start_bin_q[1:0]),
      .row_addr_i     (sweep_addr_q),
      .stride_i       (cfg_i.pm_row_stride),
      .final_i        (sweep_final),
      .flag_bins_i    (flag_bins),
      .busy_i         (wout_busy_banks),
      .bank_rdata_i   (bank_rdata),
      .rd_mask_o      (wout_mask),
      .rd_row_o       (wout_rows),
      .row_done_o     (row_freed),
      .pm_cmd_valid_o (pm_cmd_valid_o),
      .pm_cmd_ready_i (pm_cmd_ready_i),
      .pm_cmd_o       (pm_cmd_o),
      .pm_beat_valid_o(pm_beat_valid_o),
      .pm_beat_ready_i(pm_beat_ready_i),
      .pm_beat_o      (pm_beat_o),
      .done_o         (done_o),
      .busy_o         (wout_busy)
  );

  assign busy_o = active_q || sweep_q || acc_busy || sweep_busy || wout_busy;

  // ===========================================================================
  // Accumulator banks
  // ===========================================================================

  // Banks 0 to LoanBanks-1 are lent for the range pass, when every own user
  // is idle. The borrower then has the whole port. Every mask, row and data
  // word below comes from a register of its user, so only this one-hot
  // selection and the loan mux sit in front of the macro pins.

  for (genvar bank = 0; bank < NciBanks; bank++) begin : gen_bank
    localparam int unsigned Half = (bank >> 2) & 1;
    localparam int unsigned Group = bank >> 3;

    logic               request;
    logic [        5:0] users;
    logic               write;
    logic [NciRowW-1:0] row;
    logic [  WordW-1:0] wdata;
    logic               ram_req;
    logic               ram_we;
    logic [NciRowW-1:0] ram_row;
    logic [  WordW-1:0] ram_wdata;

    assign users = {
      acc_rd_mask[bank],
      acc_wr_mask[bank],
      flag_rd_mask[bank],
      flag_wr_mask[bank],
      stream_mask[bank],
      wout_mask[bank]
    };
    assign request = |users;
    assign write = acc_wr_mask[bank] || flag_wr_mask[bank];
    assign row     = ({NciRowW{acc_rd_mask[bank]}} & acc_rd_row)
                   | ({NciRowW{acc_wr_mask[bank]}} & acc_wr_row)
                   | ({NciRowW{flag_rd_mask[bank]}} & flag_rd_row)
                   | ({NciRowW{flag_wr_mask[bank]}} & flag_wr_row)
                   | ({NciRowW{stream_mask[bank]}} & stream_row)
                   | ({NciRowW{wout_mask[bank]}} & wout_rows[Group]);
    assign wdata = acc_wr_mask[bank] ? acc_wr_data[Half] : flag_wr_data;

    if (bank < LoanBanks) begin : gen_lent
      assign ram_req            = loan_i ? loan_req_i[bank].req : request;
      assign ram_we             = loan_i ? loan_req_i[bank].we : write;
      assign ram_row            = loan_i ? loan_req_i[bank].addr : row;
      assign ram_wdata          = loan_i ? loan_req_i[bank].wdata : wdata;
      assign loan_rdata_o[bank] = bank_rdata[bank];
    end else begin : gen_own
      assign ram_req   = request;
      assign ram_we    = write;
      assign ram_row   = row;
      assign ram_wdata = wdata;
    end

    eu_ram_1rw #(
        .Width(WordW),
        .Depth(NciDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_row),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[bank])
    );

    `EU_ASSERT(bank_single_user, $onehot0(users))
  end

  // ===========================================================================
  // Write acknowledgements
  // ===========================================================================

  // The block's completion waits for eu_wr idle, so acknowledgements are only
  // counted here to check them.
  logic unused_ack;
  logic unused_cfg;

  assign unused_ack = pm_ack_valid_i ^ pm_ack_err_i;
  assign unused_cfg = ^cfg_i;

`ifndef SYNTHESIS
  logic [15:0] acks_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acks_owed_q <= '0;
    end else if (job_start_i) begin
      acks_owed_q <= '0;
    end else begin
      acks_owed_q <= acks_owed_q + 16'(pm_cmd_valid_o && pm_cmd_ready_i) - 16'(pm_ack_valid_i);
    end
  end

  `EU_ASSERT(ack_follows_command,
             pm_ack_valid_i |-> acks_owed_q != '0 || pm_cmd_valid_o && pm_cmd_ready_i)
  `EU_ASSERT(acks_owed_bounded, acks_owed_q != '1)
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Accumulation has every bank it asks for, in the cycle it asks.
  `EU_ASSERT(
      acc_never_waits_on_bank,
      ((flag_rd_mask | flag_wr_mask | stream_mask | wout_mask) & (acc_rd_mask | acc_wr_mask)) == '0)
  `EU_ASSERT(users_disjoint, ((flag_rd_mask | flag_wr_mask | stream_mask) & wout_mask) == '0)
  `EU_ASSERT(regions_used_bounded, regions_used_q <= regions_q)
  `EU_ASSERT(rows_ready_bounded, rows_ready_q <= regions_used_q)
  `EU_ASSERT(region_freed_when_used, row_freed |-> regions_used_q != '0)
  `EU_ASSERT(take_when_active, acc_take |-> active_q)
  `EU_ASSERT(sweep_fix_alone, sweep_fix_q |-> !sweep_start && !row_freed)
  `EU_ASSERT(take_pair_in_half, acc_take |-> (in_i.k & ~half_mask_q) == '0)
  `EU_ASSERT(filled_while_used, acc_filled |-> rows_ready_q < regions_used_q)
  `EU_ASSERT(done_after_last_row, done_o |-> active_q && !sweep_q && rows_ready_q == '0)

  // Loan of banks 0 to LoanBanks-1
`ifndef SYNTHESIS
  bank_mask_t own_banks;
  logic       loan_requests;

  assign own_banks = acc_rd_mask | acc_wr_mask | flag_rd_mask | flag_wr_mask | stream_mask | wout_mask;

  always_comb begin
    loan_requests = 1'b0;
    for (int bank = 0; bank < LoanBanks; bank++) begin
      loan_requests = loan_requests || loan_req_i[bank].req;
    end
  end

  `EU_ASSERT(idle_while_lent, loan_i |-> !busy_o && (own_banks == '0) && !in_valid_i && !start_i)
  `EU_ASSERT(lent_bank_requests_in_loan, loan_requests |-> loan_i)
`endif
  `EU_ASSERT_KNOWN(loan_known, loan_i)
  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT_KNOWN(dec_valid_known, dec_valid_i)
  `EU_ASSERT_KNOWN(pm_ready_known, pm_beat_ready_i)
  `EU_ASSERT_STABLE_HS(pm_cmd_stable, pm_cmd_valid_o, pm_cmd_ready_i || flush_i, pm_cmd_o)
  `EU_ASSERT_STABLE_HS(pm_beat_stable, pm_beat_valid_o, pm_beat_ready_i || flush_i, pm_beat_o)
  `EU_ASSERT_STABLE_HS(cfe_stable, cfe_valid_o, cfe_ready_i || flush_i, cfe_o)

endmodule
