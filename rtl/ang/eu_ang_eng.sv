// =============================================================================
// eu_ang_eng.sv : angle FFTs, power argmax and log powers
// =============================================================================

`include "eu_assert.svh"

module eu_ang_eng
  import eu_pkg::*;
  import eu_fft_pkg::*;
  import eu_ang_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic                                       loan_i,
    // geometry of the job
    input  logic      [  AngALog2W-1:0]                a_log2_i,
    input  logic      [   AngRowsW-1:0]                rows_i,
    input  logic      [  AngELog2W-1:0]                e_log2_i,
    input  logic      [AngAzStages-1:0]                az_scale_i,
    input  logic      [AngElStages-1:0]                el_scale_i,
    // grid pairs from the input path
    input  logic                                       grid_valid_i,
    output logic                                       grid_ready_o,
    input  logic                                       grid_sel_i,
    output logic                                       grid_free_o,
    output logic                                       grid_free_sel_o,
    // twiddle port
    output logic      [TwiddleIdxW-1:0]                twiddle_index_o,
    input  twiddle_t                                   twiddle_i,
    // lent banks, grid and scratch only
    output bank_req_t [   AngBanks-1:0]                bank_req_o,
    input  logic      [   AngBanks-1:0][LoanWordW-1:0] bank_rdata_i,
    // results in detection order
    output logic                                       res_valid_o,
    input  logic                                       res_ready_i,
    output ang_res_t                                   res_o,
    output logic      [    AngSatW-1:0]                sat_o,
    output logic                                       busy_o
);

  localparam int unsigned WordW = GridWordW;
  localparam int unsigned LocalW = AngColW;  // index within a row
  localparam int unsigned StageW = 3;
  localparam int unsigned ColW = AngColW - 1;  // butterfly within a row
  localparam int unsigned RowCntW = AngElBinW;  // rows, or E in the elevation pass
  localparam int unsigned PairW = 3;
  localparam int unsigned SubW = 2;
  localparam int unsigned Latency = 6;  // operation to write request

  // pairs 0 to 2 are scratch, 3 and 4 the grid pairs
  localparam logic [PairW-1:0] PairZ = 3'd2;
  localparam logic [PairW-1:0] PairGrid0 = 3'd3;

  typedef enum logic [3:0] {
    StIdle,
    StAz,
    StNbrP,
    StLqP,
    StEl,
    StSelQ,
    StNbrQ,
    StLqQ,
    StResult
  } state_e;

  // read side of an operation: its bank requests one cycle after it is formed,
  // its operands one cycle later
  typedef struct packed {
    logic                   read;        // upper operand from the source pair
    logic                   bfly;        // lower operand too
    logic [PairW-1:0]       src;
    logic                   upper_odd;   // bank of the upper word
    logic [LoanRowW-1:0]    upper_addr;
    logic [LoanRowW-1:0]    lower_addr;
    logic [TwiddleIdxW-1:0] twiddle;
    logic                   halve;
  } op_read_t;

  // what the operand stage needs of it
  typedef struct packed {
    logic                   read;
    logic                   bfly;
    logic [PairW-1:0]       src;
    logic                   upper_odd;
    logic [TwiddleIdxW-1:0] twiddle;
    logic                   halve;
  } op_data_t;

  // write side and power tag, used at the butterfly output
  typedef struct packed {
    logic             valid;
    logic             write0;
    logic             write1;
    logic [PairW-1:0] dst;
    logic [WordW-1:0] word0;
    logic [WordW-1:0] word1;
    logic             stream;
    logic             single;
    logic             prev;
    logic             next;
    logic             first;
    logic             last;
  } op_tail_t;

  // what travels with it; the rest follows from the state, which holds until
  // the pipeline is empty
  typedef struct packed {
    logic             write0;
    logic [WordW-1:0] word0;
    logic             prev;
    logic             next;
    logic             first;
    logic             last;
  } op_keep_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LocalW-1:0] bitrev(input logic [LocalW-1:0] value,
                                               input logic [StageW-1:0] bits);
    logic [LocalW-1:0] reversed;
    for (int b = 0; b < LocalW; b++) begin
      reversed[b] = value[LocalW-1-b];
    end
    return reversed >> (StageW'(LocalW) - bits);
  endfunction

  function automatic int unsigned pair_base(input logic [PairW-1:0] pair);
    return (pair >= PairGrid0) ? BankGrid + 2 * (int'(pair) - int'(PairGrid0)) :
                                 BankScr + 2 * int'(pair);
  endfunction

  // ===========================================================================
  // Control state
  // ===========================================================================

  state_e               state_q;
  logic                 issuing_q;
  logic   [ StageW-1:0] stage_q;
  logic   [   ColW-1:0] col_q;
  logic   [RowCntW-1:0] row_q;
  logic   [   SubW-1:0] sub_q;
  logic                 grid_q;
  logic                 free_q;
  logic                 pipe_busy;
  logic                 pow_busy;
  logic                 pow_clear;
  logic                 gap_q;
  logic                 gap;
  logic                 res_valid_q;
  logic                 lq_write;

  // run geometry
  logic                 run_el;
  logic   [ StageW-1:0] run_log2;
  logic   [RowCntW-1:0] run_rows;
  logic   [ StageW-1:0] run_last_stage;
  logic   [   ColW-1:0] run_last_col;
  logic                 run_halve;
  logic   [RowCntW-1:0] el_last;
  logic   [RowCntW-1:0] zero_last;
  logic   [ LocalW-1:0] az_mask;
  logic   [ LocalW-1:0] el_mask;

  assign run_el         = (state_q == StEl);
  assign run_log2       = run_el ? e_log2_i : a_log2_i;
  assign run_rows       = run_el ? RowCntW'(1) : rows_i;
  assign run_last_stage = run_log2 - StageW'(1);
  assign run_last_col   = ColW'((1 << run_last_stage) - 1);
  assign run_halve      = run_el ? el_scale_i[stage_q] : az_scale_i[stage_q];
  assign el_last        = RowCntW'((1 << e_log2_i) - 1);
  assign zero_last      = (e_log2_i == '0) ? rows_i - RowCntW'(1) : el_last;
  assign az_mask        = LocalW'((1 << a_log2_i) - 1);
  assign el_mask        = LocalW'((1 << e_log2_i) - 1);

  // ===========================================================================
  // Operation of this cycle
  // ===========================================================================

  logic     [     LocalW-1:0] stage_bit;
  logic     [     LocalW-1:0] low_mask;
  logic     [     LocalW-1:0] local_p;
  logic     [     LocalW-1:0] local_q;
  logic     [      WordW-1:0] row_word;
  logic     [      WordW-1:0] word_p;
  logic     [      WordW-1:0] word_q;
  logic     [      WordW-1:0] read_p;
  logic     [      WordW-1:0] read_q;
  logic     [     LocalW-1:0] best_local;
  logic     [     LocalW-1:0] nbr_local;
  logic     [      PairW-1:0] stage_src;
  logic     [TwiddleIdxW-1:0] twiddle_index;
  logic                       op_last;
  op_read_t                   op_read;
  op_keep_t                   op_keep;
  logic                       op_valid;
  logic                       op_stream;
  logic     [    AngPowW-1:0] pow_sum_lo;
  logic     [    AngPowW-1:0] pow_sum_hi;
  logic     [    AngPowW-1:0] pow_best;
  logic     [    AngColW-1:0] pow_best_index;

  // butterfly p, p + 2^s of row e: insert a zero at bit s of the column count
  assign stage_bit = LocalW'(1) << stage_q;
  assign low_mask = stage_bit - LocalW'(1);
  assign local_p = ((LocalW'(col_q) & ~low_mask) << 1) | (LocalW'(col_q) & low_mask);
  assign local_q = local_p | stage_bit;
  assign row_word = WordW'(row_q) << run_log2;
  assign word_p = row_word | WordW'(local_p);
  assign word_q = row_word | WordW'(local_q);
  assign read_p = (stage_q == '0) ? (row_word | WordW'(bitrev(local_p, run_log2))) : word_p;
  assign read_q = (stage_q == '0) ? (row_word | WordW'(bitrev(local_q, run_log2))) : word_q;

  // stage 0 reads the grid pair or z, later stages alternate between scratch
  // pairs 0 and 1
  always_comb begin
    if (stage_q != '0) begin
      stage_src = PairW'(!stage_q[0]);
    end else if (run_el) begin
      stage_src = PairZ;
    end else begin
      stage_src = PairGrid0 + PairW'(grid_q);
    end
  end

  // j = (p mod 2^s) 2^(8-s)
  assign twiddle_index = TwiddleIdxW'(LocalW'(col_q) & low_mask) << (TwiddleIdxW - int'(stage_q));

  // neighbour reads: u* - 1, u*, u* + 1 in turn
  assign best_local = pow_best_index & ((state_q == StNbrQ) ? el_mask : az_mask);
  always_comb begin
    nbr_local = best_local;
    if (state_q == StNbrQ) begin
      nbr_local = (sub_q == '0) ? best_local - LocalW'(1) : best_local + LocalW'(1);
      nbr_local &= el_mask;
    end else if (sub_q == SubW'(0)) begin
      nbr_local = (best_local - LocalW'(1)) & az_mask;
    end else if (sub_q == SubW'(2)) begin
      nbr_local = (best_local + LocalW'(1)) & az_mask;
    end
  end

  always_comb begin
    op_read   = '0;
    op_keep   = '0;
    op_valid  = 1'b0;
    op_stream = 1'b0;
    op_last   = 1'b0;
    if (issuing_q && !gap) begin
      unique case (state_q)
        StAz, StEl: begin
          op_read.read       = 1'b1;
          op_read.bfly       = 1'b1;
          op_read.src        = stage_src;
          op_read.upper_odd  = word_bank(read_p);
          op_read.upper_addr = word_addr(read_p);
          op_read.lower_addr = word_addr(read_q);
          op_read.twiddle    = twiddle_index;
          op_read.halve      = run_halve;
          op_valid           = 1'b1;
          op_stream          = (stage_q == run_last_stage);
          op_keep.write0     = 1'b1;
          op_keep.word0      = word_p;
          op_keep.first      = (row_q == '0);
          op_keep.last       = (row_q == run_rows - RowCntW'(1));
          op_last            = op_keep.last && (col_q == run_last_col);
        end
        StNbrP: begin
          op_valid      = 1'b1;
          op_keep.first = (row_q == '0);
          if (row_q < rows_i) begin
            op_read.read       = 1'b1;
            op_read.src        = PairW'(!a_log2_i[0]);
            op_read.upper_odd  = word_bank(row_word | WordW'(nbr_local));
            op_read.upper_addr = word_addr(row_word | WordW'(nbr_local));
            op_keep.prev       = (sub_q == SubW'(0));
            op_keep.next       = (sub_q == SubW'(2));
            op_keep.write0     = (sub_q == SubW'(1)) && (row_q <= el_last);
            op_last            = (sub_q == SubW'(2)) && (row_q == zero_last);
          end else begin
            op_keep.write0 = 1'b1;
            op_last        = (row_q == zero_last);
          end
          op_keep.word0 = WordW'(row_q);
        end
        StSelQ: begin
          op_read.read  = 1'b1;
          op_read.src   = PairZ;
          op_valid      = 1'b1;
          op_keep.first = 1'b1;
          op_keep.last  = 1'b1;
          op_last       = 1'b1;
        end
        StNbrQ: begin
          op_read.read       = 1'b1;
          op_read.src        = (e_log2_i == '0) ? PairZ : PairW'(!e_log2_i[0]);
          op_read.upper_odd  = word_bank(WordW'(nbr_local));
          op_read.upper_addr = word_addr(WordW'(nbr_local));
          op_valid           = 1'b1;
          op_keep.prev       = (sub_q == '0);
          op_keep.next       = (sub_q != '0);
          op_keep.first      = 1'b1;
          op_last            = (sub_q != '0);
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  logic [SubW-1:0] lq_count_q;
  logic            lq_done;
  logic            accept;
  logic            res_load;
  logic            stage_done;

  // The power sums take one lane per cycle, so the last stage of either FFT
  // issues a butterfly every other cycle.
  assign gap = gap_q && (state_q inside {StAz, StEl}) && (stage_q == run_last_stage);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 1'b0;
    end else if (flush_i) begin
      gap_q <= 1'b0;
    end else begin
      gap_q <= op_valid && op_stream;
    end
  end

  assign grid_ready_o = (state_q == StIdle);
  assign accept       = grid_valid_i && grid_ready_o;
  assign lq_done      = (lq_count_q == SubW'(2));
  assign stage_done   = !issuing_q && !pipe_busy && !pow_busy;
  assign res_load     = (state_q == StResult);
  assign pow_clear    = accept || ((state_q == StLqP) && lq_write && lq_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      issuing_q  <= 1'b0;
      stage_q    <= '0;
      col_q      <= '0;
      row_q      <= '0;
      sub_q      <= '0;
      grid_q     <= 1'b0;
      lq_count_q <= '0;
    end else if (flush_i) begin
      state_q    <= StIdle;
      issuing_q  <= 1'b0;
      stage_q    <= '0;
      col_q      <= '0;
      row_q      <= '0;
      sub_q      <= '0;
      grid_q     <= 1'b0;
      lq_count_q <= '0;
    end else begin

      // counters of the operation stream
      if (issuing_q && !gap) begin
        if (op_last) begin
          issuing_q <= 1'b0;
          col_q     <= '0;
          row_q     <= '0;
          sub_q     <= '0;
        end else if (state_q inside {StAz, StEl}) begin
          if (op_keep.last) begin
            row_q <= '0;
            col_q <= col_q + ColW'(1);
          end else begin
            row_q <= row_q + RowCntW'(1);
          end
        end else if (state_q == StNbrP) begin
          if ((row_q >= rows_i) || (sub_q == SubW'(2))) begin
            sub_q <= '0;
            row_q <= row_q + RowCntW'(1);
          end else begin
            sub_q <= sub_q + SubW'(1);
          end
        end else begin
          sub_q <= sub_q + SubW'(1);
        end
      end

      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_q   <= StAz;
            grid_q    <= grid_sel_i;
            stage_q   <= '0;
            issuing_q <= 1'b1;
          end
        end
        StAz, StEl: begin
          if (stage_done) begin
            if (stage_q == run_last_stage) begin
              state_q   <= run_el ? StNbrQ : StNbrP;
              stage_q   <= '0;
              issuing_q <= 1'b1;
            end else begin
              stage_q   <= stage_q + StageW'(1);
              issuing_q <= 1'b1;
            end
          end
        end
        StNbrP: begin
          if (stage_done) begin
            state_q    <= StLqP;
            lq_count_q <= '0;
          end
        end
        StLqP: begin
          if (!res_valid_q) begin
            lq_count_q <= lq_count_q + SubW'(1);
          end
          if (!res_valid_q && lq_done) begin
            state_q    <= (e_log2_i == '0) ? StSelQ : StEl;
            issuing_q  <= 1'b1;
            lq_count_q <= '0;
          end
        end
        StSelQ: begin
          if (stage_done) begin
            state_q   <= StNbrQ;
            issuing_q <= 1'b1;
          end
        end
        StNbrQ: begin
          if (stage_done) begin
            state_q    <= StLqQ;
            lq_count_q <= '0;
          end
        end
        StLqQ: begin
          lq_count_q <= lq_count_q + SubW'(1);
          if (lq_done) begin
            state_q    <= StResult;
            lq_count_q <= '0;
          end
        end
        StResult: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // ===========================================================================
  // Grid release
  // ===========================================================================

  // The pair is released in the cycle after the bank request of its last read.
  logic free_now;
  logic free_issue_q;

  assign free_now = issuing_q && op_last && (state_q == StAz) && (stage_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_issue_q <= 1'b0;
      free_q       <= 1'b0;
    end else if (flush_i) begin
      free_issue_q <= 1'b0;
      free_q       <= 1'b0;
    end else begin
      free_issue_q <= free_now;
      free_q       <= free_issue_q;
    end
  end

  assign grid_free_o     = free_q;
  assign grid_free_sel_o = grid_q;

  // ===========================================================================
  // Operation pipeline
  // ===========================================================================

  // Only the valid bits and the read enables are reset. The rest is carried
  // unchanged.
  op_read_t             issue_q;
  op_data_t             data_q;
  op_keep_t [Latency:1] tail_q;
  logic     [Latency:1] tail_valid_q;
  logic     [      1:0] read_en_q;
  op_tail_t             out_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      read_en_q    <= '0;
    end else if (flush_i) begin
      tail_valid_q <= '0;
      read_en_q    <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[Latency-1:1], op_valid};
      read_en_q    <= {op_read.read, op_read.bfly};
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q <= op_read;
    data_q <= '{
        read: issue_q.read,
        bfly: issue_q.bfly,
        src: issue_q.src,
        upper_odd: issue_q.upper_odd,
        twiddle: issue_q.twiddle,
        halve: issue_q.halve
    };
    tail_q[1] <= op_keep;
    for (int d = 2; d <= Latency; d++) begin
      tail_q[d] <= tail_q[d-1];
    end
  end

  assign pipe_busy = tail_valid_q != '0;

  // The write side of a result follows from the state, which holds while
  // the pipeline is busy, so it is formed a stage early for the bank
  // requests as well.
  op_tail_t tail_view[Latency-1:Latency];

  always_comb begin
    for (int d = Latency - 1; d <= Latency; d++) begin
      tail_view[d]        = '0;
      tail_view[d].valid  = tail_valid_q[d];
      tail_view[d].write0 = tail_q[d].write0;
      tail_view[d].word0  = tail_q[d].word0;
      tail_view[d].prev   = tail_q[d].prev;
      tail_view[d].next   = tail_q[d].next;
      tail_view[d].first  = tail_q[d].first;
      tail_view[d].last   = tail_q[d].last;
      tail_view[d].single = (state_q == StSelQ);
      tail_view[d].dst    = PairZ;
      if (state_q inside {StAz, StEl}) begin
        tail_view[d].write1 = 1'b1;
        tail_view[d].dst    = PairW'(stage_q[0]);
        tail_view[d].word1  = tail_q[d].word0 | WordW'(stage_bit);
        tail_view[d].stream = (stage_q == run_last_stage);
      end
    end
  end

  assign out_tail = tail_view[Latency];

  // ===========================================================================
  // Bank requests
  // ===========================================================================

  // Each access gets a one-hot bank select in the cycle before it reaches
  // the banks, so every request field is a select among flops. The reads
  // take their rows from issue_q, the writes from the output tail.

  op_tail_t                           next_tail;
  logic     [AngBanks-1:0]            upper_sel_d;
  logic     [AngBanks-1:0]            lower_sel_d;
  logic     [AngBanks-1:0]            write0_sel_d;
  logic     [AngBanks-1:0]            write1_sel_d;
  logic     [AngBanks-1:0]            upper_sel_q;
  logic     [AngBanks-1:0]            lower_sel_q;
  logic     [AngBanks-1:0]            write0_sel_q;
  logic     [AngBanks-1:0]            write1_sel_q;
  logic     [LoanRowW-1:0]            write1_addr_q;
  logic     [LoanRowW-1:0]            write0_addr;
  cplx_t                              out0;
  cplx_t                              out1;
  logic                               issue_read;
  logic                               issue_bfly;

  assign next_tail  = tail_view[Latency-1];
  assign issue_read = read_en_q[1];
  assign issue_bfly = read_en_q[0];

  always_comb begin
    upper_sel_d  = '0;
    lower_sel_d  = '0;
    write0_sel_d = '0;
    write1_sel_d = '0;
    if (op_read.read) begin
      upper_sel_d[pair_base(op_read.src)+int'(op_read.upper_odd)] = 1'b1;
    end
    if (op_read.bfly) begin
      lower_sel_d[pair_base(op_read.src)+int'(!op_read.upper_odd)] = 1'b1;
    end
    if (next_tail.valid && next_tail.write0) begin
      write0_sel_d[pair_base(next_tail.dst)+int'(word_bank(next_tail.word0))] = 1'b1;
    end
    if (next_tail.valid && next_tail.write1) begin
      write1_sel_d[pair_base(next_tail.dst)+int'(word_bank(next_tail.word1))] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_sel_q  <= '0;
      lower_sel_q  <= '0;
      write0_sel_q <= '0;
      write1_sel_q <= '0;
    end else if (flush_i) begin
      upper_sel_q  <= '0;
      lower_sel_q  <= '0;
      write0_sel_q <= '0;
      write1_sel_q <= '0;
    end else begin
      upper_sel_q  <= upper_sel_d;
      lower_sel_q  <= lower_sel_d;
      write0_sel_q <= write0_sel_d;
      write1_sel_q <= write1_sel_d;
    end
  end

  always_ff @(posedge clk_i) begin
    write1_addr_q <= word_addr(next_tail.word1);
  end

  assign write0_addr = word_addr(tail_q[Latency].word0);

  // The power tag of the early view is not needed. The read enables and the
  // write side of the output tail remain for the bank checks only.
  logic unused_tail;
  assign unused_tail = ^{next_tail.stream, next_tail.single, next_tail.prev, next_tail.next,
                         next_tail.first, next_tail.last, issue_read, issue_bfly, out_tail.write0,
                         out_tail.write1, out_tail.dst};

  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_req
    assign bank_req_o[bank].req = upper_sel_q[bank] || lower_sel_q[bank] ||
                                  write0_sel_q[bank] || write1_sel_q[bank];
    assign bank_req_o[bank].we = write0_sel_q[bank] || write1_sel_q[bank];
    assign bank_req_o[bank].addr = ({LoanRowW{upper_sel_q[bank]}} & issue_q.upper_addr) |
                                   ({LoanRowW{lower_sel_q[bank]}} & issue_q.lower_addr) |
                                   ({LoanRowW{write0_sel_q[bank]}} & write0_addr) |
                                   ({LoanRowW{write1_sel_q[bank]}} & write1_addr_q);
    assign bank_req_o[bank].wdata = ({LoanWordW{write0_sel_q[bank]}} & out0) |
                                    ({LoanWordW{write1_sel_q[bank]}} & out1);
  end

  // ===========================================================================
  // Butterfly
  // ===========================================================================

  cplx_t                 upper;
  cplx_t                 lower;
  logic  [ LaneSatW-1:0] bfly_sat;
  logic  [LoanWordW-1:0] even_rdata;
  logic  [LoanWordW-1:0] odd_rdata;

  assign even_rdata      = bank_rdata_i[pair_base(data_q.src)];
  assign odd_rdata       = bank_rdata_i[pair_base(data_q.src)+1];
  assign upper           = !data_q.read ? '0 : data_q.upper_odd ? odd_rdata : even_rdata;
  assign lower           = !data_q.bfly ? '0 : data_q.upper_odd ? even_rdata : odd_rdata;
  assign twiddle_index_o = data_q.twiddle;

  eu_ang_bfly u_bfly (
      .clk_i    (clk_i),
      .halve_i  (data_q.halve),
      .twiddle_i(twiddle_i),
      .in0_i    (upper),
      .in1_i    (lower),
      .out0_o   (out0),
      .out1_o   (out1),
      .sat_o    (bfly_sat)
  );

  always_comb begin
    sat_o = '0;
    if (out_tail.valid) begin
      for (int part = 0; part < LaneSatW; part++) begin
        sat_o += AngSatW'(bfly_sat[part]);
      end
    end
  end

  // ===========================================================================
  // Powers and argmax
  // ===========================================================================

  logic [LocalW-1:0] out_mask;

  assign out_mask = (state_q == StAz) ? az_mask : el_mask;

  eu_ang_pow u_pow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .valid_i     (out_tail.valid),
      .stream_i    (out_tail.stream),
      .single_i    (out_tail.single),
      .prev_i      (out_tail.prev),
      .next_i      (out_tail.next),
      .first_i     (out_tail.first),
      .last_i      (out_tail.last),
      .index_lo_i  (LocalW'(out_tail.word0) & out_mask),
      .index_hi_i  (LocalW'(out_tail.word1) & out_mask),
      .lane0_i     (out0),
      .lane1_i     (out1),
      .clear_i     (pow_clear),
      .sum_lo_o    (pow_sum_lo),
      .sum_hi_o    (pow_sum_hi),
      .best_o      (pow_best),
      .best_index_o(pow_best_index),
      .busy_o      (pow_busy)
  );

  // ===========================================================================
  // Log powers
  // ===========================================================================

  // Three values per argmax: the sum below, the best and the sum above. They
  // go straight into the result register, which is free by then.
  logic        [AngPowW-1:0] lq_input;
  logic        [    LqW-1:0] lq_value;
  int unsigned               lq_slot;
  ang_res_t                  res_q;

  always_comb begin
    unique case (lq_count_q)
      SubW'(0): lq_input = pow_sum_lo;
      SubW'(1): lq_input = pow_best;
      default:  lq_input = pow_sum_hi;
    endcase
  end

  eu_ang_lq u_lq (
      .value_i(lq_input),
      .lq_o   (lq_value)
  );

  assign lq_write = ((state_q == StLqP) && !res_valid_q) || (state_q == StLqQ);
  assign lq_slot  = ((state_q == StLqQ) ? 3 : 0) + int'(lq_count_q);

  always_ff @(posedge clk_i) begin
    if (lq_write) begin
      res_q.lq[lq_slot] <= lq_value;
    end
    if (lq_write && (state_q == StLqP) && (lq_count_q == '0)) begin
      res_q.az_bin <= pow_best_index;
      res_q.valid  <= (pow_best != '0);
    end
    if (lq_write && (state_q == StLqQ) && (lq_count_q == '0)) begin
      res_q.el_bin <= AngElBinW'(pow_best_index);
    end
  end

  // ===========================================================================
  // Result register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (flush_i) begin
      res_valid_q <= 1'b0;
    end else if (res_load) begin
      res_valid_q <= 1'b1;
    end else if (res_ready_i) begin
      res_valid_q <= 1'b0;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign busy_o      = (state_q != StIdle) || res_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [1:0] owned_q;

  // pairs handed over and not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (flush_i) begin
      owned_q <= '0;
    end else begin
      if (accept) begin
        owned_q[grid_sel_i] <= 1'b1;
      end
      if (free_q) begin
        owned_q[grid_q] <= 1'b0;
      end
    end
  end

  logic                split_writes;
  logic [         3:0] grid_read;
  logic [AngBanks-1:0] bank_overlap;

  assign split_writes = word_bank(out_tail.word0) != word_bank(out_tail.word1);
  int bank_uses[AngBanks];

  // every bank at most once per cycle
  always_comb begin
    for (int b = 0; b < AngBanks; b++) begin
      bank_uses[b] = 0;
    end
    if (issue_read) begin
      bank_uses[pair_base(issue_q.src)+int'(issue_q.upper_odd)] += 1;
    end
    if (issue_bfly) begin
      bank_uses[pair_base(issue_q.src)+int'(!issue_q.upper_odd)] += 1;
    end
    if (out_tail.valid && out_tail.write0) begin
      bank_uses[pair_base(out_tail.dst)+int'(word_bank(out_tail.word0))] += 1;
    end
    if (out_tail.valid && out_tail.write1) begin
      bank_uses[pair_base(out_tail.dst)+int'(word_bank(out_tail.word1))] += 1;
    end
    for (int b = 0; b < AngBanks; b++) begin
      bank_overlap[b] = bank_uses[b] > 1;
    end
    for (int b = 0; b < 4; b++) begin
      grid_read[b] = bank_uses[BankGrid+b] != 0;
    end
  end
`endif

  `EU_ASSERT(no_bank_conflict, bank_overlap == '0)
  `EU_ASSERT(butterfly_banks_differ, op_read.bfly |-> word_bank(read_p) != word_bank(read_q))
  `EU_ASSERT(write_banks_differ, (out_tail.valid && out_tail.write1) |-> split_writes)
  `EU_ASSERT(grid_read_owned,
             ((grid_read[1:0] == '0) || owned_q[0]) && ((grid_read[3:2] == '0) || owned_q[1]))
  `EU_ASSERT(no_request_without_loan, !loan_i |-> bank_req_o == '0)
  `EU_ASSERT(read_sel_registered,
             upper_sel_q == (issue_read ? AngBanks'(1) << (pair_base(issue_q.src) +
                                                          int'(issue_q.upper_odd)) : '0))
  `EU_ASSERT(write_sel_registered,
             write1_sel_q == ((out_tail.valid && out_tail.write1) ? AngBanks'(1) << (pair_base(
                                  out_tail.dst) + int'(word_bank(out_tail.word1))) : '0))
  `EU_ASSERT(table_banks_unused, bank_req_o[BankTable+:BankGrid] == '0)
  // a flush withdraws either offer
  `EU_ASSERT(res_stable, (res_valid_o && !res_ready_i && !flush_i) |=> (res_valid_o && $stable
                         (res_o)))
  `EU_ASSERT(grid_stable, (grid_valid_i && !grid_ready_o && !flush_i) |=> (grid_valid_i && $stable
                          (grid_sel_i)))
  `EU_ASSERT(result_written_free, lq_write |-> !res_valid_q)
  `EU_ASSERT(grid_accept_idle, accept |-> !pipe_busy && !pow_busy)
  `EU_ASSERT(free_owned, grid_free_o |-> owned_q[grid_free_sel_o])
  `EU_ASSERT_KNOWN(state_known, state_q)
  `EU_ASSERT_KNOWN(req_known, bank_req_o)

  // the loan is only checked
  logic unused_loan;
  assign unused_loan = loan_i;

endmodule
