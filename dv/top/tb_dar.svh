// =============================================================================
// tb_dar.svh : read bursts of ambiguity-resolution jobs
// =============================================================================

// Included inside tb_top, whose bus signals it watches. The case keeps the
// bursts of DAR jobs and checks their form and order after the run.

  import "DPI-C" function void eu_dar_case_ar(
    input longint addr,
    input int     beats
  );

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) eu_dar_case_ar(longint'(araddr), int'(arlen) + 1);
  end
