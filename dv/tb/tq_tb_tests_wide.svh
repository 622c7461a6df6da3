// =============================================================================
// tq_tb_tests_wide.svh : pictures at the widest width
// =============================================================================

class tq_wide_tests extends tq_err_tests;

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env, string name);
    tq_wide_tests t = new(env);
    case (name)
      "wide_256": tq_tb_report::note_fail("wide_256 is not written yet");
      default:    tq_tb_report::note_fail({"unknown wide test '", name, "'"});
    endcase
  endtask

endclass
