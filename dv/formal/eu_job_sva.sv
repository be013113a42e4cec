// =============================================================================
// eu_job_sva.sv : completion checks of eu_job
// =============================================================================

// A fetched descriptor owes one completion: one command of two beats to its
// status words, acknowledged before the next fetch. The fetch is the first
// command of a descriptor, so the beat at 0xB0 is left out. The wait from the fetch
// to that command is bounded by JobBound cycles (EU_JOB_BOUND), which formal
// sets from its environment's response bounds and simulation sets to a
// limit no job of the tests reaches.

`ifndef EU_JOB_BOUND
`define EU_JOB_BOUND 24'hF0_0000
`endif

module eu_job_sva
  import eu_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic                desc_cmd_valid_o,
    input logic                desc_cmd_ready_i,
    input logic [AxiAddrW-1:0] desc_addr_i,
    input logic                cpl_cmd_valid_o,
    input logic                cpl_cmd_ready_i,
    input wr_cmd_t             cpl_cmd_o,
    input logic                cpl_beat_valid_o,
    input logic                cpl_beat_ready_i,
    input logic                cpl_last_i,
    input logic                cpl_ack_valid_i
);

  localparam int unsigned WaitW = 24;
  localparam logic [WaitW-1:0] JobBound = WaitW'(`EU_JOB_BOUND);
  localparam int unsigned BeatW = 2;

  // ===========================================================================
  // Descriptor owed a completion
  // ===========================================================================

  logic                fetch;
  logic                cpl_cmd;
  logic                cpl_beat;
  logic                owed_q;
  logic                issued_q;
  logic [   BeatW-1:0] beats_q;
  logic [AxiAddrW-1:0] desc_addr_q;
  logic [   WaitW-1:0] wait_q;
  logic [AxiAddrW-1:0] status_addr;

  assign fetch       = desc_cmd_valid_o && desc_cmd_ready_i;
  assign cpl_cmd     = cpl_cmd_valid_o && cpl_cmd_ready_i;
  assign cpl_beat    = cpl_beat_valid_o && cpl_beat_ready_i;
  assign status_addr = desc_addr_q + AxiAddrW'(DescStatusOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= 1'b0;
      issued_q <= 1'b0;
      beats_q  <= '0;
      wait_q   <= '0;
    end else begin
      if (fetch) begin
        owed_q   <= 1'b1;
        issued_q <= 1'b0;
        beats_q  <= '0;
      end else if (cpl_ack_valid_i) begin
        owed_q <= 1'b0;
      end
      if (cpl_cmd) begin
        issued_q <= 1'b1;
      end
      if (cpl_beat) begin
        beats_q <= beats_q + 1'b1;
      end

      if (owed_q && !issued_q && !cpl_cmd) begin
        wait_q <= (wait_q != '1) ? wait_q + 1'b1 : wait_q;
      end else begin
        wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      desc_addr_q <= desc_addr_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // job_once: no fetch while a completion is owed, and exactly one
  //   completion command per fetch, to the fetched descriptor's status words
  // job_beats: the completion carries StatusBeats beats, the last marked
  // job_bound: the completion command comes within JobBound cycles

`ifdef FORMAL

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      job_once: assert ((!fetch || !owed_q) && (!cpl_cmd || (owed_q && !issued_q
                        && (cpl_cmd_o.addr == status_addr)
                        && (cpl_cmd_o.beats == WrBeatsW'(StatusBeats)))));
      job_beats: assert (!cpl_beat || (issued_q && (beats_q < BeatW'(StatusBeats))
                         && (cpl_last_i == (beats_q == BeatW'(StatusBeats - 1)))));
      job_bound: assert (wait_q <= JobBound);
    end
  end

`else

  job_once_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> !owed_q)
  else $error("%m: job_once_fetch");

  job_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_cmd |-> owed_q && !issued_q && cpl_cmd_o.addr == status_addr
    && cpl_cmd_o.beats == WrBeatsW'(StatusBeats))
  else $error("%m: job_once");

  job_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_beat |-> issued_q && beats_q < BeatW'(StatusBeats)
    && cpl_last_i == (beats_q == BeatW'(StatusBeats - 1)))
  else $error("%m: job_beats");

  job_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= JobBound)
  else $error("%m: job_bound");

`endif

endmodule

bind eu_job eu_job_sva u_job_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .desc_cmd_valid_o(desc_cmd_valid_o && !dar_cmd),
    .desc_cmd_ready_i(desc_cmd_ready_i),
    .desc_addr_i     (desc_cmd_o.addr),
    .cpl_cmd_valid_o (cpl_cmd_valid_o),
    .cpl_cmd_ready_i (cpl_cmd_ready_i),
    .cpl_cmd_o       (cpl_cmd_o),
    .cpl_beat_valid_o(cpl_beat_valid_o),
    .cpl_beat_ready_i(cpl_beat_ready_i),
    .cpl_last_i      (cpl_beat_o.last),
    .cpl_ack_valid_i (cpl_ack_valid_i)
);
