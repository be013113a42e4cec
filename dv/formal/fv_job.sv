// =============================================================================
// fv_job.sv : formal harness of eu_job
// =============================================================================

module fv_job
  import eu_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [ApbAddrW-1:0]  paddr_i,
    input logic [ApbDataW-1:0]  pwdata_i,
    input logic                 desc_cmd_ready_i,
    input logic                 desc_rsv_valid_i,
    input rd_rsv_t              desc_rsv_i,
    input logic                 desc_data_valid_i,
    input rd_beat_t             desc_data_i,
    input logic                 cpl_cmd_ready_i,
    input logic                 cpl_beat_ready_i,
    input logic                 cpl_ack_valid_i,
    input logic                 cpl_ack_err_i,
    input logic                 rd_err_valid_i,
    input axi_err_t             rd_err_i,
    input logic                 wr_err_valid_i,
    input axi_err_t             wr_err_i,
    input logic                 win_done_i,
    input logic                 dop_done_i,
    input logic                 rng_done_i,
    input logic                 units_idle_i,
    input logic                 rd_idle_i,
    input logic                 wr_idle_i,
    input logic [  SatCntW-1:0] fft_sat_i,
    input logic [  SatCntW-1:0] nci_sat_i,
    input logic [RecLimitW-1:0] rec_count_i,
    input logic [         31:0] dropped_i,
    input logic                 overflow_i,
    input logic                 fft_in_fire_i,
    input logic                 dcfar_stall_i,
    input logic                 ang_busy_i,
    input logic [  SatCntW-1:0] ang_sat_i
);

  // Cycles a request may wait before the environment must answer it
  localparam int unsigned Slack = `EU_FV_SLACK;
  localparam int unsigned WaitW = 4;
  localparam logic [WaitW-1:0] WaitLimit = WaitW'(Slack);
  localparam int unsigned ErrClientW = $bits(rd_err_i.client);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == init_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;
  logic                desc_cmd_valid;
  rd_cmd_t             desc_cmd;
  logic                desc_rsv_ready;
  logic                cpl_cmd_valid;
  wr_cmd_t             cpl_cmd;
  logic                cpl_beat_valid;
  wr_beat_t            cpl_beat;
  cfg_t                cfg;
  logic                job_start;
  logic                win_start;
  logic                dop_start;
  logic                rng_start;
  logic                range_pass;
  logic                flush;
  logic                loan;
  logic                ang_start;

  eu_job u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (4'hF),
      .pprot_i          (3'b000),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .desc_cmd_valid_o (desc_cmd_valid),
      .desc_cmd_ready_i (desc_cmd_ready_i),
      .desc_cmd_o       (desc_cmd),
      .desc_rsv_valid_i (desc_rsv_valid_i),
      .desc_rsv_ready_o (desc_rsv_ready),
      .desc_rsv_i       (desc_rsv_i),
      .desc_data_valid_i(desc_data_valid_i),
      .desc_data_i      (desc_data_i),
      .cpl_cmd_valid_o  (cpl_cmd_valid),
      .cpl_cmd_ready_i  (cpl_cmd_ready_i),
      .cpl_cmd_o        (cpl_cmd),
      .cpl_beat_valid_o (cpl_beat_valid),
      .cpl_beat_ready_i (cpl_beat_ready_i),
      .cpl_beat_o       (cpl_beat),
      .cpl_ack_valid_i  (cpl_ack_valid_i),
      .cpl_ack_err_i    (cpl_ack_err_i),
      .rd_err_valid_i   (rd_err_valid_i),
      .rd_err_i         (rd_err_i),
      .wr_err_valid_i   (wr_err_valid_i),
      .wr_err_i         (wr_err_i),
      .cfg_o            (cfg),
      .job_start_o      (job_start),
      .win_start_o      (win_start),
      .win_done_i       (win_done_i),
      .dop_start_o      (dop_start),
      .dop_done_i       (dop_done_i),
      .rng_start_o      (rng_start),
      .rng_done_i       (rng_done_i),
      .range_pass_o     (range_pass),
      .flush_o          (flush),
      .units_idle_i     (units_idle_i),
      .rd_idle_i        (rd_idle_i),
      .wr_idle_i        (wr_idle_i),
      .fft_sat_i        (fft_sat_i),
      .nci_sat_i        (nci_sat_i),
      .rec_count_i      (rec_count_i),
      .dropped_i        (dropped_i),
      .overflow_i       (overflow_i),
      .fft_in_fire_i    (fft_in_fire_i),
      .dcfar_stall_i    (dcfar_stall_i),
      .loan_o           (loan),
      .ang_start_o      (ang_start),
      .ang_busy_i       (ang_busy_i),
      .ang_sat_i        (ang_sat_i)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  // beats_left: descriptor beats still to come; report_owed: an error beat
  // of the fetch not yet reported; job: between job_start and the completion
  // command; cpl_beats, cpl_owed: completion beats taken, response owed
  logic [3:0] beats_left_q;
  logic       report_owed_q;
  logic       job_q;
  logic [1:0] cpl_beats_q;
  logic       cpl_owed_q;
  logic       win_q;
  logic       dop_q;
  logic       rng_q;
  logic       fetch_q;

  logic       desc_take;
  logic       cpl_take;
  logic       cpl_beat_take;
  logic       fetch_err;

  assign desc_take     = desc_cmd_valid && desc_cmd_ready_i;
  assign cpl_take      = cpl_cmd_valid && cpl_cmd_ready_i;
  assign cpl_beat_take = cpl_beat_valid && cpl_beat_ready_i;
  assign fetch_err     = rd_err_valid_i && (rd_err_i.client == ErrClientW'(RdDesc));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_left_q  <= '0;
      report_owed_q <= 1'b0;
      job_q         <= 1'b0;
      cpl_beats_q   <= '0;
      cpl_owed_q    <= 1'b0;
      win_q         <= 1'b0;
      dop_q         <= 1'b0;
      rng_q         <= 1'b0;
      fetch_q       <= 1'b0;
    end else begin
      if (desc_take) begin
        beats_left_q <= 4'(desc_cmd.run_elems / BeatElems);
        fetch_q      <= 1'b1;
      end else if (desc_data_valid_i) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (fetch_err) begin
        report_owed_q <= 1'b0;
      end else if (desc_data_valid_i && desc_data_i.err) begin
        report_owed_q <= 1'b1;
      end
      if (desc_data_valid_i && desc_data_i.last && !report_owed_q
          && !(desc_data_i.err && !fetch_err)) begin
        fetch_q <= 1'b0;
      end else if (fetch_err && (beats_left_q == '0)) begin
        fetch_q <= 1'b0;
      end

      if (job_start) begin
        job_q <= 1'b1;
      end else if (cpl_take) begin
        job_q <= 1'b0;
      end

      if (cpl_take) begin
        cpl_beats_q <= '0;
      end else if (cpl_beat_take) begin
        cpl_beats_q <= cpl_beats_q + 1'b1;
      end
      if (cpl_beat_take && cpl_beat.last) begin
        cpl_owed_q <= 1'b1;
      end else if (cpl_ack_valid_i) begin
        cpl_owed_q <= 1'b0;
      end

      win_q <= !flush && (win_start || (win_q && !win_done_i));
      dop_q <= !flush && (dop_start || (dop_q && !dop_done_i));
      rng_q <= !flush && (rng_start || (rng_q && !rng_done_i));
    end
  end

  // ===========================================================================
  // Protocol
  // ===========================================================================

  always_comb begin
    if (desc_data_valid_i) begin
      assume (beats_left_q != '0);
      assume (desc_data_i.last == (beats_left_q == 4'd1));
      assume (desc_data_i.mask == '1);
    end
    if (desc_rsv_valid_i) begin
      assume (fetch_q && (desc_rsv_i.elems != '0));
    end
    if (fetch_err) begin
      assume (fetch_q);
    end
    if (rd_err_valid_i && !fetch_err) begin
      assume (job_q);
    end
    if (wr_err_valid_i && (wr_err_i.client != ErrClientW'(WrCpl))) begin
      assume (job_q);
    end
    if (wr_err_valid_i && (wr_err_i.client == ErrClientW'(WrCpl))) begin
      assume (cpl_ack_valid_i);
    end
    if (cpl_ack_valid_i) begin
      assume (cpl_owed_q);
    end
    if (win_done_i) begin
      assume (win_q);
    end
    if (dop_done_i) begin
      assume (dop_q);
    end
    if (rng_done_i) begin
      assume (rng_q);
    end
    if (ang_busy_i) begin
      assume (loan);
    end
  end

  // ===========================================================================
  // Response bounds
  // ===========================================================================

  // A request waiting WaitLimit cycles is answered in the next
  localparam int unsigned Waits = 15;

  logic [Waits-1:0] waiting;
  logic [WaitW-1:0] wait_q[Waits];

  assign waiting = {
    desc_cmd_valid && !desc_cmd_ready_i,
    (beats_left_q != '0) && !desc_data_valid_i,
    report_owed_q && !fetch_err,
    win_q && !win_done_i && !flush,
    dop_q && !dop_done_i && !flush,
    rng_q && !rng_done_i && !flush,
    !units_idle_i,
    !rd_idle_i,
    !wr_idle_i,
    ang_busy_i,
    !(rd_idle_i && wr_idle_i && !ang_busy_i),
    !(rd_idle_i && wr_idle_i),
    cpl_cmd_valid && !cpl_cmd_ready_i,
    cpl_beat_valid && !cpl_beat_ready_i,
    cpl_owed_q && !cpl_ack_valid_i
  };

  for (genvar index = 0; index < Waits; index++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[index] <= '0;
      end else begin
        wait_q[index] <= waiting[index] ? wait_q[index] + 1'b1 : '0;
      end
    end

    always_comb begin
      assume (!waiting[index] || (wait_q[index] < WaitLimit));
    end
  end

  logic unused;
  assign unused = ^{pready, prdata, pslverr, irq, desc_cmd, desc_rsv_ready, cfg, range_pass,
                    cpl_beats_q};

endmodule
