// =============================================================================
// eu_nci_acc.sv : square-law power and channel accumulation
// =============================================================================

`include "eu_assert.svh"

module eu_nci_acc
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic                                   job_start_i,
    input  logic        [NciShiftW-1:0]            shift_i,
    input  logic                                   take_i,
    input  fft_out_t                               in_i,
    input  logic        [ HalfBinW-1:0]            base_i,
    input  bank_words_t                            bank_rdata_i,
    output bank_mask_t                             next_mask_o,
    output bank_mask_t                             rd_mask_o,
    output logic        [  NciRowW-1:0]            rd_row_o,
    output bank_mask_t                             wr_mask_o,
    output logic        [  NciRowW-1:0]            wr_row_o,
    output logic        [          1:0][WordW-1:0] wr_data_o,
    output logic                                   filled_o,
    output logic        [  SatCntW-1:0]            sat_count_o,
    output logic                                   busy_o
);

  // Both bank masks are decoded a stage early into registers, so the banks
  // see only flops. The read goes out with the squares and its write-back
  // with the sum, three cycles later. The same cell returns only after
  // V * D/2 >= 16 pairs, so the pipeline needs no forwarding. It never stalls:
  // bubbles move through it like pairs.

  typedef struct packed {
    logic [TileBinW-1:0] slot;
    logic [HalfBinW-1:0] pair;
    logic                row_end;
  } cell_tag_t;

  localparam int unsigned SumW = PowerW + 2;
  localparam logic [PowerW-1:0] PowerMax = '1;

  // The square of a 16-bit value is at most 2^30, so 31 bits hold it.
  function automatic logic [PowerW-1:0] square(input logic signed [IqW-1:0] value);
    return PowerW'(value * value);
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic            in_valid_q;
  cplx_t     [1:0] sample_q;
  cell_tag_t       in_tag_q;
  logic            in_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= take_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      sample_q[0]      <= in_i.x0;
      sample_q[1]      <= in_i.x1;
      in_tag_q.slot    <= in_i.tag.slot;
      in_tag_q.pair    <= base_i | in_i.k;
      in_first_q       <= in_i.tag.first_chan;
      in_tag_q.row_end <= in_i.tag.last_chan && in_i.tag.last_bin && in_i.last;
    end
  end

  // Accumulator read
  bank_mask_t               rd_mask_d;
  bank_mask_t               rd_mask_q;
  logic       [NciRowW-1:0] rd_row_q;

  // A flush clears the mask registers, not the decoded masks, which keeps
  // flush_i off the sweep's and write-out's checks against next_mask_o.
  always_comb begin
    rd_mask_d = '0;
    if (in_valid_q && !in_first_q) begin
      rd_mask_d = bank_bit(locate(in_tag_q.slot, 1'b0, in_tag_q.pair).bank) |
          bank_bit(locate(in_tag_q.slot, 1'b1, in_tag_q.pair).bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_mask_q <= '0;
    end else if (flush_i) begin
      rd_mask_q <= '0;
    end else begin
      rd_mask_q <= rd_mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_row_q <= locate(in_tag_q.slot, 1'b0, in_tag_q.pair).row;
  end

  assign rd_mask_o = rd_mask_q;
  assign rd_row_o  = rd_row_q;

  // ===========================================================================
  // Squares
  // ===========================================================================

  logic                        square_valid_q;
  logic      [3:0][PowerW-1:0] square_q;
  cell_tag_t                   square_tag_q;
  logic                        square_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= in_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      square_q[0] <= square(sample_q[0].i);
      square_q[1] <= square(sample_q[0].q);
      square_q[2] <= square(sample_q[1].i);
      square_q[3] <= square(sample_q[1].q);
      square_tag_q <= in_tag_q;
      square_first_q <= in_first_q;
    end
  end

  // ===========================================================================
  // Power
  // ===========================================================================

  logic                      power_valid_q;
  logic      [1:0][PowerW:0] power_q;
  cell_tag_t                 power_tag_q;
  logic                      power_first_q;
  logic      [1:0][PowerW:0] power;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      power[half] = ({1'b0, square_q[2*half]} + {1'b0, square_q[2*half+1]}) >> shift_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= square_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      power_q       <= power;
      power_tag_q   <= square_tag_q;
      power_first_q <= square_first_q;
    end
  end

  // ===========================================================================
  // Old sum
  // ===========================================================================

  logic                        old_valid_q;
  logic      [1:0][  PowerW:0] addend_q;
  logic      [1:0][PowerW-1:0] old_q;
  cell_tag_t                   old_tag_q;
  logic      [1:0][PowerW-1:0] old;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      old[half] = '0;
      if (!power_first_q) begin
        old[half] =
            bank_rdata_i[locate(power_tag_q.slot, half[0], power_tag_q.pair).bank][PowerW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_valid_q <= 1'b0;
    end else begin
      old_valid_q <= power_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid_q) begin
      addend_q  <= power_q;
      old_q     <= old;
      old_tag_q <= power_tag_q;
    end
  end

  // ===========================================================================
  // Saturating sum
  // ===========================================================================

  logic                   sum_valid_q;
  logic [1:0][PowerW-1:0] sum_q;
  logic                   sum_row_end_q;
  logic [1:0][  SumW-1:0] sum_wide;
  logic [1:0]             saturated;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      sum_wide[half]  = {2'b00, old_q[half]} + {1'b0, addend_q[half]};
      saturated[half] = |sum_wide[half][SumW-1:PowerW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= old_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (old_valid_q) begin
      for (int half = 0; half < 2; half++) begin
        sum_q[half] <= saturated[half] ? PowerMax : sum_wide[half][PowerW-1:0];
      end
      sum_row_end_q <= old_tag_q.row_end;
    end
  end

  // Write-back
  bank_mask_t               wr_mask_d;
  bank_mask_t               wr_mask_q;
  logic       [NciRowW-1:0] wr_row_q;

  always_comb begin
    wr_mask_d = '0;
    if (old_valid_q) begin
      wr_mask_d = bank_bit(locate(old_tag_q.slot, 1'b0, old_tag_q.pair).bank) |
          bank_bit(locate(old_tag_q.slot, 1'b1, old_tag_q.pair).bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_mask_q <= '0;
    end else if (flush_i) begin
      wr_mask_q <= '0;
    end else begin
      wr_mask_q <= wr_mask_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_row_q <= locate(old_tag_q.slot, 1'b0, old_tag_q.pair).row;
  end

  assign next_mask_o  = rd_mask_d | wr_mask_d;
  assign wr_mask_o    = wr_mask_q;
  assign wr_row_o     = wr_row_q;
  assign wr_data_o[0] = {1'b0, sum_q[0]};
  assign wr_data_o[1] = {1'b0, sum_q[1]};
  assign filled_o     = sum_valid_q && sum_row_end_q;
  assign busy_o       = in_valid_q || square_valid_q || power_valid_q || old_valid_q || sum_valid_q;

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [SatCntW-1:0] sat_count_q;
  logic [  SatCntW:0] sat_count_next;

  assign sat_count_next = {1'b0, sat_count_q} + (SatCntW + 1)'(saturated[0] && old_valid_q)
                        + (SatCntW + 1)'(saturated[1] && old_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_count_q <= '0;
    end else if (job_start_i) begin
      sat_count_q <= '0;
    end else if (old_valid_q && !flush_i) begin
      sat_count_q <= sat_count_next[SatCntW] ? '1 : sat_count_next[SatCntW-1:0];
    end
  end

  assign sat_count_o = sat_count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned CellW = TileBinW + HalfBinW;

  logic                   reading;
  logic       [CellW-1:0] read_cell;
  logic       [CellW-1:0] power_cell;
  logic       [CellW-1:0] old_cell;
  logic       [CellW-1:0] sum_cell_q;
  logic       [      1:0] old_flags;
  bank_mask_t             read_history_q[3];

  assign reading    = square_valid_q && !square_first_q;
  assign read_cell  = {square_tag_q.slot, square_tag_q.pair};
  assign power_cell = {power_tag_q.slot, power_tag_q.pair};
  assign old_cell   = {old_tag_q.slot, old_tag_q.pair};

  always_ff @(posedge clk_i) begin
    if (old_valid_q) begin
      sum_cell_q <= old_cell;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_history_q <= '{default: '0};
    end else begin
      read_history_q <= '{rd_mask_q, read_history_q[0], read_history_q[1]};
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      old_flags[half] =
          bank_rdata_i[locate(power_tag_q.slot, half[0], power_tag_q.pair).bank][PowerW];
    end
  end

  // The accumulation owns its banks outright, so its read pair and the
  // write-back pair three cycles behind must never share a bank.
  `EU_ASSERT(acc_read_pair_split, reading |-> $countones(rd_mask_q) == 2)
  `EU_ASSERT(acc_read_with_square, (rd_mask_q != '0) == reading)
  `EU_ASSERT(acc_write_pair_split, sum_valid_q |-> $countones(wr_mask_q) == 2)
  `EU_ASSERT(acc_write_with_sum, (wr_mask_q != '0) == sum_valid_q)
  `EU_ASSERT(acc_write_back_distance,
             sum_valid_q && read_history_q[2] != '0 |-> wr_mask_q == read_history_q[2])
  `EU_ASSERT(acc_no_self_conflict, (rd_mask_q & wr_mask_q) == '0)
  `EU_ASSERT(acc_no_read_behind_power, reading && power_valid_q |-> read_cell != power_cell)
  `EU_ASSERT(acc_no_read_behind_old, reading && old_valid_q |-> read_cell != old_cell)
  `EU_ASSERT(acc_no_read_behind_sum, reading && sum_valid_q |-> read_cell != sum_cell_q)
  `EU_ASSERT(acc_old_sum_has_no_flag, power_valid_q && !power_first_q |-> old_flags == '0)
  `EU_ASSERT_KNOWN(acc_take_known, take_i)
`endif

endmodule
