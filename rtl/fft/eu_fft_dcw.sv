// =============================================================================
// eu_fft_dcw.sv : Doppler-cube writer
// =============================================================================

`include "eu_assert.svh"

module eu_fft_dcw
  import eu_pkg::*;
  import eu_bfp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [FftLog2W-1:0] fft_log2_i,
    input logic [  RangeW-1:0] range_start_i,
    input logic [AxiAddrW-1:0] dc_base_i,
    input logic [ StrideW-1:0] dc_range_stride_i,
    input logic [ StrideW-1:0] dc_chan_stride_i,
    input logic                dc_bfp_i,
    input logic                job_start_i,
    input logic                flush_i,

    // FFT output pairs
    input  logic      [HalfBinW-1:0] next_k_i,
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

    output logic busy_o,
    output logic busy_next_o
);

  // The buffer RAM holds two regions of RegionBeats beats, one for the bins
  // below D/2 and one for the bins from D/2. A half-line of D/8 beats, or D/16
  // with DC_BFP, is written as one command, the lower half first.

  localparam int unsigned RegionBeats = MaxChirps / 2 / BeatElems;
  localparam int unsigned RegionW = $clog2(RegionBeats);
  localparam int unsigned CountW = RegionW + 1;
  localparam int unsigned BufferAddrW = RegionW + 1;
  localparam int unsigned LineSlots = 4;
  localparam int unsigned LinesCountW = $clog2(LineSlots + 1);
  localparam logic [LinesCountW-1:0] LinesFull = LinesCountW'(LineSlots);
  localparam int unsigned OutstandW = 7;
  localparam int unsigned ProductW = RangeW;
  localparam logic [3:0] ProductSteps = 4'(ProductW + 1);
  localparam logic [CountW-1:0] RegionFull = CountW'(RegionBeats);
  localparam logic [1:0] LastLane = 2'(BeatElems - 1);
  localparam int unsigned HalfByteW = FftLog2Max + 2;
  localparam int unsigned ElemW = AxiDataW / BeatElems;

  logic [ WrBeatsW-1:0] half_beats;
  logic [ WrBeatsW-1:0] half_beats_q;
  logic [HalfByteW-1:0] half_bytes_q;

  assign half_beats = WrBeatsW'(1) << (fft_log2_i - FftLog2W'(3) - FftLog2W'(dc_bfp_i));

  always_ff @(posedge clk_i) begin
    half_beats_q <= half_beats;
    half_bytes_q <= HalfByteW'(dc_bfp_i ? 1 : 2) << fft_log2_i;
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

  // Lines whose upper command is not loaded yet
  logic                   lines_ready;
  logic                   lines_valid;
  logic [   AxiAddrW-1:0] lines_head;
  logic                   lines_pop;
  logic [LinesCountW-1:0] lines_count;
  logic [LinesCountW-1:0] lines_count_d;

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

  always_comb begin
    lines_count_d = lines_count + LinesCountW'(line_start) - LinesCountW'(lines_pop);
    if (flush_i) begin
      lines_count_d = '0;
    end
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  // The lower beat is written in the cycle its last element arrives, the
  // upper beat one cycle later, so the single write port serves both. An
  // element is a sample, or with DC_BFP a block word of an even and an odd bin.

  logic                   elem_valid;
  logic [            1:0] elem_lane;
  logic [      ElemW-1:0] elem0;
  logic [      ElemW-1:0] elem1;
  logic [      ElemW-1:0] lower_q         [BeatElems-1];
  logic [      ElemW-1:0] upper_q         [  BeatElems];
  logic                   upper_last_take;
  logic                   upper_pending_q;
  logic                   lower_write;
  logic [     CountW-1:0] count_q         [          2];
  logic [     CountW-1:0] count_d         [          2];
  logic [    RegionW-1:0] write_ptr_q     [          2];
  logic [   AxiDataW-1:0] write_data;
  logic [BufferAddrW-1:0] write_addr;
  logic                   room_q;

  // The lower region is read ahead of the upper one, so it cannot fill first.
  function automatic logic room_for(input logic [HalfBinW-1:0] k, input logic bfp,
                                    input logic [CountW-1:0] upper_count, input logic line_free);
    logic beat_end;
    beat_end = (k[1:0] == LastLane) && (!bfp || k[2]);
    return (!beat_end || (upper_count < RegionFull)) && ((k != '0) || line_free);
  endfunction

  // Room is decided a cycle ahead for the next pair, so room_o is a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else begin
      room_q <= room_for(next_k_i, dc_bfp_i, count_d[1], lines_count_d != LinesFull);
    end
  end

  assign room_o = room_q;

  // ===========================================================================
  // Block words
  // ===========================================================================

  // One encoder serves both halves. The lower word is formed with its odd bin
  // and the upper word in the cycle after, which never holds an odd bin. The
  // upper odd bin waits in the last upper lane, whose own word goes straight
  // to the write port.

  cplx_t           even_q       [2];
  logic            upper_word_q;
  logic      [1:0] upper_lane_q;
  cplx_t           pair_even;
  cplx_t           pair_odd;
  bfp_word_t       word;
  logic            lower_word;

  assign lower_word = take_i && dc_bfp_i && k_i[0];
  assign pair_even  = upper_word_q ? even_q[1] : even_q[0];
  assign pair_odd   = upper_word_q ? cplx_t'(upper_q[LastLane]) : x0_i;
  assign word       = bfp_encode(pair_even, pair_odd);

  always_ff @(posedge clk_i) begin
    if (take_i && !k_i[0]) begin
      even_q[0] <= x0_i;
      even_q[1] <= x1_i;
    end
    if (lower_word) begin
      upper_lane_q <= k_i[2:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_word_q <= 1'b0;
    end else begin
      upper_word_q <= lower_word && !flush_i;
    end
  end

  // ===========================================================================
  // Lane registers
  // ===========================================================================

  assign elem_valid      = dc_bfp_i ? lower_word : take_i;
  assign elem_lane       = dc_bfp_i ? k_i[2:1] : k_i[1:0];
  assign elem0           = dc_bfp_i ? word : x0_i;
  assign elem1           = dc_bfp_i ? word : x1_i;
  assign lower_write     = elem_valid && (elem_lane == LastLane);
  assign upper_last_take = take_i && (dc_bfp_i ? k_i[0] : (k_i[1:0] == LastLane));

  always_ff @(posedge clk_i) begin
    if (elem_valid && (elem_lane != LastLane)) begin
      lower_q[elem_lane] <= elem0;
    end
    for (int lane = 0; lane < BeatElems - 1; lane++) begin
      if (dc_bfp_i ? (upper_word_q && upper_lane_q == 2'(lane))
                   : (take_i && k_i[1:0] == 2'(lane))) begin
        upper_q[lane] <= elem1;
      end
    end
    if (upper_last_take) begin
      upper_q[LastLane] <= x1_i;
    end
  end

  assign write_data = lower_write ? {elem0, lower_q[2], lower_q[1], lower_q[0]}
                                  : {dc_bfp_i ? word : upper_q[3], upper_q[2], upper_q[1], upper_q[0]};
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
  logic                held_d;
  logic                held_last_q;
  logic                beat_valid_q;
  logic                beat_fire;

  assign beat_fire = beat_valid_q && beat_ready_i;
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

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      count_d[half] = count_q[half]
                    + CountW'((half == 0) ? lower_write : upper_pending_q)
                    - CountW'(read && (read_half_q == 1'(half)));
    end
    held_d = read || (held_q && !beat_fire);
    if (flush_i) begin
      count_d = '{default: '0};
      held_d  = 1'b0;
    end
  end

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
      count_q         <= count_d;
      held_q          <= held_d;
      if (lower_write) begin
        write_ptr_q[0] <= write_ptr_q[0] + 1'b1;
      end
      if (upper_pending_q) begin
        write_ptr_q[1] <= write_ptr_q[1] + 1'b1;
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
    end
  end

  // The last flag of a half travels with its beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_last_q <= 1'b0;
    end else if (read) begin
      held_last_q <= (read_beats_q == half_beats - 1'b1);
    end
  end

  // ===========================================================================
  // Commands and beats
  // ===========================================================================

  // The command and beat outputs come from flops. A command is loaded when
  // the beats of the one before have all been sent, so a command never waits
  // on eu_wr behind beats it does not own. A line leaves u_lines with its
  // upper command.

  logic                 cmd_valid_q;
  logic                 cmd_valid_d;
  logic [ AxiAddrW-1:0] cmd_addr_q;
  logic                 upper_next_q;
  logic                 upper_next_d;
  logic                 open_q;
  logic                 open_d;
  logic                 cmd_load;
  logic                 cmd_fire;
  logic                 half_sent;
  logic [OutstandW-1:0] outstanding_q;
  logic [OutstandW-1:0] outstanding_d;

  assign cmd_fire  = cmd_valid_q && cmd_ready_i;
  assign half_sent = beat_fire && held_last_q;
  assign cmd_load  = lines_valid && (!open_q || half_sent) && !flush_i;
  assign lines_pop = cmd_load && upper_next_q;

  always_comb begin
    cmd_valid_d   = cmd_load || (cmd_valid_q && !cmd_fire);
    open_d        = cmd_load || (open_q && !half_sent);
    upper_next_d  = cmd_load ? !upper_next_q : upper_next_q;
    outstanding_d = outstanding_q + OutstandW'(cmd_fire) - OutstandW'(ack_valid_i);
    if (flush_i) begin
      cmd_valid_d   = 1'b0;
      open_d        = 1'b0;
      upper_next_d  = 1'b0;
      outstanding_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q   <= 1'b0;
      open_q        <= 1'b0;
      upper_next_q  <= 1'b0;
      outstanding_q <= '0;
      beat_valid_q  <= 1'b0;
    end else begin
      cmd_valid_q   <= cmd_valid_d;
      open_q        <= open_d;
      upper_next_q  <= upper_next_d;
      outstanding_q <= outstanding_d;
      beat_valid_q  <= held_d && open_d && !cmd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) begin
      cmd_addr_q <= upper_next_q ? lines_head + AxiAddrW'(half_bytes_q) : lines_head;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o.addr = cmd_addr_q;
  assign cmd_o.beats = half_beats_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o.data = read_data;
  assign beat_o.strb = '1;
  assign beat_o.last = held_last_q;

  // ===========================================================================
  // Busy
  // ===========================================================================

  // busy_next_o is busy_o of the next cycle, for the registered busy of eu_fft
  assign busy_o = (count_q[0] != '0) || (count_q[1] != '0) || upper_pending_q || held_q ||
                  lines_valid || cmd_valid_q || upper_next_q || open_q || (outstanding_q != '0);

  assign busy_next_o = (count_d[0] != '0) || (count_d[1] != '0) || (lower_write && !flush_i) ||
                       held_d || (lines_count_d != '0) || cmd_valid_d || upper_next_d || open_d ||
                       (outstanding_d != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_tag;
  assign unused_tag = ^{tag_i.range_bin, tag_i.chan, tag_i.last_chan, tag_i.last_bin,
                        tag_i.last_job};

  // read only by the assertions below
  logic unused_checked;
  assign unused_checked = lines_ready;

  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT_STABLE_HS(beat_stable, beat_valid_o, beat_ready_i || flush_i, beat_o)
  `EU_ASSERT(take_has_room, take_i |-> room_o)
  `EU_ASSERT(room_exact, room_o == room_for(k_i, dc_bfp_i, count_q[1], lines_ready))
  `EU_ASSERT(line_slot_free, line_start |-> lines_ready)
  `EU_ASSERT(first_line_base_ready, line_start && first_line_q |-> !product_busy_q)
  `EU_ASSERT(one_write_per_cycle, !(lower_write && upper_pending_q))
  `EU_ASSERT(lower_behind_upper, count_q[0] <= count_q[1] + CountW'(upper_pending_q))
  `EU_ASSERT(upper_region_bounded, count_q[1] <= RegionFull)
  `EU_ASSERT(command_open, cmd_valid_o |-> open_q)
  `EU_ASSERT(beat_after_command, beat_valid_o == (held_q && open_q && !cmd_valid_q))
  `EU_ASSERT(half_sent_fired, half_sent |-> !cmd_valid_q)
  `EU_ASSERT(ack_expected, ack_valid_i && !flush_i |-> outstanding_q != '0)
  `EU_ASSERT(outstanding_bounded, outstanding_q != '1)
  `EU_ASSERT(busy_next_exact, $past(rst_ni) |-> busy_o == $past(busy_next_o))
  `EU_ASSERT(upper_word_alone, upper_word_q |-> !lower_word)
  `EU_ASSERT(upper_word_with_write, upper_pending_q && dc_bfp_i |-> upper_word_q)
  `EU_ASSERT(expo_in_range, (lower_word || upper_word_q) |-> word.expo <= BfpExpW'(BfpExpMax))
  `EU_ASSERT_KNOWN(word_known, (lower_word || upper_word_q) ? word : '0)
  `EU_ASSERT(region_size_known, take_i |-> 32'(fft_log2_i) inside {[FftLog2Min : FftLog2Max]})

endmodule
