// =============================================================================
// eu_rr_arb_sva.sv : grant bound and grant checks of eu_rr_arb
// =============================================================================

// A client whose request stays high is granted before Clients - 1 advances
// have gone to other clients. A request that drops starts its count afresh.

module eu_rr_arb_sva #(
    parameter int unsigned Clients = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [        Clients-1:0] req_i,
    input logic                       advance_i,
    input logic [        Clients-1:0] grant_o,
    input logic [$clog2(Clients)-1:0] index_o,
    input logic                       valid_o
);

  localparam int unsigned WaitWidth = $clog2(Clients + 1);
  localparam logic [WaitWidth-1:0] Bound = WaitWidth'(Clients - 1);

  // ===========================================================================
  // Advances lost per waiting client
  // ===========================================================================

  logic [WaitWidth-1:0] waited_q[Clients];
  logic                 step;

  assign step = advance_i && valid_o;

  for (genvar client = 0; client < Clients; client++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[client] <= '0;
      end else if (!req_i[client] || (step && grant_o[client])) begin
        waited_q[client] <= '0;
      end else if (step && (waited_q[client] != '1)) begin
        waited_q[client] <= waited_q[client] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // bound: a held request loses at most Clients - 1 advances
  // grant: one grant, to a requester, whenever there is a request
  // index: the index names the granted client

`ifdef FORMAL

  for (genvar client = 0; client < Clients; client++) begin : gen_bound
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        arb_bound: assert (waited_q[client] <= Bound);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      arb_grant: assert (((grant_o & (grant_o - 1'b1)) == '0) && ((grant_o & ~req_i) == '0)
                         && (valid_o == (req_i != '0)) && (valid_o == (grant_o != '0)));
      arb_index: assert (!valid_o || grant_o[index_o]);
    end
  end

`else

  for (genvar client = 0; client < Clients; client++) begin : gen_bound
    arb_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i[client] && waited_q[client] == Bound && step |-> grant_o[client])
    else $error("%m: arb_bound");
  end

  arb_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant_o) && (grant_o & ~req_i) == '0 && valid_o == (req_i != '0)
    && valid_o == (grant_o != '0))
  else $error("%m: arb_grant");

  arb_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> grant_o[index_o])
  else $error("%m: arb_index");

`endif

endmodule

bind eu_rr_arb eu_rr_arb_sva #(
    .Clients(Clients)
) u_rr_arb_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .grant_o  (grant_o),
    .index_o  (index_o),
    .valid_o  (valid_o)
);
