// =============================================================================
// eu_loan_check.sv : accumulator bank reads before writes
// =============================================================================

module eu_loan_check
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      job_start_i,
    input logic                      loan_i,
    input bank_req_t [LoanBanks-1:0] loan_req_i,
    // RAM ports
    input bank_req_t [ NciBanks-1:0] port_i
);

  localparam int unsigned CountW = 32;

  typedef logic [NciDepth-1:0] bank_bits_t;

  // ===========================================================================
  // Loan and job starts
  // ===========================================================================

  logic              loan_q;
  logic              loan_start;
  logic [CountW-1:0] loan_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loan_q       <= 1'b0;
      loan_cycle_q <= '0;
    end else begin
      loan_q       <= loan_i;
      loan_cycle_q <= loan_start ? CountW'(1) : loan_cycle_q + CountW'(1);
    end
  end

  assign loan_start = loan_i && !loan_q;

  function automatic string borrower(int unsigned bank);
    if (bank < BankTable + AngBanks) return "eu_ang";
    if (bank < BankHold + HoldBanks) return "eu_det hold";
    if (bank < BankCm + CmBanks) return "eu_cm queue";
    return "eu_cm writer";
  endfunction

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  // The written bits start empty in the first cycle of a loan, so a write in
  // that cycle already counts. A job start clears them as well, because the
  // rule holds per job even if a loan were to outlast one.
  for (genvar bank = 0; bank < LoanBanks; bank++) begin : gen_lent
    localparam string Owner = borrower(bank);

    bank_bits_t written_q;
    bank_bits_t written;
    bank_req_t  request;
    logic       read;
    logic       seen;

    assign request = loan_req_i[bank];
    assign read    = loan_i && request.req && !request.we;
    assign written = (loan_start || job_start_i) ? '0 : written_q;
    assign seen    = written[request.addr];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else begin
        written_q <= written;
        if (loan_i && request.req && request.we) begin
          written_q[request.addr] <= 1'b1;
        end
      end
    end

    loan_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> seen)
    else
      $error(
          "%m: loan_read_written, bank %0d (%s) word %0d read before it was written, cycle %0d of the loan",
          bank,
          Owner,
          request.addr,
          loan_cycle_q
      );

    loan_outside :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !loan_i |-> !request.req)
    else
      $error(
          "%m: loan_outside, bank %0d (%s) requested outside the loan, word %0d, write %0b",
          bank,
          Owner,
          request.addr,
          request.we
      );
  end

  // ===========================================================================
  // Own use
  // ===========================================================================

  // eu_nci's own accesses are those at the RAM ports while no bank is lent.
  // Writes of the borrowers are not counted, since the range pass ends a job.
  for (genvar bank = 0; bank < NciBanks; bank++) begin : gen_own
    bank_bits_t written_q;
    bank_bits_t written;
    bank_req_t  request;
    logic       read;
    logic       seen;

    assign request = port_i[bank];
    assign read    = !loan_i && request.req && !request.we;
    assign written = job_start_i ? '0 : written_q;
    assign seen    = written[request.addr];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else begin
        written_q <= written;
        if (!loan_i && request.req && request.we) begin
          written_q[request.addr] <= 1'b1;
        end
      end
    end

    nci_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> seen)
    else
      $error(
          "%m: nci_read_written, bank %0d word %0d read before it was written in the job",
          bank,
          request.addr
      );
  end

  // ===========================================================================
  // Checked reads
  // ===========================================================================

  // The counts show that a test exercised the checks at all
  logic [LoanBanks-1:0] lent_read;
  logic [ NciBanks-1:0] own_read;
  logic [   CountW-1:0] lent_reads_q;
  logic [   CountW-1:0] own_reads_q;

  for (genvar bank = 0; bank < LoanBanks; bank++) begin : gen_lent_read
    assign lent_read[bank] = gen_lent[bank].read;
  end

  for (genvar bank = 0; bank < NciBanks; bank++) begin : gen_own_read
    assign own_read[bank] = gen_own[bank].read;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lent_reads_q <= '0;
      own_reads_q  <= '0;
    end else begin
      lent_reads_q <= lent_reads_q + CountW'($countones(lent_read));
      own_reads_q  <= own_reads_q + CountW'($countones(own_read));
    end
  end

  final begin
    $display("LOAN CHECK lent reads %0d, own reads %0d", lent_reads_q, own_reads_q);
  end

endmodule

