// =============================================================================
// tq_tb_tests_err.svh : dropped MBs, CAND_MISSING and bank release races
// =============================================================================

class tq_err_tests extends tq_probe_tests;

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env, string name);
    tq_err_tests t = new(env);
    case (name)
      "stray_closed":      t.stray_closed();
      "cand_missing_rule": t.cand_missing_rule();
      "abort_bank_race":   t.abort_bank_race();
      default:             tq_tb_report::note_fail({"unknown error test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task wait_started(int stream, int tag);
    while (!(env.sb.st[stream].pic_started && env.sb.st[stream].tag == tag)) @(posedge sys.clk);
  endtask

  // ERR after the traffic has settled, against the flags a round must leave
  task expect_flags(string what, bit missing, bit malformed, bit dropped);
    bit [31:0] value;
    env.cycles(20);
    read_err(value);
    $display("%s: ERR 0x%03h", what, value);
    tq_tb_report::check(value[TB_ERR_CAND_MISSING] == missing, $sformatf(
                        "%s: CAND_MISSING %0d, expected %0d", what, value[TB_ERR_CAND_MISSING],
                        missing));
    tq_tb_report::check(value[TB_ERR_SRC_MALFORMED] == malformed, $sformatf(
                        "%s: SRC_MALFORMED %0d, expected %0d", what,
                        value[TB_ERR_SRC_MALFORMED], malformed));
    tq_tb_report::check(value[TB_ERR_MB_DROPPED] == dropped, $sformatf(
                        "%s: MB_DROPPED %0d, expected %0d", what, value[TB_ERR_MB_DROPPED],
                        dropped));
    clear_err();
  endtask

  function tq_mb_in stray_mb(int stream, int tag, int mbx, int mby);
    tq_mb_in mb = tq_stim::new_mb(stream, tag, mbx, mby);
    tq_stim::fill(mb, CONTENT_RANDOM);
    return mb;
  endfunction

  function tq_picture new_picture(int stream, tq_bank_cfg cfg);
    tq_picture pic = tq_stim::picture(stream, env.next_tag(stream), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, (cfg.pic_type == 1) ? -1 : 0);
    return pic;
  endfunction

  // ---------------------------------------------------------------------------
  // stray_closed: a misplaced MB of a closed picture with no group behind it
  // ---------------------------------------------------------------------------
  // The stray MB is dropped without waiting for a group. The next picture's
  // groups are held back until its first descriptor has been taken, so the
  // source input must move past the stray on its own, or the watchdog ends
  // the test. One round leaves the next picture's groups on the input
  // instead, and the stray must not take the group at the head.
  task stray_closed();
    tq_bank_cfg cfg[2];
    int         strays   [6][3] = '{'{0, 3, 1}, '{0, 1, 0}, '{0, 4, 0}, '{1, 2, 0}, '{0, 2, 1},
                                    '{0, 0, 1}};
    int         next_stream[6] = '{0, 0, 1, 0, 0, 1};
    int         worst = 0;
    cfg[0] = new_cfg(1, 4, 2, 28, 1);
    cfg[1] = new_cfg(0, 5, 1, 33, 0);
    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg[0]);
    env.fw.load(1, cfg[1]);

    foreach (strays[n]) begin
      int        stream = strays[n][0];
      tq_picture closed = new_picture(stream, cfg[stream]);
      tq_picture next;
      tq_mb_in   stray = stray_mb(stream, closed.tag, strays[n][1], strays[n][2]);
      bit        hold = (n != 4);
      longint    done_before;
      longint    recs_before;
      longint    stray_end;
      longint    start_gap;
      int        malformed_before = env.sb.malformed_seen;

      env.send(closed);
      env.drain();
      clear_err();
      if (n == 5) begin
        // a second stray of the same picture right behind the first
        env.send_source(stray_mb(stream, closed.tag, 3, 1));
      end
      recs_before = env.sb.recs_checked;
      done_before = env.src.packets_done;
      next = new_picture(next_stream[n], cfg[next_stream[n]]);
      env.sb.malformed_planned += 1 + (n == 5);
      env.cand.hold = hold;
      env.rec_mon.force_stall = (n == 1);
      env.send_source(stray);
      env.send(next);
      $display("stray_closed: round %0d, stray (%0d,%0d) of stream %0d tag %0d, next picture stream %0d tag %0d, groups %s",
               n, stray.mbx, stray.mby, stream, closed.tag, next.stream, next.tag,
               tq_tb_report::choose(hold, "held until its first MB is taken", "on the input"));

      // the stray's last beat, then the next picture start
      while (env.src.packets_done < done_before + 1 + (n == 5)) @(posedge sys.clk);
      stray_end = sys.cycle;
      wait_started(next.stream, next.tag);
      start_gap = sys.cycle - stray_end;
      if (start_gap > worst) worst = int'(start_gap);
      env.cand.hold = 1'b0;
      env.cycles(tq_stim::urange(0, 300));
      env.rec_mon.force_stall = 1'b0;
      env.drain();

      tq_tb_report::check(env.sb.recs_checked - recs_before == next.mbs.size(), $sformatf(
                          "round %0d: %0d records of the next picture, expected %0d", n,
                          env.sb.recs_checked - recs_before, next.mbs.size()));
      tq_tb_report::check(env.sb.malformed_seen - malformed_before == 1 + (n == 5), $sformatf(
                          "round %0d: %0d malformed packets seen", n,
                          env.sb.malformed_seen - malformed_before));
      tq_tb_report::check(start_gap < 400, $sformatf(
                          "round %0d: next picture started %0d cycles after the stray", n,
                          start_gap));
      expect_flags($sformatf("stray_closed round %0d", n), 1'b0, 1'b1, 1'b0);
    end
    $display("stray_closed: 6 rounds, next picture started at most %0d cycles after the stray's last beat",
             worst);
  endtask

  // ---------------------------------------------------------------------------
  // cand_missing_rule: CAND_MISSING only for MBs decided without a group
  // ---------------------------------------------------------------------------
  // Each round leaves a group that stays on the input at the head when a
  // dropped MB arrives, so that pairing the dropped MB would flag it. Only
  // the first round decides an MB without a group.
  task cand_missing_rule();
    tq_bank_cfg cfg0 = new_cfg(1, 4, 2, 28, 1);
    tq_bank_cfg cfg1 = new_cfg(0, 4, 1, 31, 1);
    tq_picture  pic;
    int         missing_before;

    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg0);
    env.fw.load(1, cfg1);
    pic = new_picture(1, cfg1);
    env.send(pic);
    env.drain();
    clear_err();

    // MB 2 decided without its group: the only round that sets the flag
    missing_before = env.sb.pair_missing;
    pic = new_picture(0, cfg0);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      if (i != 2) env.send_group(pic.mbs[i]);
    end
    env.drain();
    tq_tb_report::check(env.sb.pair_missing - missing_before == 1, $sformatf(
                        "group left out: %0d MBs decided without a group, expected 1",
                        env.sb.pair_missing - missing_before));
    expect_flags("decided without a group", 1'b1, 1'b0, 1'b0);

    // A misplaced MB of the picture entering, repeating (1,0) behind (2,0).
    // The group at the head is that of (3,0), later in the same picture.
    begin
      tq_mb_in stray;
      pic   = new_picture(0, cfg0);
      stray = stray_mb(0, pic.tag, 1, 0);
      env.sb.malformed_planned++;
      foreach (pic.mbs[i]) begin
        if (i == 3) env.send_source(stray);
        env.send_mb(pic.mbs[i]);
      end
      env.drain();
      settle_abort(0, pic.tag);
      expect_flags("misplaced MB in its own picture", 1'b0, 1'b1, 1'b0);
    end

    // A malformed MB of stream 1 while stream 0's picture is entering
    begin
      tq_mb_in stray;
      pic   = new_picture(0, cfg0);
      stray = stray_mb(1, env.tags[1], 2, 0);
      env.sb.malformed_planned++;
      foreach (pic.mbs[i]) begin
        if (i == 3) env.send_source(stray);
        env.send_mb(pic.mbs[i]);
      end
      env.drain();
      settle_abort(0, pic.tag);
      expect_flags("another stream's MB while a picture enters", 1'b0, 1'b1, 1'b0);
    end

    // A malformed MB of stream 1 while stream 0's picture is open, entered
    // and held at the outputs. The head group is the next picture's (0,0),
    // which stays on the input for its own MB.
    begin
      tq_mb_in   stray;
      tq_picture next;
      longint    recs_before = env.sb.recs_checked;
      longint    done_before;
      bit        open_then;
      pic  = new_picture(0, cfg0);
      next = new_picture(0, cfg0);
      env.send(pic);
      while (!(env.sb.last_desc != null && env.sb.last_desc.mb == pic.mbs[pic.mbs.size()-1]))
        @(posedge sys.clk);
      env.rec_mon.force_stall = 1'b1;
      env.pix_mon.force_stall = 1'b1;
      env.send_group(next.mbs[0]);
      stray = stray_mb(1, env.tags[1], 2, 0);
      env.sb.malformed_planned++;
      done_before = env.src.packets_done;
      env.send_source(stray);
      env.cycles(200);
      env.rec_mon.force_stall = 1'b0;
      env.pix_mon.force_stall = 1'b0;
      while (env.src.packets_done == done_before) @(posedge sys.clk);
      open_then = env.sb.is_open(0, pic.tag);
      tq_tb_report::check(open_then, "stray of stream 1 taken after stream 0's picture closed");
      foreach (next.mbs[i]) begin
        env.send_source(next.mbs[i]);
        if (i > 0) env.send_group(next.mbs[i]);
      end
      env.drain();
      tq_tb_report::check(env.sb.recs_checked - recs_before == 16, $sformatf(
                          "open picture and the next: %0d records, expected 16",
                          env.sb.recs_checked - recs_before));
      expect_flags("another stream's MB while a picture is open", 1'b0, 1'b1, 1'b0);
    end

    // MBs of a stream without a bank, dropped, two of them with no group.
    // Behind them is the group of stream 0's next picture.
    begin
      tq_bank_cfg cfg2 = new_cfg(0, 4, 1, 30, 0);
      tq_picture  lost = tq_stim::picture(2, env.next_tag(2), cfg2, CONTENT_MIXED);
      setup_stream(2);
      pic = new_picture(0, cfg0);
      foreach (lost.mbs[i]) begin
        env.send_source(lost.mbs[i]);
        if (i < 2) env.send_group(lost.mbs[i]);
      end
      env.send(pic);
      env.drain();
      expect_flags("MBs of a stream without a bank", 1'b0, 1'b0, 1'b1);
    end

    // MBs of a disabled stream, one without a group
    begin
      tq_picture off = new_picture(1, cfg1);
      env.fw.enable(1, 1'b0);
      pic = new_picture(0, cfg0);
      foreach (off.mbs[i]) begin
        env.send_source(off.mbs[i]);
        if (i != 1) env.send_group(off.mbs[i]);
      end
      env.send(pic);
      env.drain();
      env.fw.enable(1, 1'b1);
      expect_flags("MBs of a disabled stream", 1'b0, 1'b0, 1'b1);
    end

    // MBs of an aborted picture, one of them without a group, whose later
    // group stays at the head
    begin
      int key;
      pic = new_picture(0, cfg0);
      env.src.hold = 1'b1;
      foreach (pic.mbs[i]) begin
        env.send_source(pic.mbs[i]);
        if (i != 5) env.send_group(pic.mbs[i]);
      end
      env.src.hold = 1'b0;
      wait_accepted(env.sb.mbs_accepted + 3);
      env.src.hold = 1'b1;
      write_abort(0, pic.tag);
      env.cycles(2);
      key = pic.tag;
      tq_tb_report::check(env.sb.abort_gen.exists(key), "abort of the picture not taken");
      env.src.hold = 1'b0;
      env.drain();
      settle_abort(0, pic.tag);
      expect_flags("MBs of an aborted picture", 1'b0, 1'b0, 1'b0);
    end

    // a stray of a closed picture, the next picture's group at the head
    begin
      tq_picture next;
      pic  = new_picture(0, cfg0);
      next = new_picture(0, cfg0);
      env.send(pic);
      env.drain();
      clear_err();
      env.send_group(next.mbs[0]);
      env.sb.malformed_planned++;
      env.send_source(stray_mb(0, pic.tag, 2, 1));
      foreach (next.mbs[i]) begin
        env.send_source(next.mbs[i]);
        if (i > 0) env.send_group(next.mbs[i]);
      end
      env.drain();
      expect_flags("stray of a closed picture", 1'b0, 1'b1, 1'b0);
    end

    // the first round's case again, after all the drops
    missing_before = env.sb.pair_missing;
    pic = new_picture(0, cfg0);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      if (i != 6) env.send_group(pic.mbs[i]);
    end
    env.drain();
    tq_tb_report::check(env.sb.pair_missing - missing_before == 1,
                        "last round: the MB without a group was not decided intra-only");
    expect_flags("decided without a group, again", 1'b1, 1'b0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // abort_bank_race: shadow writes racing the release of an aborted picture
  // ---------------------------------------------------------------------------
  // Picture A runs on one bank. Its successor B takes a commit of the other
  // bank, so A's bank becomes the shadow while A's last MBs are still in the
  // engine. Once B has started, the outputs are held, A is aborted, and
  // firmware writes A's bank back to back with the values it already holds.
  // The stage-3 MB whose packets have started must finish them and holds the
  // bank until it retires, once the outputs run again. The scoreboard judges
  // every write by the queue references of its first access cycle, so a
  // write accepted while an MB holds the bank, or rejected after the last
  // release, fails the test.
  task write_differences(int bank, tq_bank_cfg cfg);
    bit [31:0] scalars[9];
    bit [31:0] words[512];
    cfg.scalar_words(scalars);
    cfg.table_words(words);
    for (int i = 0; i < 9; i++)
    if (scalars[i] != env.sb.bank_scalar[bank][i])
      env.fw.write(tq_regmap::bank_reg(bank, i), scalars[i]);
    for (int i = 0; i < 512; i++)
    if (words[i] != env.sb.bank_table[bank][i])
      env.fw.write(tq_regmap::table_word(bank, i), words[i]);
    env.sb.note_bank(bank, cfg);
  endtask

  task abort_bank_race();
    int rounds = 24;
    int qps[4] = '{24, 30, 36, 42};
    int started = 0;
    int retired_last = 0;
    int tight_reject = 0;
    int tight_accept = 0;
    int rejected = 0;
    int accepted = 0;
    int offsets[int];
    void'($value$plusargs("ROUNDS=%d", rounds));

    // both banks loaded, bank of the last picture active
    setup_stream(0);
    for (int k = 0; k < 2; k++) begin
      tq_bank_cfg cfg = new_cfg(0, 4, 1, qps[k], 0);
      tq_picture  pic;
      env.fw.load(0, cfg);
      pic = new_picture(0, cfg);
      env.send(pic);
      env.drain();
    end

    for (int n = 0; n < rounds; n++) begin
      tq_bank_cfg cfg_a = env.sb.bank_cfg[env.sb.st[0].active_bank];
      tq_bank_cfg cfg_b = new_cfg(0, 4, 1, qps[(n+2)%4], 0);
      tq_picture  a = new_picture(0, cfg_a);
      tq_picture  b;
      int         bank = env.sb.st[0].active_bank;
      int         stall = n % 4;  // 0 none, 1 record, 2 pixel, 3 both
      bit         was_started;
      longint     decided[$];
      bit         refused[$];
      int         wins = 0;
      int         guard = 0;
      int         last_reject = -1000;
      int         first_accept = 1000;
      longint     final_release;

      // A runs; the other bank is written and committed for B
      env.send(a);
      wait_started(0, a.tag);
      write_differences(env.sb.st[0].shadow_bank, cfg_b);
      env.fw.commit(0);
      b = new_picture(0, cfg_b);
      env.send(b);
      wait_started(0, b.tag);
      env.rec_mon.force_stall = stall[0];
      env.pix_mon.force_stall = stall[1];
      env.cycles(tq_stim::urange(0, 12));
      env.fw.abort(0, a.tag);
      was_started = env.rec_mon.vif.tvalid || env.pix_mon.vif.tvalid;
      if (was_started) started++;

      // back-to-back writes of A's bank until two are accepted
      fork
        begin
          env.cycles(tq_stim::urange(0, 300));
          env.rec_mon.force_stall = 1'b0;
          env.pix_mon.force_stall = 1'b0;
        end
      join_none
      while (wins < 2 && guard < 400) begin
        bit        err;
        int        word = tq_stim::urange(0, 520);
        bit [16:0] addr;
        bit [31:0] value;
        if (word < 9) begin
          addr  = tq_regmap::bank_reg(bank, word);
          value = env.sb.bank_scalar[bank][word];
        end else begin
          addr  = tq_regmap::table_word(bank, word - 9);
          value = env.sb.bank_table[bank][word-9];
        end
        repeat (tq_stim::urange(0, 2)) @(posedge sys.clk);
        env.apb.write(addr, value, err);
        decided.push_back(tq_bank_probe::access_start);
        refused.push_back(err);
        if (!err) wins++;
        guard++;
      end
      tq_tb_report::check(wins == 2, $sformatf("round %0d: bank %0d never became writable", n,
                                                bank));
      env.drain();
      settle_abort(0, a.tag);
      tq_tb_report::check(tq_bank_probe::refs(bank) == 0, $sformatf(
                          "round %0d: bank %0d still held after the drain", n, bank));

      // where the writes fell against the last release of the bank
      final_release = tq_bank_probe::last_release[bank];
      if (tq_bank_probe::last_retire[bank]) retired_last++;
      foreach (decided[i]) begin
        int offset = int'(decided[i] - final_release);
        if (refused[i]) begin
          rejected++;
          if (offset > last_reject) last_reject = offset;
        end else begin
          accepted++;
          if (offset < first_accept) first_accept = offset;
        end
      end
      if (last_reject == -1) tight_reject++;
      if (first_accept == 0) tight_accept++;
      if (!offsets.exists(first_accept)) offsets[first_accept] = 0;
      offsets[first_accept]++;
      $display("abort_bank_race: round %0d bank %0d stall %0d packet %s, last release by %s, last rejected write %0d and first accepted %0d cycles after it",
               n, bank, stall, tq_tb_report::choose(was_started, "started", "not started"),
               tq_tb_report::choose(tq_bank_probe::last_retire[bank], "retire", "drop"),
               last_reject, first_accept);
    end

    $display("abort_bank_race: %0d rounds, %0d with a started packet at the abort, %0d released last by a retire",
             rounds, started, retired_last);
    $display("abort_bank_race: %0d writes rejected, %0d accepted; %0d rounds rejected a write in the cycle before the release, %0d accepted one in the release cycle",
             rejected, accepted, tight_reject, tight_accept);
    foreach (offsets[k])
      $display("abort_bank_race: first accepted write %0d cycles after the release in %0d rounds",
               k, offsets[k]);
    $display("abort_bank_race: %0d bank writes judged exactly, %0d left open by a commit",
             env.sb.bank_writes_exact, env.sb.bank_writes_open);
    tq_tb_report::check(tq_bank_probe::bound, "bank monitor not bound into tq_top");
    tq_tb_report::check(started >= rounds / 4, $sformatf(
                        "only %0d rounds aborted a picture with a started packet", started));
    tq_tb_report::check(retired_last >= rounds / 4, $sformatf(
                        "only %0d rounds ended with a retire", retired_last));
    tq_tb_report::check(tight_reject > 0 && tight_accept > 0, $sformatf(
                        "no tight race: %0d rounds rejected in the cycle before the release, %0d accepted in it",
                        tight_reject, tight_accept));
  endtask
endclass
