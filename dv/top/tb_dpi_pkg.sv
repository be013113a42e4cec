// =============================================================================
// tb_dpi_pkg.sv : DPI imports of the reference model
// =============================================================================

package tb_dpi_pkg;

  // ===========================================================================
  // Case setup
  // ===========================================================================

  import "DPI-C" function void eu_dpi_limits(
    input int log2d_max,
    input int p_max
  );
  import "DPI-C" function int eu_dpi_build(
    input string name,
    input int seed
  );
  import "DPI-C" function int eu_dpi_phases();
  import "DPI-C" function longint eu_dpi_ring_base(input int phase);
  import "DPI-C" function int eu_dpi_ring_size(input int phase);
  import "DPI-C" function int eu_dpi_ring_count(input int phase);
  import "DPI-C" function longint eu_dpi_knob(input string key);

  // ===========================================================================
  // Memory and error injection
  // ===========================================================================

  import "DPI-C" function void eu_dpi_mem_read(
    input longint addr,
    output bit [127:0] data
  );
  import "DPI-C" function void eu_dpi_mem_write(
    input longint addr,
    input bit [127:0] data,
    input int strb
  );
  import "DPI-C" function int eu_dpi_err_read(input longint addr);
  import "DPI-C" function int eu_dpi_err_write(
    input longint addr,
    input int beats
  );
  import "DPI-C" function void eu_dpi_burst(
    input longint addr,
    input int beats
  );
  import "DPI-C" function void eu_case_acked(
    input longint addr,
    input int beats,
    input int resp
  );
  import "DPI-C" function void eu_dpi_note(
    input int phase,
    input int index,
    input int what
  );

  // ===========================================================================
  // Stepped rings
  // ===========================================================================

  import "DPI-C" function int eu_dpi_plan(
    input int phase,
    input int index
  );
  import "DPI-C" function int eu_dpi_classify(
    input longint addr,
    input int write
  );
  import "DPI-C" function int eu_dpi_doppler_written(
    input int phase,
    input int index
  );
  import "DPI-C" function void eu_dpi_job_cycles(
    input int phase,
    input int index,
    input int cycles
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  import "DPI-C" function int eu_dpi_check();
  import "DPI-C" function int eu_dpi_expect_irq();
  import "DPI-C" function int eu_dpi_expect_jobs();
  import "DPI-C" function longint eu_dpi_expect_err_addr();
  import "DPI-C" function int eu_dpi_expect_err_info();

  localparam int NoteAbort = 1;
  localparam int NoteReset = 2;
  localparam int NotePlaced = 3;

  // Abort placement, as in eu_case.h
  localparam int PlanNone = 0;
  localparam int PlanIdle = 1;
  localparam int PlanFetch = 2;
  localparam int PlanWindow = 3;
  localparam int PlanDoppler = 4;
  localparam int PlanDrain = 5;
  localparam int PlanBetween = 6;
  localparam int PlanRange = 7;
  localparam int PlanAfterCpl = 8;
  localparam int PlanAbortErr = 9;
  localparam int PlanErrAbort = 10;

  // Abort or error with writes of one buffer outstanding, plus its Acc tag,
  // as in eu_case_corner.c
  localparam int PlanAbortWrites = 16;
  localparam int PlanErrWrites = 32;

  // Buffers of a job, as eu_acc_t
  localparam int AccFetch = 0;
  localparam int AccWin = 1;
  localparam int AccCube = 2;
  localparam int AccDc = 3;
  localparam int AccPmWr = 4;
  localparam int AccPmRd = 5;
  localparam int AccGather = 6;
  localparam int AccSnap = 7;
  localparam int AccRec = 8;
  localparam int AccCpl = 9;
  localparam int AccTbl = 10;
  localparam int AccCmRd = 11;
  localparam int AccCmWr = 12;
  localparam int AccTags = 13;

endpackage
