// =============================================================================
// tb_ring4k.svh : descriptor rings across 4-KB boundaries
// =============================================================================

// Included inside tb_top, whose APB driver and ring tasks it uses.

  // ===========================================================================
  // Fetch rule
  // ===========================================================================

  // A descriptor fetch is one run of 176 bytes (DESC_SIZE 256) or 96 bytes,
  // issued as one burst and split in two only where it crosses a 4-KB
  // boundary. The fault of one read burst of the run, or "" when it follows
  // the rule, given the bytes of the run already issued.
  function automatic string fetch_fault(input longint unsigned slot, input int unsigned run,
                                        input int unsigned issued, input longint unsigned addr,
                                        input int unsigned beats);
    longint unsigned page_end = (slot | 64'hFFF) + 1;
    int unsigned     first = (slot + longint'(run) > page_end) ? int'(page_end - slot) : run;
    if (issued == 0) begin
      if (addr != slot) return "does not start at the descriptor";
      if (16 * beats != first)
        return $sformatf("has %0d beats, the first burst of the run has %0d", beats, first / 16);
      return "";
    end
    if (issued != first || addr != slot + longint'(issued))
      return $sformatf("continues the run at %0d bytes, expected %010h", issued,
                       slot + longint'(first));
    if (16 * beats != run - issued)
      return $sformatf("has %0d beats, the rest of the run has %0d", beats, (run - issued) / 16);
    return "";
  endfunction

  function automatic bit crosses_4k(input longint unsigned addr, input int unsigned beats);
    return (addr >> 12) != ((addr + 16 * longint'(beats) - 1) >> 12);
  endfunction

  // The rule must catch a single burst across the boundary, a split that is
  // not needed, a second burst whose address did not carry, and a run that
  // ends after 144 bytes
  function automatic int unsigned fetch_rule_faults();
    int unsigned faults = 0;
    faults += (fetch_fault(64'h12_3456_7F80, 176, 0, 64'h12_3456_7F80, 11) == "");
    faults += !crosses_4k(64'h12_3456_7F80, 11);
    faults += (fetch_fault(64'h12_3456_7F80, 176, 0, 64'h12_3456_7F80, 8) != "");
    faults += (fetch_fault(64'h12_3456_7F80, 176, 128, 64'h12_3456_8000, 3) != "");
    faults += (fetch_fault(64'h12_3456_7F80, 176, 128, 64'h12_3456_8000, 1) == "");
    faults += (fetch_fault(64'h12_3456_7F80, 176, 128, 64'h12_3456_7000, 3) == "");
    faults += (fetch_fault(64'h12_FFFF_FF80, 176, 128, 64'h13_0000_0000, 3) != "");
    faults += (fetch_fault(64'h12_FFFF_FF80, 176, 128, 64'h12_0000_0000, 3) == "");
    faults += (fetch_fault(64'h12_3456_7E80, 176, 0, 64'h12_3456_7E80, 11) != "");
    faults += (fetch_fault(64'h12_3456_7E80, 176, 0, 64'h12_3456_7E80, 9) == "");
    faults += (fetch_fault(64'h12_3456_7E80, 176, 0, 64'h12_3456_7E80, 4) == "");
    faults += (fetch_fault(64'h12_3456_7F80, 96, 0, 64'h12_3456_7F80, 6) != "");
    faults += (fetch_fault(64'h12_3456_7F80, 96, 0, 64'h12_3456_7FC0, 6) == "");
    faults += crosses_4k(64'h12_3456_7F00, 16);
    return faults;
  endfunction

  // ===========================================================================
  // Fetch monitor
  // ===========================================================================

  bit              ring4k_on;
  longint unsigned ring4k_base;
  int unsigned     ring4k_slots;
  int unsigned     ring4k_desc;
  int unsigned     ring4k_runs;
  int unsigned     ring4k_issued;
  int unsigned     ring4k_splits;
  int unsigned     ring4k_faults;

  initial ring4k_on = 1'b0;

  // Every burst is checked against 4 KB. Every read of the ring, and the read
  // that follows the first burst of a split run wherever it goes, is checked
  // against the fetch rule for the next slot in ring order.
  always @(posedge clk) begin
    if (rst_n && ring4k_on) begin
      if (arvalid && arready) begin
        automatic longint unsigned addr = longint'(araddr);
        automatic int unsigned beats = int'(arlen) + 1;
        automatic int unsigned index = ring4k_runs % ring4k_slots;
        automatic longint unsigned slot = ring4k_base + longint'(ring4k_desc) * longint'(index);
        automatic int unsigned run = (ring4k_desc == 256) ? 176 : 96;
        if (crosses_4k(addr, beats))
          fail($sformatf("read burst at %010h of %0d beats crosses 4 KB", addr, beats));
        if (ring4k_issued != 0 ||
            (addr >= ring4k_base &&
             addr < ring4k_base + longint'(ring4k_desc) * longint'(ring4k_slots))) begin
          automatic string fault = fetch_fault(slot, run, ring4k_issued, addr, beats);
          if (fault != "") begin
            ring4k_faults++;
            if (ring4k_faults <= 4)
              fail($sformatf("fetch %0d of slot %0d at %010h: burst at %010h %s", ring4k_runs,
                             index, slot, addr, fault));
          end

          // A stray read of the ring leaves the next run to come
          if (fault == "" || ring4k_issued != 0 || addr == slot) begin
            if (ring4k_issued != 0) ring4k_splits++;
            ring4k_issued += 16 * beats;
            if (ring4k_issued >= run || fault != "") begin
              ring4k_issued = 0;
              ring4k_runs++;
            end
          end
        end
      end
      if (awvalid && awready && crosses_4k(longint'(awaddr), int'(awlen) + 1))
        fail($sformatf("write burst at %010h of %0d beats crosses 4 KB", awaddr, awlen + 1));
    end
  end

  // ===========================================================================
  // Ring run
  // ===========================================================================

  // The ring is filled as slots free up, so it can run more descriptors than
  // it holds and wrap. RING_BASE_LO is written with 0x70 (0x40 for 128-byte
  // slots) in bits 6:0, which must be ignored. A block that used them would
  // fetch a 256-byte slot from page offset 0xFF0, split after one beat, or a
  // 128-byte slot from 0xFC0, split after four.
  task automatic run_ring4k(input int phase);
    longint unsigned        base = longint'(eu_dpi_ring_base(phase));
    int                     size = eu_dpi_ring_size(phase);
    int                     count = eu_dpi_ring_count(phase);
    logic            [31:0] want = 32'(eu_dpi_knob($sformatf("desc_size%0d", phase)));
    logic            [ 6:0] stray;
    logic            [31:0] cons;
    logic            [31:0] status;
    int                     submitted = 0;
    int                     done = 0;
    int                     last = 0;
    int unsigned            faults;

    if (want == 32'd0) want = DescSizeSmall;
    stray  = (want == DescSizeLarge) ? 7'h70 : 7'h40;
    faults = fetch_rule_faults();
    if (faults != 0) fail($sformatf("fetch rule misses %0d of its probes", faults));

    // Ring registers
    apb_write(RegCtrl, 32'd0);
    if (want != desc_size_now) begin
      apb_write(RegDescSize, want);
      apb_expect(RegDescSize, want, "DESC_SIZE");
      desc_size_now = want;
    end
    apb_write(RegRingSize, 32'(size));
    apb_write(RegRingBaseLo, base[31:0] | {25'd0, stray});
    apb_write(RegRingBaseHi, {24'd0, base[39:32]});
    apb_expect(RegRingBaseLo, {base[31:7], 7'd0}, "RING_BASE_LO written with bits 6:0 set");
    apb_expect(RegRingBaseHi, {24'd0, base[39:32]}, "RING_BASE_HI");
    apb_expect(RegConsIdx, 32'd0, "CONS_IDX after RING_SIZE");
    apb_write(RegIrqEnable, IrqAll);
    ring4k_base   = base;
    ring4k_slots  = size;
    ring4k_desc   = want;
    ring4k_runs   = 0;
    ring4k_issued = 0;
    ring4k_splits = 0;
    ring4k_faults = 0;
    ring4k_on     = 1'b1;
    apb_write(RegCtrl, CtrlEnable);
    $display("phase %0d: ring of %0d %0d-byte slots at %010h, %0d descriptors", phase, size,
             want, base, count);

    // Producer index a few slots at a time, at most RING_SIZE - 1 pending
    while (done < count) begin
      // A fresh clock edge for the APB access (see run_steps)
      @(posedge clk);
      if (submitted < count && submitted - done < size - 1) begin
        submitted += $urandom_range(3, 1);
        if (submitted > done + size - 1) submitted = done + size - 1;
        if (submitted > count) submitted = count;
        apb_write(RegProdIdx, 32'(submitted % size));
      end
      repeat ($urandom_range(300, 40)) @(posedge clk);
      apb_read(RegConsIdx, cons);
      done += (int'(cons) - last + size) % size;
      last = int'(cons);
    end
    do begin
      repeat (64) @(posedge clk);
      apb_read(RegStatus, status);
    end while ((status & (StatusBusy | StatusPending)) != 0);
    ring4k_on = 1'b0;

    apb_expect(RegConsIdx, 32'(count % size), "CONS_IDX after the ring");
    apb_expect(RegProdIdx, 32'(count % size), "PROD_IDX after the ring");
    if (done != count) fail($sformatf("%0d descriptors completed, expected %0d", done, count));
    if (ring4k_faults > 4) fail($sformatf("%0d further fetch faults", ring4k_faults - 4));
    if (ring4k_runs != count || ring4k_issued != 0)
      fail($sformatf("%0d descriptor fetches and %0d bytes of an open one, expected %0d fetches",
                     ring4k_runs, ring4k_issued, count));
    if (longint'(ring4k_splits) != eu_dpi_knob($sformatf("ring4k_splits%0d", phase)))
      fail($sformatf("%0d fetches split at 4 KB, expected %0d", ring4k_splits,
                     eu_dpi_knob($sformatf("ring4k_splits%0d", phase))));
    $display("phase %0d: %0d fetches, %0d split at 4 KB, done at cycle %0d", phase, ring4k_runs,
             ring4k_splits, cycle);
  endtask
