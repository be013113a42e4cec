// =============================================================================
// tb_ram_1r1w_check.sv : eu_ram_1r1w against an array model
// =============================================================================

module tb_ram_1r1w_check #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic clk_i,
    output int   errors_o,
    output int   checks_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;

  eu_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [Width-1:0] model          [Depth];
  bit               written        [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid;
  int               collisions;

  initial begin
    errors_o       = 0;
    checks_o       = 0;
    collisions     = 0;
    expected_valid = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
  end

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $error("%m: %s at %0t", what, $time);
    end
  endtask

  // A read of the word written at the same edge returns the old word
  always @(posedge clk_i) begin
    if (expected_valid) begin
      checks_o++;
      if (rdata !== expected) begin
        fail($sformatf("read %h, expected %h", rdata, expected));
      end
    end

    if (re) begin
      expected       = model[raddr];
      expected_valid = written[raddr];
      if (we && waddr == raddr && written[raddr]) begin
        collisions++;
      end
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    we    = 1'b0;
    waddr = '0;
    wdata = '0;
    re    = 1'b0;
    raddr = '0;
  end

  always @(negedge clk_i) begin
    we = 1'($urandom_range(1));
    waddr = 1'($urandom_range(1)) ? AddrWidth'($urandom_range(Depth - 1)) :
        AddrWidth'($urandom_range(7) * (Depth / 8));
    wdata = Width'({$urandom, $urandom, $urandom, $urandom});
    re = $urandom_range(3) != 0;
    case ($urandom_range(
        2
    ))
      0:       raddr = waddr;
      1:       raddr = AddrWidth'($urandom_range(7) * (Depth / 8));
      default: raddr = AddrWidth'($urandom_range(Depth - 1));
    endcase
  end

endmodule
