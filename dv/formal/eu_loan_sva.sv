// =============================================================================
// eu_loan_sva.sv : borrowers of the lent accumulator banks
// =============================================================================

// The borrowers' requests meet in eu_top, where they are placed on eu_nci's
// loan port. Bank b of the loan belongs to exactly one borrower: eu_ang from
// BankTable, eu_det's snapshot holds from BankHold, eu_cm's prefetch queue
// from BankCm and its writer from BankCmWr.

module eu_loan_sva
  import eu_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     loan_i,
    // requests and read data of each borrower
    input bank_req_t [ AngBanks-1:0]                ang_req_i,
    input logic      [ AngBanks-1:0][LoanWordW-1:0] ang_rdata_i,
    input bank_req_t [HoldBanks-1:0]                hold_req_i,
    input logic      [HoldBanks-1:0][LoanWordW-1:0] hold_rdata_i,
    input bank_req_t [  CmBanks-1:0]                queue_req_i,
    input logic      [  CmBanks-1:0][LoanWordW-1:0] queue_rdata_i,
    input bank_req_t [CmWrBanks-1:0]                writer_req_i,
    input logic      [CmWrBanks-1:0][LoanWordW-1:0] writer_rdata_i,
    // eu_nci's loan port
    input bank_req_t [LoanBanks-1:0]                loan_req_i,
    input logic      [LoanBanks-1:0][LoanWordW-1:0] loan_rdata_i
);

  localparam int unsigned Borrowers = 4;
  localparam int unsigned CountW = 3;

  typedef logic [LoanBanks-1:0] lent_mask_t;

  localparam int unsigned First[Borrowers] = '{BankTable, BankHold, BankCm, BankCmWr};
  localparam int unsigned Banks[Borrowers] = '{AngBanks, HoldBanks, CmBanks, CmWrBanks};

  // ===========================================================================
  // Bank map
  // ===========================================================================

  // Owners of each lent bank, counted from the map, and the requests of
  // each borrower placed on the banks it owns
  function automatic logic map_ok();
    for (int bank = 0; bank < LoanBanks; bank++) begin
      int owners = 0;
      for (int borrower = 0; borrower < Borrowers; borrower++) begin
        if ((bank >= First[borrower]) && (bank < First[borrower] + Banks[borrower])) begin
          owners++;
        end
      end
      if (owners != 1) return 1'b0;
    end
    for (int borrower = 0; borrower < Borrowers; borrower++) begin
      if (First[borrower] + Banks[borrower] > LoanBanks) return 1'b0;
    end
    return 1'b1;
  endfunction

  bank_req_t  [LoanBanks-1:0]                owner_req;
  logic       [LoanBanks-1:0][LoanWordW-1:0] owner_rdata;
  lent_mask_t [Borrowers-1:0]                wants;
  logic       [LoanBanks-1:0]                port_ok;
  logic       [LoanBanks-1:0]                overlap;
  logic                                      rdata_ok;

  always_comb begin
    owner_req = '0;
    wants     = '0;
    for (int bank = 0; bank < AngBanks; bank++) begin
      owner_req[BankTable+bank] = ang_req_i[bank];
      wants[0][BankTable+bank]  = ang_req_i[bank].req;
    end
    for (int bank = 0; bank < HoldBanks; bank++) begin
      owner_req[BankHold+bank] = hold_req_i[bank];
      wants[1][BankHold+bank]  = hold_req_i[bank].req;
    end
    for (int bank = 0; bank < CmBanks; bank++) begin
      owner_req[BankCm+bank] = queue_req_i[bank];
      wants[2][BankCm+bank]  = queue_req_i[bank].req;
    end
    for (int bank = 0; bank < CmWrBanks; bank++) begin
      owner_req[BankCmWr+bank] = writer_req_i[bank];
      wants[3][BankCmWr+bank]  = writer_req_i[bank].req;
    end
  end

  always_comb begin
    rdata_ok = 1'b1;
    for (int bank = 0; bank < AngBanks; bank++) begin
      rdata_ok &= (ang_rdata_i[bank] == loan_rdata_i[BankTable+bank]);
    end
    for (int bank = 0; bank < HoldBanks; bank++) begin
      rdata_ok &= (hold_rdata_i[bank] == loan_rdata_i[BankHold+bank]);
    end
    for (int bank = 0; bank < CmBanks; bank++) begin
      rdata_ok &= (queue_rdata_i[bank] == loan_rdata_i[BankCm+bank]);
    end
    for (int bank = 0; bank < CmWrBanks; bank++) begin
      rdata_ok &= (writer_rdata_i[bank] == loan_rdata_i[BankCmWr+bank]);
    end
  end

  // A bank's port request is its owner's, whatever the other borrowers ask
  for (genvar bank = 0; bank < LoanBanks; bank++) begin : gen_bank
    logic [CountW-1:0] askers;

    always_comb begin
      askers = '0;
      for (int borrower = 0; borrower < Borrowers; borrower++) begin
        askers = askers + CountW'(wants[borrower][bank]);
      end
    end

    assign overlap[bank] = askers > CountW'(1);
    assign port_ok[bank] = (loan_req_i[bank] == owner_req[bank]);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // loan_owner: every lent bank belongs to one borrower, no two borrowers
  //   request one bank in a cycle, and the loan port carries exactly each
  //   bank's owner's request
  // loan_rdata: every borrower reads its own banks
  // loan_borrowers: no borrower requests a bank outside the loan

  logic owner_ok;
  logic [Borrowers-1:0] outside;

  assign owner_ok = map_ok() && (overlap == '0) && (port_ok == '1);

  for (genvar borrower = 0; borrower < Borrowers; borrower++) begin : gen_borrower
    assign outside[borrower] = !loan_i && (wants[borrower] != '0);
  end

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      loan_owner : assert (owner_ok);
      loan_rdata : assert (rdata_ok);
    end
  end

`else

  loan_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_ok)
  else $error("%m: loan_owner, banks %h asked twice, banks %h off their owner", overlap, ~port_ok);

  loan_rdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdata_ok)
  else $error("%m: loan_rdata, a borrower reads another bank");

  loan_borrowers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outside == '0)
  else $error("%m: loan_borrowers, borrowers %b request banks outside the loan", outside);

`endif

endmodule

bind eu_top eu_loan_sva u_loan_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .loan_i        (loan),
    .ang_req_i     (ang_bank_req),
    .ang_rdata_i   (ang_bank_rdata),
    .hold_req_i    (hold_req),
    .hold_rdata_i  (hold_rdata),
    .queue_req_i   (cm_bank_req),
    .queue_rdata_i (cm_bank_rdata),
    .writer_req_i  (cm_wr_bank_req),
    .writer_rdata_i(cm_wr_bank_rdata),
    .loan_req_i    (loan_req),
    .loan_rdata_i  (loan_rdata)
);
