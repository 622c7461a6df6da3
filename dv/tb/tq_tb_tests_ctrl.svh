// =============================================================================
// tq_tb_tests_ctrl.svh : pairing, malformed input, abort and race tests
// =============================================================================

class tq_ctrl_tests extends tq_tests;

  function new(tq_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task wait_accepted(longint count, int limit = 200000);
    int guard = 0;
    while (env.sb.mbs_accepted < count && guard < limit) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < limit, $sformatf(
                        "only %0d of %0d MBs accepted", env.sb.mbs_accepted, count));
  endtask

  task write_abort(int stream, int tag);
    env.fw.write(17'h00014, {24'h0, 4'(tag), 1'b0, 3'(stream)});
  endtask

  task check_err(int bit_index, string what);
    bit [31:0] value;
    read_err(value);
    tq_tb_report::check(value[bit_index], $sformatf(
                        "%s: ERR 0x%03h without bit %0d", what, value, bit_index));
  endtask

  task clear_err();
    env.fw.write(17'h0000C, 32'h1FF);
  endtask

  function void set_count(tq_packet#(128) cp, int count);
    cp.beats[0][26:24] = 3'(count);
  endfunction

  // Group of an MB with its own candidates, framing spoiled by the caller
  function tq_packet#(128) bad_group(tq_mb_in mb, int cands);
    tq_packet #(128) cp = new();
    tq_mb_in copy = new();
    copy.stream = mb.stream;
    copy.tag    = mb.tag;
    copy.mbx    = mb.mbx;
    copy.mby    = mb.mby;
    copy.y      = mb.y;
    copy.cb     = mb.cb;
    copy.cr     = mb.cr;
    tq_stim::make_cands(copy, cands);
    copy.cand_beats(cp.beats);
    cp.group = tq_env::group_of(mb);
    cp.group.framing_ok = 1'b0;
    return cp;
  endfunction

  task wait_markers(int stream, int tag, int limit = 20000);
    int key = 16 * stream + tag;
    int guard = 0;
    while (!(env.sb.rec_marker_seen.exists(
        key
    ) && env.sb.rec_marker_seen[key] && env.sb.pix_marker_seen[key]) && guard < limit) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(
        guard < limit, $sformatf(
        "abort markers of stream %0d tag %0d not both seen after %0d cycles", stream, tag, limit));
  endtask

  // ---------------------------------------------------------------------------
  // missing_group: lost, stale and early groups
  // ---------------------------------------------------------------------------
  task missing_group();
    tq_bank_cfg cfg0 = new_cfg(1, 4, 2, 28, 1);
    tq_bank_cfg cfg1 = new_cfg(0, 5, 1, 30, 1);
    tq_picture  pic0;
    tq_picture  pic1;
    int         expect_missing;

    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg0);
    env.fw.load(1, cfg1);

    // group of the last MB of stream 0 picture 5 lost: the head is then the
    // group of stream 1 picture 9 at (0,0), which must wait for its own MB
    env.tags[0] = 4;
    env.tags[1] = 8;
    pic0 = tq_stim::picture(0, env.next_tag(0), cfg0, CONTENT_MIXED);
    tq_stim::add_cands(pic0, -1);
    tq_stim::make_cands(pic0.mbs[pic0.mbs.size()-1], 2);
    pic1 = tq_stim::picture(1, env.next_tag(1), cfg1, CONTENT_MIXED);
    tq_stim::add_cands(pic1, -1);
    tq_stim::make_cands(pic1.mbs[0], 3);
    foreach (pic0.mbs[i]) begin
      env.send_source(pic0.mbs[i]);
      if (i != pic0.mbs.size() - 1) env.send_group(pic0.mbs[i]);
    end
    env.send(pic1);
    env.drain();
    expect_missing = 1;
    tq_tb_report::check(env.sb.pair_missing == expect_missing, $sformatf(
                        "lost last group: %0d MBs without a group, expected %0d",
                        env.sb.pair_missing,
                        expect_missing
                        ));
    check_err(TB_ERR_CAND_MISSING, "lost last group");
    clear_err();

    // stale groups ahead of a picture: an old picture of the same stream and
    // the finished picture of stream 1
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg0, CONTENT_MIXED);
      tq_mb_in   old = tq_stim::new_mb(0, (pic.tag + 13) % 16, 1, 0);
      tq_mb_in   other = tq_stim::new_mb(1, pic1.tag, 2, 0);
      int        stale_before = env.sb.groups_stale;
      tq_stim::fill(old, CONTENT_RANDOM);
      tq_stim::make_cands(old, 2);
      tq_stim::fill(other, CONTENT_RANDOM);
      tq_stim::make_cands(other, 1);
      tq_stim::add_cands(pic, -1);
      env.send_group(old);
      env.send_group(other);
      env.send(pic);
      env.drain();
      tq_tb_report::check(
          env.sb.groups_stale - stale_before == 2, $sformatf(
          "stale groups: %0d discarded, expected 2", env.sb.groups_stale - stale_before));
      tq_tb_report::check(env.sb.pair_missing == expect_missing,
                          "a stale group left an MB without its group");
    end

    // groups of MBs 0 and 2 lost: the group of the next MB waits for it
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg0, CONTENT_MIXED);
      tq_stim::add_cands(pic, 2);
      foreach (pic.mbs[i]) begin
        env.send_source(pic.mbs[i]);
        if (i != 0 && i != 2) env.send_group(pic.mbs[i]);
      end
      expect_missing += 2;
      env.drain();
      tq_tb_report::check(
          env.sb.pair_missing == expect_missing, $sformatf(
          "early groups: %0d MBs without a group, expected %0d", env.sb.pair_missing, expect_missing
          ));
      check_err(TB_ERR_CAND_MISSING, "early groups");
    end

    // clean traffic after
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg0, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
    tq_tb_report::check(env.sb.pair_missing == expect_missing, "clean picture lost a group");
    $display("missing_group: %0d bound, %0d stale, %0d MBs without a group", env.sb.groups_bound,
             env.sb.groups_stale, env.sb.pair_missing);
  endtask

  // ---------------------------------------------------------------------------
  // cand_framing: bound groups whose count disagrees with their length
  // ---------------------------------------------------------------------------
  task cand_framing();
    tq_bank_cfg cfg = new_cfg(1, 5, 2, 27, 1);
    tq_picture  pic;
    int         planned = 0;

    setup_stream(0);
    env.fw.load(0, cfg);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    foreach (pic.mbs[i]) begin
      tq_packet #(128) cp;
      env.send_source(pic.mbs[i]);
      case (i)
        1: begin  // count 2, one candidate
          cp = bad_group(pic.mbs[i], 2);
          cp.beats = cp.beats[0:25];
        end
        2: begin  // count 1, two candidates
          cp = bad_group(pic.mbs[i], 2);
          set_count(cp, 1);
        end
        4: begin  // count 5
          cp = bad_group(pic.mbs[i], 2);
          set_count(cp, 5);
        end
        5: begin  // count 7, header alone
          cp = bad_group(pic.mbs[i], 0);
          set_count(cp, 7);
        end
        6: begin  // count 0 with a candidate behind it
          cp = bad_group(pic.mbs[i], 1);
          set_count(cp, 0);
        end
        7: begin  // candidate three beats too long
          cp = bad_group(pic.mbs[i], 1);
          for (int k = 0; k < 3; k++) cp.beats.push_back(cp.beats[k+1]);
        end
        8: begin  // first of two candidates five beats short
          cp = bad_group(pic.mbs[i], 2);
          for (int k = 0; k < 5; k++) cp.beats.delete(10);
        end
        default: cp = null;
      endcase
      if (cp == null) begin
        env.send_group(pic.mbs[i]);
      end else begin
        env.send_group_packet(cp);
        planned++;
      end
    end

    // traffic after the spoiled groups
    for (int n = 0; n < 2; n++) begin
      tq_picture next = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(next, -1);
      env.send(next);
    end
    env.drain();
    tq_tb_report::check(
        env.sb.pair_framing == planned, $sformatf(
        "%0d groups with wrong framing bound, %0d sent", env.sb.pair_framing, planned));
    check_err(TB_ERR_CAND_FRAMING, "groups with wrong framing");
  endtask

  // ---------------------------------------------------------------------------
  // mvp_neighbors: median MV predictor at picture and slice edges
  // ---------------------------------------------------------------------------
  // Each inter MB carries one exact prediction of a chosen shape, so that it
  // decides inter with that shape, plus three noisy candidates. MBs sent
  // without candidates decide intra.
  function void mvp_cands(tq_mb_in mb, int shape, bit far);
    mb.ncand = 4;
    for (int k = 0; k < 4; k++) begin
      int parts;
      mb.shape[k] = (k == 0) ? shape : (shape + k) % 4;
      parts = (mb.shape[k] == 0) ? 1 : (mb.shape[k] == 3) ? 4 : 2;
      for (int p = 0; p < 4; p++) begin
        mb.mvx[k][p] = 0;
        mb.mvy[k][p] = 0;
        if (p >= parts) continue;
        mb.mvx[k][p] = far ? tq_stim::urange(-8192, 8191) : tq_stim::urange(-40, 40);
        mb.mvy[k][p] = far ? tq_stim::urange(-8192, 8191) : tq_stim::urange(-40, 40);
      end
      for (int i = 0; i < 256; i++)
      mb.py[k][i] = (k == 0) ? mb.y[i] :
          8'(tq_stim::clip255(int'(mb.y[i]) + tq_stim::urange(-20, 20)));
      for (int i = 0; i < 64; i++) begin
        mb.pcb[k][i] = (k == 0) ? mb.cb[i] : 8'(tq_stim::urange(0, 255));
        mb.pcr[k][i] = (k == 0) ? mb.cr[i] : 8'(tq_stim::urange(0, 255));
      end
    end
  endfunction

  // The first picture must have decided the layout it was built for:
  // (1,1) with A, B and D inter and C intra, and (3,1) with D intra.
  function void mvp_layout(int tag);
    int inter[5][2] = '{'{0, 0}, '{1, 0}, '{3, 0}, '{0, 1}, '{1, 1}};
    int types = 0;
    int key;
    foreach (inter[i]) begin
      key = tq_scoreboard::pos_key(0, tag, inter[i][0], inter[i][1]);
      if (env.sb.type_at.exists(key) && env.sb.type_at[key] < 4) types++;
    end
    tq_tb_report::check(types == 5, $sformatf(
                        "mvp_neighbors: %0d of the 5 MBs meant to be inter decided inter", types));
    key = tq_scoreboard::pos_key(0, tag, 2, 0);
    tq_tb_report::check(env.sb.type_at.exists(key) && env.sb.type_at[key] >= 4,
                        "mvp_neighbors: MB (2,0) meant to be intra decided inter");
  endfunction

  task mvp_neighbors();
    setup_stream(0);
    for (int n = 0; n < 8; n++) begin
      int         width = (n < 4) ? 4 : 5;
      tq_bank_cfg cfg = new_cfg(n % 2, width, 3, 24 + 2 * n, 1);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_RANDOM);
      foreach (pic.mbs[i]) begin
        tq_mb_in mb = pic.mbs[i];
        bit intra;
        for (int k = 0; k < 256; k++) mb.y[k] = 8'($urandom);
        case (n)
          // C intra with D inter at (1,1); D intra in for C at (3,1)
          0: intra = (mb.mbx == 2 && mb.mby == 0);
          // an intra column, and slices starting mid-row
          1: begin
            intra = (mb.mbx == 1);
            mb.slice_start = (i == 6 || i == 9);
          end
          // a slice on every row
          2: begin
            intra = (i == 5);
            mb.slice_start = (mb.mbx == 0);
          end
          // slices one MB right of the row start, so that C leaves the slice
          3: begin
            intra = 1'b0;
            mb.slice_start = (i == 1 || i == 6);
          end
          default: begin
            intra = (tq_stim::urange(0, 99) < 20);
            if (i > 0) mb.slice_start = (tq_stim::urange(0, 99) < 15);
          end
        endcase
        if (!intra) mvp_cands(mb, (mb.mbx + 2 * mb.mby + n) % 4, n == 7 && (i % 3 == 0));
      end
      picture(0, cfg, pic);
      if (n == 0) begin
        env.drain();
        mvp_layout(pic.tag);
      end
    end
    env.drain();
    $display("mvp_neighbors: MB types P_16x16 %0d, P_16x8 %0d, P_8x16 %0d, P_8x8 %0d, intra %0d",
             env.sb.mb_types[0], env.sb.mb_types[1], env.sb.mb_types[2], env.sb.mb_types[3],
             env.sb.mb_types[4] + env.sb.mb_types[5]);
    for (int t = 0; t < 4; t++)
      tq_tb_report::check(env.sb.mb_types[t] > 0, $sformatf("no MB decided inter type %0d", t));
  endtask

  // ---------------------------------------------------------------------------
  // commit_race_ptype: a commit meeting the picture start that changes the
  // picture type, with groups always sent
  // ---------------------------------------------------------------------------
  task commit_race_ptype();
    int races  [2];
    int shadow;
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    begin
      tq_bank_cfg cfg = new_cfg(0, 4, 1, 28, 0);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);
      env.drain();
    end

    for (int n = 0; n < 16 && !(races[0] > 0 && races[1] > 0 && n >= 8); n++) begin
      int         active_type = env.sb.bank_cfg[env.sb.st[0].active_bank].pic_type;
      int         races_before = env.sb.races_commit;
      tq_bank_cfg next = new_cfg(n % 2, 4, 1, 26 + n, 1 - active_type);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), next, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.fw.wait_writable(0);
      env.fw.shadow_bank(0, shadow);
      env.fw.program_bank(shadow, next);
      env.src.hold = 1'b1;
      env.send(pic);
      race_write(tq_regmap::stream_reg(0, 'h04), 32'h1, (n / 2) % 4);
      env.drain();
      if (env.sb.races_commit > races_before) races[active_type]++;

      // a commit still pending is taken by the next picture
      if (env.sb.st[0].pending) begin
        tq_picture after = tq_stim::picture(0, env.next_tag(0), next, CONTENT_MIXED);
        tq_stim::add_cands(after, -1);
        env.send(after);
        env.drain();
      end
    end
    $display("commit_race_ptype: %0d I to P and %0d P to I commits met a picture start", races[0],
             races[1]);
    tq_tb_report::check(races[0] > 0 && races[1] > 0,
                        "a commit never met a picture start in both directions");
  endtask

  // ---------------------------------------------------------------------------
  // reset_mid_group: reset inside a candidate group and inside a source packet
  // ---------------------------------------------------------------------------
  task reset_and_restart(string what);
    tq_bank_cfg cfg = new_cfg(1, 4, 2, 30, 1);
    tq_bank_cfg cfg_i = new_cfg(0, 5, 1, 26, 0);
    tq_picture  pic;
    $display("reset_mid_group: %s, source beat %0d, candidate beat %0d", what, env.src.beat,
             env.cand.beat);
    env.src.flush_req  = 1'b1;
    env.cand.flush_req = 1'b1;
    assert_reset(5);
    env.rec_mon.force_stall = 1'b0;
    env.pix_mon.force_stall = 1'b0;
    repeat (3) @(posedge sys.clk);

    // both banks rewritten after the reset
    setup_stream(0);
    env.fw.program_bank(0, cfg);
    env.fw.program_bank(1, cfg_i);
    env.fw.commit(0);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
    env.fw.commit(0);
    pic = tq_stim::picture(0, env.next_tag(0), cfg_i, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
  endtask

  task reset_mid_group();
    tq_bank_cfg cfg = new_cfg(0, 5, 2, 28, 1);
    int         guard;

    // candidate input deep inside a group, source between packets if it can be
    setup_stream(0);
    env.fw.load(0, cfg);
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, 4);
      env.send(pic);
    end
    guard = 0;
    while (!(env.cand.mid_packet() && env.cand.beat > 30 && !env.src.mid_packet()) &&
           guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    if (guard >= 20000) while (!(env.cand.mid_packet() && env.cand.beat > 30)) @(posedge sys.clk);
    reset_and_restart("reset inside a candidate group");

    // source inside a packet, candidate input between empty groups
    env.fw.load(0, cfg);
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, 0);
      env.send(pic);
    end
    guard = 0;
    while (!(env.src.mid_packet() && env.src.beat > 20 && !env.cand.mid_packet() &&
             env.sb.mbs_accepted > 2) && guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    if (guard >= 20000) while (!(env.src.mid_packet() && env.src.beat > 20)) @(posedge sys.clk);
    reset_and_restart("reset inside a source packet");

    // both inside packets while the outputs are held
    env.fw.load(0, cfg);
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, 3);
      env.send(pic);
    end
    wait_accepted(env.sb.mbs_accepted + 2);
    env.rec_mon.force_stall = 1'b1;
    env.pix_mon.force_stall = 1'b1;
    while (!(env.src.mid_packet() && env.cand.mid_packet())) @(posedge sys.clk);
    reset_and_restart("reset inside both inputs, outputs held");
  endtask

  // ---------------------------------------------------------------------------
  // malformed: source packets of the wrong length, position or stream
  // ---------------------------------------------------------------------------
  function tq_packet#(64) source_packet(tq_mb_in mb, int length);
    tq_packet #(64) sp = new();
    mb.src_beats(sp.beats);
    while (sp.beats.size() > length) void'(sp.beats.pop_back());
    while (sp.beats.size() < length) sp.beats.push_back(64'($urandom));
    sp.mb = mb;
    sp.malformed = (length != 49);
    return sp;
  endfunction

  // Sends a picture with one fault at MB k, then a clean picture.
  task malformed_case(int kind, int k, tq_bank_cfg cfg, tq_bank_cfg cfg1);
    tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    string names[7] = '{
        "too short",
        "too long",
        "position skipped",
        "position repeated",
        "stream change",
        "too short on the last MB",
        "MB of another stream"
    };
    tq_stim::add_cands(pic, -1);
    $display("malformed: %s at MB %0d of stream 0 tag %0d", names[kind], k, pic.tag);
    env.sb.malformed_planned++;
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      if (i == k && (kind == 0 || kind == 1 || kind == 5)) begin
        env.src.push(source_packet(mb, (kind == 1) ? 54 : (kind == 0) ? 30 : 12));
        env.send_group(mb);
        continue;
      end
      if (i == k && kind == 2) continue;
      if (i == k && kind == 3) begin
        env.send_mb(pic.mbs[i-1]);
        continue;
      end
      if (i == k && kind == 4) break;

      // A lone MB of a picture that stream 1 never started. It is sent
      // without a group, because a group of a later picture would stay on
      // the candidate input.
      if (i == k && kind == 6) begin
        tq_mb_in stray = tq_stim::new_mb(1, (env.tags[1] + 1) % 16, 1, 0);
        tq_stim::fill(stray, CONTENT_FLAT);
        env.send_source(stray);
      end
      env.send_mb(mb);
    end

    // a stream change: another stream starts a picture inside this one
    if (kind == 4) begin
      tq_picture other = tq_stim::picture(1, env.next_tag(1), cfg1, CONTENT_MIXED);
      env.send(other);
    end

    // a clean picture of the same stream must match
    begin
      tq_picture clean = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(clean, -1);
      env.send(clean);
    end
  endtask

  task malformed();
    tq_bank_cfg        cfg = new_cfg(1, 5, 2, 29, 1);
    tq_bank_cfg        cfg1 = new_cfg(0, 4, 1, 33, 0);
    int                kinds                          [7] = '{0, 1, 2, 3, 4, 5, 6};
    int                where                          [7] = '{3, 0, 4, 7, 6, 9, 2};
    bit         [31:0] value;

    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg);
    env.fw.load(1, cfg1);
    for (int n = 0; n < 7; n++) begin
      malformed_case(kinds[n], where[n], cfg, cfg1);
      if (n % 2 == 1) env.drain();
    end
    env.drain();
    check_err(TB_ERR_SRC_MALFORMED, "malformed packets");
    env.fw.read(17'h00008, value);
    tq_tb_report::check(value[8] == 0, $sformatf(
                        "STATUS 0x%03h: engine busy after the traffic", value));
    $display("malformed: %0d malformed events, %0d aborts", env.sb.malformed_seen,
             env.sb.abort_gen.num());
  endtask

  // ---------------------------------------------------------------------------
  // abort_more: two open pictures aborted back to back, and random aborts
  // ---------------------------------------------------------------------------
  task abort_more();
    tq_bank_cfg cfg = new_cfg(0, 4, 1, 30, 1);
    tq_picture  first;
    tq_picture  second;
    env.fw.load(0, cfg);

    // the first picture still in the stages while the second starts
    env.knobs.rec_ready_pct = 30;
    first = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    second = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(first, -1);
    tq_stim::add_cands(second, -1);
    env.send(first);
    env.send(second);
    while (!(env.sb.st[0].tag == second.tag && env.sb.st[0].pic_started)) @(posedge sys.clk);
    tq_tb_report::check(env.sb.is_open(0, first.tag),
                        "first picture closed when the second started");
    write_abort(0, first.tag);
    write_abort(0, second.tag);
    env.knobs.rec_ready_pct = 80;
    env.drain();

    // aborts at random points with random backpressure
    for (int n = 0; n < 4; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.knobs.rec_ready_pct = tq_stim::urange(5, 100);
      env.knobs.pix_ready_pct = tq_stim::urange(5, 100);
      env.send(pic);
      wait_accepted(env.sb.mbs_accepted + tq_stim::urange(0, 3));
      env.cycles(tq_stim::urange(0, 400));
      write_abort(0, pic.tag);
    end
    env.knobs.rec_ready_pct = 80;
    env.knobs.pix_ready_pct = 80;
    env.send(tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED));
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // abort_race: an abort meeting the next picture start of its stream at
  // 64-pixel width with the output stalled
  // ---------------------------------------------------------------------------
  // Waits for up to limit cycles for count MBs to be taken in all.
  task wait_taken(longint count, int limit);
    int guard = 0;
    while (env.sb.mbs_accepted < count && guard < limit) begin
      @(posedge sys.clk);
      guard++;
    end
  endtask

  // Waits for up to limit cycles for the source to take count more packets.
  task wait_quiet(int count, int limit);
    longint start = env.src.packets_done;
    int     guard = 0;
    while (env.src.packets_done - start < count && guard < limit) begin
      @(posedge sys.clk);
      guard++;
    end
  endtask

  task abort_race();
    tq_bank_cfg        cfg_a = new_cfg(0, 4, 1, 28, 1);
    tq_bank_cfg        cfg_b = new_cfg(1, 4, 1, 34, 1);
    bit         [31:0] unused;
    bit                err;

    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    env.fw.load(0, cfg_a);
    for (int n = 0; n < 16; n++) begin
      tq_picture  a = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
      tq_picture  b;
      tq_bank_cfg next = cfg_a;
      int         shadow;
      longint     recs = env.sb.recs_checked;
      longint     pixs = env.sb.pix_checked;
      tq_stim::add_cands(a, -1);

      // every other round a commit is pending, so the start also changes the generation
      if (n % 2 == 1) begin
        next = (n % 4 == 1) ? cfg_b : cfg_a;
        env.fw.wait_writable(0);
        env.fw.shadow_bank(0, shadow);
        env.fw.program_bank(shadow, next);
      end

      // The first rounds stall the outputs before the first picture is in, so
      // that the abort frees the queue for the second. Later rounds stall them
      // with the abort, once MBs of the first picture have left, so that the
      // second picture can start at once.
      env.rec_mon.force_stall = (n < 4);
      env.pix_mon.force_stall = (n < 4) && (n % 3 != 2);
      env.send(a);
      wait_quiet(a.mbs.size(), 3000);
      if (n >= 4)
        while (env.sb.recs_checked < recs + 2 + n / 10 || env.sb.pix_checked < pixs + 2 + n / 10)
        @(posedge sys.clk);
      if (n % 2 == 1) env.fw.commit(0);
      else next = env.sb.bank_cfg[env.sb.st[0].active_bank];
      b = tq_stim::picture(0, env.next_tag(0), next, CONTENT_MIXED);
      tq_stim::add_cands(b, -1);
      env.src.hold = 1'b1;
      env.send(b);
      @(env.apb.vif.drv_cb);
      fork
        env.apb.access(1'b1, 17'h00014, {24'h0, 4'(a.tag), 1'b0, 3'(0)}, 4'hF, unused, err, 1'b1);
        begin
          repeat (1 + (n / 2) % 6) @(env.apb.vif.drv_cb);
          #2 env.src.hold = 1'b0;
        end
        begin
          @(env.apb.vif.drv_cb);
          env.rec_mon.force_stall = 1'b1;
          env.pix_mon.force_stall = (n % 3 != 2);
        end
      join
      tq_tb_report::check(!err, "PSLVERR on ABORT");
      env.cycles(300);
      env.rec_mon.force_stall = 1'b0;
      env.pix_mon.force_stall = 1'b0;
      env.drain();
    end
    $display("abort_race: %0d aborts met a picture start of their stream, %0d taken",
             env.sb.races_abort, env.sb.abort_gen.num());
    tq_tb_report::check(env.sb.races_abort > 0, "an abort never met a picture start of its stream");
    env.send(tq_stim::picture(
             0, env.next_tag(0), env.sb.bank_cfg[env.sb.st[0].active_bank], CONTENT_MIXED));
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // abort_lag: candidate input two groups behind the source
  // ---------------------------------------------------------------------------
  task abort_lag();
    tq_bank_cfg cfg = new_cfg(1, 5, 2, 30, 1);
    int         lag_seen = 0;
    setup_stream(0);
    env.fw.load(0, cfg);
    for (int n = 0; n < 3; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      longint    src_base = env.sb.mbs_accepted;
      longint    cand_base = env.cand.packets_done;
      int        guard = 0;
      tq_stim::add_cands(pic, -1);

      // n groups let through, then the source runs two packets ahead
      env.cand.hold = (n == 0);
      env.send(pic);
      while (guard < 20000 && env.sb.mbs_accepted - src_base + env.src.sent.size() < n + 2) begin
        env.cand.hold = (env.cand.packets_done - cand_base + (env.cand.cur != null)) >= n;
        @(posedge sys.clk);
        guard++;
      end
      env.cand.hold = 1'b1;
      // Stage 1 takes one descriptor ahead of its group, so the second MB
      // ahead waits on the source input.
      env.cycles(100);
      if (env.sb.mbs_accepted - src_base + env.src.sent.size() >=
          env.cand.packets_done - cand_base + 2)
        lag_seen++;
      $display("abort_lag: abort with %0d MBs taken, %0d presented and %0d groups taken",
               env.sb.mbs_accepted - src_base, env.src.sent.size(),
               env.cand.packets_done - cand_base);
      write_abort(0, pic.tag);
      env.cand.hold = 1'b0;
      env.drain();
    end
    tq_tb_report::check(lag_seen == 3, $sformatf(
                        "the candidate input was two groups behind at %0d of 3 aborts", lag_seen));
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
  endtask

  // ---------------------------------------------------------------------------
  // abort_stall_one: one output stalled, the other free
  // ---------------------------------------------------------------------------
  task abort_stall_one();
    tq_bank_cfg cfg = new_cfg(0, 5, 2, 26, 1);
    setup_stream(0);
    env.fw.load(0, cfg);
    for (int n = 0; n < 4; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.rec_mon.force_stall = (n % 2 == 0);
      env.pix_mon.force_stall = (n % 2 == 1);
      env.send(pic);
      wait_taken(env.sb.mbs_accepted + 2 + n % 2, 5000);
      env.cycles(200 * n);
      write_abort(0, pic.tag);
      env.cycles(500);
      env.rec_mon.force_stall = 1'b0;
      env.pix_mon.force_stall = 1'b0;
      env.drain();
    end
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
  endtask

  // ---------------------------------------------------------------------------
  // abort_idle: the source pauses inside a picture with no MB in the stages
  // ---------------------------------------------------------------------------
  task abort_idle();
    tq_bank_cfg cfg = new_cfg(1, 4, 3, 28, 1);
    bit [31:0] value;
    setup_stream(0);
    setup_stream(2);
    env.fw.load(0, cfg);
    for (int n = 0; n < 2; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      int        k = 3 + 4 * n;
      tq_stim::add_cands(pic, -1);
      for (int i = 0; i < k; i++) env.send_mb(pic.mbs[i]);
      env.drain();
      env.fw.read(17'h00008, value);
      tq_tb_report::check(value[0] && !value[8], $sformatf(
                          "STATUS 0x%03h with the source paused inside a picture", value));
      write_abort(0, pic.tag);
      wait_markers(0, pic.tag);
      env.fw.status(0, value);
      tq_tb_report::check(!value[16], $sformatf(
                          "S_STATUS 0x%08h: picture open after its abort", value));

      // the rest of the picture arrives late and is discarded
      for (int i = k; i < pic.mbs.size(); i++) env.send_mb(pic.mbs[i]);
      env.drain();
    end
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
  endtask

  // ---------------------------------------------------------------------------
  // enable_toggle: ENABLE written inside pictures
  // ---------------------------------------------------------------------------
  task enable_toggle();
    tq_bank_cfg        cfg = new_cfg(0, 5, 2, 30, 1);
    int                stream = 2;
    bit         [31:0] value;
    longint            dropped;

    setup_stream(stream);
    env.fw.load(stream, cfg);
    for (int n = 0; n < 3; n++) begin
      tq_picture pic = tq_stim::picture(stream, env.next_tag(stream), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      dropped = env.sb.mbs_dropped;
      env.send(pic);
      wait_accepted(env.sb.mbs_accepted + ((n == 1) ? 0 : 3));
      if (n == 1) env.cycles(150);
      env.fw.enable(stream, n != 0);
      env.fw.status(stream, value);
      tq_tb_report::check(value[4] == (n != 1), $sformatf(
                          "S_STATUS 0x%08h: ENABLED changed inside a picture", value));
      if (n == 1) env.drain_dropped("disabled picture");
      else env.drain();
      tq_tb_report::check((env.sb.mbs_dropped - dropped) == ((n == 1) ? 10 : 0), $sformatf(
                          "picture %0d: %0d MBs dropped", n, env.sb.mbs_dropped - dropped));
    end
    env.fw.read(tq_regmap::stream_reg(stream, 'h0C), value);
    tq_tb_report::check(value[1], $sformatf("S_ERR 0x%08h: MB_DROPPED clear", value));
  endtask

  // ---------------------------------------------------------------------------
  // concurrency: requests meeting on one resource (interface Table 14)
  // ---------------------------------------------------------------------------
  task bank_write_race();
    tq_bank_cfg cfg_a = new_cfg(0, 4, 1, 28, 1);
    tq_bank_cfg cfg_b = new_cfg(1, 4, 1, 32, 1);
    int         shadow;
    int         races_before;
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    env.fw.load(0, cfg_a);
    env.send(tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED));
    env.drain();
    races_before = env.sb.races_bank;
    for (int n = 0; n < 8; n++) begin
      int        old_active = env.sb.st[0].active_bank;
      int        bank;
      int        word = 'h150 + n;
      tq_picture pic;
      env.fw.wait_writable(0);
      env.fw.shadow_bank(0, shadow);
      env.fw.program_bank(shadow, (n % 2 == 0) ? cfg_b : cfg_a);
      env.fw.commit(0);

      // the write names the bank becoming active or the one becoming shadow
      bank = (n % 4 < 2) ? shadow : old_active;
      pic = tq_stim::picture(0, env.next_tag(0), (n % 2 == 0) ? cfg_b : cfg_a, CONTENT_MIXED);
      env.src.hold = 1'b1;
      env.send(pic);
      race_write_any(tq_regmap::table_word(bank, word), env.sb.bank_table[bank][word], n % 4);
      env.drain();
    end
    $display("concurrency: %0d bank writes met the picture start taking the commit",
             env.sb.races_bank - races_before);
    tq_tb_report::check(env.sb.races_bank > races_before,
                        "a bank write never met the picture start taking its commit");
  endtask

  // Like race_write, with the outcome left to the scoreboard's prediction.
  task race_write_any(bit [16:0] addr, bit [31:0] data, int shift);
    bit [31:0] unused;
    bit        err;
    @(env.apb.vif.drv_cb);
    fork
      env.apb.access(1'b1, addr, data, 4'hF, unused, err, 1'b1);
      begin
        repeat (1 + shift) @(env.apb.vif.drv_cb);
        #2 env.src.hold = 1'b0;
      end
    join
  endtask

  // ERR write-one-to-clear meeting MB_DROPPED being set again. A flag that
  // was set and cleared shows on irq for at least one cycle, so a clear that
  // reads back zero without irq ever rising took the flag in its setting cycle.
  task err_clear_race();
    int ones = 0;
    int zeros = 0;
    int stream = 3;
    env.knobs.no_pressure();
    env.apply_knobs();
    env.fw.write(17'h00010, 32'h010);
    for (int n = 0; n < 14; n++) begin
      bit      [31:0] value;
      bit      [31:0] unused;
      bit             err;
      bit             irq_seen = 1'b0;
      bit             done = 1'b0;
      bit             written = 1'b0;
      tq_mb_in        mb = tq_stim::new_mb(stream, env.next_tag(stream), 0, 0);
      longint         cleared;
      tq_stim::fill(mb, CONTENT_FLAT);
      clear_err();
      read_err(value);
      tq_tb_report::check(value[4] == 0, $sformatf("ERR 0x%03h before the race", value));
      env.cycles(2);
      env.src.hold = 1'b1;
      env.send_mb(mb);
      @(env.apb.vif.drv_cb);
      fork
        begin
          env.apb.access(1'b1, 17'h0000C, 32'h010, 4'hF, unused, err, 1'b1);
          cleared = sys.cycle;
          written = 1'b1;
        end
        begin
          repeat (n % 7) @(env.apb.vif.drv_cb);
          #2 env.src.hold = 1'b0;
        end
        while (!done) begin
          @(posedge sys.clk);
          if (sys.irq === 1'b1) irq_seen = 1'b1;
          done = written && env.src.idle() && env.cand.idle() && sys.cycle > cleared + 20;
        end
      join
      read_err(value);
      tq_tb_report::check(value[4] || irq_seen, $sformatf(
                          "ERR write-one-to-clear took MB_DROPPED in the cycle it was set again (descriptor at %0d, clear at %0d)",
                          env.sb.last_desc_cycle,
                          cleared
                          ));
      $display("concurrency: ERR clear at %0d, dropped descriptor at %0d, MB_DROPPED %0d, irq %0d",
               cleared, env.sb.last_desc_cycle, value[4], irq_seen);
      if (value[4]) ones++;
      else zeros++;
    end
    env.fw.write(17'h00010, 32'h0);
    $display("concurrency: ERR clear race, flag kept %0d times, cleared %0d times", ones, zeros);
    tq_tb_report::check(ones > 0 && zeros > 0, "the clear never crossed the setting cycle");
  endtask

  // PERF_CLEAR written over and over while MBs finish stage 2. After each
  // clear PERF_MBS is read six times, and the read at which an MB first shows
  // is counted. MBs finish at random phases of this loop, so every read,
  // the first one included, must see some of them.
  task perf_clear_race();
    tq_bank_cfg        cfg = new_cfg(0, 8, 3, 30, 0);
    bit         [31:0] value;
    bit         [31:0] last_value;
    bit         [31:0] max_value;
    int                clears = 0;
    int                seen                          [6];
    int                first_gap                     [8];
    int                total = 0;
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    env.fw.load(0, cfg);
    for (int n = 0; n < 3; n++) env.send(tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED));
    while (env.busy()) begin
      bit [31:0] previous = 0;
      env.fw.write(17'h00030, 32'h1);
      env.cycles(clears % 8);
      clears++;
      for (int k = 0; k < 6; k++) begin
        env.fw.read(17'h00020, value);
        tq_tb_report::check(value <= 1, $sformatf("PERF_MBS %0d within 30 cycles of a clear", value
                            ));
        if (value > previous) begin
          seen[k]++;
          total++;
          if (k == 0) first_gap[(clears-1)%8]++;
        end
        previous = value;
      end
      env.fw.read(17'h00028, last_value);
      env.fw.read(17'h0002C, max_value);
      env.fw.read(17'h00020, value);
      if (value != previous) continue;
      if (previous == 0)
        tq_tb_report::check(
            last_value == 0 && max_value == 0, $sformatf(
            "PERF_LAST %0d PERF_MAX %0d after a clear with no MB counted", last_value, max_value));
      else
        tq_tb_report::check(
            last_value > 0 && last_value <= max_value, $sformatf(
            "one MB after a clear: PERF_LAST %0d PERF_MAX %0d", last_value, max_value));
    end
    env.drain();
    env.fw.write(17'h00030, 32'h1);
    for (int a = 'h20; a <= 'h2C; a += 4) begin
      env.fw.read(17'(a), value);
      tq_tb_report::check(value == 0, $sformatf(
                          "PERF register 0x%02h = %0d after the clear", a, value));
    end
    $display(
        "concurrency: %0d clears under traffic, MBs first seen at reads 0 to 5: %0d %0d %0d %0d %0d %0d",
        clears, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5]);
    $display(
        "concurrency: MBs at the first read after gaps of 0 to 7 cycles: %0d %0d %0d %0d %0d %0d %0d %0d",
        first_gap[0], first_gap[1], first_gap[2], first_gap[3], first_gap[4], first_gap[5],
        first_gap[6], first_gap[7]);
    tq_tb_report::check(total < 20 || seen[0] > 0,
                        "no MB that finished just after a clear was counted");
  endtask

  // Table RAM reads and writes while stage 1 fetches working sets
  task table_fetch_race();
    tq_bank_cfg cfg = new_cfg(1, 8, 2, 27, 1);
    tq_bank_cfg other = new_cfg(0, 8, 2, 31, 1);
    int         worst = 0;
    int         accesses = 0;
    bit         stop = 1'b0;
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    env.fw.load(0, cfg);
    for (int n = 0; n < 2; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
    end
    wait_accepted(1);
    fork
      begin
        env.wait_sent();
        stop = 1'b1;
      end
      while (!stop) begin
        int        active = env.sb.st[0].active_bank;
        int        shadow = env.sb.st[0].shadow_bank;
        int        word = $urandom % 512;
        bit [31:0] value;
        bit        err;

        // active bank: reads are never rejected
        env.apb.read(tq_regmap::table_word(active, word), value, err);
        accesses++;
        if (env.apb.last_waits > worst) worst = env.apb.last_waits;
        tq_tb_report::check(!err && value == env.sb.bank_table[active][word], $sformatf(
                            "table read of bank %0d word 0x%03h: 0x%08h, err %0d, written 0x%08h",
                            active,
                            word,
                            value,
                            err,
                            env.sb.bank_table[active][word]
                            ));
        tq_tb_report::check(env.apb.last_waits <= 4, $sformatf(
                            "table read took %0d access cycles", env.apb.last_waits));

        // shadow bank: a write of the next configuration
        env.apb.write(tq_regmap::table_word(shadow, word), other.mf[0][0][0], err);
        accesses++;
        if (env.apb.last_waits > worst) worst = env.apb.last_waits;
        tq_tb_report::check(env.apb.last_waits <= 4, $sformatf(
                            "table write took %0d access cycles", env.apb.last_waits));

        // a register between them answers with two wait states
        env.apb.read(tq_regmap::stream_reg(0, 'h08), value, err);
        tq_tb_report::check(env.apb.last_waits == 3, $sformatf(
                            "S_STATUS read took %0d access cycles", env.apb.last_waits));
      end
    join
    env.drain();
    $display("concurrency: %0d table accesses under traffic, worst %0d access cycles", accesses,
             worst);
  endtask

  task concurrency();
    bank_write_race();
    err_clear_race();
    perf_clear_race();
    table_fetch_race();
  endtask

  // ---------------------------------------------------------------------------
  // tables_random: random rate, lambda and scaling tables
  // ---------------------------------------------------------------------------
  task tables_random(int pics);
    setup_stream(0);
    for (int n = 0; n < pics; n++) begin
      tq_pic_params p = new();
      tq_bank_cfg   cfg;
      tq_picture    pic;
      if (!p.randomize()) tq_tb_report::note_fail("picture parameters did not randomize");
      cfg = new_cfg(2 + $urandom % 60, p.width_mbs, p.height_mbs, p.pic_qp, n % 2);
      pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_slices(pic, 10);
      tq_stim::randomize_qp(pic, 10);
      if (n % 2 == 1) tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  task run(string name);
    int pics = 6;
    void'($value$plusargs("PICS=%d", pics));
    case (name)
      "missing_group":     missing_group();
      "cand_framing":      cand_framing();
      "mvp_neighbors":     mvp_neighbors();
      "commit_race_ptype": commit_race_ptype();
      "reset_mid_group":   reset_mid_group();
      "malformed":         malformed();
      "abort": begin
        abort_test();
        abort_more();
      end
      "abort_race":        abort_race();
      "abort_lag":         abort_lag();
      "abort_stall_one":   abort_stall_one();
      "abort_idle":        abort_idle();
      "enable_toggle":     enable_toggle();
      "concurrency":       concurrency();
      "tables_random":     tables_random(pics);
      "clip_p":            tq_me_tests::launch(env, name);
      "perf_p":            tq_me_tests::launch(env, name);
      default:             super.run(name);
    endcase
  endtask
endclass
