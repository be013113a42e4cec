// =============================================================================
// eu_job.sv : descriptor ring, validation and job sequencing
// =============================================================================

`include "eu_assert.svh"

module eu_job
  import eu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 subordinate
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [         3:0] pstrb_i,
  input  logic [         2:0] pprot_i,
  output logic                pready_o,
  output logic [ApbDataW-1:0] prdata_o,
  output logic                pslverr_o,
  output logic                irq_o,

  // Descriptor fetch, read engine client
  output logic     desc_cmd_valid_o,
  input  logic     desc_cmd_ready_i,
  output rd_cmd_t  desc_cmd_o,
  input  logic     desc_rsv_valid_i,
  output logic     desc_rsv_ready_o,
  input  rd_rsv_t  desc_rsv_i,
  input  logic     desc_data_valid_i,
  input  rd_beat_t desc_data_i,

  // Completion write, write engine client
  output logic     cpl_cmd_valid_o,
  input  logic     cpl_cmd_ready_i,
  output wr_cmd_t  cpl_cmd_o,
  output logic     cpl_beat_valid_o,
  input  logic     cpl_beat_ready_i,
  output wr_beat_t cpl_beat_o,
  input  logic     cpl_ack_valid_i,
  input  logic     cpl_ack_err_i,

  // Error responses
  input logic     rd_err_valid_i,
  input axi_err_t rd_err_i,
  input logic     wr_err_valid_i,
  input axi_err_t wr_err_i,

  // Job control
  output cfg_t cfg_o,
  output logic job_start_o,
  output logic win_start_o,
  input  logic win_done_i,
  output logic dop_start_o,
  input  logic dop_done_i,
  output logic rng_start_o,
  input  logic rng_done_i,
  output logic range_pass_o,
  output logic flush_o,
  input  logic units_idle_i,
  input  logic rd_idle_i,
  input  logic wr_idle_i,

  // Angle estimation and the accumulator banks it borrows
  output logic loan_o,
  output logic ang_start_o,
  input  logic ang_busy_i,

  // Job results and events
  input logic [  SatCntW-1:0] fft_sat_i,
  input logic [  SatCntW-1:0] nci_sat_i,
  input logic [  SatCntW-1:0] ang_sat_i,
  input logic [RecLimitW-1:0] rec_count_i,
  input logic [         31:0] dropped_i,
  input logic                 overflow_i,
  input logic                 fft_in_fire_i,
  input logic                 dcfar_stall_i
);

  localparam int unsigned RingAlignW = 7;
  localparam int unsigned DescBits = DescCfgWords * 32;
  localparam int unsigned StatusBits = (DwAng - DescCfgWords) * 32;
  localparam int unsigned AngBeat = DwAng / BeatElems;
  localparam int unsigned CmBeat = DwCm / BeatElems;
  localparam int unsigned CmBeats = DescLargeBeats - CmBeat;
  localparam int unsigned DarSlotOff = DwDar * 4 - DescBytes;
  localparam int unsigned FetchBeatW = $clog2(DescDarBeat + 2);
  localparam int unsigned GridCellsW = AngRowsW + (1 << AngALog2W) - 1;
  localparam int unsigned ElSizeW = (1 << AngELog2W) + 1;
  localparam int unsigned ErrClientW = $bits(rd_err_i.client);
  localparam int unsigned CplBeatW = $clog2(StatusBeats);

  // Completion word 0 and the error information word
  localparam int unsigned CplOverflowBit = 8;
  localparam int unsigned CplRuleLsb = 16;
  localparam int unsigned CplDoneBit = 31;
  localparam int unsigned CplWriteBit = 8;
  localparam int unsigned CplRespLsb = 9;

  // ===========================================================================
  // Sequencer state
  // ===========================================================================

  typedef enum logic [3:0] {
    StIdle,
    StFetchCmd,
    StFetchData,
    StDarCmd,
    StDarData,
    StValidate,
    StStart,
    StWindow,
    StDoppler,
    StDopplerDrain,
    StRange,
    StRangeDrain,
    StFlush,
    StCplCmd,
    StCplData,
    StCplWait
  } state_e;

  state_e                state_q;
  state_e                state_d;

  logic                  busy;
  logic                  fetching;
  logic                  running;
  logic                  enable;
  logic                  abort_req;
  logic                  pending;
  logic                  fetch_start;
  logic                  advance;
  logic   [ IrqBits-1:0] irq_set;
  logic   [AxiAddrW-1:0] ring_base;
  logic   [RingIdxW-1:0] cons_idx;
  logic                  desc_large;

  assign busy = (state_q != StIdle);
  assign fetching = (state_q inside {StFetchCmd, StFetchData, StDarCmd, StDarData});

  // Job states, from job_start until the completion is issued
  assign running = (state_q inside {StStart, StWindow, StDoppler, StDopplerDrain, StRange,
                                    StRangeDrain, StFlush});

  // ===========================================================================
  // Registers
  // ===========================================================================

  eu_job_regs u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .irq_o         (irq_o),
    .busy_i        (busy),
    .flushing_i    (flush_o),
    .enable_o      (enable),
    .abort_o       (abort_req),
    .ring_base_o   (ring_base),
    .cons_idx_o    (cons_idx),
    .desc_large_o  (desc_large),
    .pending_o     (pending),
    .fetch_start_i (fetch_start),
    .advance_i     (advance),
    .irq_set_i     (irq_set),
    .rd_err_valid_i(rd_err_valid_i),
    .rd_err_i      (rd_err_i),
    .wr_err_valid_i(wr_err_valid_i),
    .wr_err_i      (wr_err_i),
    .dop_start_i   (dop_start_o),
    .fft_in_fire_i (fft_in_fire_i),
    .dcfar_stall_i (dcfar_stall_i)
  );

  // Write strobes, protection and the zero ring base bits are not used
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i, ring_base[RingAlignW-1:0]};

  // ===========================================================================
  // Descriptor address
  // ===========================================================================

  // Registered at fetch start to keep the add off the read engine's command
  // path. The ring registers, DESC_SIZE and CONS_IDX cannot change before the
  // completion. The address counts 128-byte slots.

  logic [AxiAddrW-1:RingAlignW] desc_addr_q;
  logic [AxiAddrW-1:RingAlignW] desc_slot;
  logic [AxiAddrW-1:RingAlignW] dar_slot_q;

  assign desc_slot = (AxiAddrW - RingAlignW)'(cons_idx) << desc_large;

  // The words from 0xB0 lie in the second 128-byte slot of the descriptor,
  // whose address is registered during the first command for the same reason
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_addr_q <= '0;
      dar_slot_q  <= '0;
    end else if (fetch_start) begin
      desc_addr_q <= ring_base[AxiAddrW-1:RingAlignW] + desc_slot;
    end else if (state_q == StFetchCmd) begin
      dar_slot_q <= desc_addr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  // With DAR_EN in a 256-byte ring, the beat at 0xB0 follows the first run
  // as a command of its own. Without it the fetch is that of release 1.2.
  logic dar_cmd;
  logic dar_fetch;

  assign dar_cmd = (state_q == StDarCmd);

  always_comb begin
    desc_cmd_o       = '0;
    desc_cmd_o.runs1 = 10'd1;
    desc_cmd_o.runs2 = ChanCntW'(1);
    if (dar_cmd) begin
      desc_cmd_o.addr      = {dar_slot_q, RingAlignW'(DarSlotOff)};
      desc_cmd_o.run_elems = RunElemW'(BeatElems);
    end else begin
      desc_cmd_o.addr = {desc_addr_q, RingAlignW'(0)};
      desc_cmd_o.run_elems = desc_large ? RunElemW'(DescLargeBeats * BeatElems)
                                        : RunElemW'(DescCfgWords);
    end
  end

  assign desc_cmd_valid_o = (state_q == StFetchCmd) || dar_cmd;
  assign desc_rsv_ready_o = fetching;

  // The last beat of a command and, after an error beat, its error report end
  // that command. Beat numbers run on across both commands.
  logic                  last_seen_q;
  logic                  beat_err_q;
  logic [FetchBeatW-1:0] fetch_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q  <= 1'b0;
      beat_err_q   <= 1'b0;
      fetch_beat_q <= '0;
    end else if (fetch_start) begin
      last_seen_q  <= 1'b0;
      beat_err_q   <= 1'b0;
      fetch_beat_q <= '0;
    end else if (dar_cmd) begin
      last_seen_q <= 1'b0;
    end else if (desc_data_valid_i) begin
      last_seen_q  <= last_seen_q || desc_data_i.last;
      beat_err_q   <= beat_err_q || desc_data_i.err;
      fetch_beat_q <= fetch_beat_q + 1'b1;
    end
  end

  // Beats 6 and 7 of an eleven-beat fetch hold status words and are not kept
  logic [        DescBits-1:0] desc_q;
  logic [        AxiDataW-1:0] desc_ang_q;
  logic [CmBeats*AxiDataW-1:0] desc_cm_q;
  logic [        AxiDataW-1:0] desc_dar_q;
  logic [        AxiDataW-1:0] desc_ang;
  logic [CmBeats*AxiDataW-1:0] desc_cm;
  logic [        AxiDataW-1:0] desc_dar;

  always_ff @(posedge clk_i) begin
    for (int beat = 0; beat < DescCfgBeats; beat++) begin
      if (desc_data_valid_i && (fetch_beat_q == FetchBeatW'(beat))) begin
        desc_q[beat*AxiDataW+:AxiDataW] <= desc_data_i.data;
      end
    end
    if (desc_data_valid_i && (fetch_beat_q == FetchBeatW'(AngBeat))) begin
      desc_ang_q <= desc_data_i.data;
    end
    for (int beat = 0; beat < CmBeats; beat++) begin
      if (desc_data_valid_i && (fetch_beat_q == FetchBeatW'(CmBeat + beat))) begin
        desc_cm_q[beat*AxiDataW+:AxiDataW] <= desc_data_i.data;
      end
    end
    if (desc_data_valid_i && (fetch_beat_q == FetchBeatW'(DescDarBeat))) begin
      desc_dar_q <= desc_data_i.data;
    end
  end

  // Words 44 to 47 count only once their beat has arrived, so they read as
  // zero without DAR_EN and after a failed first run
  logic dar_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dar_valid_q <= 1'b0;
    end else if (fetch_start) begin
      dar_valid_q <= 1'b0;
    end else if (desc_data_valid_i && (fetch_beat_q == FetchBeatW'(DescDarBeat))) begin
      dar_valid_q <= 1'b1;
    end
  end

  assign dar_fetch = desc_large && desc_q[CtrlDarEn];

  // A 128-byte ring reads words 32 to 47 as zero
  assign desc_ang = desc_large ? desc_ang_q : '0;
  assign desc_cm  = desc_large ? desc_cm_q : '0;
  assign desc_dar = dar_valid_q ? desc_dar_q : '0;
  assign cfg_o    = decode_desc({desc_dar, desc_cm, desc_ang, StatusBits'(0), desc_q});

  // ===========================================================================
  // Validation
  // ===========================================================================

  function automatic logic cfar_params_ok(logic [RefW-1:0] ref_cells, logic [GuardW-1:0] guard,
                                          logic [1:0] group_log2, cfar_mode_e mode);
    logic [RefW-1:0] group_mask;
    group_mask = RefW'((1 << group_log2) - 1);
    return (ref_cells >= RefW'(2)) && (ref_cells <= RefW'(RefMax)) && (guard <= GuardW'(GuardMax))
        && (mode <= MODE_SUM) && ((mode != MODE_SUM) || ((ref_cells & group_mask) == '0));
  endfunction

  // 2W + 1 for W = P + G
  function automatic logic [RangeCntW:0] window_cells(logic [RefW-1:0] ref_cells,
                                                      logic [GuardW-1:0] guard);
    return {RangeCntW'(ref_cells) + RangeCntW'(guard), 1'b1};
  endfunction

  // Rank limit is 2P cells, or 2P/n group sums, and half that at an edge
  function automatic logic rank_ok(logic [RefW-1:0] ref_cells, logic [1:0] group_log2,
                                   cfar_mode_e mode, logic [RankW-1:0] rank, logic one_side);
    logic [RankW-1:0] limit;
    limit = one_side ? RankW'(ref_cells) : {ref_cells, 1'b0};
    unique case (mode)
      MODE_OS, MODE_CM: return (rank != '0) && (rank <= limit);
      MODE_SUM:         return (rank != '0) && (rank <= (limit >> group_log2));
      default:          return 1'b1;
    endcase
  endfunction

  rule_e               rule;
  logic                doppler_sel;
  logic                range_sel;
  logic  [RangeCntW:0] range_end;
  logic  [RangeCntW:0] report_end;
  logic  [RangeCntW:0] fft_points;
  logic                aligned;
  logic                fft_size_ok;
  logic                channels_ok;
  logic                range_ok;
  logic                report_ok;
  logic                ang_grid_ok;
  logic                ang_aligned;
  logic                cm_params_ok;
  logic                cm_aligned;
  logic                cm_stride_ok;

  assign doppler_sel = cfg_o.pass[0];
  assign range_sel = cfg_o.pass[1];
  assign range_end = (RangeCntW + 1)'(cfg_o.range_start) + (RangeCntW + 1)'(cfg_o.range_count);
  assign report_end = (RangeCntW + 1)'(cfg_o.rep_start) + (RangeCntW + 1)'(cfg_o.rep_count);
  assign fft_points = (RangeCntW + 1)'(1) << cfg_o.fft_log2;

  assign fft_size_ok = (cfg_o.fft_log2 >= FftLog2W'(FftLog2Min))
                    && (cfg_o.fft_log2 <= FftLog2W'(FftLog2Max));
  assign channels_ok = (cfg_o.channels != '0) && (cfg_o.channels <= ChanCntW'(MaxChan));
  assign range_ok = (cfg_o.range_count != '0) && (range_end <= (RangeCntW + 1)'(MaxRange));
  assign report_ok = (cfg_o.rep_start >= cfg_o.range_start) && (report_end <= range_end);

  assign aligned = (cfg_o.cube_base[1:0] == '0) && (cfg_o.cube_chirp_stride[1:0] == '0)
                && (cfg_o.cube_chan_stride[1:0] == '0) && (cfg_o.dc_base[3:0] == '0)
                && (cfg_o.dc_range_stride[3:0] == '0) && (cfg_o.dc_chan_stride[3:0] == '0)
                && (cfg_o.pm_base[3:0] == '0) && (cfg_o.pm_row_stride[3:0] == '0)
                && (cfg_o.rec_base[3:0] == '0) && (cfg_o.snap_base[3:0] == '0)
                && (cfg_o.snap_stride[3:0] == '0) && (cfg_o.win_base[3:0] == '0);

  // Angle grid: ROWS x A within 512 cells, E at least ROWS unless E = 1. The
  // A_LOG2 field cannot exceed its maximum of 7.
  logic [GridCellsW-1:0] grid_cells;
  logic [   ElSizeW-1:0] el_size;

  assign grid_cells  = GridCellsW'(cfg_o.rows) << cfg_o.a_log2;
  assign el_size     = ElSizeW'(1) << cfg_o.e_log2;
  assign ang_grid_ok = (cfg_o.a_log2 >= AngALog2W'(AngALog2Min))
                    && (cfg_o.rows != '0) && (cfg_o.rows <= AngRowsW'(AngRowsMax))
                    && (grid_cells <= GridCellsW'(AngGridMax))
                    && (cfg_o.e_log2 <= AngELog2W'(AngELog2Max))
                    && ((cfg_o.e_log2 == '0) || (el_size >= ElSizeW'(cfg_o.rows)));
  assign ang_aligned = (cfg_o.tbl_base[3:0] == '0);

  // Clutter-map words
  assign cm_params_ok = (cfg_o.cm_wlog2 >= CmWlog2W'(CmWlog2Min))
                     && (cfg_o.cm_wlog2 <= CmWlog2W'(CmWlog2Max))
                     && (cfg_o.cm_comb <= 2'(CM_COMB_ALONE));
  assign cm_aligned = (cfg_o.cm_in_base[3:0] == '0) && (cfg_o.cm_out_base[3:0] == '0)
                   && (cfg_o.cm_row_stride[3:0] == '0);
  assign cm_stride_ok = (cfg_o.cm_row_stride >= StrideW'({cfg_o.range_count, 3'b000}));

  // Ambiguity-resolution words. The ratio is checked on its whole word, so a
  // value of 2^20 or more fails rather than wrapping into range.
  logic [31:0] dar_ratio_word;
  logic        dar_folds_ok;
  logic        dar_ratio_ok;
  logic        dar_log2d_ok;
  logic        dar_aligned;

  assign dar_ratio_word = desc_dar[32+:32];
  assign dar_folds_ok = (cfg_o.dar_folds >= DarFoldsW'(DarFoldsMin))
                     && (cfg_o.dar_folds <= DarFoldsW'(DarFoldsMax));
  assign dar_ratio_ok = (dar_ratio_word != '0) && (dar_ratio_word[31:DarRatioW] == '0);
  assign dar_log2d_ok = (cfg_o.dar_log2d >= DarLog2W'(DarLog2Min))
                     && (cfg_o.dar_log2d <= DarLog2W'(DarLog2Max));
  assign dar_aligned = (cfg_o.dar_pm_base[3:0] == '0) && (cfg_o.dar_row_stride[3:0] == '0);

  // Per-pass parameter checks
  logic      dop_params_ok;
  logic      dop_window_ok;
  logic      dop_rank_ok;
  logic      rng_params_ok;
  logic      rng_window_ok;
  logic      rng_rank_ok;
  logic      rng_edge_rank_ok;
  cfar_cfg_t dcfar;
  cfar_cfg_t rcfar;

  assign dcfar = cfg_o.dcfar;
  assign rcfar = cfg_o.rcfar;

  assign dop_params_ok = cfar_params_ok(dcfar.ref_cells, dcfar.guard, dcfar.group_log2, dcfar.mode);
  assign dop_window_ok = window_cells(dcfar.ref_cells, dcfar.guard) <= fft_points;
  assign dop_rank_ok = rank_ok(dcfar.ref_cells, dcfar.group_log2, dcfar.mode, dcfar.rank, 1'b0);

  assign rng_params_ok = cfar_params_ok(rcfar.ref_cells, rcfar.guard, rcfar.group_log2, rcfar.mode);
  assign rng_window_ok = window_cells(rcfar.ref_cells, rcfar.guard) <= {1'b0, cfg_o.range_count};
  assign rng_rank_ok = rank_ok(rcfar.ref_cells, rcfar.group_log2, rcfar.mode, rcfar.rank, 1'b0);
  assign rng_edge_rank_ok = (cfg_o.edge_policy != EDGE_ONE_SIDE) || rank_ok(
    rcfar.ref_cells, rcfar.group_log2, rcfar.mode, RankW'(rcfar.edge_rank), 1'b1
  );

  // Reserved descriptor bits, the lane mask and the scales are not checked here
  logic unused_desc;
  assign unused_desc = ^{desc_q, desc_cm_q, desc_data_i.mask, desc_rsv_valid_i, desc_rsv_i,
                         dcfar.scale, dcfar.edge_scale, dcfar.edge_rank, rcfar.scale,
                         rcfar.edge_scale, cfg_o.cm_scale};

  // First failing rule, in the order of the specification
  always_comb begin
    if (cfg_o.pass == PASS_NONE) begin
      rule = RULE_PASS;
    end else if (!fft_size_ok) begin
      rule = RULE_FFT_SIZE;
    end else if (!channels_ok) begin
      rule = RULE_CHANNELS;
    end else if (!range_ok) begin
      rule = RULE_RANGE;
    end else if (!report_ok) begin
      rule = RULE_REPORT;
    end else if (!aligned) begin
      rule = RULE_ALIGN;
    end else if (doppler_sel && !dop_params_ok) begin
      rule = RULE_D_PARAM;
    end else if (doppler_sel && !dop_window_ok) begin
      rule = RULE_D_WINDOW;
    end else if (doppler_sel && !dop_rank_ok) begin
      rule = RULE_D_RANK;
    end else if (range_sel && !rng_params_ok) begin
      rule = RULE_R_PARAM;
    end else if (range_sel && !rng_window_ok) begin
      rule = RULE_R_WINDOW;
    end else if (range_sel && !rng_rank_ok) begin
      rule = RULE_R_RANK;
    end else if (range_sel && !rng_edge_rank_ok) begin
      rule = RULE_EDGE_RANK;
    end else if (cfg_o.ang_en && !desc_large) begin
      rule = RULE_ANG_SIZE;
    end else if (cfg_o.ang_en && !range_sel) begin
      rule = RULE_ANG_PASS;
    end else if (cfg_o.ang_en && !ang_grid_ok) begin
      rule = RULE_ANG_GRID;
    end else if (cfg_o.ang_en && !ang_aligned) begin
      rule = RULE_ANG_ALIGN;
    end else if (cfg_o.cm_en && !desc_large) begin
      rule = RULE_CM_SIZE;
    end else if (cfg_o.cm_en && !range_sel) begin
      rule = RULE_CM_PASS;
    end else if (cfg_o.cm_en && !cm_params_ok) begin
      rule = RULE_CM_PARAM;
    end else if (cfg_o.cm_en && !cm_aligned) begin
      rule = RULE_CM_ALIGN;
    end else if (cfg_o.cm_en && !cm_stride_ok) begin
      rule = RULE_CM_STRIDE;
    end else if (cfg_o.dar_en && !desc_large) begin
      rule = RULE_DAR_SIZE;
    end else if (cfg_o.dar_en && !range_sel) begin
      rule = RULE_DAR_PASS;
    end else if (cfg_o.dar_en && !dar_folds_ok) begin
      rule = RULE_DAR_FOLDS;
    end else if (cfg_o.dar_en && !dar_ratio_ok) begin
      rule = RULE_DAR_RATIO;
    end else if (cfg_o.dar_en && !dar_log2d_ok) begin
      rule = RULE_DAR_LOG2D;
    end else if (cfg_o.dar_en && !dar_aligned) begin
      rule = RULE_DAR_ALIGN;
    end else begin
      rule = RULE_NONE;
    end
  end

  // ===========================================================================
  // Job status
  // ===========================================================================

  // The first error response of a descriptor is kept for its completion. A
  // fetch error can only arrive before job_start, a data error only after.

  logic                     rd_data_err;
  logic                     wr_data_err;
  logic                     rd_fetch_err;
  logic                     take_err;
  logic                     err_valid_q;
  logic      [AxiAddrW-1:0] err_addr_q;
  axi_resp_e                err_resp_q;
  logic                     err_write_q;
  rule_e                    rule_q;
  logic                     aborted_q;
  logic                     job_ran_q;
  logic                     fetch_failed;
  code_e                    code;

  assign rd_fetch_err = rd_err_valid_i && (rd_err_i.client == ErrClientW'(RdDesc));
  assign rd_data_err = rd_err_valid_i && (rd_err_i.client != ErrClientW'(RdDesc));
  assign wr_data_err = wr_err_valid_i && (wr_err_i.client != ErrClientW'(WrCpl));

  assign take_err = !err_valid_q
                 && ((fetching && rd_fetch_err) || (running && (rd_data_err || wr_data_err)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_addr_q  <= '0;
      err_resp_q  <= RESP_OKAY;
      err_write_q <= 1'b0;
    end else if (fetch_start) begin
      err_valid_q <= 1'b0;
      err_addr_q  <= '0;
      err_resp_q  <= RESP_OKAY;
      err_write_q <= 1'b0;
    end else if (take_err) begin
      err_valid_q <= 1'b1;
      if (rd_err_valid_i) begin
        err_addr_q  <= rd_err_i.addr;
        err_resp_q  <= rd_err_i.resp;
        err_write_q <= 1'b0;
      end else begin
        err_addr_q  <= wr_err_i.addr;
        err_resp_q  <= wr_err_i.resp;
        err_write_q <= 1'b1;
      end
    end
  end

  // Abort is taken from the fetch until the completion is issued, except
  // during a flush. Before job_start it skips the job without a flush, as no
  // unit holds work yet.
  logic take_abort;

  assign take_abort = abort_req && (state_q inside {StFetchCmd, StFetchData, StDarCmd, StDarData,
                                                    StValidate, StStart, StWindow, StDoppler,
                                                    StDopplerDrain, StRange, StRangeDrain});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_q    <= RULE_NONE;
      aborted_q <= 1'b0;
      job_ran_q <= 1'b0;
    end else if (fetch_start) begin
      rule_q    <= RULE_NONE;
      aborted_q <= 1'b0;
      job_ran_q <= 1'b0;
    end else begin
      if (state_q == StValidate && !err_valid_q) begin
        rule_q <= rule;
      end
      if (take_abort) begin
        aborted_q <= 1'b1;
      end
      if (state_d == StStart) begin
        job_ran_q <= 1'b1;
      end
    end
  end

  assign fetch_failed = err_valid_q && !job_ran_q;

  always_comb begin
    if (err_valid_q) begin
      code = CODE_AXI;
    end else if (rule_q != RULE_NONE) begin
      code = CODE_CONFIG;
    end else if (aborted_q) begin
      code = CODE_ABORTED;
    end else begin
      code = CODE_OK;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic stop_job;
  logic flush_first_q;

  assign stop_job    = take_abort || rd_data_err || wr_data_err;
  assign fetch_start = (state_q == StIdle) && (state_d == StFetchCmd);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (enable && pending) begin
          state_d = StFetchCmd;
        end
      end
      StFetchCmd: begin
        if (desc_cmd_ready_i) begin
          state_d = StFetchData;
        end
      end
      // A failed first run ends the fetch without the beat at 0xB0
      StFetchData: begin
        if (last_seen_q && (!beat_err_q || err_valid_q)) begin
          state_d = (dar_fetch && !beat_err_q) ? StDarCmd : StValidate;
        end
      end
      StDarCmd: begin
        if (desc_cmd_ready_i) begin
          state_d = StDarData;
        end
      end
      StDarData: begin
        if (last_seen_q && (!beat_err_q || err_valid_q)) begin
          state_d = StValidate;
        end
      end
      StValidate: begin
        if (err_valid_q || (rule != RULE_NONE) || aborted_q || abort_req) begin
          state_d = StCplCmd;
        end else begin
          state_d = StStart;
        end
      end
      StStart: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (doppler_sel) begin
          state_d = StWindow;
        end else begin
          state_d = StRange;
        end
      end
      StWindow: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (win_done_i) begin
          state_d = StDoppler;
        end
      end
      StDoppler: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (dop_done_i) begin
          state_d = StDopplerDrain;
        end
      end
      // A pass ends only once every unit is idle. A client can still hold a
      // write that eu_wr has not taken (the Doppler-cube writer after
      // dop_done), and eu_ang its table read or a result after rng_done.
      StDopplerDrain: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (units_idle_i) begin
          state_d = range_sel ? StRange : StCplCmd;
        end
      end
      StRange: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (rng_done_i) begin
          state_d = StRangeDrain;
        end
      end
      StRangeDrain: begin
        if (stop_job) begin
          state_d = StFlush;
        end else if (units_idle_i) begin
          state_d = StCplCmd;
        end
      end
      // Held for two cycles at least, so a unit started in the cycle before
      // the flush has raised busy before idle is sampled.
      StFlush: begin
        if (units_idle_i && !flush_first_q) begin
          state_d = StCplCmd;
        end
      end
      StCplCmd: begin
        if (cpl_cmd_ready_i) begin
          state_d = StCplData;
        end
      end
      StCplData: begin
        if (cpl_beat_ready_i && cpl_beat_o.last) begin
          state_d = StCplWait;
        end
      end
      StCplWait: begin
        if (cpl_ack_valid_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  // Pass control outputs come from flops, as they fan out to every unit
  logic job_start_q;
  logic win_start_q;
  logic dop_start_q;
  logic rng_start_q;
  logic range_pass_q;
  logic flush_q;
  logic loan_q;
  logic ang_start_q;
  logic in_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      job_start_q   <= 1'b0;
      win_start_q   <= 1'b0;
      dop_start_q   <= 1'b0;
      rng_start_q   <= 1'b0;
      range_pass_q  <= 1'b0;
      flush_q       <= 1'b0;
      flush_first_q <= 1'b0;
      loan_q        <= 1'b0;
      ang_start_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      job_start_q <= (state_q != StStart) && (state_d == StStart);
      win_start_q <= (state_q != StWindow) && (state_d == StWindow);
      dop_start_q <= (state_q != StDoppler) && (state_d == StDoppler);
      rng_start_q <= (state_q != StRange) && (state_d == StRange);
      range_pass_q <= in_range;
      flush_q <= (state_d == StFlush);
      flush_first_q <= (state_q != StFlush) && (state_d == StFlush);
      loan_q <= in_range && (cfg_o.ang_en || cfg_o.cm_en);
      ang_start_q <= (state_q != StRange) && (state_d == StRange) && cfg_o.ang_en;
    end
  end

  // The range pass, and with ANG_EN or CM_EN the loan, lasts through a flush
  // that starts in it, until every unit is idle
  assign in_range = (state_d inside {StRange, StRangeDrain})
                 || ((state_d == StFlush) && range_pass_q);

  assign job_start_o  = job_start_q;
  assign win_start_o  = win_start_q;
  assign dop_start_o  = dop_start_q;
  assign rng_start_o  = rng_start_q;
  assign range_pass_o = range_pass_q;
  assign flush_o      = flush_q;
  assign loan_o       = loan_q;
  assign ang_start_o  = ang_start_q;

  // ===========================================================================
  // Completion write
  // ===========================================================================

  logic [CplBeatW-1:0] cpl_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_beat_q <= '0;
    end else if (state_q == StCplCmd) begin
      cpl_beat_q <= '0;
    end else if (cpl_beat_valid_o && cpl_beat_ready_i) begin
      cpl_beat_q <= cpl_beat_q + 1'b1;
    end
  end

  assign cpl_cmd_valid_o = (state_q == StCplCmd);
  assign cpl_cmd_o.addr  = {desc_addr_q, RingAlignW'(DescStatusOff)};
  assign cpl_cmd_o.beats = WrBeatsW'(StatusBeats);

  // The counts of a descriptor that never started are 0, as the units still
  // hold those of the previous job.
  logic [31:0] cpl_word       [8];
  logic [31:0] count_rec;
  logic [31:0] count_dropped;
  logic [31:0] count_fft_sat;
  logic [31:0] count_nci_sat;
  logic [31:0] count_ang_sat;
  logic        count_overflow;

  assign count_rec      = job_ran_q ? 32'(rec_count_i) : '0;
  assign count_dropped  = job_ran_q ? dropped_i : '0;
  assign count_fft_sat  = job_ran_q ? 32'(fft_sat_i) : '0;
  assign count_nci_sat  = job_ran_q ? 32'(nci_sat_i) : '0;
  assign count_ang_sat  = (job_ran_q && cfg_o.ang_en) ? 32'(ang_sat_i) : '0;
  assign count_overflow = job_ran_q && overflow_i;

  always_comb begin
    cpl_word[0]                 = '0;
    cpl_word[0][7:0]            = code;
    cpl_word[0][CplOverflowBit] = count_overflow;
    cpl_word[0][CplRuleLsb+:8]  = rule_q;
    cpl_word[0][CplDoneBit]     = 1'b1;
    cpl_word[1]                 = count_rec;
    cpl_word[2]                 = count_dropped;
    cpl_word[3]                 = count_fft_sat;
    cpl_word[4]                 = count_nci_sat;
    cpl_word[5]                 = err_addr_q[31:0];
    cpl_word[6]                 = '0;
    cpl_word[6][7:0]            = err_addr_q[AxiAddrW-1:32];
    cpl_word[6][CplWriteBit]    = err_write_q;
    cpl_word[6][CplRespLsb+:2]  = err_resp_q;
    cpl_word[7]                 = count_ang_sat;
  end

  assign cpl_beat_valid_o = (state_q == StCplData);
  assign cpl_beat_o.data  = cpl_beat_q[0] ? {cpl_word[7], cpl_word[6], cpl_word[5], cpl_word[4]}
                                          : {cpl_word[3], cpl_word[2], cpl_word[1], cpl_word[0]};
  assign cpl_beat_o.strb = '1;
  assign cpl_beat_o.last = (cpl_beat_q == CplBeatW'(StatusBeats - 1));

  // ===========================================================================
  // Consumer advance and interrupt causes
  // ===========================================================================

  // A descriptor whose fetch failed is taken as having IRQ_EN clear
  assign advance = (state_q == StCplWait) && cpl_ack_valid_i;

  always_comb begin
    irq_set              = '0;
    irq_set[IrqDone]     = !fetch_failed && cfg_o.irq_en;
    irq_set[IrqJobErr]   = (code != CODE_OK);
    irq_set[IrqFetchErr] = fetch_failed;
    irq_set[IrqCplErr]   = cpl_ack_err_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // read only by the assertions below
  logic unused_checked;
  assign unused_checked = ^{rd_idle_i, wr_idle_i, ang_busy_i};

  `EU_ASSERT_STABLE_HS(a_desc_cmd_hs, desc_cmd_valid_o, desc_cmd_ready_i, desc_cmd_o)
  `EU_ASSERT_STABLE_HS(a_cpl_cmd_hs, cpl_cmd_valid_o, cpl_cmd_ready_i, cpl_cmd_o)
  `EU_ASSERT_STABLE_HS(a_cpl_beat_hs, cpl_beat_valid_o, cpl_beat_ready_i, cpl_beat_o)

  // Descriptor fetch traffic
  `EU_ASSERT(a_desc_rsv_in_fetch, desc_rsv_valid_i |-> fetching)
  `EU_ASSERT(a_desc_rsv_whole, desc_rsv_valid_i |-> (desc_rsv_i.elems != '0))
  `EU_ASSERT(a_desc_data_in_fetch, desc_data_valid_i |-> (state_q inside {StFetchData, StDarData}))
  `EU_ASSERT(a_desc_beat_full, desc_data_valid_i |-> (desc_data_i.mask == '1))
  `EU_ASSERT(a_desc_err_in_fetch, rd_fetch_err |-> fetching)

  // Second fetch command
  `EU_ASSERT(a_dar_cmd_enabled, dar_cmd |-> dar_fetch && !beat_err_q && !err_valid_q)
  `EU_ASSERT(a_dar_cmd_after_run, dar_cmd |-> (fetch_beat_q == FetchBeatW'(DescDarBeat)))
  `EU_ASSERT(a_dar_cmd_beat, dar_cmd |-> (desc_cmd_o.addr[3:0] == '0)
                             && (desc_cmd_o.addr[RingAlignW-1:0] == RingAlignW'(DarSlotOff)))
  `EU_ASSERT(a_dar_data_one_beat, (desc_data_valid_i && (state_q == StDarData)) |->
                                  desc_data_i.last && (fetch_beat_q == FetchBeatW'(DescDarBeat)))
  `EU_ASSERT(a_dar_words_enabled, (dar_valid_q && busy) |-> dar_fetch)
  `EU_ASSERT(a_dar_words_fetched, ((state_q == StValidate) && dar_fetch && !err_valid_q) |->
                                  dar_valid_q)

  // Completion traffic
  `EU_ASSERT(a_cpl_ack_in_wait, cpl_ack_valid_i |-> (state_q == StCplWait))

  // Unit handshakes
  `EU_ASSERT(a_win_done_in_window, win_done_i |-> (state_q inside {StWindow, StFlush}))
  `EU_ASSERT(a_dop_done_in_doppler, dop_done_i |-> (state_q inside {StDoppler, StFlush}))
  `EU_ASSERT(a_rng_done_in_range, rng_done_i |-> (state_q inside {StRange, StFlush}))
  `EU_ASSERT(a_data_err_in_job, (rd_data_err || wr_data_err) |-> running)
  `EU_ASSERT(a_flush_while_busy, flush_o |-> busy)
  `EU_ASSERT(a_job_start_validated, job_start_o |-> ($past(state_q)
                                    == StValidate) && !err_valid_q && (rule_q == RULE_NONE))
  `EU_ASSERT(a_range_pass_in_job, range_pass_o |-> running)
  `EU_ASSERT(a_one_pulse, $onehot0({job_start_o, win_start_o, dop_start_o, rng_start_o}))
  `EU_ASSERT(a_idle_covers_engines, units_idle_i |-> rd_idle_i && wr_idle_i && !ang_busy_i)

  // Loan of the accumulator banks
  `EU_ASSERT(a_loan_in_range, loan_o |-> range_pass_o && (cfg_o.ang_en || cfg_o.cm_en))
  `EU_ASSERT(a_ang_start_in_loan, ang_start_o |-> rng_start_o && loan_o)
  `EU_ASSERT(a_ang_busy_in_loan, ang_busy_i |-> loan_o)
  `EU_ASSERT(a_loan_ends_idle, $fell(loan_o) |-> !ang_busy_i && $past(!ang_busy_i))
  `EU_ASSERT(a_loan_ends_drained, $fell(loan_o) |-> $past(rd_idle_i && wr_idle_i))

`ifndef SYNTHESIS
  // Completions owed: one per fetched descriptor, none other
  logic cpl_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_owed_q <= 1'b0;
    end else begin
      if (desc_cmd_valid_o && desc_cmd_ready_i && !dar_cmd) begin
        cpl_owed_q <= 1'b1;
      end else if (advance) begin
        cpl_owed_q <= 1'b0;
      end
    end
  end

  `EU_ASSERT(a_fetch_owes_none, (desc_cmd_valid_o && desc_cmd_ready_i && !dar_cmd) |-> !cpl_owed_q)
  `EU_ASSERT(a_dar_cmd_owed, (desc_cmd_valid_o && dar_cmd) |-> cpl_owed_q)
  `EU_ASSERT(a_cpl_owed, (cpl_cmd_valid_o && cpl_cmd_ready_i) |-> cpl_owed_q)
  `EU_ASSERT(a_advance_owed, advance |-> cpl_owed_q)
  `EU_ASSERT(a_fetch_beats,
             (desc_data_valid_i && desc_data_i.last && (state_q == StFetchData)) |->
             (fetch_beat_q == (desc_large ? FetchBeatW'(DescLargeBeats - 1) :
                                            FetchBeatW'(DescCfgBeats - 1))))
`endif

  `EU_ASSERT_KNOWN(a_state_known, state_q)
  `EU_ASSERT_KNOWN(a_flush_known, flush_o)

endmodule
