// =============================================================================
// eu_ang_in.sv : channel table, calibration, rotation and grid scatter
// =============================================================================

`include "eu_assert.svh"

module eu_ang_in
  import eu_pkg::*;
  import eu_math_pkg::*;
  import eu_fft_pkg::*;
  import eu_ang_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [ ChanCntW-1:0] channels_i,
    input logic [ FftLog2W-1:0] fft_log2_i,
    input logic [AngALog2W-1:0] a_log2_i,
    input logic [ AngRowsW-1:0] rows_i,
    input logic [ AxiAddrW-1:0] tbl_base_i,
    input logic                 start_i,
    input logic                 flush_i,
    input logic                 loan_i,

    // Channel-table read client
    output logic     tbl_cmd_valid_o,
    input  logic     tbl_cmd_ready_i,
    output rd_cmd_t  tbl_cmd_o,
    input  logic     tbl_rsv_valid_i,
    output logic     tbl_rsv_ready_o,
    input  rd_rsv_t  tbl_rsv_i,
    input  logic     tbl_data_valid_i,
    input  rd_beat_t tbl_data_i,

    // Gathered elements
    input  logic     smp_valid_i,
    output logic     smp_ready_o,
    input  ang_smp_t smp_i,

    // Grid pairs to the engine
    output logic grid_valid_o,
    input  logic grid_ready_i,
    output logic grid_sel_o,
    input  logic grid_free_i,
    input  logic grid_free_sel_i,

    // Twiddle port
    output logic     [ThetaW-1:0] tw_index_o,
    input  twiddle_t              tw_i,

    // Table banks, then grid banks
    output bank_req_t [TableBanks+GridBanks-1:0]                bank_req_o,
    input  logic      [          TableBanks-1:0][LoanWordW-1:0] bank_rdata_i,

    output logic [AngSatW-1:0] sat_o,
    output logic               busy_o
);

  localparam int unsigned TableBeatW = ChanW - 1;
  localparam int unsigned PhaseW     = DarFoldW + 1 + FftLog2Max;  // v*2^(M-L)
  localparam int unsigned PhaseShift = FftLog2Max + AngFracW - ThetaW;
  localparam int unsigned PhaseProdW = PhaseShift + ThetaW;
  localparam int unsigned PreSumW    = IqW + 1;
  localparam int unsigned KW         = IqW + PreSumW;

  // ===========================================================================
  // Table load
  // ===========================================================================

  // The table is one run of 2C elements. A beat holds entries 2j and 2j + 1
  // and is stored in the four table banks at address j in the cycle after
  // it arrives, so every reservation is granted at once and the whole table
  // can be in flight. tbl_beat_q is the address of that write.

  typedef enum logic [1:0] {
    TblIdle,
    TblCmd,
    TblData,
    TblLoaded
  } tbl_state_e;

  tbl_state_e                                  tbl_state_q;
  logic       [TableBeatW-1:0]                 tbl_beat_q;
  logic                                        tbl_store;
  logic                                        tbl_store_end;
  logic                                        tbl_write;
  logic       [TableBanks-1:0]                 tbl_write_q;
  logic       [TableBanks-1:0][LoanWordW-1:0] tbl_wdata_q;

  assign tbl_store           = tbl_data_valid_i && (tbl_state_q == TblData) && !flush_i;
  assign tbl_store_end       = tbl_store && tbl_data_i.last;
  assign tbl_rsv_ready_o     = (tbl_state_q == TblData) && !flush_i;

  assign tbl_cmd_valid_o     = (tbl_state_q == TblCmd);
  assign tbl_cmd_o.addr      = tbl_base_i;
  assign tbl_cmd_o.run_elems = RunElemW'({channels_i, 1'b0});
  assign tbl_cmd_o.runs1     = 10'd1;
  assign tbl_cmd_o.stride1   = '0;
  assign tbl_cmd_o.runs2     = ChanCntW'(1);
  assign tbl_cmd_o.stride2   = '0;
  assign tbl_cmd_o.gather    = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_state_q <= TblIdle;
      tbl_beat_q  <= '0;
    end else if (flush_i) begin
      tbl_state_q <= TblIdle;
      tbl_beat_q  <= '0;
    end else begin
      unique case (tbl_state_q)
        TblIdle: begin
          if (start_i) begin
            tbl_state_q <= TblCmd;
          end
        end
        TblCmd: begin
          if (tbl_cmd_ready_i) begin
            tbl_state_q <= TblData;
          end
        end
        TblData: begin
          if (tbl_store_end) begin
            tbl_state_q <= TblLoaded;
          end
        end
        default: begin
          if (start_i) begin
            tbl_state_q <= TblCmd;
          end
        end
      endcase

      if (start_i) begin
        tbl_beat_q <= '0;
      end else if (tbl_write) begin
        tbl_beat_q <= tbl_beat_q + 1'b1;
      end
    end
  end

  // Bit 0 of a table bank is the channel parity and bit 1 selects the
  // position word. A beat holds g and position of the even entry in lanes 0
  // and 1 and those of the odd entry in lanes 2 and 3.
  assign tbl_write = (tbl_write_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_write_q <= '0;
    end else if (flush_i) begin
      tbl_write_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < TableBanks; bank++) begin
        tbl_write_q[bank] <= tbl_store && tbl_data_i.mask[2*bank[0]+bank[1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_store) begin
      for (int unsigned bank = 0; bank < TableBanks; bank++) begin
        tbl_wdata_q[bank] <= tbl_data_i.data[(2*bank[0]+bank[1])*LoanWordW+:LoanWordW];
      end
    end
  end

  // ===========================================================================
  // Grid clear
  // ===========================================================================

  // Both grid pairs are cleared once per range pass. Cells that no channel
  // fills stay zero afterwards, because the engine only reads the grid. The
  // loan rises with start_i and outlasts any flush, so the clear runs
  // without looking at loan_i.

  logic                clear_active_q;
  logic                clear_done_q;
  logic [LoanRowW-1:0] clear_addr_q;
  logic                clear_write;

  assign clear_write = clear_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_active_q <= 1'b0;
      clear_done_q   <= 1'b0;
      clear_addr_q   <= '0;
    end else if (flush_i) begin
      clear_active_q <= 1'b0;
      clear_done_q   <= 1'b0;
      clear_addr_q   <= '0;
    end else if (start_i) begin
      clear_active_q <= 1'b1;
      clear_done_q   <= 1'b0;
      clear_addr_q   <= '0;
    end else if (clear_write) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == '1) begin
        clear_active_q <= 1'b0;
        clear_done_q   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Grid pair ownership
  // ===========================================================================

  // A record fills pair fill_q. The pair is closed when its last element is
  // taken, done once that element is scattered, and handed to the engine in
  // record order. It returns with the engine's free pulse.

  logic                 ready_to_fill;
  logic [GridPairs-1:0] owned_q;
  logic [GridPairs-1:0] owned_d;
  logic [GridPairs-1:0] closed_q;
  logic [GridPairs-1:0] closed_d;
  logic [GridPairs-1:0] done_q;
  logic [GridPairs-1:0] done_d;
  logic                 fill_q;
  logic                 fill_d;
  logic                 hand_q;
  logic                 hand_d;
  logic                 open_q;
  logic                 open_d;
  logic                 mult_busy;
  logic                 mult_busy_d;
  logic                 fill_open;
  logic                 fill_open_d;
  logic                 table_read;
  logic                 smp_take;
  logic                 grid_take;
  logic                 scatter_last;
  logic                 scatter_pair;

  // An element is taken only in a cycle that reads its table entry.
  assign ready_to_fill = (tbl_state_q == TblLoaded) && clear_done_q;
  assign fill_open     = ready_to_fill && owned_q[fill_q] && !closed_q[fill_q] && !mult_busy;
  assign smp_ready_o   = fill_open && table_read && !flush_i;
  assign smp_take      = smp_valid_i && smp_ready_o;

  assign grid_valid_o  = done_q[hand_q];
  assign grid_sel_o    = hand_q;
  assign grid_take     = grid_valid_o && grid_ready_i;

  always_comb begin
    owned_d  = owned_q;
    closed_d = closed_q;
    done_d   = done_q;
    fill_d   = fill_q;
    hand_d   = hand_q;
    open_d   = open_q;

    if (smp_take) begin
      open_d = !smp_i.last;
      if (smp_i.last) begin
        closed_d[fill_q] = 1'b1;
        fill_d           = !fill_q;
      end
    end

    if (scatter_last) begin
      done_d[scatter_pair] = 1'b1;
    end

    if (grid_take) begin
      owned_d[hand_q]  = 1'b0;
      closed_d[hand_q] = 1'b0;
      done_d[hand_q]   = 1'b0;
      hand_d           = !hand_q;
    end

    if (grid_free_i) begin
      owned_d[grid_free_sel_i] = 1'b1;
    end

    if (flush_i || start_i) begin
      owned_d  = '1;
      closed_d = '0;
      done_d   = '0;
      fill_d   = 1'b0;
      hand_d   = 1'b0;
      open_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q  <= '1;
      closed_q <= '0;
      done_q   <= '0;
      fill_q   <= 1'b0;
      hand_q   <= 1'b0;
      open_q   <= 1'b0;
    end else begin
      owned_q  <= owned_d;
      closed_q <= closed_d;
      done_q   <= done_d;
      fill_q   <= fill_d;
      hand_q   <= hand_d;
      open_q   <= open_d;
    end
  end

  // ===========================================================================
  // Table read
  // ===========================================================================

  // Elements arrive in channel order, so the table entry of the next element
  // is known ahead and its read comes from registers. The read is issued
  // when an element was offered in the cycle before and the pair will still
  // take one, so the first element of a burst waits one cycle.

  logic [ChanW-1:0] next_chan_q;
  logic [ChanW-1:0] next_chan_d;
  logic             read_even_q;
  logic             read_odd_q;
  logic             table_read_d;

  assign next_chan_d  = (start_i || flush_i) ? '0 :
                        smp_take ? (smp_i.last ? '0 : next_chan_q + 1'b1) : next_chan_q;
  assign fill_open_d  = ready_to_fill && owned_d[fill_d] && !closed_d[fill_d] && !mult_busy_d;
  assign table_read_d = smp_valid_i && fill_open_d && loan_i && !flush_i && !start_i;
  assign table_read   = read_even_q || read_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_chan_q <= '0;
      read_even_q <= 1'b0;
      read_odd_q  <= 1'b0;
    end else begin
      next_chan_q <= next_chan_d;
      read_even_q <= table_read_d && !next_chan_d[0];
      read_odd_q  <= table_read_d && next_chan_d[0];
    end
  end

  // Gain and position of the channel

  typedef struct packed {
    cplx_t             sample;
    logic              odd;
    logic [PhaseW-1:0] phase;  // v scaled to the largest D
    logic              last;
    logic              pair;
  } read_stage_t;

  // The unfolded bin v = k + (n - 1)*D in the upper half and k + n*D below
  // it is held as v*2^(M-L) with M = FftLog2Max. That is the fold offset
  // placed above k shifted up to M bits, so no adder is needed and the
  // rotation rounds at a fixed bit.
  logic        [FftLog2Max-1:0] doppler_top;
  logic        [    DarFoldW:0] fold_offset;
  logic                         read_valid_q;
  read_stage_t                  read_q;

  assign doppler_top = FftLog2Max'(smp_i.doppler) << (FftLog2W'(FftLog2Max) - fft_log2_i);
  assign fold_offset = {smp_i.fold[DarFoldW-1], smp_i.fold} -
                       (DarFoldW + 1)'(doppler_top[FftLog2Max-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= smp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_take) begin
      read_q.sample <= smp_i.sample;
      read_q.odd    <= smp_i.chan[0];
      read_q.phase  <= {fold_offset, doppler_top};
      read_q.last   <= smp_i.last;
      read_q.pair   <= fill_q;
    end
  end

  // ===========================================================================
  // Calibration operands
  // ===========================================================================

  typedef struct packed {
    cplx_t             sample;
    cplx_t             gain;
    ang_pos_t          pos;
    logic [PhaseW-1:0] phase;
    logic              last;
    logic              pair;
  } cal_stage_t;

  logic       cal_valid_q;
  cal_stage_t cal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_valid_q <= 1'b0;
    end else begin
      cal_valid_q <= read_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      cal_q.sample <= read_q.sample;
      cal_q.gain   <= read_q.odd ? bank_rdata_i[BankGainOdd] : bank_rdata_i[BankGainEven];
      cal_q.pos    <= read_q.odd ? bank_rdata_i[BankPosOdd] : bank_rdata_i[BankPosEven];
      cal_q.phase  <= read_q.phase;
      cal_q.last   <= read_q.last;
      cal_q.pair   <= read_q.pair;
    end
  end

  // Scatter target of the channel
  logic                 cal_hit;
  logic [GridWordW-1:0] cal_word;

  assign cal_hit  = cal_q.pos.en && ({1'b0, cal_q.pos.row} < rows_i) &&
                    ((cal_q.pos.col >> a_log2_i) == '0);
  assign cal_word = (GridWordW'(cal_q.pos.row) << a_log2_i) | GridWordW'(cal_q.pos.col);

  // ===========================================================================
  // Shared complex multiplier
  // ===========================================================================

  // One product of three multipliers serves both steps: k1 = c(a + b),
  // k2 = a(d - c) and k3 = b(c + d) give re = k1 - k3 and im = k1 + k2.
  // Calibration enters from the operand stage and rotation from the twiddle
  // stage, five cycles apart, so an element is not taken while a calibration
  // is in the sum stage: its rotation would meet the new calibration.

  typedef struct packed {
    logic                 last;
    logic                 pair;
    logic                 hit;
    logic [GridWordW-1:0] word;
  } tag_t;

  typedef struct packed {
    logic signed [IqW-1:0]     a;
    logic signed [IqW-1:0]     b;
    logic signed [PreSumW-1:0] ab;  // a + b
    logic signed [IqW-1:0]     c;
    logic signed [PreSumW-1:0] cd;  // c + d
    logic signed [PreSumW-1:0] dc;  // d - c
  } operand_t;

  logic                         rot_valid_q;
  cplx_t                        rot_sample_q;
  twiddle_t                     rot_twiddle_q;
  tag_t                         rot_tag_q;

  logic                         op_valid_q;
  logic                         op_rotate_q;
  operand_t                     op_q;
  tag_t                         op_tag_q;
  logic signed [PhaseProdW-1:0] op_phase_q;
  operand_t                     op_d;
  tag_t                         cal_tag;
  logic signed [PhaseProdW-1:0] phase_wide;
  logic signed [PhaseProdW-1:0] frac_wide;

  assign cal_tag    = '{last: cal_q.last, pair: cal_q.pair, hit: cal_hit, word: cal_word};
  assign phase_wide = PhaseProdW'($signed(cal_q.phase));
  assign frac_wide  = PhaseProdW'(cal_q.pos.frac);

  always_comb begin
    if (rot_valid_q) begin
      op_d.a  = rot_sample_q.i;
      op_d.b  = rot_sample_q.q;
      op_d.c  = rot_twiddle_q.re;
      op_d.cd = PreSumW'(rot_twiddle_q.sum);
      op_d.dc = PreSumW'(rot_twiddle_q.diff);
    end else begin
      op_d.a  = cal_q.sample.i;
      op_d.b  = cal_q.sample.q;
      op_d.c  = cal_q.gain.i;
      op_d.cd = PreSumW'(cal_q.gain.i) + PreSumW'(cal_q.gain.q);
      op_d.dc = PreSumW'(cal_q.gain.q) - PreSumW'(cal_q.gain.i);
    end
    op_d.ab = PreSumW'(op_d.a) + PreSumW'(op_d.b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= (rot_valid_q || cal_valid_q) && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rot_valid_q || cal_valid_q) begin
      op_q        <= op_d;
      op_rotate_q <= rot_valid_q;
      op_tag_q    <= rot_valid_q ? rot_tag_q : cal_tag;
      op_phase_q  <= phase_wide * frac_wide;
    end
  end

  // Products
  logic                     prod_valid_q;
  logic                     prod_rotate_q;
  logic signed [    KW-1:0] k1_q;
  logic signed [    KW-1:0] k2_q;
  logic signed [    KW-1:0] k3_q;
  tag_t                     prod_tag_q;
  logic        [ThetaW-1:0] prod_theta_q;
  logic        [ThetaW-1:0] theta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= op_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      k1_q          <= op_q.c * op_q.ab;
      k2_q          <= op_q.a * op_q.dc;
      k3_q          <= op_q.b * op_q.cd;
      prod_rotate_q <= op_rotate_q;
      prod_tag_q    <= op_tag_q;
      prod_theta_q  <= theta;
    end
  end

  // Sums
  logic                         sum_valid_q;
  logic                         sum_rotate_q;
  wide_pre_round_t              sum_re_q;
  wide_pre_round_t              sum_im_q;
  tag_t                         sum_tag_q;
  logic            [ThetaW-1:0] sum_theta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= prod_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      sum_re_q     <= wide_pre_round(WideSumW'(k1_q) - WideSumW'(k3_q));
      sum_im_q     <= wide_pre_round(WideSumW'(k1_q) + WideSumW'(k2_q));
      sum_rotate_q <= prod_rotate_q;
      sum_tag_q    <= prod_tag_q;
      sum_theta_q  <= prod_theta_q;
    end
  end

  // Rounding, by 15 bits for calibration and by 14 for rotation
  rounded_t              rounded_re;
  rounded_t              rounded_im;
  logic                  res_valid_q;
  logic                  res_rotate_q;
  cplx_t                 res_q;
  logic     [       1:0] res_sat_q;
  tag_t                  res_tag_q;
  logic     [ThetaW-1:0] res_theta_q;

  assign mult_busy   = sum_valid_q && !sum_rotate_q;
  assign mult_busy_d = prod_valid_q && !prod_rotate_q && !flush_i;
  assign rounded_re = wide_round_sat(sum_re_q, !sum_rotate_q);
  assign rounded_im = wide_round_sat(sum_im_q, !sum_rotate_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= sum_valid_q && !flush_i;
    end
  end

  // grid bank of the scatter, one-hot, in step with res_q
  logic [GridBanks-1:0] scatter_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scatter_sel_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < GridBanks; bank++) begin
        scatter_sel_q[bank] <= sum_valid_q && sum_rotate_q && sum_tag_q.hit && !flush_i &&
                               (bank == 2 * 32'(sum_tag_q.pair) + 32'(word_bank(sum_tag_q.word)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      res_q        <= '{q: rounded_im.value, i: rounded_re.value};
      res_sat_q    <= {rounded_im.sat, rounded_re.sat};
      res_rotate_q <= sum_rotate_q;
      res_tag_q    <= sum_tag_q;
      res_theta_q  <= sum_theta_q;
    end
  end

  assign sat_o = res_valid_q ? AngSatW'(res_sat_q[0]) + AngSatW'(res_sat_q[1]) : '0;

  // ===========================================================================
  // Rotation phase
  // ===========================================================================

  // theta = rhe(v * F, L + 3) mod 512 = rhe(v * 2^(M-L) * F, M + 3) mod 512,
  // from the product registered with the calibration operands. Only the low
  // M + 12 bits of the product are built, because no higher bit reaches
  // theta.

  logic [ThetaW-1:0] phase_whole;
  logic              phase_half;
  logic              phase_sticky;

  assign phase_whole  = op_phase_q[PhaseProdW-1:PhaseShift];
  assign phase_half   = op_phase_q[PhaseShift-1];
  assign phase_sticky = op_phase_q[PhaseShift-2:0] != '0;
  assign theta        = phase_whole + ThetaW'(phase_half && (phase_sticky || phase_whole[0]));

  // ===========================================================================
  // Rotation operands
  // ===========================================================================

  // The ROM port gives T'(theta) over the full circle.
  assign tw_index_o = res_theta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_valid_q <= 1'b0;
    end else begin
      rot_valid_q <= res_valid_q && !res_rotate_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_q && !res_rotate_q) begin
      rot_sample_q  <= res_q;
      rot_twiddle_q <= tw_i;
      rot_tag_q     <= res_tag_q;
    end
  end

  // ===========================================================================
  // Bank requests
  // ===========================================================================

  // Every field comes from a flop or a one-hot select among flops, to keep
  // the path into the lent banks short. Idle grid requests are all zero,
  // because eu_ang merges them with the engine's by OR.

  assign scatter_last = res_valid_q && res_rotate_q && res_tag_q.last;
  assign scatter_pair = res_tag_q.pair;

  bank_req_t [TableBanks-1:0] table_req;
  bank_req_t [ GridBanks-1:0] grid_req;

  for (genvar bank = 0; bank < TableBanks; bank++) begin : gen_table_req
    logic read;

    assign read                 = (bank % 2 == 1) ? read_odd_q : read_even_q;
    assign table_req[bank].req   = tbl_write_q[bank] || read;
    assign table_req[bank].we    = tbl_write_q[bank];
    assign table_req[bank].addr  = tbl_write_q[bank] ? LoanRowW'(tbl_beat_q) :
                                                       LoanRowW'(next_chan_q >> 1);
    assign table_req[bank].wdata = tbl_wdata_q[bank];
  end

  for (genvar bank = 0; bank < GridBanks; bank++) begin : gen_grid_req
    assign grid_req[bank].req   = clear_write || scatter_sel_q[bank];
    assign grid_req[bank].we    = clear_write || scatter_sel_q[bank];
    assign grid_req[bank].addr  = ({LoanRowW{clear_write}} & clear_addr_q) |
                                  ({LoanRowW{scatter_sel_q[bank]}} & word_addr(res_tag_q.word));
    assign grid_req[bank].wdata = {LoanWordW{scatter_sel_q[bank]}} & res_q;
  end

  assign bank_req_o = {grid_req, table_req};

  // ===========================================================================
  // Busy
  // ===========================================================================

  logic work_busy;

  assign work_busy = (tbl_state_q == TblCmd) || (tbl_state_q == TblData) || tbl_write ||
                     clear_active_q || table_read || open_q || (closed_q != '0) || read_valid_q ||
                     cal_valid_q || op_valid_q || prod_valid_q || sum_valid_q || res_valid_q ||
                     rot_valid_q;
  assign busy_o    = start_i || smp_take || work_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{tbl_rsv_valid_i, tbl_rsv_i, tbl_data_i.err, cal_q.pos.reserved_high,
                           cal_q.pos.reserved_mid, cal_q.pos.reserved_low};

`ifndef SYNTHESIS

  // ===========================================================================
  // Bank use and table load checks
  // ===========================================================================

  logic scatter;

  assign scatter = res_valid_q && res_rotate_q && res_tag_q.hit;

  logic [TableBeatW-1:0] tbl_last_beat;
  logic [TableBanks-1:0] table_active;
  logic [ GridBanks-1:0] grid_active;
  logic [ GridPairs-1:0] pair_written;

  assign tbl_last_beat = TableBeatW'((channels_i - 1'b1) >> 1);

  for (genvar bank = 0; bank < TableBanks; bank++) begin : gen_table_active
    assign table_active[bank] = table_req[bank].req;
  end

  for (genvar bank = 0; bank < GridBanks; bank++) begin : gen_grid_active
    assign grid_active[bank] = grid_req[bank].req;
  end

  for (genvar pair = 0; pair < GridPairs; pair++) begin : gen_pair_written
    assign pair_written[pair] = grid_active[2*pair] || grid_active[2*pair+1];
  end

  // Handshakes
  `EU_ASSERT_STABLE_HS(tbl_cmd_stable, tbl_cmd_valid_o, tbl_cmd_ready_i || flush_i, tbl_cmd_o)
  `EU_ASSERT_STABLE_HS(grid_stable, grid_valid_o, grid_ready_i || flush_i, grid_sel_o)
  `EU_ASSERT(smp_stable,
             smp_valid_i && !smp_ready_o && !flush_i |=> flush_i || (smp_valid_i && $stable(smp_i)))
  `EU_ASSERT_KNOWN(smp_valid_known, smp_valid_i)
  `EU_ASSERT_KNOWN(grid_ready_known, grid_ready_i)
  `EU_ASSERT_KNOWN(grid_free_known, grid_free_i)

  // Table load
  `EU_ASSERT(rsv_while_loading, tbl_rsv_valid_i && !flush_i |-> tbl_state_q == TblData)
  `EU_ASSERT(data_while_loading, tbl_data_valid_i && !flush_i |-> tbl_state_q == TblData)
  `EU_ASSERT(data_last_at_end,
             tbl_store |-> tbl_data_i.last == (tbl_beat_q + TableBeatW'(tbl_write) == tbl_last_beat))
  `EU_ASSERT(
      data_full_beat,
      tbl_store |-> tbl_data_i.mask == (tbl_data_i.last && channels_i[0] ? 4'b0011 : 4'b1111))
  `EU_ASSERT(start_when_idle, start_i |-> !work_busy)
  `EU_ASSERT(idle_after_flush, $past(flush_i) |-> !work_busy)

  // Bank use
  `EU_ASSERT(loan_held, (table_active != '0 || grid_active != '0) |-> loan_i)
  `EU_ASSERT(table_one_user, !(tbl_write && table_read))
  `EU_ASSERT(table_read_single, !(read_even_q && read_odd_q))
  `EU_ASSERT(table_read_for_take,
             smp_take |-> smp_i.chan == next_chan_q && (smp_i.chan[0] ? read_odd_q : read_even_q))
  `EU_ASSERT(scatter_registered, scatter_sel_q == (scatter ? GridBanks'(1) << (2 * 32'(scatter_pair) +
                                                   32'(word_bank(res_tag_q.word))) : '0))
  `EU_ASSERT(grid_one_user, !(clear_write && scatter))
  `EU_ASSERT(clear_owns_all, clear_write |-> owned_q == '1 && done_q == '0)
  `EU_ASSERT(take_after_load_and_clear, smp_take |-> ready_to_fill)
  `EU_ASSERT(scatter_after_load_and_clear, scatter |-> ready_to_fill)
  `EU_ASSERT(scatter_single_bank, $onehot0(grid_active) || clear_write)
  for (genvar pair = 0; pair < GridPairs; pair++) begin : gen_pair_check
    `EU_ASSERT(write_only_owned, pair_written[pair] |-> owned_q[pair] && !done_q[pair])
  end
  `EU_ASSERT(free_only_lent, grid_free_i |-> !owned_q[grid_free_sel_i])
  `EU_ASSERT(free_not_handed, !(grid_free_i && grid_take && grid_free_sel_i == hand_q))
  `EU_ASSERT(hand_in_order, grid_valid_o |-> closed_q[hand_q])

  // Multiplier schedule
  `EU_ASSERT(one_product_per_cycle, !(rot_valid_q && cal_valid_q))

  // ===========================================================================
  // Element order
  // ===========================================================================

  logic [ChanCntW-1:0] expect_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_chan_q <= '0;
    end else if (flush_i || start_i) begin
      expect_chan_q <= '0;
    end else if (smp_take) begin
      expect_chan_q <= smp_i.last ? '0 : expect_chan_q + 1'b1;
    end
  end

  `EU_ASSERT(fft_size_legal, smp_valid_i |-> 32'(fft_log2_i) inside {[FftLog2Min : FftLog2Max]})
  `EU_ASSERT(doppler_in_line, smp_valid_i |-> (smp_i.doppler >> fft_log2_i) == '0)
  `EU_ASSERT(chan_in_order, smp_take |-> ChanCntW'(smp_i.chan) == expect_chan_q)
  `EU_ASSERT(last_on_final_chan,
             smp_take |-> smp_i.last == (ChanCntW'(smp_i.chan) == channels_i - 1'b1))

`endif

endmodule
