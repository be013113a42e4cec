// =============================================================================
// eu_fft_dcw.sv : Doppler-cube writer
// =============================================================================

`include "eu_assert.svh"

module eu_fft_dcw
  import eu_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [FftLog2W-1:0] fft_log2_i,
    input logic [  RangeW-1:0] range_start_i,
    input logic [AxiAddrW-1:0] dc_base_i,
    input logic [ StrideW-1:0] dc_range_stride_i,
    input logic [ StrideW-1:0] dc_chan_stride_i,
    input logic                job_start_i,
    input logic                flush_i,

    // FFT output pairs
    input  logic      [HalfBinW-1:0] offer_k_i,
    output logic                     room_o,
    input  logic                     take_i,
    input  cplx_t                    x0_i,
    input  cplx_t                    x1_i,
    input  logic      [HalfBinW-1:0] k_i,
    input  line_tag_t                tag_i,

    // Doppler-cube write client
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output wr_cmd_t  cmd_o,
    output logic     beat_valid_o,
    input  logic     beat_ready_i,
    output wr_beat_t beat_o,
    input  logic     ack_valid_i,

    output logic busy_o
);

  // The buffer RAM holds two regions of RegionBeats beats, one for the bins
  // below D/2 and one for the bins from D/2. A half-line of D/8 beats is
  // written as one command, the lower half first.

  localparam int unsigned RegionBeats = MaxChirps / 2 / BeatElems;
  localparam int unsigned RegionW = $clog2(RegionBeats);
  localparam int unsigned CountW = RegionW + 1;
  localparam int unsigned BufferAddrW = RegionW + 1;
  localparam int unsigned LineSlots = 4;
  localparam int unsigned OutstandW = 7;
  localparam int unsigned ProductW = RangeW;
  localparam logic [3:0] ProductSteps = 4'(ProductW + 1);
  localparam logic [CountW-1:0] RegionFull = CountW'(RegionBeats);
  localparam logic [1:0] LastLane = 2'(BeatElems - 1);
  localparam int unsigned HalfByteW = FftLog2Max + 2;

  logic [ WrBeatsW-1:0] half_beats;
  logic [HalfByteW-1:0] half_bytes_q;

  assign half_beats = WrBeatsW'(1) << (fft_log2_i - 3);

  always_ff @(posedge clk_i) begin
    half_bytes_q <= HalfByteW'(2) << fft_log2_i;
  end

  // ===========================================================================
  // Line address
  // ===========================================================================

  // The base of the first line needs range_start * dc_range_stride, formed by
  // shift and add after job_start. Later lines step through the tile order.

  logic [ StrideW-1:0] range_stride_q;
  logic [ StrideW-1:0] chan_stride_q;
  logic [AxiAddrW-1:0] range_stride;
  logic [AxiAddrW-1:0] chan_stride;
  logic [AxiAddrW-1:0] product_q;
  logic [ProductW-1:0] product_bits_q;
  logic [         3:0] product_steps_q;
  logic                product_busy_q;
  logic                first_line_q;
  logic [AxiAddrW-1:0] row_addr_q;
  logic [AxiAddrW-1:0] chan_addr_q;
  logic [AxiAddrW-1:0] line_addr_q;
  logic [AxiAddrW-1:0] row_addr_d;
  logic [AxiAddrW-1:0] chan_addr_d;
  logic [AxiAddrW-1:0] line_addr_d;
  logic                line_start;

  // The strides are registered to keep the configuration ports off the
  // address adders. The configuration holds through a job.
  always_ff @(posedge clk_i) begin
    range_stride_q <= dc_range_stride_i;
    chan_stride_q  <= dc_chan_stride_i;
  end

  assign range_stride = AxiAddrW'(range_stride_q);
  assign chan_stride  = AxiAddrW'(chan_stride_q);
  assign line_start   = take_i && (k_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_busy_q  <= 1'b0;
      product_steps_q <= '0;
      first_line_q    <= 1'b0;
    end else if (job_start_i) begin
      product_busy_q  <= 1'b1;
      product_steps_q <= ProductSteps;
      first_line_q    <= 1'b1;
    end else begin
      if (product_busy_q) begin
        product_steps_q <= product_steps_q - 1'b1;
        product_busy_q  <= (product_steps_q != 4'd1);
      end
      if (line_start) begin
        first_line_q <= 1'b0;
      end
    end
  end

  // Shift and add over the range_start bits, then add the base
  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      product_q      <= '0;
      product_bits_q <= range_start_i;
    end else if (product_busy_q) begin
      if (product_steps_q == 4'd1) begin
        product_q <= product_q + dc_base_i;
      end else begin
        product_q <= (product_q << 1) + (product_bits_q[ProductW-1] ? range_stride : '0);
      end
      product_bits_q <= product_bits_q << 1;
    end
  end

  always_comb begin
    row_addr_d  = row_addr_q;
    chan_addr_d = chan_addr_q;
    line_addr_d = line_addr_q + range_stride;
    if (tag_i.slot == '0) begin
      if (tag_i.first_chan) begin
        row_addr_d  = first_line_q ? product_q : row_addr_q + (range_stride << TileBinW);
        chan_addr_d = row_addr_d;
      end else begin
        chan_addr_d = chan_addr_q + chan_stride;
      end
      line_addr_d = chan_addr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_start) begin
      row_addr_q  <= row_addr_d;
      chan_addr_q <= chan_addr_d;
      line_addr_q <= line_addr_d;
    end
  end

  // Lines with beats in the buffer
  logic                           lines_ready;
  logic                           lines_valid;
  logic [           AxiAddrW-1:0] lines_head;
  logic                           lines_pop;
  logic [$clog2(LineSlots+1)-1:0] lines_count;

  eu_fifo #(
      .Width(AxiAddrW),
      .Depth(LineSlots)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (line_start),
      .in_ready_o (lines_ready),
      .in_data_i  (line_addr_d),
      .out_valid_o(lines_valid),
      .out_ready_i(lines_pop),
      .out_data_o (lines_head),
      .count_o    (lines_count)
  );

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  // The lower beat is written in the cycle its last sample arrives, the upper
  // beat one cycle later from its assembly register, so the single write port
  // serves both.

  cplx_t                   lower_q         [BeatElems-1];
  cplx_t                   upper_q         [  BeatElems];
  logic                    upper_pending_q;
  logic                    lower_write;
  logic  [     CountW-1:0] count_q         [          2];
  logic  [    RegionW-1:0] write_ptr_q     [          2];
  logic  [   AxiDataW-1:0] write_data;
  logic  [BufferAddrW-1:0] write_addr;

  assign lower_write = take_i && (k_i[1:0] == LastLane);
  // The lower region is read ahead of the upper one, so it cannot fill first.
  assign room_o      = ((offer_k_i[1:0] != LastLane) || (count_q[1] < RegionFull)) &&
                       ((offer_k_i != '0) || lines_ready);

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      upper_q[k_i[1:0]] <= x1_i;
      if (k_i[1:0] != LastLane) begin
        lower_q[k_i[1:0]] <= x0_i;
      end
    end
  end

  assign write_data = lower_write ? {x0_i, lower_q[2], lower_q[1], lower_q[0]}
                                  : {upper_q[3], upper_q[2], upper_q[1], upper_q[0]};
  assign write_addr = lower_write ? {1'b0, write_ptr_q[0]} : {1'b1, write_ptr_q[1]};

  // ===========================================================================
  // Buffer read
  // ===========================================================================

  // Half-lines are read in send order, D/8 beats from one region and then D/8
  // from the other. The RAM output register holds the next beat, because the
  // RAM keeps its read word until the next read.

  logic                read_half_q;
  logic [WrBeatsW-1:0] read_beats_q;
  logic [ RegionW-1:0] read_ptr_q   [2];
  logic                read;
  logic [AxiDataW-1:0] read_data;
  logic                held_q;
  logic                beat_fire;

  assign beat_fire = beat_valid_o && beat_ready_i;
  assign read      = (count_q[read_half_q] != '0) && (!held_q || beat_fire) && !flush_i;

  eu_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(2 * RegionBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   ((lower_write || upper_pending_q) && !flush_i),
      .waddr_i(write_addr),
      .wdata_i(write_data),
      .re_i   (read),
      .raddr_i({read_half_q, read_ptr_q[read_half_q]}),
      .rdata_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_pending_q <= 1'b0;
      count_q         <= '{default: '0};
      write_ptr_q     <= '{default: '0};
      read_ptr_q      <= '{default: '0};
      read_half_q     <= 1'b0;
      read_beats_q    <= '0;
      held_q          <= 1'b0;
    end else if (flush_i) begin
      upper_pending_q <= 1'b0;
      count_q         <= '{default: '0};
      write_ptr_q     <= '{default: '0};
      read_ptr_q      <= '{default: '0};
      read_half_q     <= 1'b0;
      read_beats_q    <= '0;
      held_q          <= 1'b0;
    end else begin
      upper_pending_q <= lower_write;
      if (lower_write) begin
        write_ptr_q[0] <= write_ptr_q[0] + 1'b1;
      end
      if (upper_pending_q) begin
        write_ptr_q[1] <= write_ptr_q[1] + 1'b1;
      end

      for (int half = 0; half < 2; half++) begin
        count_q[half] <= count_q[half]
                       + CountW'((half == 0) ? lower_write : upper_pending_q)
                       - CountW'(read && (read_half_q == 1'(half)));
      end

      if (read) begin
        read_ptr_q[read_half_q] <= read_ptr_q[read_half_q] + 1'b1;
        if (read_beats_q == half_beats - 1'b1) begin
          read_beats_q <= '0;
          read_half_q  <= !read_half_q;
        end else begin
          read_beats_q <= read_beats_q + 1'b1;
        end
      end

      if (read) begin
        held_q <= 1'b1;
      end else if (beat_fire) begin
        held_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Commands and beats
  // ===========================================================================

  typedef enum logic [1:0] {
    SendLowerCmd,
    SendLowerBeats,
    SendUpperCmd,
    SendUpperBeats
  } send_state_e;

  send_state_e                 send_q;
  logic        [ WrBeatsW-1:0] send_beats_q;
  logic                        sending;
  logic                        cmd_fire;
  logic        [OutstandW-1:0] outstanding_q;

  assign sending = (send_q == SendLowerBeats) || (send_q == SendUpperBeats);
  assign cmd_valid_o = ((send_q == SendLowerCmd) && lines_valid) || (send_q == SendUpperCmd);
  assign cmd_fire = cmd_valid_o && cmd_ready_i;
  assign cmd_o.addr = (send_q == SendUpperCmd) ? lines_head + AxiAddrW'(half_bytes_q) : lines_head;
  assign cmd_o.beats = half_beats;
  assign beat_valid_o = sending && held_q;
  assign beat_o.data = read_data;
  assign beat_o.strb = '1;
  assign beat_o.last = (send_beats_q == half_beats - 1'b1);
  assign lines_pop = beat_fire && beat_o.last && (send_q == SendUpperBeats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q        <= SendLowerCmd;
      send_beats_q  <= '0;
      outstanding_q <= '0;
    end else if (flush_i) begin
      send_q        <= SendLowerCmd;
      send_beats_q  <= '0;
      outstanding_q <= '0;
    end else begin
      if (cmd_fire) begin
        send_q <= (send_q == SendLowerCmd) ? SendLowerBeats : SendUpperBeats;
      end
      if (beat_fire) begin
        if (beat_o.last) begin
          send_beats_q <= '0;
          send_q       <= (send_q == SendLowerBeats) ? SendUpperCmd : SendLowerCmd;
        end else begin
          send_beats_q <= send_beats_q + 1'b1;
        end
      end
      outstanding_q <= outstanding_q + OutstandW'(cmd_fire) - OutstandW'(ack_valid_i);
    end
  end

  assign busy_o = (count_q[0] != '0) || (count_q[1] != '0) || upper_pending_q || held_q ||
                  lines_valid || (send_q != SendLowerCmd) ||
                  (outstanding_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_tag;
  assign unused_tag = ^{tag_i.range_bin, tag_i.chan, tag_i.last_chan, tag_i.last_bin,
                        tag_i.last_job, lines_count};

  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT_STABLE_HS(beat_stable, beat_valid_o, beat_ready_i || flush_i, beat_o)
  `EU_ASSERT(take_has_room, take_i |-> room_o)
  `EU_ASSERT(line_slot_free, line_start |-> lines_ready)
  `EU_ASSERT(first_line_base_ready, line_start && first_line_q |-> !product_busy_q)
  `EU_ASSERT(one_write_per_cycle, !(lower_write && upper_pending_q))
  `EU_ASSERT(lower_behind_upper, count_q[0] <= count_q[1] + CountW'(upper_pending_q))
  `EU_ASSERT(upper_region_bounded, count_q[1] <= RegionFull)
  `EU_ASSERT(beat_in_order, beat_valid_o |-> send_beats_q < half_beats)
  `EU_ASSERT(ack_expected, ack_valid_i && !flush_i |-> outstanding_q != '0)
  `EU_ASSERT(outstanding_bounded, outstanding_q != '1)
  `EU_ASSERT(region_size_known, take_i |-> 32'(fft_log2_i) inside {[FftLog2Min : FftLog2Max]})

endmodule
