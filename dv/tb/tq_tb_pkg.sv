// =============================================================================
// tq_tb_pkg.sv : top-level testbench classes
// =============================================================================

package tq_tb_pkg;

  import tq_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Flag positions (interface Tables 6 and 13)
  // ---------------------------------------------------------------------------
  localparam int TB_FLAG_NOCAND = 0;
  localparam int TB_FLAG_IGNORED = 1;
  localparam int TB_ERR_CAND_IGNORED = 0;
  localparam int TB_ERR_CAND_MISSING = 1;
  localparam int TB_ERR_CAND_FRAMING = 2;
  localparam int TB_ERR_SRC_MALFORMED = 3;
  localparam int TB_ERR_ABORT_IGNORED = 5;
  localparam int TB_ERR_MB_DROPPED = 4;
  localparam int TB_ERR_WRITE_REJECT = 6;
  localparam int TB_ERR_BAD_ADDRESS = 7;
  localparam int TB_ERR_COMMIT_IGNORED = 8;

  `include "tq_tb_stim.svh"
  `include "tq_tb_agents.svh"
  `include "tq_tb_sb.svh"
  `include "tq_tb_env.svh"
  typedef class tq_abort_out_tests;
  typedef class tq_probe_tests;
  typedef class tq_err_tests;
  typedef class tq_ports_tests;
  `include "tq_tb_tests.svh"
  `include "tq_tb_me.svh"
  `include "tq_tb_tests_ctrl.svh"
  `include "tq_tb_tests_pruned.svh"
  `include "tq_tb_tests_switch.svh"
  `include "tq_tb_tests_switch_pruned.svh"
  `include "tq_tb_tests_abort_out.svh"
  `include "tq_tb_tests_table.svh"
  `include "tq_tb_tests_probe.svh"
  `include "tq_tb_tests_err.svh"
  `include "tq_tb_tests_wide.svh"
  `include "tq_tb_tests_race.svh"
  `include "tq_tb_tests_ports.svh"

endpackage
