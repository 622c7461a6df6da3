// =============================================================================
// tq_tb_tests_probe.svh : constrained-random mix of streams, faults and resets
// =============================================================================

// -----------------------------------------------------------------------------
// Knobs
// -----------------------------------------------------------------------------
class tq_probe_knobs;
  int pics        = 16;
  int streams     = 3;
  int w_min       = 4;
  int w_max       = 8;
  int h_min       = 1;
  int h_max       = 3;
  int wide_pct    = 10;     // chance of a size drawn over the whole range
  int p_pct       = 60;
  int pruned_pct  = 30;
  int slice_mode  = -1;     // 0 none, 1 random, 2 every MB, 3 row starts, -1 drawn
  int qp_mode     = -1;     // 0 flat, 1 spread, 2 QP 0 and 51 alternating, -1 drawn
  int ignored_pct = 10;     // candidates sent with an I picture
  int fault_pct   = 0;      // chance per MB of a group fault
  int disable_pct = 0;      // chance per picture that ENABLE is cleared for it
  int abort_pct   = 0;      // chance per picture of an abort
  int abort_max   = 6000;   // latest abort, cycles after the picture start
  int resets      = 0;      // resets at random points of the traffic
  int reset_max   = 30000;
  bit ready_drawn = 1'b0;   // output backpressure drawn per picture
  bit framing_i   = 1'b0;   // framing faults in I pictures too

  function void from_plusargs();
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("STREAMS=%d", streams));
    void'($value$plusargs("W_MIN=%d", w_min));
    void'($value$plusargs("W_MAX=%d", w_max));
    void'($value$plusargs("H_MIN=%d", h_min));
    void'($value$plusargs("H_MAX=%d", h_max));
    void'($value$plusargs("WIDE_PCT=%d", wide_pct));
    void'($value$plusargs("P_PCT=%d", p_pct));
    void'($value$plusargs("PRUNED_PCT=%d", pruned_pct));
    void'($value$plusargs("SLICE_MODE=%d", slice_mode));
    void'($value$plusargs("QP_MODE=%d", qp_mode));
    void'($value$plusargs("IGNORED_PCT=%d", ignored_pct));
    void'($value$plusargs("FAULT_PCT=%d", fault_pct));
    void'($value$plusargs("DISABLE_PCT=%d", disable_pct));
    void'($value$plusargs("ABORT_PCT=%d", abort_pct));
    void'($value$plusargs("ABORT_MAX=%d", abort_max));
    void'($value$plusargs("RESETS=%d", resets));
    void'($value$plusargs("RESET_MAX=%d", reset_max));
    ready_drawn = $test$plusargs("READY_DRAWN");
    framing_i   = $test$plusargs("FRAMING_I");
    if (streams < 1) streams = 1;
    if (streams > 8) streams = 8;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
