// =============================================================================
// tq_tb_tests_race.svh : aborts that meet in consecutive cycles
// =============================================================================

class tq_race_tests extends tq_err_tests;

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env, string name);
    tq_race_tests t = new(env);
    case (name)
      "abort_stray_race": tq_tb_report::note_fail("abort_stray_race is not written yet");
      default:            tq_tb_report::note_fail({"unknown race test '", name, "'"});
    endcase
  endtask

endclass
