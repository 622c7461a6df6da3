// =============================================================================
// tq_cabac_model_pkg.sv : transaction-level model of the CABAC coder
// =============================================================================

package tq_cabac_model_pkg;

  // ---------------------------------------------------------------------------
  // Bins
  // ---------------------------------------------------------------------------
  // mode 0 regular, 1 bypass, 2 terminate. Bypass bins carry ctx 0.
  typedef struct packed {
    bit       val;
    bit [1:0] mode;
    bit [8:0] ctx;
  } tqc_bin_t;

  localparam int TQC_M_REGULAR   = 0;
  localparam int TQC_M_BYPASS    = 1;
  localparam int TQC_M_TERMINATE = 2;
  localparam int TQC_M_CTX_END   = 276;

  `include "tq_cabac_tables.svh"
  `include "tq_cabac_model_arith.svh"
  `include "tq_cabac_model_residual.svh"
  `include "tq_cabac_model_types.svh"
  `include "tq_cabac_model_mb.svh"
  `include "tq_cabac_model_coder.svh"
  `include "tq_cabac_h264_writer.svh"

endpackage
