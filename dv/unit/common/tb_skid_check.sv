// =============================================================================
// tb_skid_check.sv : eu_skid against a queue model
// =============================================================================

module tb_skid_check #(
    parameter int unsigned Width = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   checks_o
);
  timeunit 1ns; timeprecision 1ps;

  logic             flush;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;

  eu_skid #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [Width-1:0] model      [$];
  bit               in_stalled;
  bit               streaming;

  initial begin
    errors_o = 0;
    checks_o = 0;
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
    end else begin
      checks_o++;
      in_stalled = in_valid && !in_ready && !flush;
      if (model.size() > 2) begin
        fail($sformatf("holds %0d words", model.size()));
      end
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d words", out_valid, model.size()));
      end
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        fail($sformatf("head %h, expected %h", out_data, model[0]));
      end
      if (in_ready != (model.size() < 2)) begin
        fail($sformatf("in_ready %0b with %0d words", in_ready, model.size()));
      end

      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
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

  // Streaming phases hold out_ready high to check the full rate
  initial begin
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    streaming = 1'b0;
  end

  always @(negedge clk_i) begin
    if ($urandom_range(63) == 0) begin
      streaming = !streaming;
    end
    if (!in_stalled) begin
      in_valid = streaming || 1'($urandom_range(1));
      in_data  = Width'({$urandom, $urandom});
    end
    out_ready = streaming || 1'($urandom_range(1));
    flush     = !streaming && ($urandom_range(199) == 0);
  end

endmodule
