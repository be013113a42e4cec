// =============================================================================
// eu_nci_sva.sv : bank loan check of eu_nci
// =============================================================================

// While loan_i is high, no own user of eu_nci may request a lent bank, and
// each lent bank's RAM port must carry exactly the borrower's request. The
// user masks and the port of each RAM (gen_bank) are internal signals.

module eu_nci_sva
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       loan_i,
    input bank_mask_t                 users_i,
    input bank_req_t  [LoanBanks-1:0] loan_req_i,
    input bank_req_t  [LoanBanks-1:0] port_i
);

  // ===========================================================================
  // Lent banks
  // ===========================================================================

  logic [LoanBanks-1:0] own_lent;
  logic [LoanBanks-1:0] port_ok;
  logic                 unused_users;

  assign own_lent     = users_i[LoanBanks-1:0];
  assign unused_users = ^users_i[NciBanks-1:LoanBanks];

  // An idle port may carry any address and data
  for (genvar bank = 0; bank < LoanBanks; bank++) begin : gen_port
    assign port_ok[bank] = (port_i[bank].req == loan_req_i[bank].req)
                        && (!loan_req_i[bank].req || (port_i[bank] == loan_req_i[bank]));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // nci_loan: a lent bank has no own user and follows the borrower

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      nci_loan : assert (!loan_i || ((own_lent == '0) && (port_ok == '1)));
    end
  end

`else

  nci_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loan_i |-> own_lent == '0)
  else $error("%m: nci_loan, own users %h on lent banks", own_lent);

  nci_loan_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loan_i |-> port_ok == '1)
  else $error("%m: nci_loan_port, banks %h", ~port_ok);

`endif

endmodule

bind eu_nci eu_nci_sva u_nci_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .loan_i(loan_i),
    .users_i(acc_rd_mask | acc_wr_mask | flag_rd_mask | flag_wr_mask | stream_mask | wout_mask),
    .loan_req_i(loan_req_i),
    .port_i({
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
