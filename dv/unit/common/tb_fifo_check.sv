// =============================================================================
// tb_fifo_check.sv : eu_fifo against a queue model
// =============================================================================

module tb_fifo_check #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter int unsigned MaxLatency = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   checks_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  flush;
  logic                  in_valid;
  logic                  in_ready;
  logic [     Width-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     Width-1:0] out_data;
  logic [CountWidth-1:0] count;

  eu_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [Width-1:0] model       [$];
  bit               in_stalled;
  int               waiting;
  int               pops;
  int               full_cycles;

  initial begin
    errors_o    = 0;
    checks_o    = 0;
    waiting     = 0;
    pops        = 0;
    full_cycles = 0;
  end

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $error("%m: %s at %0t", what, $time);
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      in_stalled = 1'b0;
      waiting = 0;
    end else begin
      checks_o++;
      in_stalled = in_valid && !in_ready && !flush;
      if (32'(count) != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (in_ready != (model.size() < Depth)) begin
        fail($sformatf("in_ready %0b with %0d words", in_ready, model.size()));
      end
      if (out_valid && model.size() == 0) begin
        fail("out_valid while empty");
      end
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        fail($sformatf("head %h, expected %h", out_data, model[0]));
      end
      if (model.size() != 0 && !out_valid) begin
        waiting++;
        if (waiting > MaxLatency) begin
          fail("head word not presented");
        end
      end else begin
        waiting = 0;
      end
      if (model.size() == Depth) begin
        full_cycles++;
      end

      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned push_percent;
  int unsigned pop_percent;

  initial begin
    flush        = 1'b0;
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    push_percent = 50;
    pop_percent  = 50;
  end

  // Rates change in phases so the FIFO runs full, empty and at full rate
  always @(negedge clk_i) begin
    if ($urandom_range(99) == 0) begin
      push_percent = $urandom_range(100);
      pop_percent  = $urandom_range(100);
    end

    if (!in_stalled) begin
      in_valid = ($urandom_range(99) < push_percent);
      in_data  = Width'({$urandom, $urandom, $urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < pop_percent);
    flush     = ($urandom_range(299) == 0);
  end

endmodule
