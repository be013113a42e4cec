// =============================================================================
// asap7_flops.v : ASAP7 flop models for the Verilator gate run
// =============================================================================

// These replace the platform's sequential cell models in make gate_sim only.
// The platform models build each flop from two UDPs and a timing notifier,
// which Verilator turns into a trigger per flop. On the eu_job netlist they
// gave three times the C++ and a run fifteen times slower. The function is the
// Liberty one (QN = !D at the clock edge). Simulation is two-state, so X
// handling is left to make gate_x, which keeps the platform models.

`timescale 1ns / 10ps

// =============================================================================
// Rising-edge flops
// =============================================================================

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

// =============================================================================
// Falling-edge flops
// =============================================================================

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

// =============================================================================
// Flop with asynchronous set and reset
// =============================================================================

// RESETN low presets QN to 1 (Q = 0) and SETN low clears QN to 0. SETN wins
// when both are low, as the Liberty clear_preset_var gives. The model does not
// re-evaluate when one of the two is released while the other stays low, so
// make gate_sim checks that no netlist drives both from logic.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end
endmodule
