// =============================================================================
// tb_cm.svh : clutter-map bursts and reset in mid-map traffic
// =============================================================================

// Included inside tb_top, whose APB driver and reset task it uses.

  bit              cm_watch;
  longint unsigned cm_ar_bursts;
  longint unsigned cm_aw_bursts;

  initial begin
    cm_watch     = 1'b0;
    cm_ar_bursts = 0;
    cm_aw_bursts = 0;
  end

  // Map bursts accepted since reset
  always @(posedge clk) begin
    if (!rst_n) begin
      cm_ar_bursts <= 0;
      cm_aw_bursts <= 0;
    end else if (cm_watch) begin
      if (arvalid && arready && eu_dpi_classify(longint'(araddr), 0) % 16 == AccCmRd)
        cm_ar_bursts <= cm_ar_bursts + 1;
      if (awvalid && awready && eu_dpi_classify(longint'(awaddr), 1) % 16 == AccCmWr)
        cm_aw_bursts <= cm_aw_bursts + 1;
    end
  end

  // Reset once the knob's number of map writes were accepted, with bursts
  // still in flight. DESC_SIZE returns to 128.
  task automatic cm_reset_mid(input int phase);
    longint unsigned writes = longint'(eu_dpi_knob("reset_cm_writes"));
    wait (cm_aw_bursts >= writes);
    $display("reset at cycle %0d after %0d map reads and %0d map writes, with %0d reads and %0d writes outstanding",
             cycle, cm_ar_bursts, cm_aw_bursts, u_mem.rd_outstanding, u_mem.wr_outstanding);
    if (cm_ar_bursts == 0 || u_mem.rd_outstanding + u_mem.wr_outstanding == 0)
      fail("no map traffic in flight at the reset");
    @(posedge clk);
    eu_dpi_note(phase, 0, NoteReset);
    reset_block(4);
    apb_expect(RegDescSize, DescSizeSmall, "DESC_SIZE after reset");
  endtask
