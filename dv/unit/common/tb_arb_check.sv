// =============================================================================
// tb_arb_check.sv : eu_rr_arb against a pointer model
// =============================================================================

module tb_arb_check #(
    parameter int unsigned Clients = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   checks_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned IndexWidth = $clog2(Clients);

  logic [   Clients-1:0] req;
  logic                  advance;
  logic [   Clients-1:0] grant;
  logic [IndexWidth-1:0] index;
  logic                  valid;

  eu_rr_arb #(
      .Clients(Clients)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(advance),
      .grant_o  (grant),
      .index_o  (index),
      .valid_o  (valid)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  int unsigned pointer;
  int          winner;

  initial begin
    errors_o = 0;
    checks_o = 0;
    pointer  = 0;
  end

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $error("%m: %s at %0t", what, $time);
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer = 0;
    end else begin
      checks_o++;
      winner = -1;
      for (int step = 0; step < Clients; step++) begin
        if (winner < 0 && req[(pointer+step)%Clients]) begin
          winner = (pointer + step) % Clients;
        end
      end
      if (valid != (winner >= 0)) begin
        fail($sformatf("valid %0b for requests %b", valid, req));
      end
      if (winner >= 0) begin
        if (grant != Clients'(1) << winner || 32'(index) != winner) begin
          fail($sformatf("grant %b index %0d, expected client %0d", grant, index, winner));
        end
        if (advance) begin
          pointer = (winner + 1) % Clients;
        end
      end else if (grant != '0) begin
        fail($sformatf("grant %b without requests", grant));
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    req     = '0;
    advance = 1'b0;
  end

  always @(negedge clk_i) begin
    req     = Clients'($urandom) & Clients'($urandom);
    advance = $urandom_range(3) != 0;
  end

endmodule
