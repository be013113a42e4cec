// =============================================================================
// eu_det_pkg.sv : types local to the record writer
// =============================================================================

package eu_det_pkg;

  import eu_pkg::*;

  // gathered snapshot beat, elements packed from lane 0
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
    logic                err;
  } snap_beat_t;

endpackage
