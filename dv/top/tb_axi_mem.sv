// =============================================================================
// tb_axi_mem.sv : AXI4 subordinate memory model with protocol checks
// =============================================================================

module tb_axi_mem
  import tb_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Timing
    input int unsigned rd_lat_min_i,
    input int unsigned rd_lat_max_i,
    input int unsigned wr_lat_min_i,
    input int unsigned wr_lat_max_i,
    input int unsigned stall_pct_i,

    // Holds: no read address accepted, no write response given
    input logic hold_ar_i,
    input logic hold_b_i,

    // Holds: no write address accepted, no write data accepted
    input logic hold_aw_i,
    input logic hold_w_i,

    // Long write holds: each channel set in hold_mask_i (bit 0 AW, bit 1 W,
    // bit 2 B) alternates between held spans of hold_min_i to hold_max_i
    // cycles and open spans of open_min_i to open_max_i, on its own timer. A
    // clear mask leaves the channels as they were.
    input int unsigned hold_min_i,
    input int unsigned hold_max_i,
    input int unsigned open_min_i,
    input int unsigned open_max_i,
    input logic [2:0] hold_mask_i,

    // Read address
    input  logic [ 3:0] arid_i,
    input  logic [39:0] araddr_i,
    input  logic [ 7:0] arlen_i,
    input  logic [ 2:0] arsize_i,
    input  logic [ 1:0] arburst_i,
    input  logic        arlock_i,
    input  logic [ 3:0] arcache_i,
    input  logic [ 2:0] arprot_i,
    input  logic [ 3:0] arqos_i,
    input  logic [ 3:0] arregion_i,
    input  logic        arvalid_i,
    output logic        arready_o,

    // Read data
    output logic [  3:0] rid_o,
    output logic [127:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i,

    // Write address
    input  logic [ 3:0] awid_i,
    input  logic [39:0] awaddr_i,
    input  logic [ 7:0] awlen_i,
    input  logic [ 2:0] awsize_i,
    input  logic [ 1:0] awburst_i,
    input  logic        awlock_i,
    input  logic [ 3:0] awcache_i,
    input  logic [ 2:0] awprot_i,
    input  logic [ 3:0] awqos_i,
    input  logic [ 3:0] awregion_i,
    input  logic        awvalid_i,
    output logic        awready_o,

    // Write data
    input  logic [127:0] wdata_i,
    input  logic [ 15:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,

    // Write response
    output logic [3:0] bid_o,
    output logic [1:0] bresp_o,
    output logic       bvalid_o,
    input  logic       bready_i
);

  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned AcceptReads = 48;
  localparam int unsigned AcceptWrites = 48;
  localparam int unsigned WriteBuffer = 256;

  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    logic [39:0]     addr;
    int unsigned     beats;
    longint unsigned done;
  } resp_t;

  localparam int unsigned HoldAw = 0;
  localparam int unsigned HoldW = 1;
  localparam int unsigned HoldB = 2;
  localparam int unsigned HoldChannels = 3;

  // ===========================================================================
  // State
  // ===========================================================================

  burst_t                  rd_queue       [$];
  burst_t                  aw_queue       [$];
  wbeat_t                  w_queue        [$];
  resp_t                   b_queue        [$];
  int unsigned             r_beat;
  longint unsigned         cycle;

  int unsigned             errors;
  longint unsigned         rd_bursts;
  longint unsigned         wr_bursts;
  longint unsigned         w_beats;
  int unsigned             rd_outstanding;
  int unsigned             wr_outstanding;
  int unsigned             rd_peak;
  int unsigned             wr_peak;
  longint unsigned         rd_errors;
  longint unsigned         wr_errors;

  logic                    ar_hold_q;
  logic                    run_q;
  logic            [ 61:0] ar_prev_q;
  logic                    aw_hold_q;
  logic            [ 61:0] aw_prev_q;
  logic                    w_hold_q;
  logic            [144:0] w_prev_q;

  function automatic bit stall();
    return $urandom_range(99) < stall_pct_i;
  endfunction

  function automatic int unsigned latency(int unsigned lo, int unsigned hi);
    return (hi > lo) ? $urandom_range(hi, lo) : lo;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("ERROR: AXI %0t cycle %0d: %s", $time, cycle, what);
  endfunction

  // Long write holds and the longest waits of the write channels
  logic [2:0] span_held_q;
  int unsigned span_left_q[HoldChannels];
  longint unsigned hold_spans[HoldChannels];
  longint unsigned aw_wait;
  longint unsigned w_wait;
  longint unsigned aw_wait_max;
  longint unsigned w_wait_max;
  longint unsigned b_delay_max;

  // ===========================================================================
  // Manager request checks
  // ===========================================================================

  function automatic void check_request(string ch, logic [3:0] id, logic [39:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic lock, logic [3:0] cache, logic [2:0] prot,
                                        logic [3:0] qos, logic [3:0] region);
    logic [39:0] last_byte;
    last_byte = addr + {28'd0, len, 4'hF};
    if ($isunknown({id, addr, len, size, burst, lock, cache, prot, qos, region}))
      fail($sformatf("%s request has unknown bits", ch));
    if (id != 4'd0) fail($sformatf("%s id %0d, not 0", ch, id));
    if (burst != 2'b01) fail($sformatf("%s burst %0d, not INCR", ch, burst));
    if (size != 3'd4) fail($sformatf("%s size %0d, not 16 bytes", ch, size));
    if (len > 8'd15) fail($sformatf("%s len %0d over 15", ch, len));
    if (addr[3:0] != 4'd0) fail($sformatf("%s address %010h not 16-byte aligned", ch, addr));
    if (addr[39:12] != last_byte[39:12])
      fail($sformatf("%s burst at %010h len %0d crosses 4 KB", ch, addr, len));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000 || qos != 4'd0 || region != 4'd0)
      fail($sformatf(
           "%s attributes lock %0d cache %0h prot %0h qos %0h region %0h",
           ch,
           lock,
           cache,
           prot,
           qos,
           region
           ));
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Reset drops every transfer in flight, as the DUT reset does.
      rd_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_beat         <= 0;
      arready_o      <= 1'b0;
      rvalid_o       <= 1'b0;
      rlast_o        <= 1'b0;
      rresp_o        <= 2'b00;
      rdata_o        <= '0;
      rid_o          <= '0;
      awready_o      <= 1'b0;
      wready_o       <= 1'b0;
      bvalid_o       <= 1'b0;
      bresp_o        <= 2'b00;
      bid_o          <= '0;
      rd_outstanding <= 0;
      wr_outstanding <= 0;
      ar_hold_q      <= 1'b0;
      aw_hold_q      <= 1'b0;
      w_hold_q       <= 1'b0;
      run_q          <= 1'b0;
      span_held_q    <= '0;
      aw_wait        <= 0;
      w_wait         <= 0;
      for (int i = 0; i < HoldChannels; i++) span_left_q[i] <= 0;
    end else begin
      automatic int unsigned beat = r_beat;
      automatic int unsigned rd_count = rd_outstanding;
      automatic int unsigned wr_count = wr_outstanding;
      automatic bit          r_free = !rvalid_o;
      automatic bit          b_free = !bvalid_o;

      // Stability of stalled requests
      if (ar_hold_q && (!arvalid_i || ar_prev_q != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i}))
        fail("AR request changed or dropped while stalled");
      if (aw_hold_q && (!awvalid_i || aw_prev_q != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i}))
        fail("AW request changed or dropped while stalled");
      if (w_hold_q && (!wvalid_i || w_prev_q != {wdata_i, wstrb_i, wlast_i}))
        fail("W beat changed or dropped while stalled");
      ar_hold_q <= arvalid_i && !arready_o;
      ar_prev_q <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i};
      aw_hold_q <= awvalid_i && !awready_o;
      aw_prev_q <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i};
      w_hold_q  <= wvalid_i && !wready_o;
      w_prev_q  <= {wdata_i, wstrb_i, wlast_i};
      if ($isunknown({arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}))
        fail("AXI valid or ready output unknown");
      if (run_q && bready_i !== 1'b1) fail("bready low after the first cycle out of reset");
      run_q <= 1'b1;

      // Long write holds
      for (int i = 0; i < HoldChannels; i++) begin
        if (!hold_mask_i[i]) begin
          span_held_q[i] <= 1'b0;
          span_left_q[i] <= 0;
        end else if (span_left_q[i] > 1) begin
          span_left_q[i] <= span_left_q[i] - 1;
        end else begin
          span_held_q[i] <= !span_held_q[i];
          if (span_held_q[i]) span_left_q[i] <= latency(open_min_i, open_max_i);
          else span_left_q[i] <= latency(hold_min_i, hold_max_i);
          if (!span_held_q[i]) hold_spans[i] <= hold_spans[i] + 1;
        end
      end
      aw_wait <= (awvalid_i && !awready_o) ? aw_wait + 1 : 0;
      w_wait  <= (wvalid_i && !wready_o) ? w_wait + 1 : 0;
      if (awvalid_i && !awready_o && aw_wait + 1 > aw_wait_max) aw_wait_max <= aw_wait + 1;
      if (wvalid_i && !wready_o && w_wait + 1 > w_wait_max) w_wait_max <= w_wait + 1;

      // Read address
      if (arvalid_i && arready_o) begin
        automatic burst_t b;
        check_request("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i,
                      arprot_i, arqos_i, arregion_i);
        b.addr  = araddr_i;
        b.beats = int'(arlen_i) + 1;
        b.due   = cycle + longint'(latency(rd_lat_min_i, rd_lat_max_i));
        rd_queue.push_back(b);
        rd_count++;
        rd_bursts++;
        if (rd_count > MaxOutstanding) fail($sformatf("%0d reads outstanding", rd_count));
        if (rd_count > rd_peak) rd_peak <= rd_count;
      end
      arready_o <= (rd_queue.size() < AcceptReads) && !stall() && !hold_ar_i;

      // Read data, in order
      if (rvalid_o && rready_i) begin
        r_free = 1'b1;
        beat++;
        if (beat == rd_queue[0].beats) begin
          void'(rd_queue.pop_front());
          beat = 0;
          rd_count--;
        end
      end
      if (r_free) begin
        if (rd_queue.size() > 0 && rd_queue[0].due <= cycle && !stall()) begin
          automatic logic [ 39:0] addr = rd_queue[0].addr + 40'(16 * beat);
          automatic bit   [127:0] data;
          automatic int           resp;
          eu_dpi_mem_read(longint'(addr), data);
          resp = eu_dpi_err_read(longint'(addr));
          if (resp != 0) begin
            data = {4{32'hDEAD_BEEF}};
            rd_errors++;
          end
          rvalid_o <= 1'b1;
          rdata_o  <= data;
          rresp_o  <= resp[1:0];
          rlast_o  <= (beat + 1 == rd_queue[0].beats);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end
      r_beat         <= beat;
      rd_outstanding <= rd_count;

      // Write address and data, in either order
      if (awvalid_i && awready_o) begin
        automatic burst_t b;
        check_request("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i,
                      awprot_i, awqos_i, awregion_i);
        b.addr  = awaddr_i;
        b.beats = int'(awlen_i) + 1;
        b.due   = 0;
        aw_queue.push_back(b);
        wr_count++;
        wr_bursts++;
        if (wr_count > MaxOutstanding) fail($sformatf("%0d writes outstanding", wr_count));
        if (wr_count > wr_peak) wr_peak <= wr_count;
      end
      if (wvalid_i && wready_o) begin
        automatic wbeat_t w;
        if ($isunknown({wstrb_i, wlast_i})) fail("W strobes or last unknown");
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        w_queue.push_back(w);
        w_beats++;
      end
      awready_o <= (aw_queue.size() < AcceptWrites) && !stall() && !hold_aw_i &&
          !span_held_q[HoldAw];
      wready_o <= (w_queue.size() < WriteBuffer) && !stall() && !hold_w_i && !span_held_q[HoldW];

      // Commit a burst once its address and all its beats are in
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        automatic burst_t b = aw_queue.pop_front();
        automatic resp_t  r;
        automatic int     resp = eu_dpi_err_write(longint'(b.addr), int'(b.beats));
        automatic wbeat_t beats                                                    [$];
        for (int i = 0; i < int'(b.beats); i++) beats.push_back(w_queue.pop_front());
        for (int i = 0; i < int'(b.beats); i++) begin
          if (beats[i].last != (i == int'(b.beats) - 1))
            fail($sformatf(
                 "wlast %0d on beat %0d of %0d at %010h", beats[i].last, i, b.beats, b.addr));
          if (resp == 0)
            eu_dpi_mem_write(longint'(b.addr) + longint'(16 * i), beats[i].data,
                             int'(beats[i].strb));
        end
        if (resp != 0) wr_errors++;
        eu_dpi_burst(longint'(b.addr), int'(b.beats));
        r.due   = cycle + longint'(latency(wr_lat_min_i, wr_lat_max_i));
        r.resp  = resp[1:0];
        r.addr  = b.addr;
        r.beats = b.beats;
        r.done  = cycle;
        b_queue.push_back(r);
      end

      // Write response, in order
      if (bvalid_o && bready_i) begin
        b_free = 1'b1;
        if (cycle - b_queue[0].done > b_delay_max) b_delay_max <= cycle - b_queue[0].done;
        eu_case_acked(longint'(b_queue[0].addr), int'(b_queue[0].beats), int'(b_queue[0].resp));
        void'(b_queue.pop_front());
        wr_count--;
      end
      if (b_free) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && !stall() && !hold_b_i &&
            !span_held_q[HoldB]) begin
          bvalid_o <= 1'b1;
          bresp_o  <= b_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
      wr_outstanding <= wr_count;
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    cycle     = 0;
    errors    = 0;
    rd_bursts = 0;
    wr_bursts = 0;
    w_beats   = 0;
    rd_peak   = 0;
    wr_peak   = 0;
    rd_errors = 0;
    wr_errors = 0;
  end

  initial begin
    aw_wait_max = 0;
    w_wait_max  = 0;
    b_delay_max = 0;
    foreach (hold_spans[i]) hold_spans[i] = 0;
  end

  // ===========================================================================
  // End-of-test checks
  // ===========================================================================

  function automatic int unsigned quiet_errors();
    int unsigned n = 0;
    if (rd_queue.size() != 0) begin
      $display("ERROR: %0d read bursts never completed", rd_queue.size());
      n++;
    end
    if (aw_queue.size() != 0 || b_queue.size() != 0) begin
      $display("ERROR: %0d write bursts without data, %0d responses not taken", aw_queue.size(),
               b_queue.size());
      n++;
    end
    if (w_queue.size() != 0) begin
      $display("ERROR: %0d W beats with no write address", w_queue.size());
      n++;
    end
    return n;
  endfunction

endmodule
