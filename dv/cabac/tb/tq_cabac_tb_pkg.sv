// =============================================================================
// tq_cabac_tb_pkg.sv : class-based testbench of the CABAC coder
// =============================================================================

package tq_cabac_tb_pkg;

  import tq_model_pkg::*;
  import tq_cabac_model_pkg::*;

  `include "tq_cabac_tb_agents.svh"
  `include "tq_cabac_tb_sb.svh"
  `include "tq_cabac_tb_fw.svh"
  `include "tq_cabac_tb_stim.svh"
  `include "tq_cabac_tb_env.svh"
  `include "tq_cabac_tb_tests.svh"

endpackage
