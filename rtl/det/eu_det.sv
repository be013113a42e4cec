// =============================================================================
// eu_det.sv : detection records, record limit and snapshots
// =============================================================================

`include "eu_assert.svh"

module eu_det
  import eu_pkg::*;
  import eu_det_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  cfg_t                                     cfg_i,
    input  logic                                     job_start_i,
    input  logic                                     start_i,
    input  logic                                     flush_i,
    input  logic                                     loan_i,
    input  logic                                     det_valid_i,
    output logic                                     det_ready_o,
    input  det_t                                     det_i,
    output logic                                     cmd_valid_o,
    input  logic                                     cmd_ready_i,
    output rd_cmd_t                                  cmd_o,
    input  logic                                     rsv_valid_i,
    output logic                                     rsv_ready_o,
    input  rd_rsv_t                                  rsv_i,
    input  logic                                     data_valid_i,
    input  rd_beat_t                                 data_i,
    output logic                                     dar_req_valid_o,
    input  logic                                     dar_req_ready_i,
    output dar_req_t                                 dar_req_o,
    input  logic                                     dar_cmd_valid_i,
    output logic                                     dar_cmd_ready_o,
    input  dar_cmd_t                                 dar_cmd_i,
    output logic                                     dar_data_valid_o,
    output rd_beat_t                                 dar_data_o,
    input  logic                                     dar_res_valid_i,
    output logic                                     dar_res_ready_o,
    input  dar_res_t                                 dar_res_i,
    output logic                                     smp_valid_o,
    input  logic                                     smp_ready_i,
    output ang_smp_t                                 smp_o,
    input  logic                                     res_valid_i,
    output logic                                     res_ready_o,
    input  ang_res_t                                 res_i,
    output bank_req_t [HoldBanks-1:0]                hold_req_o,
    input  logic      [HoldBanks-1:0][LoanWordW-1:0] hold_rdata_i,
    output logic                                     wr_cmd_valid_o,
    input  logic                                     wr_cmd_ready_i,
    output wr_cmd_t                                  wr_cmd_o,
    output logic                                     wr_beat_valid_o,
    input  logic                                     wr_beat_ready_i,
    output wr_beat_t                                 wr_beat_o,
    input  logic                                     wr_ack_valid_i,
    input  logic                                     wr_ack_err_i,
    output logic                                     done_o,
    output logic      [RecLimitW-1:0]                rec_count_o,
    output logic      [         31:0]                dropped_o,
    output logic                                     overflow_o,
    output logic                                     busy_o
);

  // Release 1.0 keeps two records queued. An angle job keeps one more than
  // the holds, for the record that waits for its angle with its snapshot
  // written, so every hold can take a gather behind it.
  localparam int unsigned QueueDepth = HoldBanks + 1;
  localparam int unsigned PlainDepth = 2;
  localparam int unsigned FoldDepth = QueueDepth + 1;
  localparam int unsigned OutstandW = 7;
  localparam int unsigned OutstandMax = 62;
  localparam int unsigned WordBits = 32;
  localparam int unsigned ProductW = AxiAddrW;

  typedef struct packed {
    logic [DopplerW-1:0] doppler;
    logic [RangeW-1:0]   range_bin;
    logic [PowerW-1:0]   power;
    logic [ZW-1:0]       z;
    logic [MarginW-1:0]  margin;
    logic                dflag;
    logic                rflag;
    logic                one_sided;
  } rec_t;

  typedef enum logic [1:0] {
    CurEmpty,
    CurAddr,
    CurIssue
  } cur_state_e;

  typedef enum logic [2:0] {
    WrIdle,
    WrSnapCmd,
    WrSnapBeat,
    WrRecCmd,
    WrRecBeat,
    WrRecAngle
  } wr_state_e;

  // ===========================================================================
  // Pass state
  // ===========================================================================

  logic active_q;
  logic end_seen_q;
  logic halt_q;
  logic finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      end_seen_q <= 1'b0;
    end else if (flush_i) begin
      active_q   <= 1'b0;
      end_seen_q <= 1'b0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      end_seen_q <= 1'b0;
    end else begin
      if (det_valid_i && det_ready_o && !det_i.det) begin
        end_seen_q <= 1'b1;
      end
      if (finish) begin
        active_q   <= 1'b0;
        end_seen_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reported range and record limit
  // ===========================================================================

  logic                 cur_free;
  logic                 det_take;
  logic                 reported;
  logic [RangeCntW-1:0] rep_end;
  logic [RecLimitW-1:0] index_q;
  logic [         31:0] dropped_q;
  logic                 overflow_q;
  logic                 new_record;
  logic                 new_drop;

  assign rep_end = RangeCntW'(cfg_i.rep_start) + cfg_i.rep_count;
  assign reported = (det_i.range_bin >= cfg_i.rep_start) && (RangeCntW'(det_i.range_bin) < rep_end);
  assign det_ready_o = active_q && !end_seen_q && cur_free;
  assign det_take = det_valid_i && det_ready_o && det_i.det && reported;
  assign new_record = det_take && (index_q < cfg_i.rec_limit);
  assign new_drop = det_take && (index_q >= cfg_i.rec_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q    <= '0;
      dropped_q  <= '0;
      overflow_q <= 1'b0;
    end else if (job_start_i) begin
      index_q    <= '0;
      dropped_q  <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (new_record) begin
        index_q <= index_q + 1'b1;
      end
      if (new_drop) begin
        overflow_q <= 1'b1;
        if (dropped_q != '1) begin
          dropped_q <= dropped_q + 1'b1;
        end
      end
    end
  end

  assign dropped_o  = dropped_q;
  assign overflow_o = overflow_q;

  // ===========================================================================
  // Gather address
  // ===========================================================================

  // dc_base + 4k + r * dc_range_stride, by shift and add over the ten bits of
  // r. A gather takes far longer than these ten cycles. A compressed cube
  // holds bins 2j and 2j+1 in element j, so DC_BFP reads element k >> 1.

  cur_state_e                cur_state_q;
  rec_t                      cur_q;
  logic       [ProductW-1:0] gather_addr_q;
  logic       [ProductW-1:0] addend_q;
  logic       [  RangeW-1:0] multiplier_q;
  logic                      gather_en;
  logic                      queue_ready;
  logic                      queue_push;
  logic                      gat_valid;
  logic                      gat_ready;
  rd_cmd_t                   gat_cmd;
  logic                      cur_ready;
  logic                      dar_req_q;
  logic                      dar_cmds_done_q;
  logic       [DopplerW-1:0] element;

  assign gather_en  = cfg_i.snap_en || cfg_i.ang_en;
  assign cur_free   = (cur_state_q == CurEmpty);
  assign cur_ready  = (cur_state_q == CurIssue) && queue_ready && !dar_req_q && dar_cmds_done_q;
  assign gat_valid  = cur_ready && gather_en;
  assign queue_push = cur_ready && (!gather_en || gat_ready);
  assign element    = cfg_i.dc_bfp ? (det_i.doppler >> 1) : det_i.doppler;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_state_q <= CurEmpty;
    end else if (flush_i) begin
      cur_state_q <= CurEmpty;
    end else begin
      unique case (cur_state_q)
        CurEmpty: begin
          if (new_record) begin
            cur_state_q <= gather_en ? CurAddr : CurIssue;
          end
        end
        CurAddr: begin
          if (multiplier_q == '0) begin
            cur_state_q <= CurIssue;
          end
        end
        default: begin
          if (queue_push) begin
            cur_state_q <= CurEmpty;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_record) begin
      cur_q.doppler   <= det_i.doppler;
      cur_q.range_bin <= det_i.range_bin;
      cur_q.power     <= det_i.power;
      cur_q.z         <= det_i.z;
      cur_q.margin    <= det_i.margin;
      cur_q.dflag     <= det_i.dflag;
      cur_q.rflag     <= det_i.rflag;
      cur_q.one_sided <= det_i.one_sided;
      gather_addr_q   <= cfg_i.dc_base + ProductW'({element, 2'b00});
      addend_q        <= ProductW'(cfg_i.dc_range_stride);
      multiplier_q    <= det_i.range_bin;
    end else if (cur_state_q == CurAddr && multiplier_q != '0) begin
      if (multiplier_q[0]) begin
        gather_addr_q <= gather_addr_q + addend_q;
      end
      addend_q     <= addend_q << 1;
      multiplier_q <= multiplier_q >> 1;
    end
  end

  always_comb begin
    gat_cmd           = '0;
    gat_cmd.addr      = gather_addr_q;
    gat_cmd.run_elems = RunElemW'(1);
    gat_cmd.runs1     = 10'(cfg_i.channels);
    gat_cmd.stride1   = cfg_i.dc_chan_stride;
    gat_cmd.runs2     = ChanCntW'(1);
    gat_cmd.gather    = 1'b1;
  end

  // ===========================================================================
  // Ambiguity cells and reads
  // ===========================================================================

  // The record's cell goes to eu_dar as it enters the address stage. With a
  // snapshot gather the record stays there until eu_dar's last command for it
  // has gone, so the gather client sees its cell reads, then its gather, then
  // the next record's reads. Without one, eu_dar's commands pass at any time.

  logic dar_sel;
  logic dar_cmd_take;

  assign dar_req_valid_o     = dar_req_q;
  assign dar_req_o.doppler   = cur_q.doppler;
  assign dar_req_o.range_bin = cur_q.range_bin;
  assign dar_sel             = cfg_i.dar_en && !(gather_en && dar_cmds_done_q);
  assign dar_cmd_take        = dar_cmd_valid_i && dar_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dar_req_q       <= 1'b0;
      dar_cmds_done_q <= 1'b1;
    end else if (flush_i) begin
      dar_req_q       <= 1'b0;
      dar_cmds_done_q <= 1'b1;
    end else if (new_record) begin
      dar_req_q       <= cfg_i.dar_en;
      dar_cmds_done_q <= !(cfg_i.dar_en && gather_en);
    end else begin
      if (dar_req_valid_o && dar_req_ready_i) begin
        dar_req_q <= 1'b0;
      end
      if (dar_cmd_take && dar_cmd_i.last) begin
        dar_cmds_done_q <= 1'b1;
      end
    end
  end

  logic dar_err;
  logic share_busy;
  logic snap_rsv_valid;
  logic snap_rsv_ready;
  logic snap_data_valid;

  eu_det_share u_share (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .channels_i       (cfg_i.channels),
      .dar_sel_i        (dar_sel),
      .gat_valid_i      (gat_valid),
      .gat_ready_o      (gat_ready),
      .gat_cmd_i        (gat_cmd),
      .dar_valid_i      (dar_cmd_valid_i),
      .dar_ready_o      (dar_cmd_ready_o),
      .dar_cmd_i        (dar_cmd_i.cmd),
      .cmd_valid_o      (cmd_valid_o),
      .cmd_ready_i      (cmd_ready_i),
      .cmd_o            (cmd_o),
      .rsv_valid_i      (rsv_valid_i),
      .rsv_ready_o      (rsv_ready_o),
      .rsv_i            (rsv_i),
      .snap_rsv_valid_o (snap_rsv_valid),
      .snap_rsv_ready_i (snap_rsv_ready),
      .data_valid_i     (data_valid_i),
      .data_last_i      (data_i.last),
      .data_err_i       (data_i.err),
      .snap_data_valid_o(snap_data_valid),
      .dar_data_valid_o (dar_data_valid_o),
      .dar_err_o        (dar_err),
      .busy_o           (share_busy)
  );

  assign dar_data_o = data_i;

  // ===========================================================================
  // Record queue
  // ===========================================================================

  logic                            head_valid;
  rec_t                            head;
  logic                            head_pop;
  logic                            fifo_ready;
  logic                            doppler_ready;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  // Records wait in the queue for their ambiguity results, so a DAR job
  // without angles queues as many as an angle job.
  assign queue_ready = fifo_ready && (cfg_i.ang_en ? doppler_ready
                                   : (32'(queue_count) < (cfg_i.dar_en ? QueueDepth : PlainDepth)));

  eu_fifo #(
      .Width($bits(rec_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (queue_push && !flush_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (cur_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // ===========================================================================
  // Snapshot beats
  // ===========================================================================

  logic       snap_valid;
  logic       snap_pop;
  logic       snap_write_pop;
  logic       hold_pop;
  snap_beat_t snap_raw;
  snap_beat_t snap_beat;
  logic       snap_busy;

  assign snap_pop = cfg_i.ang_en ? hold_pop : snap_write_pop;

  eu_det_snap u_snap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .channels_i  (cfg_i.channels),
      .rsv_valid_i (snap_rsv_valid),
      .rsv_ready_o (snap_rsv_ready),
      .rsv_i       (rsv_i),
      .data_valid_i(snap_data_valid),
      .data_i      (data_i),
      .out_valid_o (snap_valid),
      .out_ready_i (snap_pop),
      .out_o       (snap_raw),
      .busy_o      (snap_busy)
  );

  // ===========================================================================
  // Compressed cube decode
  // ===========================================================================

  // The buffer's head beat belongs to the record being split into angle
  // samples, or without angles to the record whose snapshot is being
  // written, which is the head of the record queue. Either record supplies
  // the bin parity, so no queue of its own is kept. The decode sits ahead of
  // the split, so the snapshot write and the holds both see samples.

  logic snap_odd;
  logic split_odd;

  assign snap_odd       = cfg_i.ang_en ? split_odd : head.doppler[0];
  assign snap_beat.last = snap_raw.last;
  assign snap_beat.err  = snap_raw.err;

  eu_det_bfp u_bfp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bfp_i  (cfg_i.dc_bfp),
      .odd_i  (snap_odd),
      .valid_i(snap_valid && snap_pop),
      .data_i (snap_raw.data),
      .data_o (snap_beat.data)
  );

  // ===========================================================================
  // Ambiguity results
  // ===========================================================================

  logic                    stream_valid;
  logic     [DarFoldW-1:0] stream_fold;
  logic                    stream_done;
  logic                    merge_valid;
  dar_res_t                merge_res;
  logic                    fold_busy;
  logic                    fold_ready;

  assign dar_res_ready_o = fold_ready && active_q;

  eu_det_fold #(
      .Depth(FoldDepth)
  ) u_fold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .ang_en_i      (cfg_i.ang_en),
      .res_valid_i   (dar_res_valid_i && active_q),
      .res_ready_o   (fold_ready),
      .res_i         (dar_res_i),
      .stream_valid_o(stream_valid),
      .stream_o      (stream_fold),
      .stream_done_i (stream_done && cfg_i.dar_en),
      .merge_valid_o (merge_valid),
      .merge_o       (merge_res),
      .merge_pop_i   (head_pop && cfg_i.dar_en),
      .busy_o        (fold_busy)
  );

  // ===========================================================================
  // Angle samples and snapshot holds
  // ===========================================================================

  logic                held_full;
  logic                held_valid;
  logic                held_pop;
  logic [AxiDataW-1:0] held_data;
  logic                held_last;
  logic                hold_busy;

  eu_det_hold u_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .ang_en_i     (cfg_i.ang_en),
      .snap_en_i    (cfg_i.snap_en),
      .channels_i   (cfg_i.channels),
      .loan_i       (loan_i),
      .rec_valid_i  (queue_push && cfg_i.ang_en),
      .rec_ready_o  (doppler_ready),
      .rec_doppler_i(cur_q.doppler),
      .fold_valid_i (!cfg_i.dar_en || stream_valid),
      .fold_i       (cfg_i.dar_en ? stream_fold : '0),
      .rec_done_o   (stream_done),
      .rec_odd_o    (split_odd),
      .beat_valid_i (snap_valid),
      .beat_ready_o (hold_pop),
      .beat_i       (snap_beat),
      .smp_valid_o  (smp_valid_o),
      .smp_ready_i  (smp_ready_i),
      .smp_o        (smp_o),
      .full_o       (held_full),
      .out_valid_o  (held_valid),
      .out_ready_i  (held_pop),
      .out_data_o   (held_data),
      .out_last_o   (held_last),
      .hold_req_o   (hold_req_o),
      .hold_rdata_i (hold_rdata_i),
      .busy_o       (hold_busy)
  );

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Each record is written as its snapshot, then its record. A snapshot
  // beat that carries a read error is never sent, which stops the records at
  // the failing one until the flush. An angle record is written as two beats
  // once its result is in, the second straight from the result, which is
  // taken with that beat. Its snapshot comes from the hold, and the next
  // snapshot follows the record, so acknowledgements keep alternating.

  wr_state_e                 wr_state_q;
  wr_state_e                 wr_state_d;
  logic      [ AxiAddrW-1:0] rec_addr_q;
  logic      [ AxiAddrW-1:0] snap_addr_q;
  logic      [ AxiAddrW-1:0] rec_step;
  logic      [ WrBeatsW-1:0] snap_beats;
  logic      [ WrBeatsW-1:0] rec_beats;
  logic      [ WrBeatsW-1:0] cmd_beats_q;
  logic      [ WrBeatsW-1:0] beat_q;
  logic      [ AxiStrbW-1:0] last_strb;
  logic                      snap_last;
  logic                      snap_ready;
  logic                      snap_stop;
  logic                      wr_cmd_take;
  logic                      wr_beat_take;
  logic      [OutstandW-1:0] outstanding_q;
  logic      [ AxiDataW-1:0] record;
  logic      [ AxiDataW-1:0] angle;
  logic                      dar_ready;

  assign dar_ready = !cfg_i.dar_en || merge_valid;
  assign snap_beats = WrBeatsW'((ChanCntW'(3) + cfg_i.channels) >> 2);
  assign rec_beats = cfg_i.ang_en ? WrBeatsW'(2) : WrBeatsW'(1);
  assign snap_last = (beat_q == snap_beats - 1'b1);
  assign snap_ready = !cfg_i.ang_en || held_full;
  assign rec_step = cfg_i.ang_en ? AxiAddrW'(RecBytesAng) : AxiAddrW'(RecBytes);
  assign wr_cmd_take = wr_cmd_valid_o && wr_cmd_ready_i;
  assign wr_beat_take = wr_beat_valid_o && wr_beat_ready_i;
  assign snap_write_pop = (wr_state_q == WrSnapBeat) && wr_beat_take;
  assign snap_stop = (wr_state_q == WrSnapBeat) && !cfg_i.ang_en && snap_valid && snap_beat.err;
  assign held_pop = (wr_state_q == WrSnapBeat) && wr_beat_take && cfg_i.ang_en;
  assign head_pop       = wr_beat_take && ((wr_state_q == WrRecAngle)
                                        || (wr_state_q == WrRecBeat && !cfg_i.ang_en));
  assign res_ready_o = (wr_state_q == WrRecAngle) && wr_beat_ready_i;

  always_comb begin
    unique case (cfg_i.channels[1:0])
      2'd1:    last_strb = 16'h000F;
      2'd2:    last_strb = 16'h00FF;
      2'd3:    last_strb = 16'h0FFF;
      default: last_strb = 16'hFFFF;
    endcase
  end

  always_comb begin
    wr_state_d = wr_state_q;
    unique case (wr_state_q)
      WrIdle: begin
        if (head_valid && dar_ready && !halt_q && 32'(outstanding_q) <= OutstandMax) begin
          if (!cfg_i.snap_en) begin
            wr_state_d = WrRecCmd;
          end else if (snap_ready) begin
            wr_state_d = WrSnapCmd;
          end
        end
      end
      WrSnapCmd: begin
        if (wr_cmd_take) begin
          wr_state_d = WrSnapBeat;
        end
      end
      WrSnapBeat: begin
        if (wr_beat_take && snap_last) begin
          wr_state_d = WrRecCmd;
        end
      end
      WrRecCmd: begin
        if (wr_cmd_take) begin
          wr_state_d = WrRecBeat;
        end
      end
      WrRecBeat: begin
        if (wr_beat_take) begin
          wr_state_d = cfg_i.ang_en ? WrRecAngle : WrIdle;
        end
      end
      default: begin
        if (wr_beat_take) begin
          wr_state_d = WrIdle;
        end
      end
    endcase
    if (flush_i) begin
      wr_state_d = WrIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WrIdle;
      beat_q     <= '0;
    end else begin
      wr_state_q <= wr_state_d;
      if (flush_i || (wr_state_q == WrSnapCmd && wr_cmd_take)) begin
        beat_q <= '0;
      end else if (wr_state_q == WrSnapBeat && wr_beat_take) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // wr_cmd_o is due early in the cycle, so the command length is loaded with
  // the state that offers it and never decoded from cfg_i behind the port.
  // cfg_i changes only while the unit is idle, long before a command.
  always_ff @(posedge clk_i) begin
    cmd_beats_q <= (wr_state_d == WrSnapCmd) ? snap_beats : rec_beats;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rec_addr_q  <= cfg_i.rec_base;
      snap_addr_q <= cfg_i.snap_base;
    end else if (head_pop) begin
      rec_addr_q  <= rec_addr_q + rec_step;
      snap_addr_q <= snap_addr_q + AxiAddrW'(cfg_i.snap_stride);
    end
  end

  // Record layout
  always_comb begin
    record                          = '0;
    record[0+:RangeW]               = head.range_bin;
    record[16+:DopplerW]            = head.doppler;
    record[RecFlagDoppler]          = head.dflag;
    record[RecFlagRange]            = head.rflag;
    record[RecFlagEdge]             = head.one_sided;
    record[RecFlagSnap]             = cfg_i.snap_en;
    record[WordBits+:PowerW]        = head.power;
    record[2*WordBits+:WordBits]    = head.z[WordBits-1:0];
    record[3*WordBits+:ZW-WordBits] = head.z[ZW-1:WordBits];
    record[3*WordBits+16+:MarginW]  = head.margin;
    if (cfg_i.dar_en) begin
      record[RecDarFold+:DarFoldW] = merge_res.fold;
      record[RecDarHit]            = merge_res.hit;
      record[RecDarMulti]          = merge_res.multi;
    end
  end

  // Angle words 4 to 7
  always_comb begin
    angle                           = '0;
    angle[0+:AngColW]               = res_i.az_bin;
    angle[16+:AngElBinW]            = res_i.el_bin;
    angle[RecAngValid]              = res_i.valid;
    angle[WordBits+:AngLqCount*LqW] = res_i.lq;
  end

  always_comb begin
    wr_cmd_valid_o = 1'b0;
    wr_cmd_o       = '0;
    unique case (wr_state_q)
      WrSnapCmd: begin
        wr_cmd_valid_o = 1'b1;
        wr_cmd_o.addr  = snap_addr_q;
        wr_cmd_o.beats = cmd_beats_q;
      end
      WrRecCmd: begin
        wr_cmd_valid_o = !cfg_i.ang_en || res_valid_i;
        wr_cmd_o.addr  = rec_addr_q;
        wr_cmd_o.beats = cmd_beats_q;
      end
      default: ;
    endcase
  end

  always_comb begin
    wr_beat_valid_o = 1'b0;
    wr_beat_o       = '0;
    unique case (wr_state_q)
      WrSnapBeat: begin
        wr_beat_valid_o = cfg_i.ang_en ? held_valid : (snap_valid && !snap_beat.err);
        wr_beat_o.data  = cfg_i.ang_en ? held_data : snap_beat.data;
        wr_beat_o.strb  = snap_last ? last_strb : '1;
        wr_beat_o.last  = snap_last;
      end
      WrRecBeat: begin
        wr_beat_valid_o = 1'b1;
        wr_beat_o.data  = record;
        wr_beat_o.strb  = '1;
        wr_beat_o.last  = !cfg_i.ang_en;
      end
      WrRecAngle: begin
        wr_beat_valid_o = 1'b1;
        wr_beat_o.data  = angle;
        wr_beat_o.strb  = '1;
        wr_beat_o.last  = 1'b1;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Acknowledgements and record count
  // ===========================================================================

  // Acknowledgements come in command order. With snapshots they alternate
  // between a snapshot and its record, so a phase bit tells them apart. They
  // are counted through a flush, because the writes issued before it still
  // complete.

  logic                 ack_record;
  logic                 phase_q;
  logic                 frozen_q;
  logic [RecLimitW-1:0] rec_count_q;

  assign ack_record = !cfg_i.snap_en || phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      phase_q       <= 1'b0;
      frozen_q      <= 1'b0;
      halt_q        <= 1'b0;
      rec_count_q   <= '0;
    end else if (job_start_i) begin
      outstanding_q <= '0;
      phase_q       <= 1'b0;
      frozen_q      <= 1'b0;
      halt_q        <= 1'b0;
      rec_count_q   <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandW'(wr_cmd_take) - OutstandW'(wr_ack_valid_i);
      if (wr_ack_valid_i) begin
        phase_q <= cfg_i.snap_en && !phase_q;
        if (wr_ack_err_i) begin
          frozen_q <= 1'b1;
          halt_q   <= 1'b1;
        end else if (ack_record && !frozen_q) begin
          rec_count_q <= rec_count_q + 1'b1;
        end
      end
      if ((snap_stop || dar_err) && !flush_i) begin
        halt_q <= 1'b1;
      end
    end
  end

  assign rec_count_o = rec_count_q;

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign finish = active_q && end_seen_q && cur_free && !head_valid && (wr_state_q == WrIdle)
                && (outstanding_q == '0) && !halt_q && !hold_busy;
  assign done_o = finish;
  assign busy_o = active_q || !cur_free || head_valid || (wr_state_q != WrIdle) || snap_busy
                || hold_busy || share_busy || fold_busy;

  cfg_t unused_cfg;
  logic unused_last;

  assign unused_cfg  = cfg_i;
  assign unused_last = det_i.last ^ snap_beat.last ^ held_last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(det_valid_known, det_valid_i)
  `EU_ASSERT_KNOWN(ack_valid_known, wr_ack_valid_i)
  `EU_ASSERT(start_when_idle, start_i |-> !busy_o)
  `EU_ASSERT(det_in_pass, det_valid_i |-> active_q || flush_i)
  `EU_ASSERT(end_is_last, det_valid_i && !det_i.det |-> det_i.last)
  `EU_ASSERT(record_below_limit, new_record |-> index_q < cfg_i.rec_limit)
  `EU_ASSERT(acks_expected, wr_ack_valid_i |-> outstanding_q != '0)
  `EU_ASSERT(outstanding_bounded, 32'(outstanding_q) <= OutstandMax + 2)
  `EU_ASSERT(count_below_index, rec_count_q <= index_q)
  `EU_ASSERT(snap_beats_whole, snap_write_pop && !cfg_i.ang_en && snap_last |-> snap_beat.last)
  `EU_ASSERT(snap_beats_inner, snap_write_pop && !cfg_i.ang_en && !snap_last |-> !snap_beat.last)
  `EU_ASSERT(held_beats_match, held_pop |-> held_last == snap_last)
  `EU_ASSERT(gather_only, cmd_valid_o |-> gather_en || cfg_i.dar_en)
  `EU_ASSERT_STABLE_HS(gather_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT_STABLE_HS(wr_cmd_stable, wr_cmd_valid_o, wr_cmd_ready_i || flush_i, wr_cmd_o)
  `EU_ASSERT(
      wr_cmd_beats_current,
      wr_cmd_valid_o |-> wr_cmd_o.beats == ((wr_state_q == WrSnapCmd) ? snap_beats : rec_beats))
  `EU_ASSERT_STABLE_HS(wr_beat_stable, wr_beat_valid_o, wr_beat_ready_i || flush_i, wr_beat_o)

  // Angle results and write order
`ifndef SYNTHESIS
  logic snap_cmd_take;
  logic rec_cmd_take;
  logic snap_issued_q;

  assign snap_cmd_take = wr_cmd_take && (wr_state_q == WrSnapCmd);
  assign rec_cmd_take  = wr_cmd_take && (wr_state_q == WrRecCmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_issued_q <= 1'b0;
    end else if (flush_i || job_start_i) begin
      snap_issued_q <= 1'b0;
    end else if (snap_cmd_take) begin
      snap_issued_q <= 1'b1;
    end else if (rec_cmd_take) begin
      snap_issued_q <= 1'b0;
    end
  end
`endif

  `EU_ASSERT_KNOWN(res_valid_known, res_valid_i)
  `EU_ASSERT_KNOWN(smp_ready_known, smp_ready_i)
  `EU_ASSERT(angle_idle, !cfg_i.ang_en |-> !smp_valid_o && !res_ready_o)
  `EU_ASSERT(result_present, res_ready_o |-> res_valid_i)
  `EU_ASSERT(result_taken_once, res_valid_i && res_ready_o |-> head_pop)
  `EU_ASSERT(result_held, wr_state_q == WrRecAngle |-> res_valid_i || flush_i)
  `EU_ASSERT(record_after_result, rec_cmd_take && cfg_i.ang_en |-> res_valid_i)
  `EU_ASSERT(snapshot_then_record, rec_cmd_take && cfg_i.snap_en |-> snap_issued_q)
  `EU_ASSERT(record_then_snapshot, snap_cmd_take |-> !snap_issued_q)
  `EU_ASSERT(snapshot_from_full_hold, snap_cmd_take && cfg_i.ang_en |-> held_full)

  // Ambiguity resolution
`ifndef SYNTHESIS
  logic [RecLimitW-1:0] dar_reqs_q;
  logic [RecLimitW-1:0] dar_lasts_q;
  logic [RecLimitW-1:0] dar_results_q;
  logic [RecLimitW-1:0] records_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dar_reqs_q    <= '0;
      dar_lasts_q   <= '0;
      dar_results_q <= '0;
      records_q     <= '0;
    end else if (flush_i || job_start_i) begin
      dar_reqs_q    <= '0;
      dar_lasts_q   <= '0;
      dar_results_q <= '0;
      records_q     <= '0;
    end else begin
      dar_reqs_q    <= dar_reqs_q + RecLimitW'(dar_req_valid_o && dar_req_ready_i);
      dar_lasts_q   <= dar_lasts_q + RecLimitW'(dar_cmd_take && dar_cmd_i.last);
      dar_results_q <= dar_results_q + RecLimitW'(dar_res_valid_i && dar_res_ready_o);
      records_q     <= records_q + RecLimitW'(head_pop);
    end
  end
`endif

  `EU_ASSERT_KNOWN(dar_req_ready_known, dar_req_ready_i)
  `EU_ASSERT_KNOWN(dar_cmd_valid_known, dar_cmd_valid_i)
  `EU_ASSERT_KNOWN(dar_res_valid_known, dar_res_valid_i)
  `EU_ASSERT_STABLE_HS(dar_req_stable, dar_req_valid_o, dar_req_ready_i || flush_i, dar_req_o)
  `EU_ASSERT(dar_req_only_enabled, dar_req_valid_o |-> cfg_i.dar_en)
  `EU_ASSERT(dar_cmd_only_enabled, dar_cmd_take |-> cfg_i.dar_en)
  `EU_ASSERT(dar_beat_only_enabled, dar_data_valid_o |-> cfg_i.dar_en)
  `EU_ASSERT(dar_result_only_enabled, dar_res_valid_i |-> cfg_i.dar_en)
  `EU_ASSERT(dar_cmd_after_request, dar_cmd_take |-> dar_lasts_q < dar_reqs_q)
  `EU_ASSERT(dar_cmd_of_current,
             dar_cmd_take && gather_en |-> !cur_free && !dar_req_q && !dar_cmds_done_q)
  `EU_ASSERT(gather_after_cells, gat_valid && cfg_i.dar_en |-> dar_lasts_q == dar_reqs_q)
  `EU_ASSERT(dar_result_after_reads,
             dar_res_valid_i && dar_res_ready_o |-> dar_results_q < dar_lasts_q)
  `EU_ASSERT(record_after_fold, head_pop && cfg_i.dar_en |-> records_q < dar_results_q)
  `EU_ASSERT(record_with_result, wr_cmd_valid_o && cfg_i.dar_en |-> merge_valid)
  `EU_ASSERT(requests_per_record,
             cfg_i.dar_en && active_q && !flush_i |-> dar_reqs_q + RecLimitW'(dar_req_q) == index_q)
  `EU_COVER(cells_read_ahead, dar_cmd_take && head_valid)
  `EU_COVER(record_waits_for_fold, (wr_state_q == WrIdle) && head_valid && !dar_ready && !halt_q)
  `EU_COVER(sample_waits_for_fold, cfg_i.ang_en && cfg_i.dar_en && snap_valid && !stream_valid)

  // Gather address and decode order
`ifndef SYNTHESIS
  localparam int unsigned ScoreDepth = 16;
  localparam int unsigned ScoreW = $clog2(ScoreDepth);

  logic [  ProductW-1:0] expected_addr;
  logic [  DopplerW-1:0] expected_element;
  logic [ScoreDepth-1:0] parity_score_q;
  logic [    ScoreW-1:0] gathers_issued_q;
  logic [    ScoreW-1:0] gathers_split_q;
  logic [    ScoreW-1:0] gathers_open;
  logic                  gather_take;
  logic                  gather_split;
  logic                  snap_used;
  logic                  expected_odd;
  logic [  AxiDataW-1:0] expected_data;

  assign expected_element = cfg_i.dc_bfp ? (cur_q.doppler >> 1) : cur_q.doppler;
  assign expected_addr    = cfg_i.dc_base + ProductW'({expected_element, 2'b00})
                          + ProductW'(cur_q.range_bin) * ProductW'(cfg_i.dc_range_stride);
  assign gather_take = gat_valid && gat_ready && !flush_i;
  assign gather_split = snap_valid && snap_pop && snap_raw.last && !flush_i;
  assign snap_used = (cfg_i.ang_en ? smp_valid_o && smp_ready_i : snap_write_pop) && !flush_i;
  assign gathers_open = gathers_issued_q - gathers_split_q;
  assign expected_odd = parity_score_q[gathers_split_q];

  always_comb begin
    expected_data = snap_raw.data;
    if (cfg_i.dc_bfp) begin
      for (int lane = 0; lane < BeatElems; lane++) begin
        expected_data[WordBits*lane+:WordBits] =
            eu_bfp_pkg::bfp_decode(snap_raw.data[WordBits*lane+:WordBits], expected_odd);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gathers_issued_q <= '0;
      gathers_split_q  <= '0;
    end else if (flush_i || job_start_i) begin
      gathers_issued_q <= '0;
      gathers_split_q  <= '0;
    end else begin
      gathers_issued_q <= gathers_issued_q + ScoreW'(gather_take);
      gathers_split_q  <= gathers_split_q + ScoreW'(gather_split);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_take) begin
      parity_score_q[gathers_issued_q] <= cur_q.doppler[0];
    end
  end
`endif

  `EU_ASSERT(gather_address, gat_valid |-> gat_cmd.addr == expected_addr)
  `EU_ASSERT(parity_has_gather, snap_valid && !flush_i |-> gathers_open != '0)
  `EU_ASSERT(parity_held_by_queue, 32'(gathers_open) <= 32'(queue_count))
  `EU_ASSERT(parity_in_record_order, snap_used |-> snap_odd == expected_odd)
  `EU_ASSERT(parity_drained, finish |-> gathers_open == '0)
  `EU_ASSERT(decode_before_split, snap_used |-> snap_beat.data == expected_data)

endmodule
