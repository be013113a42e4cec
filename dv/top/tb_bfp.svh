// =============================================================================
// tb_bfp.svh : Doppler-cube write bytes and reset under compressed writes
// =============================================================================

// Included inside tb_top, whose bus signals, APB driver and reset task it uses.

  bit              bfp_knob_read;
  longint unsigned bfp_plain_bytes;
  longint unsigned bfp_reset_bursts;
  int              bfp_aw_where  [$];
  int              bfp_aw_beats  [$];
  int unsigned     bfp_w_bytes   [$];
  bit              bfp_b_dc      [$];
  longint unsigned bfp_dc_bytes  [MaxJobs];
  longint unsigned bfp_dc_beats  [MaxJobs];
  longint unsigned bfp_dc_bursts;
  int unsigned     bfp_dc_in_flight;

  initial begin
    bfp_knob_read    = 1'b0;
    bfp_plain_bytes  = 0;
    bfp_reset_bursts = 0;
    bfp_dc_bursts    = 0;
    bfp_dc_in_flight = 0;
    foreach (bfp_dc_bytes[i]) begin
      bfp_dc_bytes[i] = 0;
      bfp_dc_beats[i] = 0;
    end
  end

  function automatic int unsigned strobe_bytes(input logic [15:0] strb);
    int unsigned count = 0;
    for (int i = 0; i < 16; i++) count += int'(strb[i]);
    return count;
  endfunction

  // Bytes with their strobes set, per job, of every Doppler-cube burst. W
  // beats are matched to their burst in address order, as the memory does.
  // The case is built before the first reset ends, so its knobs are read then.
  always @(posedge clk) begin
    if (!rst_n) begin
      bfp_aw_where.delete();
      bfp_aw_beats.delete();
      bfp_w_bytes.delete();
      bfp_b_dc.delete();
      bfp_dc_in_flight = 0;
    end else begin
      if (!bfp_knob_read) begin
        bfp_plain_bytes  = longint'(eu_dpi_knob("bfp_bytes"));
        bfp_reset_bursts = longint'(eu_dpi_knob("reset_dc_writes"));
        bfp_knob_read    = 1'b1;
      end
      if (bfp_plain_bytes != 0 || bfp_reset_bursts != 0) begin
        if (awvalid && awready) begin
          automatic int where = eu_dpi_classify(longint'(awaddr), 1);
          automatic bit dc = counted(where) && where % 16 == AccDc;
          bfp_aw_where.push_back(where);
          bfp_aw_beats.push_back(int'(awlen) + 1);
          bfp_b_dc.push_back(dc);
          if (dc) begin
            bfp_dc_bursts++;
            bfp_dc_in_flight++;
          end
        end
        if (wvalid && wready) bfp_w_bytes.push_back(strobe_bytes(wstrb));
        while (bfp_aw_beats.size() != 0 && bfp_w_bytes.size() >= bfp_aw_beats[0]) begin
          automatic int where = bfp_aw_where.pop_front();
          automatic int beats = bfp_aw_beats.pop_front();
          for (int i = 0; i < beats; i++) begin
            automatic int unsigned bytes = bfp_w_bytes.pop_front();
            if (counted(where) && where % 16 == AccDc) begin
              bfp_dc_bytes[where/16] += longint'(bytes);
              bfp_dc_beats[where/16]++;
            end
          end
        end
        if (bvalid && bready && bfp_b_dc.size() != 0) begin
          if (bfp_b_dc.pop_front()) bfp_dc_in_flight--;
        end
      end
    end
  end

  // Reset once the knob's number of Doppler-cube bursts were accepted, with
  // some of them still unanswered
  task automatic bfp_reset_mid(input int phase);
    forever begin
      @(posedge clk);
      if (bfp_dc_bursts >= bfp_reset_bursts && bfp_dc_in_flight != 0) break;
    end
    $display("reset at cycle %0d after %0d Doppler-cube bursts, %0d of them unanswered, with %0d reads and %0d writes outstanding and %0d W beats ahead of their address",
             cycle, bfp_dc_bursts, bfp_dc_in_flight, u_mem.rd_outstanding, u_mem.wr_outstanding,
             bfp_w_bytes.size());
    eu_dpi_note(phase, 0, NoteReset);
    reset_block(4);
  endtask

  // Job 0 runs without DC_BFP and job 1 with it
  function automatic void bfp_bytes_check();
    $display("BFP: Doppler-cube writes of %0d bytes in %0d beats without DC_BFP and %0d bytes in %0d beats with it, %0d bytes expected without",
             bfp_dc_bytes[0], bfp_dc_beats[0], bfp_dc_bytes[1], bfp_dc_beats[1], bfp_plain_bytes);
    if (bfp_dc_bytes[0] != bfp_plain_bytes)
      fail($sformatf("%0d Doppler-cube bytes written without DC_BFP, expected %0d",
                     bfp_dc_bytes[0], bfp_plain_bytes));
    if (2 * bfp_dc_bytes[1] != bfp_dc_bytes[0] || 2 * bfp_dc_beats[1] != bfp_dc_beats[0])
      fail($sformatf("Doppler-cube writes with DC_BFP are %0d bytes in %0d beats, not half of %0d in %0d",
                     bfp_dc_bytes[1], bfp_dc_beats[1], bfp_dc_bytes[0], bfp_dc_beats[0]));
  endfunction
