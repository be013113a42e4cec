// =============================================================================
// eu_dar_cmd.sv : fold hypotheses and cell read commands
// =============================================================================

`include "eu_assert.svh"

module eu_dar_cmd
  import eu_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     flush_i,
    input  cfg_t     cfg_i,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  dar_req_t req_i,
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output dar_cmd_t cmd_o,
    output logic     busy_o
);

  // Only bits 22:0 of u*rho + 2^13 reach a bin of A, because the bin is the
  // field above the 14 fraction bits and D_A is at most 512. The walk is
  // therefore done modulo 2^23.
  localparam int unsigned PosW = DarRatioQ + DopplerW;
  localparam int unsigned BeatAddrW = AxiAddrW - 4;
  localparam int unsigned StrideBeatW = StrideW - 4;
  localparam int unsigned StepW = 4;
  localparam int unsigned CellsW = 2;
  localparam logic [StepW-1:0] LastStep = StepW'(DopplerW - 1);
  localparam logic [CellsW-1:0] HypCells = CellsW'(DarCells);

  // The product k*rho is formed MSB first over the nine bits of k, which
  // doubles the start value nine times, so 16 ends as the rounding half 2^13.
  localparam logic [PosW-1:0] RoundStart = PosW'(1 << (DarRatioQ - 1 - DopplerW));

  // ===========================================================================
  // Job constants
  // ===========================================================================

  logic        [   DopplerW-1:0] bin_mask;
  logic        [       PosW-1:0] ratio;
  logic        [       PosW-1:0] fold_step;
  logic        [      StepW-1:0] sign_step;
  logic signed [   DarFoldW-1:0] fold_end;
  logic        [StrideBeatW-1:0] stride_beats;
  logic        [  BeatAddrW-1:0] base_beat;

  assign bin_mask     = ~(DopplerW'('1) << cfg_i.dar_log2d);
  assign ratio        = PosW'(cfg_i.dar_ratio);
  assign fold_step    = ratio << cfg_i.fft_log2;
  assign sign_step    = StepW'(cfg_i.fft_log2) - 1'b1;
  assign fold_end     = DarFoldW'(0) - (DarFoldW'(1) << (cfg_i.dar_folds - 1'b1));
  assign stride_beats = cfg_i.dar_row_stride[StrideW-1:4];
  assign base_beat    = cfg_i.dar_pm_base[AxiAddrW-1:4];

  function automatic logic signed [DarFoldW-1:0] next_fold(logic signed [DarFoldW-1:0] fold);
    return fold[DarFoldW-1] ? -fold : ~fold;
  endfunction

  // ===========================================================================
  // Hypothesis walk
  // ===========================================================================

  // Setup forms q0 = k_s*rho + 2^13 with bit L-1 of k weighted negative,
  // which is k_s for a k below D_B. Hypothesis n is then q0 + n*rho*D_B,
  // walked outwards from q0 by one add of rho*D_B per hypothesis. The next
  // record is loaded, with its first product step, as the last hypothesis is
  // taken, so the walk keeps up with the row offset at nine cycles a
  // hypothesis.

  typedef enum logic [1:0] {
    WalkIdle,
    WalkSetup,
    WalkHyp
  } walk_e;

  walk_e                      walk_q;
  logic        [   StepW-1:0] walk_step_q;
  logic        [DopplerW-1:0] doppler_q;
  logic        [  RangeW-1:0] range_q;
  logic        [    PosW-1:0] neg_q;
  logic        [    PosW-1:0] pos_q;
  logic signed [DarFoldW-1:0] fold_q;

  logic                       load;
  logic                       load_slot;
  logic                       setup;
  logic                       subtract;
  logic        [    PosW-1:0] walk_a;
  logic        [    PosW-1:0] walk_b;
  logic        [    PosW-1:0] walk_sum;
  logic                       hyp_valid;
  logic                       hyp_take;
  logic                       hyp_last;
  logic        [    PosW-1:0] hyp_pos;
  logic        [DopplerW-1:0] hyp_bin;

  assign req_ready_o = ((walk_q == WalkIdle) || (hyp_take && hyp_last)) && !flush_i;
  assign load        = req_valid_i && req_ready_o;
  assign setup       = (walk_q == WalkSetup);

  // The adder is free for a load while idle and at the last hypothesis. Its
  // operands follow the state alone, so the command handshake only enables
  // the write.
  assign load_slot   = (walk_q == WalkIdle) || (hyp_valid && hyp_last);

  always_comb begin
    if (load_slot) begin
      walk_a   = RoundStart << 1;
      walk_b   = req_i.doppler[DopplerW-1] ? ratio : '0;
      subtract = (sign_step == LastStep);
    end else if (setup) begin
      walk_a   = {neg_q[PosW-2:0], 1'b0};
      walk_b   = doppler_q[walk_step_q] ? ratio : '0;
      subtract = (walk_step_q == sign_step);
    end else begin
      walk_a   = fold_q[DarFoldW-1] ? pos_q : neg_q;
      walk_b   = fold_step;
      subtract = !fold_q[DarFoldW-1];
    end
  end

  assign walk_sum  = walk_a + (walk_b ^ {PosW{subtract}}) + PosW'(subtract);

  assign hyp_valid = (walk_q == WalkHyp);
  assign hyp_last  = (fold_q == fold_end);
  assign hyp_pos   = fold_q[DarFoldW-1] ? neg_q : pos_q;
  assign hyp_bin   = hyp_pos[PosW-1:DarRatioQ] & bin_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= WalkIdle;
      walk_step_q <= '0;
      fold_q      <= '0;
    end else if (flush_i) begin
      walk_q      <= WalkIdle;
      walk_step_q <= '0;
      fold_q      <= '0;
    end else begin
      unique case (walk_q)
        WalkIdle: begin
          if (load) begin
            walk_q      <= WalkSetup;
            walk_step_q <= LastStep - 1'b1;
          end
        end
        WalkSetup: begin
          if (walk_step_q == '0) begin
            walk_q <= WalkHyp;
            fold_q <= '0;
          end else begin
            walk_step_q <= walk_step_q - 1'b1;
          end
        end
        WalkHyp: begin
          if (load) begin
            walk_q      <= WalkSetup;
            walk_step_q <= LastStep - 1'b1;
          end else if (hyp_take) begin
            fold_q <= next_fold(fold_q);
            if (hyp_last) begin
              walk_q <= WalkIdle;
            end
          end
        end
        default: walk_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      doppler_q <= req_i.doppler;
      range_q   <= req_i.range_bin;
      neg_q     <= walk_sum;
    end else if (setup) begin
      neg_q <= walk_sum;
      if (walk_step_q == '0) begin
        pos_q <= walk_sum;
      end
    end else if (hyp_take && !hyp_last) begin
      if (fold_q[DarFoldW-1]) begin
        pos_q <= walk_sum;
      end else begin
        neg_q <= walk_sum;
      end
    end
  end

  // ===========================================================================
  // Cells of a hypothesis
  // ===========================================================================

  // Bins a-1, a and a+1 are read as one gather of three cells, or as two
  // where they wrap past D_A-1: the cells before the wrap, then from bin 0.

  logic [DopplerW-1:0] first_bin;
  logic                wrap_low;
  logic                wrap_high;
  logic [  CellsW-1:0] first_cells;

  assign first_bin   = (hyp_bin - 1'b1) & bin_mask;
  assign wrap_low    = (hyp_bin == '0);
  assign wrap_high   = (hyp_bin == bin_mask);
  assign first_cells = wrap_low ? CellsW'(1) : wrap_high ? CellsW'(2) : HypCells;

  // ===========================================================================
  // Row offset
  // ===========================================================================

  // bin*DAR_ROW_STRIDE by shift and add, MSB first, one bin bit a cycle: the
  // first bit as the hypothesis is taken, the other eight after it. Strides
  // and bases are multiples of 16, so the sum is kept in beats.

  typedef enum logic [1:0] {
    EngIdle,
    EngMul,
    EngReady
  } eng_e;

  eng_e                 eng_q;
  logic [    StepW-1:0] eng_step_q;
  logic [ DopplerW-1:0] bin_q;
  logic [BeatAddrW-1:0] offset_q;
  logic [   RangeW-1:0] eng_range_q;
  logic [   CellsW-1:0] cells_q;
  logic                 split_q;
  logic                 eng_last_q;
  logic                 second_q;

  logic                 cmd_valid_q;
  logic                 cmd_free;
  logic                 load_first;
  logic                 load_second;
  logic                 eng_free;
  logic                 mul_bit;
  logic [BeatAddrW-1:0] mul_a;
  logic [BeatAddrW-1:0] mul_sum;

  assign cmd_free    = !cmd_valid_q || cmd_ready_i;
  assign load_first  = (eng_q == EngReady) && cmd_free && !flush_i;
  assign load_second = second_q && cmd_free && !flush_i;
  assign eng_free    = ((eng_q == EngIdle) && !second_q) || load_second || (load_first && !split_q);
  assign hyp_take    = hyp_valid && eng_free && !flush_i;

  assign mul_a       = (eng_q == EngMul) ? {offset_q[BeatAddrW-2:0], 1'b0} : '0;
  assign mul_bit     = (eng_q == EngMul) ? bin_q[DopplerW-1] : first_bin[DopplerW-1];
  assign mul_sum     = mul_a + (mul_bit ? BeatAddrW'(stride_beats) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_q      <= EngIdle;
      eng_step_q <= '0;
      second_q   <= 1'b0;
    end else if (flush_i) begin
      eng_q      <= EngIdle;
      eng_step_q <= '0;
      second_q   <= 1'b0;
    end else begin
      if (hyp_take) begin
        eng_q      <= EngMul;
        eng_step_q <= LastStep - 1'b1;
      end else if (eng_q == EngMul) begin
        if (eng_step_q == '0) begin
          eng_q <= EngReady;
        end else begin
          eng_step_q <= eng_step_q - 1'b1;
        end
      end else if (load_first) begin
        eng_q <= EngIdle;
      end

      if (load_first) begin
        second_q <= split_q;
      end else if (load_second) begin
        second_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hyp_take) begin
      bin_q       <= first_bin << 1;
      offset_q    <= mul_sum;
      eng_range_q <= range_q;
      cells_q     <= first_cells;
      split_q     <= wrap_low || wrap_high;
      eng_last_q  <= hyp_last;
    end else if (eng_q == EngMul) begin
      bin_q    <= bin_q << 1;
      offset_q <= mul_sum;
    end
  end

  // ===========================================================================
  // Command register
  // ===========================================================================

  logic [BeatAddrW-1:0] addr_sum;
  logic [ AxiAddrW-1:0] cmd_addr_q;
  logic [   CellsW-1:0] cmd_cells_q;
  logic                 cmd_last_q;

  assign addr_sum = base_beat + (load_second ? '0 : offset_q) + BeatAddrW'(eng_range_q[RangeW-1:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (flush_i) begin
      cmd_valid_q <= 1'b0;
    end else if (load_first || load_second) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_first || load_second) begin
      cmd_addr_q  <= {addr_sum, eng_range_q[1:0], 2'b00};
      cmd_cells_q <= load_second ? HypCells - cells_q : cells_q;
      cmd_last_q  <= eng_last_q && (load_second || !split_q);
    end
  end

  always_comb begin
    cmd_o               = '0;
    cmd_o.cmd.addr      = cmd_addr_q;
    cmd_o.cmd.run_elems = RunElemW'(1);
    cmd_o.cmd.runs1     = 10'(cmd_cells_q);
    cmd_o.cmd.stride1   = cfg_i.dar_row_stride;
    cmd_o.cmd.runs2     = ChanCntW'(1);
    cmd_o.cmd.stride2   = '0;
    cmd_o.cmd.gather    = 1'b1;
    cmd_o.last          = cmd_last_q;
  end

  assign cmd_valid_o = cmd_valid_q;
  assign busy_o      = (walk_q != WalkIdle) || (eng_q != EngIdle) || second_q || cmd_valid_q;

  // The low bits of the walk carry into the bin and are not read themselves
  logic unused_bits;
  assign unused_bits = (^cfg_i) ^ (^hyp_pos[DarRatioQ-1:0]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `EU_ASSERT_KNOWN(cmd_ready_known, cmd_ready_i)
  `EU_ASSERT_STABLE_HS(cmd_stable, cmd_valid_o, cmd_ready_i || flush_i, cmd_o)
  `EU_ASSERT(req_doppler_in_line, load |-> (32'(req_i.doppler) < (32'd1 << cfg_i.fft_log2)))
  `EU_ASSERT(
      folds_in_range,
      load |-> (cfg_i.dar_folds >= DarFoldsW'(DarFoldsMin)) && (cfg_i.dar_folds <= DarFoldsW'(DarFoldsMax)))
  `EU_ASSERT(
      log2d_in_range,
      load |-> (cfg_i.dar_log2d >= DarLog2W'(FftLog2Min)) && (cfg_i.dar_log2d <= DarLog2W'(DopplerW)))
  `EU_ASSERT(ready_has_no_second, (eng_q == EngReady) |-> !second_q)
  `EU_ASSERT(take_when_free, hyp_take |-> (eng_q != EngMul))
  `EU_ASSERT(load_in_slot, load |-> load_slot)
  `EU_ASSERT(cells_in_hypothesis, cmd_valid_o |-> (cmd_cells_q != '0))
  `EU_ASSERT(step_bounded, walk_step_q <= LastStep && eng_step_q <= LastStep)
  `EU_COVER(wrap_at_zero, hyp_take && wrap_low)
  `EU_COVER(wrap_at_top, hyp_take && wrap_high)
  `EU_COVER(take_while_issuing, hyp_take && load_first)
  `EU_COVER(command_stalled, cmd_valid_o && !cmd_ready_i)

endmodule
