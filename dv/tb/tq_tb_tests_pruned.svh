// =============================================================================
// tq_tb_tests_pruned.svh : top-level tests of the pruned policy
// =============================================================================

class tq_pruned_tests extends tq_me_tests;

  function new(tq_env env);
    super.new(env);
  endfunction

  // The tests of the full policy named with a pruned_ prefix run with every
  // bank in the pruned policy.
  static task launch(tq_env env, string name);
    tq_pruned_tests t = new(env);
    int pics = 4;
    int wide = 1;
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("WIDE=%d", wide));

    // the frame store takes every pixel packet, so only the clip tests run it
    if (name == "perf_pruned" || name == "ratio" || name == "pruned_clip_p")
      fork
        t.store.run();
      join_none
    case (name)
      "pruned_clip_i", "pruned_clip_p", "pruned_rand_intra", "pruned_rand_inter", "pruned_slices",
          "pruned_plane", "pruned_qp":
      tq_bank_cfg::forced_policy = 1;
      default: ;
    endcase

    case (name)
      "pruned_exits":      t.exits();
      "pruned_early":      t.early();
      "pruned_edges":      t.edges_pruned();
      "pruned_mixed":      t.mixed();
      "perf_pruned":       t.perf_pruned();
      "ratio":             t.ratio();
      "pruned_clip_i":     t.clip_i();
      "pruned_clip_p":     t.clip_p();
      "pruned_rand_intra": t.rand_intra(pics, wide != 0);
      "pruned_rand_inter": t.rand_inter(pics);
      "pruned_slices":     t.edges();
      "pruned_plane":      t.plane_extreme();
      "pruned_qp":         t.qp_extremes();
      default:             tq_tb_report::note_fail({"unknown pruned-policy test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function tq_bank_cfg pruned_cfg(int variant, int width, int height, int qp, int pic_type,
                                  int mad, int madh, int madv, int close, bit early,
                                  bit neighbor);
    tq_bank_cfg cfg = new_cfg(variant, width, height, qp, pic_type, 1);
    cfg.set_thresholds(mad, madh, madv, close, early, neighbor);
    return cfg;
  endfunction

  static function int triangle(int t);
    int phase = ((t % 16) + 16) % 16;
    return (phase < 8) ? phase : 16 - phase;
  endfunction

  // Stripes along one of six directions with a little noise, so that the
  // I4 blocks choose directional modes and beat I_16x16 at moderate QPs.
  static function void fill_texture(tq_mb_in mb, int direction, int amplitude, int noise);
    int dx[6] = '{1, 0, 1, 1, 2, 1};
    int dy[6] = '{0, 1, 1, -1, 1, 2};
    int base = tq_stim::urange(60, 190);
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++) begin
      int x = 16 * mb.mbx + c;
      int y = 16 * mb.mby + r;
      int value = base + amplitude * triangle(dx[direction] * x + dy[direction] * y) / 8;
      mb.y[16*r+c] = 8'(tq_stim::clip255(value + tq_stim::urange(-noise, noise)));
    end
    for (int i = 0; i < 64; i++) begin
      mb.cb[i] = 8'(tq_stim::clip255(base / 2 + 64 + tq_stim::urange(-noise, noise)));
      mb.cr[i] = 8'(tq_stim::clip255(200 - base / 2 + tq_stim::urange(-noise, noise)));
    end
  endfunction

  // smooth plane of slope -2..2 with noise of one level
  static function void fill_smooth(tq_mb_in mb);
    int base = tq_stim::urange(50, 200);
    int gx = tq_stim::urange(-2, 2);
    int gy = tq_stim::urange(-2, 2);
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++)
    mb.y[16*r+c] = 8'(tq_stim::clip255(base + gx * c + gy * r + tq_stim::urange(-1, 1)));
    for (int i = 0; i < 64; i++) begin
      mb.cb[i] = 8'(tq_stim::clip255(base + tq_stim::urange(-1, 1)));
      mb.cr[i] = 8'(tq_stim::clip255(255 - base + tq_stim::urange(-1, 1)));
    end
  endfunction

  function tq_picture texture_picture(tq_bank_cfg cfg, int noise);
    tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_FLAT);
    foreach (pic.mbs[i]) begin
      int kind = tq_stim::urange(0, 7);
      if (kind < 6) fill_texture(pic.mbs[i], kind, tq_stim::urange(16, 64), noise);
      else fill_smooth(pic.mbs[i]);
    end
    return pic;
  endfunction

  function tq_picture flat_picture(tq_bank_cfg cfg, int level);
    tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_FLAT);
    foreach (pic.mbs[i]) begin
      foreach (pic.mbs[i].y[k]) pic.mbs[i].y[k] = 8'(level);
      foreach (pic.mbs[i].cb[k]) begin
        pic.mbs[i].cb[k] = 8'(level);
        pic.mbs[i].cr[k] = 8'(level);
      end
    end
    return pic;
  endfunction

  task read_perf(output bit [31:0] regs[4]);
    for (int i = 0; i < 4; i++) env.fw.read(17'h00020 + 17'(4 * i), regs[i]);
  endtask

  // ---------------------------------------------------------------------------
  // pruned_exits: each exit of the candidate list on its own
  // ---------------------------------------------------------------------------
  // Each picture enables one exit. The exit must be taken, and at least once
  // it must leave out the mode that full RD would choose in a block of an
  // I_NxN MB, so that an engine evaluating more modes gives another record.
  task exits();
    string names[8] = '{"", "DC only", "MAD", "MADH", "MADV", "neighbor", "close-adjacent",
                        "fallback"};
    int    blocks  [8];
    int    decisive[8];
    int    qps     [2] = '{20, 28};
    setup_stream(0);
    for (int rule = 2; rule <= 7; rule++) begin
      blocks[rule]   = env.sb.rule_blocks[rule];
      decisive[rule] = env.sb.rule_decisive[rule];
      foreach (qps[n]) begin
        tq_bank_cfg cfg;
        case (rule)
          2: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 4, 0, 0, 0, 1'b0, 1'b0);
          3: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 0, 6, 0, 0, 1'b0, 1'b0);
          4: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 0, 0, 6, 0, 1'b0, 1'b0);
          5: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 0, 0, 0, 0, 1'b0, 1'b1);
          6: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 0, 0, 0, 40, 1'b0, 1'b0);
          default: cfg = pruned_cfg(n, 6, 2, qps[n], 0, 0, 0, 0, 0, 1'b0, 1'b0);
        endcase
        picture(0, cfg, texture_picture(cfg, 2));
      end
      env.drain();
      blocks[rule]   = env.sb.rule_blocks[rule] - blocks[rule];
      decisive[rule] = env.sb.rule_decisive[rule] - decisive[rule];
      $display("pruned_exits: %s exit taken in %0d blocks, %0d of them left out the best mode",
               names[rule], blocks[rule], decisive[rule]);
      tq_tb_report::check(blocks[rule] > 0 && decisive[rule] > 0, $sformatf(
                          "%s exit: taken in %0d blocks, decisive in %0d",
                          names[rule],
                          blocks[rule],
                          decisive[rule]
                          ));
    end
    tq_tb_report::check(env.sb.rule_blocks[1] > 0, "no block had DC as its only mode");
  endtask

  // ---------------------------------------------------------------------------
  // pruned_early: early termination after block 1 and after block 16
  // ---------------------------------------------------------------------------
  // On flat 128 pictures at QP 28 with the default tables, a DC block costs
  // 239 against an I16 luma cost of 3699, so the chain passes it after the
  // sixteenth block (34 + 16 x 239). With 255 mode bits it passes after the
  // first. The stop leaves the records unchanged, so the stage-2 cycles show
  // that the chain stopped. Equal costs must not stop it, and the MB tie then
  // goes to I_NxN.
  task early();
    tq_bank_cfg        cfg;
    bit         [31:0] with_stop    [4];
    bit         [31:0] without_stop [4];
    int                stops_before;
    int                mbs = 8;

    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);

    // after block 16
    stops_before = env.sb.early_stops[16];
    cfg = pruned_cfg(0, 4, 2, 28, 0, 0, 0, 0, 0, 1'b1, 1'b0);
    picture(0, cfg, flat_picture(cfg, 128));
    env.drain();
    tq_tb_report::check(env.sb.early_stops[16] - stops_before == mbs, $sformatf(
                        "%0d of %0d flat MBs stopped after block 16",
                        env.sb.early_stops[16] - stops_before,
                        mbs
                        ));

    // after block 1, with and without the enable
    stops_before = env.sb.early_stops[1];
    cfg = pruned_cfg(0, 4, 2, 28, 0, 0, 0, 0, 0, 1'b1, 1'b0);
    cfg.bits_i4_mpm = 255;
    cfg.bits_i4_rem = 255;
    cfg.bits_mb_i4  = 255;
    env.fw.load(0, cfg);
    env.fw.write(17'h00030, 32'h1);
    env.send(flat_picture(cfg, 128));
    env.drain();
    read_perf(with_stop);
    tq_tb_report::check(env.sb.early_stops[1] - stops_before == mbs, $sformatf(
                        "%0d of %0d flat MBs stopped after block 1",
                        env.sb.early_stops[1] - stops_before,
                        mbs
                        ));
    cfg = pruned_cfg(0, 4, 2, 28, 0, 0, 0, 0, 0, 1'b0, 1'b0);
    cfg.bits_i4_mpm = 255;
    cfg.bits_i4_rem = 255;
    cfg.bits_mb_i4  = 255;
    env.fw.load(0, cfg);
    env.fw.write(17'h00030, 32'h1);
    env.send(flat_picture(cfg, 128));
    env.drain();
    read_perf(without_stop);
    $display("pruned_early: stage-2 cycles of the worst MB %0d with the stop after block 1, %0d without",
             with_stop[3], without_stop[3]);
    tq_tb_report::check(with_stop[0] == mbs && without_stop[0] == mbs, $sformatf(
                        "PERF_MBS %0d and %0d, %0d MBs sent", with_stop[0], without_stop[0], mbs));
    tq_tb_report::check(with_stop[3] < without_stop[3], $sformatf(
                        "PERF_MAX %0d with early termination after block 1, %0d without",
                        with_stop[3],
                        without_stop[3]
                        ));

    // equal costs: 16 x 274 against I16 at 137 x 512 >> 4
    begin
      int ties_before = env.sb.mb_types[4];
      cfg = pruned_cfg(0, 4, 2, 28, 0, 0, 0, 0, 0, 1'b1, 1'b0);
      cfg.bits_i4_mpm = 8;
      cfg.bits_mb_i4  = 0;
      cfg.bits_mb_i16 = 104;
      picture(0, cfg, flat_picture(cfg, 128));
      env.drain();
      tq_tb_report::check(env.sb.mb_types[4] - ties_before == mbs, $sformatf(
                          "%0d of %0d MBs at equal I_NxN and I_16x16 cost chose I_NxN",
                          env.sb.mb_types[4] - ties_before,
                          mbs
                          ));
    end

    // textured pictures stop at every block position
    for (int n = 0; n < 3; n++) begin
      cfg = pruned_cfg(n % 2, 5, 2, 24 + 6 * n, n % 2, 2, 2, 2, 8, 1'b1, 1'b1);
      begin
        tq_picture pic = texture_picture(cfg, 3);
        if (cfg.pic_type == 1) tq_stim::add_cands(pic, -1);
        picture(0, cfg, pic);
      end
    end
    env.drain();
    $display("pruned_early: stops after block 1: %0d, after block 16: %0d", env.sb.early_stops[1],
             env.sb.early_stops[16]);
  endtask

  // ---------------------------------------------------------------------------
  // pruned_edges: availability at picture and slice edges
  // ---------------------------------------------------------------------------
  // A slice that starts on the row above leaves an MB with A and B but not D,
  // so plane and the corner I4 modes of block 0 must not be issued there.
  // Diagonal stripes make the corner modes the best ones elsewhere. Note that
  // block 0 of such an MB cannot have an MPM that needs the corner: its left
  // block lacks top samples and its top block lacks left samples, so the MPM
  // is 0, 1, 2, 3 or 7. The DC replacement of rule 7 is covered by the model
  // self-test only.
  task edges_pruned();
    int thresholds[2][6] = '{'{0, 0, 0, 0, 0, 0}, '{2, 2, 2, 8, 1, 1}};
    setup_stream(0);
    for (int set = 0; set < 2; set++) begin
      tq_bank_cfg cfg;
      tq_picture  pic;

      // slices from the second MB of row 0 and mid-row of row 1
      cfg = pruned_cfg(set, 5, 3, 26, set, thresholds[set][0], thresholds[set][1],
                       thresholds[set][2], thresholds[set][3], thresholds[set][4] != 0,
                       thresholds[set][5] != 0);
      pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_FLAT);
      foreach (pic.mbs[i]) begin
        fill_texture(pic.mbs[i], 3, tq_stim::urange(24, 64), 2);
        pic.mbs[i].slice_start = (i == 1 || i == 7);
      end
      if (set == 1) tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);

      // a slice on every MB
      cfg = pruned_cfg(1 - set, 4, 2, 30, 0, thresholds[set][0], thresholds[set][1],
                       thresholds[set][2], thresholds[set][3], thresholds[set][4] != 0,
                       thresholds[set][5] != 0);
      pic = texture_picture(cfg, 2);
      foreach (pic.mbs[i]) pic.mbs[i].slice_start = 1;
      picture(0, cfg, pic);

      // slices from (3,0) and (4,1), each the top neighbor of the MB below
      cfg = pruned_cfg(set, 6, 3, 22, 0, thresholds[set][0], thresholds[set][1],
                       thresholds[set][2], thresholds[set][3], thresholds[set][4] != 0,
                       thresholds[set][5] != 0);
      pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_FLAT);
      foreach (pic.mbs[i]) begin
        fill_texture(pic.mbs[i], 3, tq_stim::urange(24, 64), 2);
        pic.mbs[i].slice_start = (i == 3 || i == 10);
      end
      picture(0, cfg, pic);
    end
    env.drain();
    $display("pruned_edges: %0d MBs without the top-left neighbor", env.sb.no_corner_mbs);
    tq_tb_report::check(env.sb.no_corner_mbs == 8, $sformatf(
                        "%0d MBs had left and top neighbors but no top-left, expected 8",
                        env.sb.no_corner_mbs));
    tq_tb_report::check(env.sb.p_to_dc_blocks == 0, $sformatf(
                        "%0d blocks had an MPM that needs unavailable samples",
                        env.sb.p_to_dc_blocks));
  endtask

  // ---------------------------------------------------------------------------
  // pruned_mixed: the policy changes between pictures of one stream
  // ---------------------------------------------------------------------------
  // Every bank is committed while the picture before it is still in the
  // engine, under the default backpressure.
  task mixed();
    int pics = 8;
    void'($value$plusargs("PICS=%d", pics));
    setup_stream(0);
    for (int n = 0; n < pics; n++) begin
      int         ptype = (n % 3 == 0) ? 0 : 1;
      tq_bank_cfg cfg;
      tq_picture  pic;
      case (n % 4)
        0: cfg = new_cfg(n % 2, 5, 2, 20 + 3 * n, ptype, 0);
        1: cfg = pruned_cfg(n % 2, 5, 2, 20 + 3 * n, ptype, 2, 2, 2, 8, 1'b1, 1'b1);
        2: cfg = pruned_cfg(2, 4, 3, 20 + 3 * n, ptype, 0, 0, 0, 0, 1'b1, 1'b0);
        default: cfg = new_cfg(3, 6, 2, 20 + 3 * n, ptype, 1);
      endcase
      pic = (n % 2 == 0) ? texture_picture(cfg, 3)
          : tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_qp(pic, 4);
      if (ptype == 1) tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);
    end
    env.drain();
    tq_tb_report::check(env.sb.policy_mbs[0] > 0 && env.sb.policy_mbs[1] > 0, $sformatf(
                        "%0d MBs in the full and %0d in the pruned policy",
                        env.sb.policy_mbs[0],
                        env.sb.policy_mbs[1]
                        ));
  endtask

  // ---------------------------------------------------------------------------
  // perf_pruned: cycles per MB in the pruned policy
  // ---------------------------------------------------------------------------
  // The clip runs as I pictures (+PTYPE=0) or as an I picture followed by P
  // pictures with four candidates (+PTYPE=1), with the recommended thresholds
  // and no backpressure. The steady record interval and PERF_MAX are both
  // held to the pruned-policy target.
  task perf_pruned();
    tq_clip            clip = new();
    int                w;
    int                h;
    int                ptype = 0;
    int                pics = 3;
    int                skip = 3;
    int                ref_tag = -1;
    int                mbs = 0;
    longint            cycles = 0;
    longint            intervals = 0;
    longint            per_mb;
    bit         [31:0] regs[4];

    env.knobs.no_pressure();
    env.apply_knobs();
    if (!load_clip(clip, w, h)) return;
    void'($value$plusargs("PTYPE=%d", ptype));
    void'($value$plusargs("PICS=%d", pics));
    setup_stream(0);

    for (int n = 0; n < pics; n++) begin
      int         this_type = (ptype == 1 && n > 0) ? 1 : 0;
      tq_bank_cfg cfg = pruned_cfg(1, w / 16, h / 16, 28, this_type, 3, 0, 3, 0, 1'b1, 1'b0);
      tq_picture  pic = clip.picture(n % clip.frames, 0, env.next_tag(0), cfg);
      int         first;
      int         last;
      if (this_type == 1 && !search_picture(pic, ref_tag, ME_FOUR)) return;

      // the counters cover the pictures measured
      if (n == 0 || (ptype == 1 && n == 1)) begin
        env.fw.load(0, cfg);
        env.fw.write(17'h00030, 32'h1);
        mbs = 0;
        store.expect_picture(0, pic.tag, cfg.width_mbs, cfg.height_mbs);
        env.send(pic);
        first = env.rec_mon.headers.size() + skip;
        env.drain();
      end else begin
        first = env.rec_mon.headers.size() + skip;
        send_and_drain(cfg, pic);
      end
      mbs += pic.mbs.size();
      last = env.rec_mon.headers.size() - 1;
      ref_tag = pic.tag;
      if (this_type == ptype && last > first) begin
        cycles += env.rec_mon.headers[last] - env.rec_mon.headers[first];
        intervals += last - first;
      end
    end

    read_perf(regs);
    $display("PERF_MBS %0d PERF_BUSY %0d PERF_LAST %0d PERF_MAX %0d", regs[0], regs[1], regs[2],
             regs[3]);
    tq_tb_report::check(regs[0] == mbs, $sformatf("PERF_MBS %0d, %0d MBs measured", regs[0], mbs));
    if (intervals == 0) begin
      tq_tb_report::note_fail("too few records to measure");
      return;
    end
    per_mb = cycles / intervals;
    $display("cycles per MB: %0d, worst MB %0d (pruned policy, %s)", per_mb, regs[3],
             tq_tb_report::choose(ptype != 0, "P, four candidates", "I"));
    if (env.sb.policy_mbs[1] > 0)
      $display("RD evaluations per MB: %0.1f", real'(env.sb.policy_rd_evals[1]) /
                                                  real'(env.sb.policy_mbs[1]));
    tq_tb_report::check(per_mb <= 600, $sformatf("%0d cycles per MB exceeds 600", per_mb));
    tq_tb_report::check(regs[3] <= 600, $sformatf("PERF_MAX %0d exceeds 600", regs[3]));
  endtask

  // ---------------------------------------------------------------------------
  // ratio: record cost totals of one policy over a clip
  // ---------------------------------------------------------------------------
  // At each QP the clip runs as an I picture and P pictures with four
  // candidates searched in its own reconstruction, with the recommended
  // thresholds. The scoreboard prints the total; make ratio compares the two
  // policies.
  task ratio();
    tq_clip clip = new();
    int     w;
    int     h;
    int     policy;
    int     qps     [3] = '{22, 30, 38};
    longint sent = 0;

    if (!$value$plusargs("POLICY=%d", policy)) begin
      tq_tb_report::note_fail("ratio needs +POLICY");
      return;
    end
    if (!load_clip(clip, w, h)) return;
    setup_stream(0);
    foreach (qps[q]) begin
      int ref_tag = -1;
      for (int n = 0; n < clip.frames; n++) begin
        int         ptype = (n == 0) ? 0 : 1;
        tq_bank_cfg cfg = new_cfg(1, w / 16, h / 16, qps[q], ptype, policy);
        tq_picture  pic;
        cfg.recommended_thresholds();
        pic = clip.picture(n, 0, env.next_tag(0), cfg);
        if (ptype == 1 && !search_picture(pic, ref_tag, ME_FOUR)) return;
        send_and_drain(cfg, pic);
        sent += pic.mbs.size();
        ref_tag = pic.tag;
      end
    end
    summary("ratio");
    tq_tb_report::check(env.sb.policy_mbs[policy] == sent && env.sb.recs_checked == sent,
                        $sformatf(
                        "%0d records compared, %0d in policy %0d, %0d MBs sent",
                        env.sb.recs_checked,
                        env.sb.policy_mbs[policy],
                        policy,
                        sent
                        ));
  endtask
endclass
