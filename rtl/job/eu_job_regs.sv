// =============================================================================
// eu_job_regs.sv : APB4 registers, ring indices and counters
// =============================================================================

`include "eu_assert.svh"

module eu_job_regs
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
  output logic                pready_o,
  output logic [ApbDataW-1:0] prdata_o,
  output logic                pslverr_o,
  output logic                irq_o,

  // Sequencer
  input  logic                busy_i,
  input  logic                flushing_i,
  output logic                enable_o,
  output logic                abort_o,
  output logic [AxiAddrW-1:0] ring_base_o,
  output logic [RingIdxW-1:0] cons_idx_o,
  output logic                desc_large_o,
  output logic                pending_o,
  input  logic                fetch_start_i,
  input  logic                advance_i,
  input  logic [ IrqBits-1:0] irq_set_i,

  // Error responses
  input logic     rd_err_valid_i,
  input axi_err_t rd_err_i,
  input logic     wr_err_valid_i,
  input axi_err_t wr_err_i,

  // Performance events
  input logic dop_start_i,
  input logic fft_in_fire_i,
  input logic dcfar_stall_i
);

  localparam int unsigned CountW = 32;
  localparam int unsigned RingAlignW = 7;
  localparam int unsigned RingMin = 2;
  localparam int unsigned ErrClientW = $bits(rd_err_i.client);

  // Register fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAbortBit = 1;
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusPendingBit = 1;
  localparam int unsigned StatusFlushingBit = 2;
  localparam int unsigned ErrInfoRespLsb = 0;
  localparam int unsigned ErrInfoSrcLsb = 4;
  localparam int unsigned ErrInfoValidBit = 8;

  // ===========================================================================
  // APB phases
  // ===========================================================================

  // pready comes from a reset flop, so it is low in reset and high from the
  // first edge after it. An access whose setup phase is in the first cycle
  // after reset therefore completes without a wait state.

  logic pready_q;
  logic setup;
  logic write_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign setup    = psel_i && !penable_i;
  assign write_en = psel_i && penable_i && pwrite_i && pready_q;

  // ===========================================================================
  // Register state
  // ===========================================================================

  logic                              enable_q;
  logic      [AxiAddrW-1:RingAlignW] ring_base_q;
  logic      [        RingSizeW-1:0] ring_size_q;
  logic      [         RingIdxW-1:0] prod_q;
  logic      [         RingIdxW-1:0] cons_q;
  logic                              desc_large_q;
  logic      [          IrqBits-1:0] irq_status_q;
  logic      [          IrqBits-1:0] irq_enable_q;
  logic                              irq_q;
  logic      [         AxiAddrW-1:0] err_addr_q;
  axi_resp_e                         err_resp_q;
  err_src_e                          err_src_q;
  logic                              err_valid_q;
  logic      [           CountW-1:0] job_count_q;
  logic      [           CountW-1:0] perf_samples_q;
  logic      [           CountW-1:0] perf_span_q;
  logic      [           CountW-1:0] perf_elapsed_q;
  logic                              perf_started_q;
  logic      [           CountW-1:0] perf_stall_q;
  logic      [           CountW-1:0] perf_job_q;

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic                              ring_locked;
  logic                              write_ctrl;
  logic                              write_base_lo;
  logic                              write_base_hi;
  logic                              write_size;
  logic                              write_prod;
  logic                              write_desc_size;
  logic                              write_irq_status;
  logic                              write_irq_enable;
  logic                              size_legal;
  logic                              prod_legal;

  assign ring_locked      = enable_q || busy_i;
  assign write_ctrl       = write_en && (paddr_i == RegCtrl);
  assign write_base_lo    = write_en && (paddr_i == RegRingBaseLo) && !ring_locked;
  assign write_base_hi    = write_en && (paddr_i == RegRingBaseHi) && !ring_locked;
  assign write_irq_status = write_en && (paddr_i == RegIrqStatus);
  assign write_irq_enable = write_en && (paddr_i == RegIrqEnable);

  // A ring size outside 2 to 4096 is not taken, so the indices always fit
  assign size_legal       = (pwdata_i >= ApbDataW'(RingMin)) && (pwdata_i <= ApbDataW'(RingMax));
  assign write_size       = write_en && (paddr_i == RegRingSize) && !ring_locked && size_legal;

  assign prod_legal       = (pwdata_i < ApbDataW'(ring_size_q));
  assign write_prod       = write_en && (paddr_i == RegProdIdx) && prod_legal;

  // Any value but the two descriptor sizes is ignored, and the indices are kept
  assign write_desc_size  = write_en && (paddr_i == RegDescSize) && !ring_locked
                         && ((pwdata_i == ApbDataW'(DescBytes))
                          || (pwdata_i == ApbDataW'(DescBytesLarge)));

  // ===========================================================================
  // Control and ring
  // ===========================================================================

  logic [RingSizeW-1:0] cons_next;

  assign cons_next = RingSizeW'(cons_q) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      ring_base_q  <= '0;
      ring_size_q  <= '0;
      prod_q       <= '0;
      cons_q       <= '0;
      desc_large_q <= 1'b0;
    end else begin
      if (write_ctrl) begin
        enable_q <= pwdata_i[CtrlEnableBit];
      end

      if (write_base_lo) begin
        ring_base_q[31:RingAlignW] <= pwdata_i[31:RingAlignW];
      end
      if (write_base_hi) begin
        ring_base_q[AxiAddrW-1:32] <= pwdata_i[AxiAddrW-33:0];
      end
      if (write_desc_size) begin
        desc_large_q <= (pwdata_i == ApbDataW'(DescBytesLarge));
      end

      if (write_size) begin
        ring_size_q <= pwdata_i[RingSizeW-1:0];
        prod_q      <= '0;
        cons_q      <= '0;
      end else begin
        if (write_prod) begin
          prod_q <= pwdata_i[RingIdxW-1:0];
        end
        if (advance_i) begin
          cons_q <= (cons_next == ring_size_q) ? '0 : cons_next[RingIdxW-1:0];
        end
      end
    end
  end

  assign enable_o     = enable_q;
  assign abort_o      = write_ctrl && pwdata_i[CtrlAbortBit];
  assign ring_base_o  = {ring_base_q, RingAlignW'(0)};
  assign cons_idx_o   = cons_q;
  assign desc_large_o = desc_large_q;
  assign pending_o    = (prod_q != cons_q);

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] irq_enable_d;

  // A cause raised in the cycle that software clears it stays set
  always_comb begin
    irq_set             = advance_i ? irq_set_i : '0;
    irq_set[IrqProdErr] = write_en && (paddr_i == RegProdIdx) && !prod_legal;

    irq_status_d        = irq_status_q;
    if (write_irq_status) begin
      irq_status_d = irq_status_q & ~pwdata_i[IrqBits-1:0];
    end
    irq_status_d = irq_status_d | irq_set;

    irq_enable_d = write_irq_enable ? pwdata_i[IrqBits-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Error registers
  // ===========================================================================

  // A read and a write error in one cycle are taken as read first, so the
  // registers end up holding the write error.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_addr_q  <= '0;
      err_resp_q  <= RESP_OKAY;
      err_src_q   <= ERR_SRC_FETCH;
      err_valid_q <= 1'b0;
    end else if (wr_err_valid_i) begin
      err_addr_q <= wr_err_i.addr;
      err_resp_q <= wr_err_i.resp;
      err_src_q   <= (wr_err_i.client == ErrClientW'(WrCpl)) ? ERR_SRC_COMPLETION
                                                            : ERR_SRC_DATA_WRITE;
      err_valid_q <= 1'b1;
    end else if (rd_err_valid_i) begin
      err_addr_q  <= rd_err_i.addr;
      err_resp_q  <= rd_err_i.resp;
      err_src_q   <= (rd_err_i.client == ErrClientW'(RdDesc)) ? ERR_SRC_FETCH : ERR_SRC_DATA_READ;
      err_valid_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Job and performance counters
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_count_q    <= '0;
      perf_job_q     <= '0;
      perf_samples_q <= '0;
      perf_span_q    <= '0;
      perf_elapsed_q <= '0;
      perf_started_q <= 1'b0;
      perf_stall_q   <= '0;
    end else begin
      if (advance_i) begin
        job_count_q <= job_count_q + 1'b1;
      end

      if (fetch_start_i) begin
        perf_job_q <= '0;
      end else if (busy_i) begin
        perf_job_q <= perf_job_q + 1'b1;
      end

      // Span and elapsed count run from the first accepted sample
      if (dop_start_i) begin
        perf_samples_q <= '0;
        perf_span_q    <= '0;
        perf_elapsed_q <= '0;
        perf_started_q <= 1'b0;
        perf_stall_q   <= '0;
      end else begin
        if (fft_in_fire_i) begin
          perf_samples_q <= perf_samples_q + CountW'(2);
          perf_span_q    <= perf_elapsed_q + 1'b1;
          perf_started_q <= 1'b1;
        end
        if ((perf_started_q || fft_in_fire_i) && busy_i) begin
          perf_elapsed_q <= perf_elapsed_q + 1'b1;
        end
        if (dcfar_stall_i) begin
          perf_stall_q <= perf_stall_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // Read data and the error flag are registered in the setup phase and
  // presented in the access phase. They read 0 outside an access.

  logic [ ApbDataW-1:0] read_data;
  logic                 mapped;
  logic [DescSizeW-1:0] desc_size;

  assign desc_size = desc_large_q ? DescSizeW'(DescBytesLarge) : DescSizeW'(DescBytes);
  logic [ApbDataW-1:0] prdata_q;
  logic                pslverr_q;

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    unique case (paddr_i)
      RegId:         read_data = IdValue;
      RegVersion:    read_data = VersionValue;
      RegCtrl:       read_data[CtrlEnableBit] = enable_q;
      RegStatus: begin
        read_data[StatusBusyBit]     = busy_i;
        read_data[StatusPendingBit]  = prod_q != cons_q;
        read_data[StatusFlushingBit] = flushing_i;
      end
      RegRingBaseLo: read_data[31:RingAlignW] = ring_base_q[31:RingAlignW];
      RegRingBaseHi: read_data[AxiAddrW-33:0] = ring_base_q[AxiAddrW-1:32];
      RegRingSize:   read_data[RingSizeW-1:0] = ring_size_q;
      RegProdIdx:    read_data[RingIdxW-1:0] = prod_q;
      RegConsIdx:    read_data[RingIdxW-1:0] = cons_q;
      RegIrqStatus:  read_data[IrqBits-1:0] = irq_status_q;
      RegIrqEnable:  read_data[IrqBits-1:0] = irq_enable_q;
      RegErrAddrLo:  read_data = err_addr_q[31:0];
      RegErrAddrHi:  read_data[AxiAddrW-33:0] = err_addr_q[AxiAddrW-1:32];
      RegErrInfo: begin
        read_data[ErrInfoRespLsb+:2] = err_resp_q;
        read_data[ErrInfoSrcLsb+:3]  = err_src_q;
        read_data[ErrInfoValidBit]   = err_valid_q;
      end
      RegJobCount:   read_data = job_count_q;
      RegDescSize:   read_data[DescSizeW-1:0] = desc_size;
      RegPerfSamp:   read_data = perf_samples_q;
      RegPerfSpan:   read_data = perf_span_q;
      RegPerfStall:  read_data = perf_stall_q;
      RegPerfJob:    read_data = perf_job_q;
      default:       mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= (setup && !pwrite_i) ? read_data : '0;
      pslverr_q <= setup && !mapped;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // PROD_IDX moved by software since the last fetch started
  logic prod_moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_moved_q <= 1'b0;
    end else if (write_prod || write_size) begin
      prod_moved_q <= 1'b1;
    end else if (fetch_start_i) begin
      prod_moved_q <= 1'b0;
    end
  end
`endif

  `EU_ASSERT(a_apb_setup_first, (psel_i && penable_i) |-> $past(psel_i))
  `EU_ASSERT(a_apb_addr_stable, (psel_i && penable_i) |-> $stable(paddr_i))
  `EU_ASSERT(a_fetch_only_pending, fetch_start_i |-> (enable_q && prod_q != cons_q && !busy_i))
  `EU_ASSERT(a_cons_not_past_prod, advance_i |-> (prod_moved_q || prod_q != cons_q))
  `EU_ASSERT(a_advance_while_busy, advance_i |-> busy_i)
  `EU_ASSERT(a_cons_in_ring, (ring_size_q == '0) || (RingSizeW'(cons_q) < ring_size_q))
  `EU_ASSERT(a_prod_in_ring, (ring_size_q == '0) || (RingSizeW'(prod_q) < ring_size_q))
  `EU_ASSERT(a_ring_stable_busy, busy_i |=> $stable(ring_base_q) && $stable(ring_size_q))
  `EU_ASSERT(a_desc_size_stable, (busy_i || enable_q) |=> $stable(desc_large_q))
  `EU_ASSERT(a_slverr_in_access, pslverr_o |-> (psel_i && penable_i))
  `EU_ASSERT_KNOWN(a_irq_known, irq_o)
  `EU_ASSERT_KNOWN(a_pready_known, pready_o)

endmodule
