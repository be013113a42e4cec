// =============================================================================
// eu_nci_sva.sv : bank loan and bank conflict checks of eu_nci
// =============================================================================

// The user masks, rows and data, the choices made for the next cycle and the
// port of each RAM (gen_bank) are internal signals of eu_nci. A user's mask
// is its registered request, one bit per bank.

module eu_nci_sva
  import eu_pkg::*;
  import eu_nci_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   flush_i,
    input logic                                   loan_i,
    input bank_req_t   [LoanBanks-1:0]            loan_req_i,
    // registered requests
    input bank_mask_t                             acc_rd_i,
    input bank_mask_t                             acc_wr_i,
    input bank_mask_t                             flag_rd_i,
    input bank_mask_t                             flag_wr_i,
    input bank_mask_t                             stream_i,
    input bank_mask_t                             wout_i,
    input logic        [  NciRowW-1:0]            acc_rd_row_i,
    input logic        [  NciRowW-1:0]            acc_wr_row_i,
    input logic        [  NciRowW-1:0]            flag_rd_row_i,
    input logic        [  NciRowW-1:0]            flag_wr_row_i,
    input logic        [  NciRowW-1:0]            stream_row_i,
    input group_rows_t                            wout_rows_i,
    input logic        [          1:0][WordW-1:0] acc_wr_data_i,
    input logic        [    WordW-1:0]            flag_wr_data_i,
    // banks chosen for the next cycle
    input bank_mask_t                             acc_next_i,
    input bank_mask_t                             sweep_next_i,
    input bank_mask_t                             wout_next_i,
    // RAM ports
    input bank_req_t   [ NciBanks-1:0]            port_i
);

  // ===========================================================================
  // Users of each bank
  // ===========================================================================

  bank_mask_t acc_q;
  bank_mask_t sweep_q;
  bank_mask_t wout_q;
  logic       chosen_ok;

  // A flush cancels the choices of its cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      acc_q   <= '0;
      sweep_q <= '0;
      wout_q  <= '0;
    end else begin
      acc_q   <= acc_next_i;
      sweep_q <= sweep_next_i;
      wout_q  <= wout_next_i;
    end
  end

  assign chosen_ok = ((acc_rd_i | acc_wr_i) == acc_q)
                  && ((flag_rd_i | flag_wr_i | stream_i) == sweep_q) && (wout_i == wout_q);

  // ===========================================================================
  // Port of each bank
  // ===========================================================================

  logic [ NciBanks-1:0] single;
  logic [ NciBanks-1:0] port_ok;
  logic [LoanBanks-1:0] lent_ok;
  logic [LoanBanks-1:0] kept_ok;

  for (genvar bank = 0; bank < NciBanks; bank++) begin : gen_port
    localparam int unsigned Half = (bank >> 2) & 1;
    localparam int unsigned Group = bank >> 3;

    logic [4:0] user;
    logic       acc_both;
    logic       port_match;
    bank_req_t  want;

    assign user = {
      acc_rd_i[bank] || acc_wr_i[bank], flag_rd_i[bank], flag_wr_i[bank], stream_i[bank], wout_i[bank]
    };
    assign single[bank] = (user & (user - 5'd1)) == '0;
    assign acc_both = acc_rd_i[bank] && acc_wr_i[bank];

    // Request of the only user, if any
    always_comb begin
      want = '0;
      case (1'b1)
        acc_rd_i[bank]:  want = '{req: 1'b1, we: 1'b0, addr: acc_rd_row_i, wdata: '0};
        acc_wr_i[bank]:  want = '{req: 1'b1, we: 1'b1, addr: acc_wr_row_i, wdata: acc_wr_data_i[Half]};
        flag_rd_i[bank]: want = '{req: 1'b1, we: 1'b0, addr: flag_rd_row_i, wdata: '0};
        flag_wr_i[bank]: want = '{req: 1'b1, we: 1'b1, addr: flag_wr_row_i, wdata: flag_wr_data_i};
        stream_i[bank]:  want = '{req: 1'b1, we: 1'b0, addr: stream_row_i, wdata: '0};
        wout_i[bank]:    want = '{req: 1'b1, we: 1'b0, addr: wout_rows_i[Group], wdata: '0};
        default:         want = '0;
      endcase
    end

    assign port_match = (port_i[bank].req == want.req)
                     && (!want.req || (port_i[bank].we == want.we) && (port_i[bank].addr == want.addr))
                     && (!want.we || (port_i[bank].wdata == want.wdata));

    // A lent bank follows the borrower instead, and an idle port may carry
    // any address and data. Outside the loan it is requested only by its
    // own users.
    if (bank < LoanBanks) begin : gen_lent
      assign port_ok[bank] = loan_i || !single[bank] || acc_both || port_match;
      assign lent_ok[bank] = (port_i[bank].req == loan_req_i[bank].req)
                          && (!loan_req_i[bank].req || (port_i[bank] == loan_req_i[bank]));
      assign kept_ok[bank] = (port_i[bank].req == (user != '0));
    end else begin : gen_own
      assign port_ok[bank] = !single[bank] || acc_both || port_match;
    end
  end

  logic [LoanBanks-1:0] own_lent;

  assign own_lent = LoanBanks'(acc_rd_i | acc_wr_i | flag_rd_i | flag_wr_i | stream_i | wout_i);

  // ===========================================================================
  // Properties
  // ===========================================================================

  // nci_loan: during the loan a lent bank has no own user and follows the
  //   borrower, and outside it no borrower request reaches a lent bank
  // nci_banks: no bank has two users, every user's request is the one it
  //   chose in the cycle before, and every bank outside the loan carries the
  //   request of its user

  // The accumulation's read and its own write-back three cycles later fall in
  // different banks only because the FFT delivers the pairs in order, so that
  // pair is left to acc_no_self_conflict in simulation and counts as one user
  // here.

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      nci_loan : assert (loan_i ? ((own_lent == '0) && (lent_ok == '1)) : (kept_ok == '1));
      nci_banks : assert ((single == '1) && chosen_ok && (port_ok == '1));
    end
  end

`else

  nci_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loan_i |-> own_lent == '0)
  else $error("%m: nci_loan, own users %h on lent banks", own_lent);

  nci_loan_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loan_i |-> lent_ok == '1)
  else $error("%m: nci_loan_port, banks %h", ~lent_ok);

  nci_loan_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !loan_i |-> kept_ok == '1)
  else $error("%m: nci_loan_kept, banks %h requested outside the loan", ~kept_ok);

  nci_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single == '1)
  else $error("%m: nci_banks, banks %h with two users", ~single);

  nci_banks_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chosen_ok)
  else $error("%m: nci_banks_chosen, a request not chosen in the cycle before");

  nci_banks_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_ok == '1)
  else $error("%m: nci_banks_port, banks %h", ~port_ok);

`endif

endmodule

bind eu_nci eu_nci_sva u_nci_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(flush_i),
    .loan_i(loan_i),
    .loan_req_i(loan_req_i),
    .acc_rd_i(acc_rd_mask),
    .acc_wr_i(acc_wr_mask),
    .flag_rd_i(flag_rd_mask),
    .flag_wr_i(flag_wr_mask),
    .stream_i(stream_mask),
    .wout_i(wout_mask),
    .acc_rd_row_i(acc_rd_row),
    .acc_wr_row_i(acc_wr_row),
    .flag_rd_row_i(flag_rd_row),
    .flag_wr_row_i(flag_wr_row),
    .stream_row_i(stream_row),
    .wout_rows_i(wout_rows),
    .acc_wr_data_i(acc_wr_data),
    .flag_wr_data_i(flag_wr_data),
    .acc_next_i(acc_next),
    .sweep_next_i(sweep_next),
    .wout_next_i(u_wout.read_go ? u_wout.read_mask : '0),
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
