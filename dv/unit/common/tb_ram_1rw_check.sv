// =============================================================================
// tb_ram_1rw_check.sv : eu_ram_1rw against an array model
// =============================================================================

module tb_ram_1rw_check #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic clk_i,
    output int   errors_o,
    output int   checks_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  eu_ram_1rw #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  // rdata must hold the last read word through idle cycles and writes
  logic [Width-1:0] model          [Depth];
  bit               written        [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid;

  initial begin
    errors_o       = 0;
    checks_o       = 0;
    expected_valid = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
  end

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $error("%m: %s at %0t", what, $time);
    end
  endtask

  always @(posedge clk_i) begin
    if (expected_valid) begin
      checks_o++;
      if (rdata !== expected) begin
        fail($sformatf("read %h, expected %h", rdata, expected));
      end
    end

    if (req && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
    if (req && !we) begin
      expected       = model[addr];
      expected_valid = written[addr];
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Half of the accesses go to a small window so reads hit written words
  initial begin
    req   = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
  end

  always @(negedge clk_i) begin
    req = $urandom_range(3) != 0;
    we = 1'($urandom_range(1));
    addr = 1'($urandom_range(1)) ? AddrWidth'($urandom_range(Depth - 1)) :
        AddrWidth'($urandom_range(7) * (Depth / 8));
    wdata = Width'({$urandom, $urandom, $urandom, $urandom});
  end

endmodule