bind eu_nci eu_loan_check u_loan_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_start_i(job_start_i),
    .loan_i(loan_i),
    .loan_req_i(loan_req_i),
    .port_i({
      {gen_bank[31].ram_req, gen_bank[31].ram_we, gen_bank[31].ram_row, gen_bank[31].ram_wdata},
      {gen_bank[30].ram_req, gen_bank[30].ram_we, gen_bank[30].ram_row, gen_bank[30].ram_wdata},
      {gen_bank[29].ram_req, gen_bank[29].ram_we, gen_bank[29].ram_row, gen_bank[29].ram_wdata},
      {gen_bank[28].ram_req, gen_bank[28].ram_we, gen_bank[28].ram_row, gen_bank[28].ram_wdata},
      {gen_bank[27].ram_req, gen_bank[27].ram_we, gen_bank[27].ram_row, gen_bank[27].ram_wdata},
      {gen_bank[26].ram_req, gen_bank[26].ram_we, gen_bank[26].ram_row, gen_bank[26].ram_wdata},
      {gen_bank[25].ram_req, gen_bank[25].ram_we, gen_bank[25].ram_row, gen_bank[25].ram_wdata},
      {gen_bank[24].ram_req, gen_bank[24].ram_we, gen_bank[24].ram_row, gen_bank[24].ram_wdata},
      {gen_bank[23].ram_req, gen_bank[23].ram_we, gen_bank[23].ram_row, gen_bank[23].ram_wdata},
      {gen_bank[22].ram_req, gen_bank[22].ram_we, gen_bank[22].ram_row, gen_bank[22].ram_wdata},
      {gen_bank[21].ram_req, gen_bank[21].ram_we, gen_bank[21].ram_row, gen_bank[21].ram_wdata},
      {gen_bank[20].ram_req, gen_bank[20].ram_we, gen_bank[20].ram_row, gen_bank[20].ram_wdata},
      {gen_bank[19].ram_req, gen_bank[19].ram_we, gen_bank[19].ram_row, gen_bank[19].ram_wdata},
      {gen_bank[18].ram_req, gen_bank[18].ram_we, gen_bank[18].ram_row, gen_bank[18].ram_wdata},
      {gen_bank[17].ram_req, gen_bank[17].ram_we, gen_bank[17].ram_row, gen_bank[17].ram_wdata},
      {gen_bank[16].ram_req, gen_bank[16].ram_we, gen_bank[16].ram_row, gen_bank[16].ram_wdata},
      {gen_bank[15].ram_req, gen_bank[15].ram_we, gen_bank[15].ram_row, gen_bank[15].ram_wdata},
      {gen_bank[14].ram_req, gen_bank[14].ram_we, gen_bank[14].ram_row, gen_bank[14].ram_wdata},
      {gen_bank[13].ram_req, gen_bank[13].ram_we, gen_bank[13].ram_row, gen_bank[13].ram_wdata},
      {gen_bank[12].ram_req, gen_bank[12].ram_we, gen_bank[12].ram_row, gen_bank[12].ram_wdata},
      {gen_bank[11].ram_req, gen_bank[11].ram_we, gen_bank[11].ram_row, gen_bank[11].ram_wdata},
      {gen_bank[10].ram_req, gen_bank[10].ram_we, gen_bank[10].ram_row, gen_bank[10].ram_wdata},
      {gen_bank[9].ram_req, gen_bank[9].ram_we, gen_bank[9].ram_row, gen_bank[9].ram_wdata},
      {gen_bank[8].ram_req, gen_bank[8].ram_we, gen_bank[8].ram_row, gen_bank[8].ram_wdata},
      {gen_bank[7].ram_req, gen_bank[7].ram_we, gen_bank[7].ram_row, gen_bank[7].ram_wdata},
      {gen_bank[6].ram_req, gen_bank[6].ram_we, gen_bank[6].ram_row, gen_bank[6].ram_wdata},
      {gen_bank[5].ram_req, gen_bank[5].ram_we, gen_bank[5].ram_row, gen_bank[5].ram_wdata},
      {gen_bank[4].ram_req, gen_bank[4].ram_we, gen_bank[4].ram_row, gen_bank[4].ram_wdata},
      {gen_bank[3].ram_req, gen_bank[3].ram_we, gen_bank[3].ram_row, gen_bank[3].ram_wdata},
      {gen_bank[2].ram_req, gen_bank[2].ram_we, gen_bank[2].ram_row, gen_bank[2].ram_wdata},
      {gen_bank[1].ram_req, gen_bank[1].ram_we, gen_bank[1].ram_row, gen_bank[1].ram_wdata},
      {gen_bank[0].ram_req, gen_bank[0].ram_we, gen_bank[0].ram_row, gen_bank[0].ram_wdata}
    })
);
