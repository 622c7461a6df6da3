// =============================================================================
// tq_tb_tests_abort_out.svh : aborts at the stage-3 handoff
// =============================================================================

class tq_abort_out_tests extends tq_tests;
  // ABORT writes by stream x 16 + tag, with the cycle their transfer completed
  longint done_cycle   [int];

  // Packet starts on both outputs
  int     start_key    [$];
  int     start_pos    [$];
  longint start_cycle  [$];
  bit     start_pix    [$];
  bit     start_marker [$];
  longint apb_done;

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env);
    tq_abort_out_tests t = new(env);
    fork
      t.watch_apb();
      t.watch_output(env.rec_mon);
      t.watch_output(env.pix_mon);
    join_none
    t.abort_out();
  endtask

  // ---------------------------------------------------------------------------
  // Port watchers
  // ---------------------------------------------------------------------------
  task watch_apb();
    forever begin
      @(env.apb.vif.mon_cb);
      if (env.apb.vif.mon_cb.psel && env.apb.vif.mon_cb.penable && env.apb.vif.mon_cb.pready) begin
        apb_done = sys.cycle;
        if (env.apb.vif.mon_cb.pwrite && env.apb.vif.mon_cb.paddr == 17'h00014)
          done_cycle[16*env.apb.vif.mon_cb.pwdata[2:0]+env.apb.vif.mon_cb.pwdata[7:4]] = sys.cycle;
      end
    end
  endtask

  // A packet starts in the cycle its first beat raises TVALID.
  task watch_output(tq_out_monitor mon);
    bit open = 1'b0;
    forever begin
      @(mon.vif.rcv_cb);
      if (!sys.rst_n) begin
        open = 1'b0;
      end else begin
        if (mon.vif.rcv_cb.tvalid && !open) begin
          start_key.push_back(16 * mon.vif.rcv_cb.tdata[4:2] + mon.vif.rcv_cb.tdata[8:5]);
          start_pos.push_back(int'(mon.vif.rcv_cb.tdata[24:9]));
          start_cycle.push_back(sys.cycle);
          start_pix.push_back(mon.is_pix);
          start_marker.push_back(mon.vif.rcv_cb.tdata[1:0] == 2'd1);
          open = 1'b1;
        end
        if (mon.vif.rcv_cb.tvalid && mon.vif.tready && mon.vif.rcv_cb.tlast) open = 1'b0;
      end
    end
  endtask

  function void clear_starts();
    start_key.delete();
    start_pos.delete();
    start_cycle.delete();
    start_pix.delete();
    start_marker.delete();
    done_cycle.delete();
  endfunction

  // First MB packet start of key on the record output at or after cycle from
  function longint first_start(int key, longint from);
    foreach (start_cycle[i])
      if (start_key[i] == key && !start_pix[i] && !start_marker[i] && start_cycle[i] >= from)
        return start_cycle[i];
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // abort_out: an ABORT write swept across the handoff of an MB to stage 3
  // ---------------------------------------------------------------------------
  // The pixel output is held until the second MB of a picture waits on stage 3,
  // then released. The first two rounds measure when that MB's record starts,
  // and the second of them, which is not the stream's first picture, sets the
  // point. Each later round completes the ABORT write one cycle later, from ten
  // cycles before that point to two after it.
  task abort_out();
    tq_bank_cfg        cfg = new_cfg(0, 3, 1, 30);
    bit         [31:0] value;
    longint            lead = -1;
    longint            latency = 0;
    int                dropped = 0;
    int                sent = 0;

    setup_stream(0);
    env.fw.load(0, cfg);
    env.knobs.no_pressure();
    env.apply_knobs();
    for (int n = 0; n < 15; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      int        key = pic.tag;
      longint    recs = env.sb.recs_checked;
      longint    resume;
      longint    offset;
      longint    started;

      clear_starts();
      env.pix_mon.force_stall = 1'b1;
      env.send(pic);
      while (env.sb.recs_checked == recs) @(posedge sys.clk);
      env.cycles(1500);

      // APB latency from the call to the completing edge
      if (n == 0) begin
        longint call = sys.cycle;
        env.fw.read(17'h00008, value);
        @(posedge sys.clk);
        latency = apb_done - call;
        env.cycles(20);
      end

      resume = sys.cycle;
      env.pix_mon.force_stall = 1'b0;
      if (n < 2) begin
        env.drain();
        lead = first_start(key, resume) - resume;
        tq_tb_report::check(lead > 0, "second MB of the calibration picture never started");
        $display("abort_out: second record starts %0d cycles after the pixel output resumes", lead);
        continue;
      end

      env.cycles(int'(lead + n - 12 - latency));
      write_abort(0, pic.tag);
      env.drain();

      // An MB none of whose packets had started when the abort took effect,
      // one cycle after the completing edge, must not start. TVALID first
      // sampled high two edges after the completing edge was raised as the
      // abort took effect, so it counts as started.
      tq_tb_report::check(done_cycle.exists(key), "ABORT write not seen on APB");
      begin
        longint first[int];
        foreach (start_cycle[i]) begin
          if (start_key[i] == key && !start_marker[i] &&
              (!first.exists(start_pos[i]) || start_cycle[i] < first[start_pos[i]]))
            first[start_pos[i]] = start_cycle[i];
        end
        foreach (first[pos])
          tq_tb_report::check(first[pos] <= done_cycle[key] + 2, $sformatf(
                              "MB (%0d,%0d) of aborted tag %0d started at cycle %0d, %s %0d",
                              pos % 256, pos / 256, pic.tag, first[pos],
                              "after the ABORT write completed at cycle", done_cycle[key]));
      end
      offset  = done_cycle[key] - (resume + lead);
      started = first_start(key, resume);
      if (started < 0) dropped++;
      else sent++;
      $display("abort_out: write completed %0d cycles from the second record start, %s", offset,
               tq_tb_report::choose(started < 0, "MB dropped", "MB sent"));
    end
    tq_tb_report::check(dropped > 0 && sent > 0, $sformatf(
                        "the sweep did not reach both sides of the handoff (%0d dropped, %0d sent)",
                        dropped, sent));

    // a clean picture after the aborts
    env.send(tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED));
    env.drain();
  endtask

  task write_abort(int stream, int tag);
    env.fw.write(17'h00014, {24'h0, 4'(tag), 1'b0, 3'(stream)});
  endtask
endclass