class tq_probe_tests extends tq_ctrl_tests;
  tq_probe_knobs pk;
  int            used       [$];  // streams in use
  int            faults     [5];  // missing, framing, stale, ignored, abort
  int            resets;
  int            disabled;
  int            slice_pics [4];
  int            qp_pics    [3];
  int            width_low = 256;
  int            width_high;
  int            aborts_waiting;

  function new(tq_env env);
    super.new(env);
    pk = new();
    pk.from_plusargs();
  endfunction

  static task launch(tq_env env, string name);
    tq_probe_tests t = new(env);
    case (name)
      "rand_probe":      t.rand_probe();
      "cand_framing_i":  t.cand_framing_i();
      "regs_edges":      t.regs_edges();
      "malformed_open":  t.malformed_open();
      "malformed_restart": t.malformed_restart();
      "group_window":    t.group_window();
      "abort_burst":     t.abort_burst();
      "abort_tail":      t.abort_tail();
      default:           tq_tb_report::note_fail({"unknown probe test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Picture drawing
  // ---------------------------------------------------------------------------
  function int draw_size(int low, int high, int narrow_high);
    if (high > narrow_high && tq_stim::urange(0, 99) >= pk.wide_pct)
      return tq_stim::urange(low, (narrow_high < low) ? low : narrow_high);
    return tq_stim::urange(low, high);
  endfunction

  function tq_bank_cfg probe_cfg(int ptype);
    tq_bank_cfg cfg;
    int         width = draw_size(pk.w_min, pk.w_max, 8);
    int         height = draw_size(pk.h_min, pk.h_max, 3);
    int         policy = (tq_stim::urange(0, 99) < pk.pruned_pct) ? 1 : 0;
    cfg = new_cfg(tq_stim::urange(0, 3), width, height, tq_stim::urange(0, 51), ptype, policy);
    if (cfg.policy == 1 && tq_stim::urange(0, 1) == 0) cfg.recommended_thresholds();
    cfg.cb_qp_offset = tq_stim::urange(-12, 12);
    cfg.cr_qp_offset = tq_stim::urange(-12, 12);
    if (width < width_low) width_low = width;
    if (width > width_high) width_high = width;
    return cfg;
  endfunction

  function void shape_picture(tq_picture pic);
    int slice = (pk.slice_mode >= 0) ? pk.slice_mode : tq_stim::urange(0, 3);
    int qp = (pk.qp_mode >= 0) ? pk.qp_mode : tq_stim::urange(0, 2);
    slice_pics[slice]++;
    qp_pics[qp]++;
    case (slice)
      1: tq_stim::randomize_slices(pic, tq_stim::urange(1, 50));
      2: foreach (pic.mbs[i]) pic.mbs[i].slice_start = 1;
      3: foreach (pic.mbs[i]) pic.mbs[i].slice_start = (pic.mbs[i].mbx == 0);
      default: ;
    endcase

    // QP 0 and 51 side by side in every row
    case (qp)
      1: tq_stim::randomize_qp(pic, tq_stim::urange(1, 26));
      2: foreach (pic.mbs[i]) pic.mbs[i].qp_delta = (tq_stim::urange(0, 1) == 0) ? -26 : 25;
      default: ;
    endcase
    if (pic.cfg.pic_type == 1 || tq_stim::urange(0, 99) < pk.ignored_pct)
      tq_stim::add_cands(pic, -1);
  endfunction

  // Group of an older picture of the stream, which stage 1 must discard
  function tq_packet#(128) stale_group(tq_mb_in mb);
    tq_packet #(128) cp;
    tq_mb_in old = tq_stim::new_mb(mb.stream, (mb.tag + 16 - tq_stim::urange(1, 6)) % 16,
                                   tq_stim::urange(0, 7), tq_stim::urange(0, 2));
    tq_stim::fill(old, CONTENT_RANDOM);
    tq_stim::make_cands(old, tq_stim::urange(0, 2));
    cp = new();
    old.cand_beats(cp.beats);
    cp.group = tq_env::group_of(old);

    // a stale group is skipped to its TLAST, whatever its count says
    case (tq_stim::urange(0, 3))
      0: set_count(cp, tq_stim::urange(0, 7));
      1: for (int k = 0; k < tq_stim::urange(1, 9); k++) cp.beats.push_back(cp.beats[0]);
      default: ;
    endcase
    cp.group.framing_ok = 1'b0;
    return cp;
  endfunction

  // A group whose count and length disagree, in one of the framing kinds of
  // cand_framing
  function tq_packet#(128) framing_group(tq_mb_in mb);
    return framing_kind(mb, tq_stim::urange(0, 6));
  endfunction

  function tq_packet#(128) framing_kind(tq_mb_in mb, int kind);
    tq_packet #(128) cp;
    $display("framing kind %0d for stream %0d tag %0d MB (%0d,%0d)", kind, mb.stream, mb.tag,
             mb.mbx, mb.mby);
    case (kind)
      0: begin
        cp = bad_group(mb, 2);
        cp.beats = cp.beats[0:25];
      end
      1: begin
        cp = bad_group(mb, 2);
        set_count(cp, 1);
      end
      2: begin
        cp = bad_group(mb, 2);
        set_count(cp, tq_stim::urange(5, 7));
      end
      3: begin
        cp = bad_group(mb, 0);
        set_count(cp, tq_stim::urange(1, 7));
      end
      4: begin
        cp = bad_group(mb, 1);
        set_count(cp, 0);
      end
      5: begin
        cp = bad_group(mb, tq_stim::urange(1, 3));
        for (int k = 0; k < tq_stim::urange(1, 30); k++) cp.beats.push_back(cp.beats[k+1]);
      end
      default: begin
        cp = bad_group(mb, tq_stim::urange(1, 4));
        for (int k = 0; k < tq_stim::urange(1, 20); k++) cp.beats.delete(2);
      end
    endcase
    return cp;
  endfunction

  // Queues a picture with faults in its candidate groups. The group of the
  // last MB is never left out, because its loss is seen only when a later
  // group arrives and the scoreboard pairs at the descriptor.
  function void send_probe(tq_picture pic);
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      int      fault = (tq_stim::urange(0, 99) < pk.fault_pct) ? tq_stim::urange(0, 2) : -1;
      if (fault == 0 && i == pic.mbs.size() - 1) fault = 1;
      if (fault == 1 && pic.cfg.pic_type == 0 && !pk.framing_i) fault = 2;
      if (fault >= 0)
        $display("rand_probe: stream %0d tag %0d MB (%0d,%0d) group %s", mb.stream, mb.tag, mb.mbx,
                 mb.mby, (fault == 0) ? "left out" : (fault == 1) ? "with bad framing" :
                 "behind a stale group");
      env.send_source(mb);
      case (fault)
        0: faults[0]++;
        1: begin
          env.send_group_packet(framing_group(mb));
          faults[1]++;
        end
        2: begin
          env.send_group_packet(stale_group(mb));
          env.send_group(mb);
          faults[2]++;
        end
        default: env.send_group(mb);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // cand_framing_i: groups with wrong framing bound to MBs of I pictures
  // ---------------------------------------------------------------------------
  // The framing rule holds for every bound group, so such an MB carries NOCAND
  // and sets CAND_FRAMING, in I pictures as in P pictures.
  task cand_framing_i();
    tq_bank_cfg cfg = new_cfg(0, 5, 2, 30, 0);
    tq_bank_cfg cfg_p = new_cfg(1, 5, 1, 30, 1);
    tq_picture  pic;
    int         planned = 0;

    setup_stream(0);
    env.fw.load(0, cfg);
    clear_err();
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      if (i >= 1 && i <= 7) begin
        env.send_group_packet(framing_kind(pic.mbs[i], i - 1));
        planned++;
      end else begin
        env.send_group(pic.mbs[i]);
      end
    end
    env.drain();
    tq_tb_report::check(
        env.sb.pair_framing == planned, $sformatf(
        "%0d groups with wrong framing bound, %0d sent", env.sb.pair_framing, planned));
    check_err(TB_ERR_CAND_FRAMING, "groups with wrong framing in an I picture");

    // clean P picture after them
    env.fw.load(0, cfg_p);
    pic = tq_stim::picture(0, env.next_tag(0), cfg_p, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // regs_edges: misaligned addresses, strobes, write-only reads and reset
  // ---------------------------------------------------------------------------
  // Every access here is also checked by the scoreboard, which treats an
  // address with bits 1:0 set as unmapped and a write with a strobe low as
  // ignored, so that a commit, an abort or a table write taken by the engine
  // shows as a mismatch of its mirror.
  task raw_write(bit [16:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    bit [31:0] unused;
    bit        err;
    env.apb.access(1'b1, addr, data, strb, unused, err);
    tq_tb_report::check(err, $sformatf("%s: write 0x%05h strobes %h without PSLVERR", what, addr,
                                       strb));
  endtask

  task expect_word(bit [16:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.fw.read(addr, value);
    tq_tb_report::check(value == expected, $sformatf(
                        "%s: 0x%05h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  task expect_flags(bit reject, string what);
    bit [31:0] value;
    read_err(value);
    tq_tb_report::check(value[7] != reject && value[6] == reject, $sformatf(
                        "%s: ERR 0x%03h, expected %s", what, value, tq_tb_report::choose(
                        reject, "WRITE_REJECT alone", "BAD_ADDRESS alone")));
    env.fw.read(tq_regmap::stream_reg(0, 'h0C), value);
    tq_tb_report::check(value[0] == reject, $sformatf(
                        "%s: S_ERR 0x%08h, expected WRITE_REJECT %0d", what, value, reject));
    env.fw.write(tq_regmap::stream_reg(0, 'h0C), 32'h7);
    clear_err();
  endtask

  task regs_edges();
    tq_bank_cfg        cfg = new_cfg(1, 4, 2, 30, 1);
    tq_bank_cfg        next = new_cfg(0, 4, 2, 34, 1);
    tq_picture         pic;
    bit         [31:0] value;
    bit         [31:0] perf_before;
    bit         [31:0] saved[8];
    int                active;
    int                shadow;
    int                words[8] = '{'h000, 'h07F, 'h120, 'h13D, 'h150, 'h16F, 'h1C8, 'h1EF};

    setup_stream(0);
    env.fw.load(0, cfg);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
    active = env.sb.st[0].active_bank;
    shadow = env.sb.st[0].shadow_bank;
    env.fw.program_bank(shadow, next);
    clear_err();

    // reads of misaligned addresses return zero with PSLVERR
    foreach (words[i]) begin
      env.fw.read(tq_regmap::table_word(active, words[i]) + 17'(1 + i % 3), value, 1'b1);
      env.fw.read(tq_regmap::bank_reg(active, i) + 17'(1 + i % 3), value, 1'b1);
    end
    env.fw.read(17'h00001, value, 1'b1);
    env.fw.read(17'h00006, value, 1'b1);
    env.fw.read(tq_regmap::stream_reg(0, 'h0B), value, 1'b1);

    // write-only registers read as zero without an error
    foreach (saved[i]) saved[i] = 0;
    env.fw.read(tq_regmap::stream_reg(0, 'h04), saved[0]);
    env.fw.read(17'h00014, saved[1]);
    env.fw.read(17'h00030, saved[2]);
    tq_tb_report::check(saved[0] == 0 && saved[1] == 0 && saved[2] == 0, $sformatf(
                        "write-only registers read 0x%08h 0x%08h 0x%08h", saved[0], saved[1],
                        saved[2]));

    // misaligned writes change nothing
    foreach (words[i]) begin
      bit [31:0] old = env.sb.bank_table[shadow][words[i]];
      raw_write(tq_regmap::table_word(shadow, words[i]) + 17'(1 + i % 3), ~old, 4'hF,
                "misaligned table write");
      expect_word(tq_regmap::table_word(shadow, words[i]), old, "table word after a misaligned write");
    end
    raw_write(tq_regmap::bank_reg(shadow, 1) + 17'd2, 32'h0000_3F01, 4'hF, "misaligned scalar write");
    expect_word(tq_regmap::bank_reg(shadow, 1), env.sb.bank_scalar[shadow][1],
                "PIC_CTRL after a misaligned write");
    raw_write(tq_regmap::stream_reg(0, 'h04) + 17'd1, 32'h1, 4'hF, "misaligned S_COMMIT");
    raw_write(tq_regmap::stream_reg(0, 'h04), 32'h1, 4'h1, "S_COMMIT with strobes low");
    env.fw.status(0, value);
    tq_tb_report::check(!value[2], $sformatf(
                        "S_STATUS 0x%08h: a misaligned or partial S_COMMIT was taken", value));
    raw_write(tq_regmap::stream_reg(0, 'h00) + 17'd2, 32'h0, 4'hF, "misaligned S_CTRL");
    raw_write(tq_regmap::stream_reg(0, 'h00), 32'h0, 4'h7, "S_CTRL with a strobe low");
    expect_word(tq_regmap::stream_reg(0, 'h00), 32'h1, "S_CTRL after ignored writes");
    raw_write(17'h00010 + 17'd3, 32'h1FF, 4'hF, "misaligned IRQ_EN");
    expect_word(17'h00010, 32'h0, "IRQ_EN after a misaligned write");

    // a strobe low on a bank that would reject the write sets BAD_ADDRESS only
    clear_err();
    raw_write(tq_regmap::table_word(active, 'h150), 32'h1234_5678, 4'hE, "partial write to the active bank");
    expect_flags(1'b0, "partial write to the active bank");
    raw_write(tq_regmap::bank_reg(active, 2), 32'h0, 4'h0, "write to the active bank with no strobe");
    expect_flags(1'b0, "write to the active bank with no strobe");
    raw_write(tq_regmap::bank_reg(active, 2) + 17'd1, 32'h0, 4'hF, "misaligned write to the active bank");
    expect_flags(1'b0, "misaligned write to the active bank");
    raw_write(tq_regmap::bank_reg(active, 12), 32'h0, 4'hF, "write to an unmapped bank offset");
    expect_flags(1'b0, "write to an unmapped offset of the active bank");
    raw_write(tq_regmap::table_word(active, 'h150), 32'h1234_5678, 4'hF, "write to the active bank");
    expect_flags(1'b1, "write to the active bank");

    // an open picture is not aborted, and the counters are not cleared, by
    // ignored writes
    env.fw.commit(0);
    pic = tq_stim::picture(0, env.next_tag(0), next, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.rec_mon.force_stall = 1'b1;
    env.pix_mon.force_stall = 1'b1;
    env.send(pic);
    wait_accepted(env.sb.mbs_accepted + 3);
    env.cycles(600);
    env.fw.read(17'h00020, perf_before);
    raw_write(17'h00014 + 17'd1, {24'h0, 4'(pic.tag), 4'h0}, 4'hF, "misaligned ABORT");
    raw_write(17'h00014, {24'h0, 4'(pic.tag), 4'h0}, 4'h3, "ABORT with strobes low");
    raw_write(17'h00030 + 17'd2, 32'h1, 4'hF, "misaligned PERF_CLEAR");
    raw_write(17'h00030, 32'h1, 4'h8, "PERF_CLEAR with strobes low");
    env.fw.read(17'h00020, value);
    tq_tb_report::check(value >= perf_before && perf_before > 0, $sformatf(
                        "PERF_MBS %0d after ignored clears, %0d before", value, perf_before));
    env.fw.status(0, value);
    tq_tb_report::check(value[16], $sformatf(
                        "S_STATUS 0x%08h: picture closed by an ignored ABORT write", value));
    env.rec_mon.force_stall = 1'b0;
    env.pix_mon.force_stall = 1'b0;
    env.drain();

    // reset: bank scalars return to zero, table RAM keeps its words
    foreach (words[i]) saved[i] = env.sb.bank_table[active][words[i]];
    assert_reset(4);
    repeat (3) @(posedge sys.clk);
    for (int b = 0; b < 2; b++)
      for (int i = 0; i < 9; i++) expect_word(tq_regmap::bank_reg(b, i), 32'h0, "bank scalar after reset");
    foreach (words[i])
      expect_word(tq_regmap::table_word(active, words[i]), saved[i], "table word after reset");
    expect_word(tq_regmap::stream_reg(0, 'h00), 32'h0, "S_CTRL after reset");
    env.fw.status(0, value);
    tq_tb_report::check(value[3:0] == 4'b1001 && value[15:8] == 0, $sformatf(
                        "S_STATUS 0x%08h after reset, expected ACTIVE_BANK 1, ACTIVE_VALID 0, no commit pending, shadow writable, generation 0",
                        value));
    expect_word(17'h0000C, 32'h0, "ERR after reset");

    // the stream runs again once both banks are rewritten
    setup_stream(0);
    env.fw.program_bank(1, cfg);
    env.fw.load(0, next);
    pic = tq_stim::picture(0, env.next_tag(0), next, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // malformed_open and malformed_restart: malformed descriptors once a
  // picture has entered, and picture starts that cut one short
  // ---------------------------------------------------------------------------
  // A stray descriptor of a picture that has entered completely but is still
  // open aborts that picture. A (0,0) descriptor of the same stream while a
  // picture is still entering aborts it, with the generation from before the
  // start that the new descriptor makes, and starts the next picture with a
  // pending commit.
  task stray_after(tq_picture pic, int mbx, int mby, int stall);
    tq_mb_in last = pic.mbs[pic.mbs.size()-1];
    tq_mb_in stray = tq_stim::new_mb(pic.stream, pic.tag, mbx, mby);
    int      guard = 0;
    tq_stim::fill(stray, CONTENT_FLAT);
    env.send(pic);
    while (!(env.sb.last_desc != null && env.sb.last_desc.mb == last) && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.rec_mon.force_stall = stall[0];
    env.pix_mon.force_stall = stall[1];
    env.sb.malformed_planned++;
    env.send_source(stray);
    $display("malformed_open: stray MB (%0d,%0d) of stream %0d tag %0d after its last MB", mbx,
             mby, pic.stream, pic.tag);
    env.cycles(tq_stim::urange(200, 1500));
    env.rec_mon.force_stall = 1'b0;
    env.pix_mon.force_stall = 1'b0;
    env.drain();
    settle_abort(pic.stream, pic.tag);
  endtask

  // Fails an abort whose markers did not come, then drops it from the
  // scoreboard so that the next case is judged on its own.
  task settle_abort(int stream, int tag);
    int key = 16 * stream + tag;
    if (!env.sb.abort_gen.exists(key)) return;
    wait_markers(stream, tag, 2000);
    if (!(env.sb.rec_marker_seen[key] && env.sb.pix_marker_seen[key])) begin
      $display("no abort of stream %0d tag %0d at the outputs", stream, tag);
      env.sb.forget_abort(key);
    end
  endtask

  task malformed_open();
    tq_bank_cfg cfg_a = new_cfg(1, 4, 2, 28, 1);
    int         strays[5][2] = '{'{3, 1}, '{1, 0}, '{4, 0}, '{0, 2}, '{2, 1}};
    setup_stream(0);
    env.fw.load(0, cfg_a);

    // strays repeating, going back, and outside the picture size
    foreach (strays[n]) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      stray_after(pic, strays[n][0], strays[n][1], (n == 4) ? 0 : 1 + n % 3);
    end
    $display("malformed_open: %0d malformed packets", env.sb.malformed_seen);
    check_err(TB_ERR_SRC_MALFORMED, "stray descriptors");

    // a clean picture after them
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
  endtask

  task malformed_restart();
    tq_bank_cfg cfg_a = new_cfg(1, 4, 2, 28, 1);
    tq_bank_cfg cfg_b = new_cfg(0, 6, 2, 35, 1);
    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg_a);
    env.fw.load(1, cfg_b);
    begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end

    // a (0,0) of the same stream or of another while a picture is entering,
    // with a commit pending for the new picture
    for (int n = 0; n < 4; n++) begin
      int         stream = (n == 3) ? 1 : 0;
      tq_bank_cfg next = (n % 2 == 0) ? cfg_b : cfg_a;
      tq_picture  cut = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
      tq_picture  pic;
      int         shadow;
      int         keep = 1 + 2 * n;
      tq_stim::add_cands(cut, -1);
      env.rec_mon.force_stall = n[0];
      for (int i = 0; i < keep; i++) env.send_mb(cut.mbs[i]);
      // stream 1 still holds the commit of its first load
      if (!env.sb.st[stream].pending) begin
        env.fw.wait_writable(stream);
        env.fw.shadow_bank(stream, shadow);
        env.fw.program_bank(shadow, next);
        env.fw.commit(stream);
      end else begin
        next = env.sb.bank_cfg[env.sb.st[stream].shadow_bank];
      end
      env.sb.malformed_planned++;
      pic = tq_stim::picture(stream, env.next_tag(stream), next, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      $display("malformed_restart: picture of stream %0d tag %0d after %0d MBs of tag %0d", stream,
               pic.tag, keep, cut.tag);
      env.send(pic);
      env.cycles(tq_stim::urange(100, 800));
      env.rec_mon.force_stall = 1'b0;
      env.drain();
      settle_abort(0, cut.tag);
      if (stream == 0) cfg_a = next;
    end
    $display("malformed_restart: %0d malformed packets, %0d aborts", env.sb.malformed_seen,
             env.sb.abort_gen.num());
    check_err(TB_ERR_SRC_MALFORMED, "pictures cut by a picture start");
  endtask

  // ---------------------------------------------------------------------------
  // group_window: the stale window of another picture's group
  // ---------------------------------------------------------------------------
  // Groups of stream 1 with its latest tag and up to seven behind it are
  // stale. A group eight behind, which is also eight ahead, stays on the
  // input until stream 1 reaches its tag, and every MB paired meanwhile is
  // intra-only. Here it is the early group of (0,0) of the picture eight
  // ahead, which binds to its MB once that picture starts.
  task group_window();
    tq_bank_cfg cfg = new_cfg(1, 4, 1, 30, 1);
    tq_picture  pic;
    tq_picture  ahead[8];
    int         latest;
    int         missing_before;
    int         stale_before;

    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg);
    env.fw.load(1, cfg);
    pic = tq_stim::picture(1, env.next_tag(1), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
    latest = pic.tag;

    // the latest tag and seven behind are stale
    stale_before = env.sb.groups_stale;
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      for (int k = 0; k < 2; k++) begin
        tq_mb_in old = tq_stim::new_mb(1, (latest + 16 - 2 * i - k) % 16, tq_stim::urange(0, 3), 0);
        tq_packet #(128) cp = new();
        tq_stim::fill(old, CONTENT_FLAT);
        tq_stim::make_cands(old, 1);
        old.cand_beats(cp.beats);
        cp.group = tq_env::group_of(old);
        env.send_group_packet(cp);
      end
      env.send_group(pic.mbs[i]);
    end
    env.drain();
    tq_tb_report::check(env.sb.groups_stale - stale_before == 8 && env.sb.pair_missing == 0,
                        $sformatf("%0d groups up to seven behind discarded of 8, %0d MBs missing",
                                  env.sb.groups_stale - stale_before, env.sb.pair_missing));

    // eight behind stays
    for (int j = 0; j < 8; j++) begin
      ahead[j] = tq_stim::picture(1, (latest + 1 + j) % 16, cfg, CONTENT_MIXED);
      tq_stim::add_cands(ahead[j], -1);
    end
    env.tags[1] = (latest + 8) % 16;
    missing_before = env.sb.pair_missing;
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      env.send_group(pic.mbs[i]);
      if (i == 0) env.send_group(ahead[7].mbs[0]);
    end
    for (int j = 0; j < 7; j++) env.send(ahead[j]);
    foreach (ahead[7].mbs[i]) begin
      env.send_source(ahead[7].mbs[i]);
      if (i > 0) env.send_group(ahead[7].mbs[i]);
    end
    env.drain();
    tq_tb_report::check(env.sb.pair_missing - missing_before == 31, $sformatf(
                        "%0d MBs intra-only behind a group eight behind, expected 31",
                        env.sb.pair_missing - missing_before));
    check_err(TB_ERR_CAND_MISSING, "group eight behind");

    // clean traffic after
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // abort_burst: aborts piling up abort markers behind stalled outputs
  // ---------------------------------------------------------------------------
  // Each picture is aborted as soon as it starts, while one or both outputs
  // are held. Markers that cannot leave hold descriptors back, so later
  // pictures wait at the source and some aborts name no open picture. Once
  // the outputs run, every marker must leave in order, and PERF_MBS must lie
  // between the records sent and the MBs taken.
  task abort_burst();
    tq_bank_cfg cfg = new_cfg(0, 4, 1, 30, 1);
    longint     recs_before;
    longint     taken_before;
    bit [31:0]  value;
    for (int s = 0; s < 4; s++) begin
      setup_stream(s);
      env.fw.load(s, cfg);
    end
    for (int round = 0; round < 3; round++) begin
      int started = 0;
      env.drain();
      env.fw.write(17'h00030, 32'h1);
      recs_before  = env.sb.recs_checked;
      taken_before = env.sb.mbs_accepted;
      env.rec_mon.force_stall = (round != 1);
      env.pix_mon.force_stall = (round != 2);
      for (int n = 0; n < 12; n++) begin
        int        stream = n % 4;
        tq_picture pic = tq_stim::picture(stream, env.next_tag(stream), cfg, CONTENT_MIXED);
        int        guard = 0;
        tq_stim::add_cands(pic, -1);
        env.send(pic);
        while (!(env.sb.st[stream].pic_started && env.sb.st[stream].tag == pic.tag) &&
               guard < 3000) begin
          @(posedge sys.clk);
          guard++;
        end
        if (guard < 3000) started++;
        env.cycles(tq_stim::urange(0, 40));
        write_abort(stream, pic.tag);
      end
      $display("abort_burst: round %0d, %0d of 12 pictures started behind the held outputs",
               round, started);
      env.cycles(500);
      env.rec_mon.force_stall = 1'b0;
      env.pix_mon.force_stall = 1'b0;
      env.drain();
      env.fw.read(17'h00020, value);
      tq_tb_report::check(
          value >= env.sb.recs_checked - recs_before &&
          value <= env.sb.mbs_accepted - taken_before, $sformatf(
          "PERF_MBS %0d with %0d records sent and %0d MBs taken", value,
          env.sb.recs_checked - recs_before, env.sb.mbs_accepted - taken_before));
    end
    $display("abort_burst: %0d aborts taken, %0d ignored", env.sb.abort_gen.num(),
             env.sb.aborts_ignored);

    // clean pictures after
    for (int s = 0; s < 4; s++) begin
      tq_picture pic = tq_stim::picture(s, env.next_tag(s), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // abort_tail: the rest of an aborted picture with nothing behind it
  // ---------------------------------------------------------------------------
  // The picture is aborted while its MBs are still entering, and no MB
  // follows it. Its remaining source packets and groups must be taken and
  // discarded without waiting for a later MB. Some rounds put a stale group
  // of an older picture of the stream, one to six tags behind, at or after
  // the abort point. Such a group must leave between MBs too, so any group
  // still held fails.
  function void send_with_stale(tq_picture pic, int at);
    foreach (pic.mbs[i]) begin
      env.send_source(pic.mbs[i]);
      if (i == at) env.send_group_packet(stale_group(pic.mbs[i]));
      env.send_group(pic.mbs[i]);
    end
  endfunction

  task abort_tail();
    tq_bank_cfg cfg = new_cfg(1, 4, 3, 30, 1);
    int         points[6] = '{1, 3, 4, 6, 9, 10};
    int         held_stale = 0;
    int         held_own = 0;
    setup_stream(0);
    env.fw.load(0, cfg);
    for (int n = 0; n < 24; n++) begin
      tq_picture pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      int        point = points[n%6];
      int        stale_at = (n < 6) ? -1 : point + (n / 6) - 2;
      int        waited = 0;
      tq_stim::add_cands(pic, -1);
      send_with_stale(pic, stale_at);
      wait_accepted(env.sb.mbs_accepted + point);
      env.cycles(tq_stim::urange(0, 60));
      write_abort(0, pic.tag);
      env.rec_mon.force_stall = (n % 3 == 1);
      env.cycles(300);
      env.rec_mon.force_stall = 1'b0;
      while ((!env.src.idle() || env.sb.outstanding() > 0) && waited < 20000) begin
        @(posedge sys.clk);
        waited++;
      end
      waited = 0;
      while (!env.cand.idle() && waited < 2000) begin
        @(posedge sys.clk);
        waited++;
      end
      if (!env.cand.idle()) begin
        tq_group_info g = (env.cand.cur != null) ? env.cand.cur.group : env.cand.pkt_q[0].group;
        bit           own = g.stream == 0 && g.tag == pic.tag;
        $display("abort_tail: abort after %0d MBs, stale group before MB %0d: %0d groups held, head stream %0d tag %0d (%0d,%0d) with %0d beats taken",
                 point, stale_at, env.cand.pkt_q.size() + (env.cand.cur != null), g.stream, g.tag,
                 g.mbx, g.mby, (env.cand.cur != null) ? env.cand.beat : 0);
        if (own) held_own++;
        else held_stale++;
        tq_tb_report::note_fail($sformatf(
                                "abort after %0d MBs: a group of stream %0d tag %0d (%0d,%0d) held on the candidate input %0d cycles after the last source packet",
                                point, g.stream, g.tag, g.mbx, g.mby, waited));
      end

      // a clean picture behind it
      pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.send(pic);
      env.drain();
    end
    $display("abort_tail: 24 aborted pictures, %0d held behind a stale group, %0d held a group of their own",
             held_stale, held_own);
  endtask

  // ---------------------------------------------------------------------------
  // Aborts at random cycles
  // ---------------------------------------------------------------------------
  task abort_later(int stream, int tag);
    int guard = 0;
    while (!(env.sb.st[stream].pic_started && env.sb.st[stream].tag == tag) && guard < 400000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.cycles(tq_stim::urange(0, pk.abort_max));

    // now and then a tag that may name no open picture
    if (tq_stim::urange(0, 4) == 0) tag = tq_stim::urange(0, 15);
    write_abort(stream, tag);
    faults[4]++;
    aborts_waiting--;
  endtask

  // ---------------------------------------------------------------------------
  // Picture traffic
  // ---------------------------------------------------------------------------
  task one_picture(int n);
    int         stream = used[tq_stim::urange(0, used.size() - 1)];
    int         ptype = (tq_stim::urange(0, 99) < pk.p_pct) ? 1 : 0;
    tq_bank_cfg cfg = probe_cfg(ptype);
    tq_picture  pic;

    if (pk.ready_drawn) begin
      env.knobs.rec_ready_pct  = tq_stim::urange(5, 100);
      env.knobs.pix_ready_pct  = tq_stim::urange(5, 100);
      env.knobs.stall_permille = tq_stim::urange(0, 4);
    end
    env.fw.load(stream, cfg);
    pic = tq_stim::picture(stream, env.next_tag(stream), cfg, CONTENT_MIXED);
    shape_picture(pic);
    if (pic.cfg.pic_type == 0 && pic.mbs[0].ncand > 0) faults[3]++;

    // A disabled picture still takes its commit. ENABLE is written once the
    // stream's previous picture has started, and set again once this one has.
    if (tq_stim::urange(0, 99) < pk.disable_pct) begin
      disabled++;
      env.fw.enable(stream, 1'b0);
      send_probe(pic);
      fork
        begin
          int guard = 0;
          while (!(env.sb.st[stream].pic_started && env.sb.st[stream].tag == pic.tag) &&
                 guard < 400000) begin
            @(posedge sys.clk);
            guard++;
          end
          env.fw.enable(stream, 1'b1);
        end
      join_none
      return;
    end
    send_probe(pic);
    if (tq_stim::urange(0, 99) < pk.abort_pct) begin
      aborts_waiting++;
      fork
        abort_later(stream, pic.tag);
      join_none
    end
    $display("rand_probe: picture %0d stream %0d tag %0d %0dx%0d %s policy %0d QP %0d", n, stream,
             pic.tag, cfg.width_mbs, cfg.height_mbs, tq_tb_report::choose(
             ptype == 1, "P", "I"), cfg.policy, cfg.pic_qp);
  endtask

  // Reset at a random point of the traffic. The firmware and the drivers
  // restart from nothing, and every stream is enabled again.
  task probe_reset();
    resets++;
    aborts_waiting = 0;
    env.apb.idle();
    env.apb.busy       = 1'b0;
    env.src.flush_req  = 1'b1;
    env.cand.flush_req = 1'b1;
    $display("rand_probe: reset %0d at cycle %0d, source beat %0d, candidate beat %0d", resets,
             sys.cycle, env.src.beat, env.cand.beat);
    assert_reset(tq_stim::urange(1, 20));
    repeat (tq_stim::urange(0, 3)) @(posedge sys.clk);
    foreach (used[k]) setup_stream(used[k]);
  endtask

  task rand_probe();
    int n = 0;
    int pool[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    pool.shuffle();
    for (int k = 0; k < pk.streams; k++) used.push_back(pool[k]);
    foreach (used[k]) setup_stream(used[k]);

    while (n < pk.pics || env.busy()) begin
      bit fired = 1'b0;
      bit armed = resets < pk.resets;
      int delay = tq_stim::urange(100, pk.reset_max);
      fork
        begin
          fork
            begin
              while (n < pk.pics) begin
                one_picture(n);
                n++;
              end
              while (aborts_waiting > 0) @(posedge sys.clk);
              env.drain();
            end
            if (armed) begin
              env.cycles(delay);
              fired = 1'b1;
            end else begin
              forever @(posedge sys.clk);
            end
          join_any
          disable fork;
        end
      join
      if (fired) probe_reset();
    end
    env.drain();

    $display("rand_probe: streams %0d, %0d pictures, widths %0d to %0d, %0d resets, %0d disabled",
             used.size(), pk.pics, width_low, width_high, resets, disabled);
    $display("rand_probe: slices none %0d random %0d every MB %0d row %0d; QP flat %0d spread %0d 0/51 %0d",
             slice_pics[0], slice_pics[1], slice_pics[2], slice_pics[3], qp_pics[0], qp_pics[1],
             qp_pics[2]);
    $display("rand_probe: groups left out %0d, framing %0d, stale %0d, I pictures with candidates %0d, aborts %0d",
             faults[0], faults[1], faults[2], faults[3], faults[4]);
    $display("rand_probe: %0d MBs without a group, %0d with bad framing, %0d stale groups, %0d aborts taken, %0d ignored",
             env.sb.pair_missing, env.sb.pair_framing, env.sb.groups_stale,
             env.sb.abort_gen.num(), env.sb.aborts_ignored);
    tq_tb_report::check(env.sb.recs_checked > 0, "no record compared");

    // the scoreboard checks every flag that an event has set since the last clear
    begin
      bit [31:0] value;
      read_err(value);
      $display("rand_probe: ERR 0x%03h at the end", value);
    end
  endtask
endclass
