// =============================================================================
// tb_dpi_pkg.sv : DPI imports of the reference model
// =============================================================================

package tb_dpi_pkg;

  // ===========================================================================
  // Case setup
  // ===========================================================================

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
  import "DPI-C" function void eu_dpi_note(
    input int phase,
    input int index,
    input int what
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

endpackage
