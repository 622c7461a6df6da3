// =============================================================================
// tq_tb_tests_switch_pruned.svh : switches after short pruned-policy MBs
// =============================================================================

class tq_switch_pruned_tests extends tq_switch_tests;
  localparam int FLAT_LEVEL = 128;

  bit     flat_key[int];  // stream, tag and position of every flat MB
  longint table_writes[$];  // cycles of completed table RAM writes
  int     flat_sent;
  int     early_before;

  // stage-1 split of the switches
  tq_gap_stats after_flat;  // MB starts inside a picture after a flat MB
  tq_gap_stats after_noisy;
  int          waited;
  int          waited_quiet;
  longint      fill_desc_total;
  int          fill_desc_worst;
  longint      fill_s1_total;
  int          fill_s1_worst;
  longint      fill_quiet_total;  // no table write during the fill
  int          fill_quiet_worst;
  longint      old_s2_total;
  int          old_s2_least;
  int          overlapped;
  int          overlap_needed;
  longint      overlap_writes;

  function new(tq_env env);
    super.new(env);
    after_flat   = new();
    after_noisy  = new();
    old_s2_least = 32'h7FFF_FFFF;
  endfunction

  static task launch(tq_env env);
    tq_switch_pruned_tests t = new(env);
    t.run_pruned();
  endtask

  static function int key_of(int stream, int tag, int mbx, int mby);
    return ((stream * 16 + tag) * 256 + mby) * 256 + mbx;
  endfunction

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  // Every bank is an I picture in the pruned policy with the recommended
  // thresholds and 255 quarter bits for mb I_NxN and for each I4 mode. A flat
  // MB at DC 128 then costs 510 quarter bits plus one token after block 0,
  // against at most 432 for its I16 mode, so its chain stops there at every
  // QP. The I16 token entries for no coefficient therefore keep their
  // defaults, and the other coefficient bits move by up to 12.
  function tq_bank_cfg pruned_bank(int stream);
    tq_bank_cfg cfg = new_cfg(stream % 2, tq_stim::urange(4, 6), tq_stim::urange(1, 2),
                              tq_stim::urange(18, 40), 0, 1);
    cfg.recommended_thresholds();
    cfg.bits_mb_i4  = 255;
    cfg.bits_mb_i16 = tq_stim::urange(0, 24);
    cfg.bits_i4_mpm = 255;
    cfg.bits_i4_rem = 255;
    for (int cat = 0; cat < 5; cat++) begin
      for (int ctx = 0; ctx < 4; ctx++)
      for (int tc = (cat < 2) ? 1 : 0; tc < 17; tc++)
      cfg.token[cat][ctx][tc] = tq_stim::clip255(cfg.token[cat][ctx][tc] + tq_stim::urange(-12, 12));
      for (int m = 0; m < 16; m++) begin
        cfg.level[cat][m] = tq_stim::clip255(cfg.level[cat][m] + tq_stim::urange(-12, 12));
        cfg.last[cat][m]  = tq_stim::clip255(cfg.last[cat][m] + tq_stim::urange(-12, 12));
      end
    end
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------
  // Noisy MBs run the whole I4 chain. The last MB, and in every other picture
  // one MB inside it, is flat at 128 and starts a slice, so that DC 128
  // predicts it exactly and its chain stops after block 0.
  function tq_picture pruned_picture(tq_switch_pic e);
    tq_picture pic = tq_stim::picture(e.stream, e.tag, e.cfg, CONTENT_FLAT);
    int        count = pic.mbs.size();
    int        inner = (e.index % 2 == 1) ? tq_stim::urange(1, count - 3) : -1;
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      if (i == count - 1 || i == inner) begin
        foreach (mb.y[k]) mb.y[k] = 8'(FLAT_LEVEL);
        foreach (mb.cb[k]) begin
          mb.cb[k] = 8'(FLAT_LEVEL);
          mb.cr[k] = 8'(FLAT_LEVEL);
        end
        mb.slice_start = 1;
        flat_key[key_of(mb.stream, mb.tag, mb.mbx, mb.mby)] = 1'b1;
        flat_sent++;
      end else begin
        foreach (mb.y[k]) mb.y[k] = 8'(tq_stim::urange(0, 255));
        foreach (mb.cb[k]) begin
          mb.cb[k] = 8'(tq_stim::urange(0, 255));
          mb.cr[k] = 8'(tq_stim::urange(0, 255));
        end
      end
    end
    return pic;
  endfunction

  // Rounds of the eight streams in random order, with no stream twice in a
  // row. Every picture after a stream's first takes a commit.
  function void make_pruned_plan(int count);
    int         last_pic[8];
    tq_bank_cfg last_cfg[8];
    int         previous = -1;
    foreach (last_pic[s]) last_pic[s] = -1;
    while (plan.size() < count) begin
      int perm[8];
      foreach (perm[k]) perm[k] = k;
      for (int k = 7; k > 0; k--) begin
        int j = $urandom % (k + 1);
        int t = perm[k];
        perm[k] = perm[j];
        perm[j] = t;
      end
      if (perm[0] == previous) begin
        perm[0] = perm[7];
        perm[7] = previous;
      end
      foreach (perm[k]) begin
        tq_switch_pic e = new();
        int           s = perm[k];
        if (plan.size() == count) break;
        e.index       = plan.size();
        e.stream      = s;
        e.prev_same   = last_pic[s];
        e.prev_commit = last_pic[s];
        e.commit      = 1'b1;
        e.first       = last_pic[s] < 0;
        e.ready       = e.first;
        e.cfg         = pruned_bank(s);
        last_pic[s]   = e.index;
        last_cfg[s]   = e.cfg;
        previous      = s;
        plan.push_back(e);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Firmware and source
  // ---------------------------------------------------------------------------
  task wait_first_taken(tq_switch_pic e);
    int guard = 0;
    while (e.pic == null && guard < 400000) begin
      @(posedge sys.clk);
      guard++;
    end
    while (!(e.pic != null && env.sb.last_desc != null && env.sb.last_desc.mb == e.pic.mbs[0]) &&
           guard < 400000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 400000, $sformatf(
                        "picture %0d: first MB never taken", e.index));
  endtask

  // The next picture's bank is written and committed as soon as the first
  // MB of this picture is taken, so that its table writes meet that MB's
  // working-set fetch.
  task pruned_firmware();
    for (int j = 0; j + 1 < plan.size(); j++) begin
      tq_switch_pic next = plan[j+1];
      wait_first_taken(plan[j]);
      if (next.first) continue;
      write_shadow(next.stream, next.cfg, next.writes);
      apb_writes += next.writes;
      env.fw.commit(next.stream);
      next.programmed = 1'b1;
      next.ready      = 1'b1;
    end
  endtask

  task pruned_feeder();
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      while (!e.ready || i - started() >= LOOKAHEAD) @(posedge sys.clk);
      e.tag = env.next_tag(e.stream);
      e.pic = pruned_picture(e);
      env.send(e.pic);
    end
  endtask

  // Table RAM writes as they complete, by testbench cycle
  task watch_table_writes();
    forever begin
      @(env.apb.vif.mon_cb);
      if (env.apb.vif.mon_cb.psel && env.apb.vif.mon_cb.penable && env.apb.vif.mon_cb.pready &&
          env.apb.vif.mon_cb.pwrite && env.apb.vif.mon_cb.paddr >= 17'h10000)
        table_writes.push_back(sys.cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  function int writes_between(longint first, longint last);
    int count = 0;
    foreach (table_writes[i]) if (table_writes[i] >= first && table_writes[i] <= last) count++;
    return count;
  endfunction

  // Where the cycles of each measured switch go. The slot-full mark is the
  // first cycle after the release in which the slot showed full, so the fill
  // time is exact only where stage 2 waited for it.
  function void split_switches();
    tq_switch_start starts[$] = tq_switch_probe::starts;
    foreach (starts[k]) begin
      tq_switch_start s = starts[k];
      int             old_s2;
      longint         window_end;
      int             writes;
      if (k == 0 || !source_full(s)) continue;

      // MB boundaries inside pictures
      if (s.mbx != 0 || s.mby != 0) begin
        tq_switch_start previous = starts[k-1];
        if (flat_key.exists(key_of(previous.stream, previous.tag, previous.mbx, previous.mby)))
          after_flat.add(s);
        else after_noisy.add(s);
        continue;
      end

      // picture starts, every one a switch here
      old_s2 = int'(s.release_cycle - s.prev_start);
      old_s2_total += old_s2;
      if (old_s2 < old_s2_least) old_s2_least = old_s2;
      window_end = (s.full_cycle > s.release_cycle) ? s.full_cycle : s.release_cycle;
      writes = writes_between(s.s1_origin, window_end);
      overlap_writes += writes;
      if (s.full_cycle > s.release_cycle + 1) begin
        int fill_desc = int'(s.full_cycle - s.desc_origin);
        int fill_s1 = int'(s.full_cycle - s.s1_origin);
        if (writes > 0) begin
          waited++;
          fill_desc_total += fill_desc;
          fill_s1_total += fill_s1;
          if (fill_desc > fill_desc_worst) fill_desc_worst = fill_desc;
          if (fill_s1 > fill_s1_worst) fill_s1_worst = fill_s1;
        end else begin
          waited_quiet++;
          fill_quiet_total += fill_s1;
          if (fill_s1 > fill_quiet_worst) fill_quiet_worst = fill_s1;
        end
      end

      // table writes while the first MB filled its slot
      foreach (plan[i])
        if (plan[i].stream == s.stream && plan[i].tag == s.tag) begin
          if (i + 1 < plan.size() && !plan[i+1].first) begin
            overlap_needed++;
            if (writes > 0) overlapped++;
          end
          break;
        end
    end
  endfunction

  function void report_pruned(int starved);
    int measured = switches.count;
    $display("switch_pruned: %0d switches measured, bubbles per switch mean %0.1f, worst %0d (limit %0d)",
             measured, switches.mean(), switches.worst, BUBBLE_LIMIT);
    $display("switch_pruned: worst switch %s", describe(switches.worst_at));
    $display("switch_pruned: last old MB held stage 2 for %0.1f cycles on average, %0d at the least",
             (measured == 0) ? 0.0 : real'(old_s2_total) / real'(measured), old_s2_least);
    $display("switch_pruned: stage 2 waited for the new MB's slot in %0d switches, %0.1f cycles on average, %0d at worst",
             waited + waited_quiet, (measured == 0) ? 0.0 : real'(wait_s1_total) / real'(measured),
             wait_s1_worst);
    $display("switch_pruned: with table writes in %0d of those, the first MB filled its slot %0.1f cycles after its descriptor on average (%0d at worst) and %0.1f after its stage-1 start (%0d at worst)",
             waited, (waited == 0) ? 0.0 : real'(fill_desc_total) / real'(waited), fill_desc_worst,
             (waited == 0) ? 0.0 : real'(fill_s1_total) / real'(waited), fill_s1_worst);
    $display("switch_pruned: without table writes in %0d of those, %0.1f cycles after its stage-1 start on average (%0d at worst)",
             waited_quiet, (waited_quiet == 0) ? 0.0 : real'(fill_quiet_total) / real'(waited_quiet),
             fill_quiet_worst);
    $display("switch_pruned: the first MB began stage 1 %0.1f cycles before the release on average, %0d at the least",
             (measured == 0) ? 0.0 : real'(margin_total) / real'(measured), margin_least);
    $display("switch_pruned: %0d table RAM writes completed during first-MB fills, which %0d of the %0d switches followed by a commit met",
             overlap_writes, overlapped, overlap_needed);
    $display("switch_pruned: %0d MB starts inside pictures, bubbles mean %0.1f, worst %0d",
             mb_gaps.count, mb_gaps.mean(), mb_gaps.worst);
    $display("switch_pruned: of those, %0d after a flat MB, bubbles mean %0.1f, worst %0d",
             after_flat.count, after_flat.mean(), after_flat.worst);
    $display("switch_pruned: of those, %0d after a noisy MB, bubbles mean %0.1f, worst %0d",
             after_noisy.count, after_noisy.mean(), after_noisy.worst);
    $display("switch_pruned: not measured: %0d starts with the source input idle", starved);
    $display("switch_pruned: %0d shadow words written after setup, %0d flat MBs, %0d stopped after block 0",
             apb_writes, flat_sent, env.sb.early_stops[1] - early_before);
  endfunction

  // ---------------------------------------------------------------------------
  // switch_pruned: switches after a flat last MB, tables written meanwhile
  // ---------------------------------------------------------------------------
  task run_pruned();
    int pics = 64;
    int next_to_abort;
    int starved;

    void'($value$plusargs("PICS=%d", pics));
    env.knobs.no_pressure();
    env.knobs.from_plusargs();
    env.knobs.src_gap_pct  = 0;
    env.knobs.cand_gap_pct = 0;
    env.apply_knobs();
    tq_tb_report::check(tq_switch_probe::bound, "switch monitor not bound into tq_top");

    make_pruned_plan(pics);
    $display("switch_pruned: %0d pictures planned over 8 streams, output TREADY %0d and %0d percent",
             pics, env.knobs.rec_ready_pct, env.knobs.pix_ready_pct);
    setup_banks();
    early_before = env.sb.early_stops[1];
    tq_switch_probe::starts.delete();

    fork
      watch_table_writes();
    join_none
    fork
      pruned_firmware();
      pruned_feeder();
    join
    env.drain();

    check_generations();
    measure(next_to_abort, starved);
    split_switches();
    report_pruned(starved);

    // the case was built: every flat MB stopped its chain after block 0
    tq_tb_report::check(env.sb.early_stops[1] - early_before >= flat_sent, $sformatf(
                        "%0d MBs stopped after block 0, %0d flat MBs sent",
                        env.sb.early_stops[1] - early_before,
                        flat_sent
                        ));
    tq_tb_report::check(overlapped == overlap_needed && overlap_needed > 0, $sformatf(
                        "table writes met the first MB's fill in %0d of %0d switches",
                        overlapped,
                        overlap_needed
                        ));
    tq_tb_report::check(switches.count > 0 && 4 * switches.count >= 3 * (pics - 1), $sformatf(
                        "%0d of %0d switches measured", switches.count, pics - 1));
    tq_tb_report::check(switches.worst <= BUBBLE_LIMIT, $sformatf(
                        "worst switch took %0d bubbles, limit %0d (%s)",
                        switches.worst,
                        BUBBLE_LIMIT,
                        describe(
                            switches.worst_at
                        )
                        ));
  endtask
endclass
