// =============================================================================
// fv_bfp.sv : formal harness of the block word
// =============================================================================

module fv_bfp
  import eu_pkg::*;
  import eu_bfp_pkg::*;
#(
    parameter bit CheckExponent = 1'b1,
    parameter bit CheckRound    = 1'b1,
    parameter bit CheckExact    = 1'b1,
    parameter bit CheckDecode   = 1'b1
) (
    input logic [2*IqW-1:0] even_i,
    input logic [2*IqW-1:0] odd_i,
    input logic [     31:0] word_i
);

  eu_bfp_sva #(
      .CheckExponent(CheckExponent),
      .CheckRound   (CheckRound),
      .CheckExact   (CheckExact),
      .CheckDecode  (CheckDecode)
  ) u_check (
      .clk_i (1'b0),
      .even_i(cplx_t'(even_i)),
      .odd_i (cplx_t'(odd_i)),
      .word_i(bfp_word_t'(word_i))
  );

endmodule
