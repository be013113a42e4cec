// =============================================================================
// tb_common.sv : common library unit test
// =============================================================================

module tb_common;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned MinChecks = 1000;
  localparam int unsigned Checkers = 12;

  logic clk;
  logic rst_n;
  int   errors[Checkers];
  int   checks[Checkers];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // FIFOs
  // ===========================================================================

  tb_fifo_check #(
      .Width     (8),
      .Depth     (4),
      .MaxLatency(0)
  ) u_fifo_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_fifo_check #(
      .Width     (17),
      .Depth     (5),
      .MaxLatency(0)
  ) u_fifo_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  tb_fifo_check #(
      .Width     (128),
      .Depth     (64),
      .MaxLatency(2)
  ) u_fifo_ram (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_fifo_check #(
      .Width     (32),
      .Depth     (192),
      .MaxLatency(2)
  ) u_fifo_ram_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  // ===========================================================================
  // RAMs
  // ===========================================================================

  tb_ram_1rw_check #(
      .Width(32),
      .Depth(64)
  ) u_ram_1rw_flops (
      .clk_i   (clk),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_ram_1rw_check #(
      .Width(64),
      .Depth(512)
  ) u_ram_1rw_tiled (
      .clk_i   (clk),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  tb_ram_1rw_check #(
      .Width(48),
      .Depth(768)
  ) u_ram_1rw_padded (
      .clk_i   (clk),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  tb_ram_1r1w_check #(
      .Width(16),
      .Depth(32)
  ) u_ram_1r1w_flops (
      .clk_i   (clk),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  tb_ram_1r1w_check #(
      .Width(96),
      .Depth(256)
  ) u_ram_1r1w_tiled (
      .clk_i   (clk),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );

  tb_ram_1r1w_check #(
      .Width(64),
      .Depth(192)
  ) u_ram_1r1w_short (
      .clk_i   (clk),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );

  // ===========================================================================
  // Skid buffer and arbiter
  // ===========================================================================

  tb_skid_check #(
      .Width(24)
  ) u_skid (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[10]),
      .checks_o(checks[10])
  );

  tb_arb_check #(
      .Clients(5)
  ) u_arb (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[11]),
      .checks_o(checks[11])
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // The second reset lands in mid-traffic
  initial begin
    int total_errors;
    bit starved;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    #0.3 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);

    total_errors = 0;
    starved      = 1'b0;
    for (int i = 0; i < Checkers; i++) begin
      total_errors += errors[i];
      if (checks[i] < MinChecks) begin
        $error("checker %0d ran only %0d checks", i, checks[i]);
        starved = 1'b1;
      end
    end
    $display("tb_common: %0d errors", total_errors);
    if (total_errors == 0 && !starved) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
