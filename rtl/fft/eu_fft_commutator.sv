// =============================================================================
// eu_fft_commutator.sv : delay commutator between two FFT stages
// =============================================================================

`include "eu_assert.svh"

module eu_fft_commutator
  import eu_pkg::*;
  import eu_fft_pkg::*;
#(
    parameter int unsigned Delay = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  en_i,
    input  logic  swap_i,
    input  cplx_t in0_i,
    input  cplx_t in1_i,
    output cplx_t out0_o,
    output cplx_t out1_o
);

  localparam int unsigned PairW = 2 * $bits(cplx_t);
  localparam bit UseRam = Delay * PairW >= RamDelayMinBits;

  cplx_t lower_delayed;
  cplx_t upper_entry;

  // Swap the lane bit with time bit s. The upper lane leaves through a second
  // delay, so both lanes lag by Delay.
  assign upper_entry = swap_i ? lower_delayed : in0_i;
  assign out1_o      = swap_i ? in0_i : lower_delayed;

  if (UseRam) begin : gen_ram

    // =========================================================================
    // Both delays in one two-port RAM
    // =========================================================================

    // The pointer wraps one entry short because the RAM output register
    // supplies the last step of the delay. The RAM goes on a macro even below
    // the wrapper's flop limit, because a register-file bit costs far less
    // than a flop with its enable.

    localparam int unsigned AddrW = $clog2(Delay);
    localparam logic [AddrW-1:0] LastSlot = AddrW'(Delay - 2);

    logic [AddrW-1:0] pointer_q;
    logic [PairW-1:0] read_word;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_q <= '0;
      end else if (en_i) begin
        pointer_q <= (pointer_q == LastSlot) ? '0 : pointer_q + 1'b1;
      end
    end

    eu_ram_1r1w #(
        .Width    (PairW),
        .Depth    (Delay),
        .FlopLimit(0)
    ) u_delay (
        .clk_i  (clk_i),
        .we_i   (en_i),
        .waddr_i(pointer_q),
        .wdata_i({upper_entry, in1_i}),
        .re_i   (en_i),
        .raddr_i(pointer_q),
        .rdata_o(read_word)
    );

    assign {out0_o, lower_delayed} = read_word;

    `EU_ASSERT(pointer_in_range, pointer_q <= LastSlot)

  end else begin : gen_flops

    // =========================================================================
    // Shift registers
    // =========================================================================

    cplx_t lower_q[Delay];
    cplx_t upper_q[Delay];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        lower_q[0] <= in1_i;
        upper_q[0] <= upper_entry;
        for (int unsigned step = 1; step < Delay; step++) begin
          lower_q[step] <= lower_q[step-1];
          upper_q[step] <= upper_q[step-1];
        end
      end
    end

    assign lower_delayed = lower_q[Delay-1];
    assign out0_o        = upper_q[Delay-1];

    // rst_ni only disables the assertions here
    logic unused_reset;
    assign unused_reset = rst_ni;

    `EU_ASSERT_KNOWN(swap_known, swap_i)

  end

  `EU_ASSERT_KNOWN(enable_known, en_i)

endmodule
