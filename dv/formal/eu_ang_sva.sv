// =============================================================================
// eu_ang_sva.sv : bank loan check of eu_ang
// =============================================================================

module eu_ang_sva
  import eu_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     loan_i,
    input bank_req_t [AngBanks-1:0] bank_req_o
);

  logic [AngBanks-1:0] requests;

  for (genvar bank = 0; bank < AngBanks; bank++) begin : gen_request
    assign requests[bank] = bank_req_o[bank].req;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // ang_loan: no lent bank is requested outside the loan

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ang_loan : assert (loan_i || (requests == '0));
    end
  end

`else

  ang_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !loan_i |-> requests == '0)
  else $error("%m: ang_loan, banks %h requested", requests);

`endif

endmodule

bind eu_ang eu_ang_sva u_ang_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .loan_i    (loan_i),
    .bank_req_o(bank_req_o)
);
