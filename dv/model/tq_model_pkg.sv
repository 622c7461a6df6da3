// =============================================================================
// tq_model_pkg.sv : transaction-level reference model of the engine
// =============================================================================

package tq_model_pkg;

  `include "tq_model_cfg.svh"
  `include "tq_model_fn.svh"
  `include "tq_model_mb.svh"
  `include "tq_model_engine.svh"

endpackage
