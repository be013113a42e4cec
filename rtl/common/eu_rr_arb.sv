// =============================================================================
// eu_rr_arb.sv : round-robin arbiter
// =============================================================================

`include "eu_assert.svh"

module eu_rr_arb #(
    parameter int unsigned Clients = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [        Clients-1:0] req_i,
    input  logic                       advance_i,
    output logic [        Clients-1:0] grant_o,
    output logic [$clog2(Clients)-1:0] index_o,
    output logic                       valid_o
);

  localparam int unsigned IndexWidth = $clog2(Clients);
  localparam logic [IndexWidth-1:0] LastClient = IndexWidth'(Clients - 1);

  if (Clients < 2) begin : gen_bad_clients
    $fatal(1, "eu_rr_arb: needs at least two clients, got %0d", Clients);
  end

  logic [IndexWidth-1:0] pointer_q;
  logic [   Clients-1:0] eligible;
  logic [   Clients-1:0] first_eligible;
  logic [   Clients-1:0] first_request;
  logic [IndexWidth-1:0] eligible_index;
  logic [IndexWidth-1:0] request_index;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Clients at or above the pointer win first, then the lowest from zero
  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      eligible[client] = req_i[client] && (client >= int'(pointer_q));
    end
  end

  always_comb begin
    first_eligible = '0;
    first_request  = '0;
    eligible_index = '0;
    request_index  = '0;
    for (int client = Clients - 1; client >= 0; client--) begin
      if (eligible[client]) begin
        first_eligible = '0;
        first_eligible[client] = 1'b1;
        eligible_index = IndexWidth'(client);
      end
      if (req_i[client]) begin
        first_request = '0;
        first_request[client] = 1'b1;
        request_index = IndexWidth'(client);
      end
    end
  end

  assign valid_o = |req_i;
  assign grant_o = (|eligible) ? first_eligible : first_request;
  assign index_o = (|eligible) ? eligible_index : request_index;

  // ===========================================================================
  // Priority pointer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (advance_i && valid_o) begin
      pointer_q <= (index_o == LastClient) ? '0 : index_o + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(req_known, req_i)
  `EU_ASSERT(grant_onehot, $onehot0(grant_o))
  `EU_ASSERT(grant_requested, (grant_o & ~req_i) == '0)
  `EU_ASSERT(grant_when_valid, valid_o == (grant_o != '0))
  `EU_ASSERT(index_matches_grant, valid_o |-> grant_o[index_o])
  `EU_ASSERT(pointer_in_range, 32'(pointer_q) < Clients)

endmodule
