// =============================================================================
// tq_tb_tests.svh : top-level tests selected by +TEST
// =============================================================================

typedef class tq_pruned_tests;
typedef class tq_switch_tests;
typedef class tq_switch_pruned_tests;
typedef class tq_table_tests;

class tq_tests;
  tq_env            env;
  virtual tq_sys_if sys;

  function new(tq_env env);
    this.env = env;
    this.sys = env.sys;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function tq_bank_cfg new_cfg(int variant, int width, int height, int qp, int pic_type = 0,
                               int policy = 0);
    tq_bank_cfg cfg = new();
    cfg.load_defaults(variant);
    cfg.width_mbs  = width;
    cfg.height_mbs = height;
    cfg.pic_qp     = qp;
    cfg.pic_type   = pic_type;
    cfg.policy     = policy;
    cfg.apply_plusargs();
    return cfg;
  endfunction

  function tq_bank_cfg random_cfg(int pic_type = 0);
    tq_pic_params p = new();
    tq_bank_cfg   cfg;
    if (!p.randomize()) tq_tb_report::note_fail("picture parameters did not randomize");
    cfg = new_cfg(p.variant, p.width_mbs, p.height_mbs, p.pic_qp, pic_type);
    cfg.cb_qp_offset = p.cb_offset;
    cfg.cr_qp_offset = p.cr_offset;
    return cfg;
  endfunction

  task setup_stream(int stream);
    env.fw.enable(stream, 1'b1);
  endtask

  // Loads the configuration, then queues the picture behind the traffic.
  task picture(int stream, tq_bank_cfg cfg, tq_picture pic);
    env.fw.load(stream, cfg);
    env.send(pic);
  endtask

  task read_err(output bit [31:0] value);
    env.fw.read(17'h0000C, value);
  endtask

  // ---------------------------------------------------------------------------
  // clip_i
  // ---------------------------------------------------------------------------
  task clip_i();
    tq_clip clip = new();
    string  dir = "";
    string  name = "";
    string  path;
    int     w = 64;
    int     h = 48;
    int     qps[$];
    int     qp_arg;
    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("CLIP=%s", name));
    void'($value$plusargs("W=%d", w));
    void'($value$plusargs("H=%d", h));
    qps = '{22, 34, 45, 10};
    if ($value$plusargs("QP=%d", qp_arg)) qps = '{qp_arg};
    path = (dir == "" || name.substr(0, 0) == "/") ? name : {dir, "/", name};
    if (name == "" || !clip.load(path, w, h)) begin
      tq_tb_report::note_fail($sformatf("clip '%s' could not be read", path));
      return;
    end
    $display("clip %s: %0dx%0d, %0d frames", path, w, h, clip.frames);
    setup_stream(0);
    for (int f = 0; f < clip.frames; f++) begin
      tq_bank_cfg cfg = new_cfg(f % 2, w / 16, h / 16, qps[f%qps.size()]);
      tq_picture  pic = clip.picture(f, 0, env.next_tag(0), cfg);
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // rand_intra and rand_init
  // ---------------------------------------------------------------------------
  task rand_intra(int pics, bit wide);
    setup_stream(0);
    for (int n = 0; n < pics; n++) begin
      tq_bank_cfg cfg = random_cfg();
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_slices(pic, tq_stim::urange(0, 40));
      tq_stim::randomize_qp(pic, tq_stim::urange(0, 26));
      picture(0, cfg, pic);
    end
    if (wide) begin
      tq_bank_cfg cfg = new_cfg($urandom % 2, 256, 1, tq_stim::urange(20, 40));
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_slices(pic, 5);
      tq_stim::randomize_qp(pic, 6);
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // rand_inter: P pictures with 0 to 4 candidates
  // ---------------------------------------------------------------------------
  task rand_inter(int pics);
    setup_stream(0);
    for (int n = 0; n < pics; n++) begin
      tq_bank_cfg cfg = random_cfg(1);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_slices(pic, 10);
      tq_stim::randomize_qp(pic, 8);
      tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // cand_ignored: candidates sent with MBs of I pictures
  // ---------------------------------------------------------------------------
  task cand_ignored();
    bit [31:0] value;
    setup_stream(0);
    for (int n = 0; n < 2; n++) begin
      tq_bank_cfg cfg = new_cfg(n, 5, 2, 30);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      picture(0, cfg, pic);
    end
    env.drain();
    read_err(value);
    tq_tb_report::check(value[0], $sformatf("ERR 0x%03h without CAND_IGNORED", value));
  endtask

  // ---------------------------------------------------------------------------
  // edges: picture and slice edges
  // ---------------------------------------------------------------------------
  task edges();
    setup_stream(0);

    // a slice on every MB
    begin
      tq_bank_cfg cfg = new_cfg(1, 4, 3, 28);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      foreach (pic.mbs[i]) pic.mbs[i].slice_start = 1;
      picture(0, cfg, pic);
    end

    // slices starting mid-row, one of them on the last MB
    begin
      tq_bank_cfg cfg = new_cfg(0, 5, 3, 24);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      foreach (pic.mbs[i]) pic.mbs[i].slice_start = (i == 2 || i == 8 || i == 9 || i == 14);
      picture(0, cfg, pic);
    end

    // slice at each row start, then one slice for the whole picture
    begin
      tq_bank_cfg cfg = new_cfg(1, 7, 2, 32);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_GRADIENT);
      foreach (pic.mbs[i]) pic.mbs[i].slice_start = (pic.mbs[i].mbx == 0);
      picture(0, cfg, pic);
    end
    begin
      tq_bank_cfg cfg = new_cfg(0, 4, 4, 20);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_RANDOM);
      picture(0, cfg, pic);
    end

    // (0,0) with its slice_start bit clear still starts a slice
    begin
      tq_bank_cfg cfg = new_cfg(1, 4, 2, 30);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      pic.mbs[0].slice_start = 0;
      pic.mbs[5].slice_start = 1;
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // plane_extreme
  // ---------------------------------------------------------------------------
  task plane_extreme();
    int qps[4] = '{4, 16, 28, 44};
    int gx[6] = '{5, -6, 3, 9, -4, 12};
    int gy[6] = '{4, 3, -7, 2, -9, 5};
    int offset[6] = '{-80, 300, 200, 0, 380, -200};
    setup_stream(0);

    // saturating ramps, steep to steepest
    for (int n = 0; n < 6; n++) begin
      tq_bank_cfg cfg = new_cfg(n % 2, 4 + n % 3, 3, 8 + 6 * n);
      picture(0, cfg, tq_stim::ramp_picture(0, env.next_tag(0), cfg, gx[n], gy[n], offset[n]));
    end

    // 0/255 edges and alternating ramps
    for (int n = 0; n < 4; n++) begin
      tq_bank_cfg cfg = new_cfg(n % 2, 4 + n % 3, 3, qps[n]);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_EXTREME);
      picture(0, cfg, pic);
    end
    env.drain();
    $display("plane_extreme: %0d I_16x16 plane and %0d chroma plane decisions", env.sb.i16_plane,
             env.sb.chroma_plane);
    tq_tb_report::check(env.sb.i16_plane > 0, "no MB chose I_16x16 plane");
  endtask

  // ---------------------------------------------------------------------------
  // qp_extremes: QP 0 and 51 within one row
  // ---------------------------------------------------------------------------
  task qp_extremes();
    int pic_qps[3] = '{26, 0, 51};
    setup_stream(0);
    for (int n = 0; n < 3; n++) begin
      tq_bank_cfg cfg = new_cfg(n % 2, 8, 2, pic_qps[n]);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      cfg.cb_qp_offset = (n == 2) ? 12 : -12;
      cfg.cr_qp_offset = (n == 2) ? -12 : 12;
      foreach (pic.mbs[i]) pic.mbs[i].qp_delta = (i % 2 == 0) ? -26 : 25;
      picture(0, cfg, pic);
    end
    env.drain();
    tq_tb_report::check(
        env.sb.qp_seen[0] > 0 && env.sb.qp_seen[51] > 0, $sformatf(
        "records with QP 0: %0d, with QP 51: %0d", env.sb.qp_seen[0], env.sb.qp_seen[51]));
  endtask

  // ---------------------------------------------------------------------------
  // commit_last_mb: a commit on the last MB of a picture while the output stalls
  // ---------------------------------------------------------------------------
  task commit_last_mb();
    tq_bank_cfg        cfg_a = new_cfg(0, 4, 2, 24);
    tq_bank_cfg        cfg_b = new_cfg(1, 4, 2, 36);
    tq_picture         pic_a;
    tq_picture         pic_b;
    tq_mb_in           last;
    bit         [31:0] value;
    int                shadow;
    int                gen_a;
    int                guard;

    setup_stream(0);
    pic_a = tq_stim::picture(0, env.next_tag(0), cfg_a, CONTENT_MIXED);
    pic_b = tq_stim::picture(0, env.next_tag(0), cfg_b, CONTENT_MIXED);
    last  = pic_a.mbs[pic_a.mbs.size()-1];
    picture(0, cfg_a, pic_a);

    // shadow written while picture A runs
    env.fw.wait_writable(0);
    env.fw.shadow_bank(0, shadow);
    env.fw.program_bank(shadow, cfg_b);

    // stall both outputs once the last MB of A is taken, then commit
    guard = 0;
    while (!(env.sb.last_desc != null && env.sb.last_desc.mb == last) && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 200000, "last MB of picture A never accepted");
    env.rec_mon.force_stall = 1'b1;
    env.pix_mon.force_stall = 1'b1;
    gen_a = env.sb.st[0].gen;
    env.fw.commit(0);
    env.fw.status(0, value);
    tq_tb_report::check(
        value[2] && value[15:8] == gen_a[7:0], $sformatf(
        "S_STATUS 0x%08h after the commit on the last MB (generation %0d pending)", value, gen_a));
    env.cycles(2000);
    env.send(pic_b);
    env.cycles(500);
    env.rec_mon.force_stall = 1'b0;
    env.pix_mon.force_stall = 1'b0;
    env.drain();

    tq_tb_report::check(
        env.sb.starts_gen.size() >= 2 && env.sb.starts_gen[env.sb.starts_gen.size()-1] == gen_a + 1,
        "picture B did not start the next generation");
  endtask

  // ---------------------------------------------------------------------------
  // commit_race: an S_COMMIT or S_CTRL write completing with a picture start
  // ---------------------------------------------------------------------------
  // A register write completes on the fourth edge after its setup phase
  // starts. The (0,0) descriptor is held back and released so that it is
  // presented from the second edge on the first attempt, and one edge later
  // on each further attempt, so that one attempt lands both on the same edge
  // when the engine takes the descriptor at once.
  task race_write(bit [16:0] addr, bit [31:0] data, int shift);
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
    tq_tb_report::check(!err, $sformatf("PSLVERR on the write to 0x%05h", addr));
  endtask

  task commit_race();
    int        shadow;
    int        tries;
    int        gen_before;
    bit [31:0] value;

    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(0);
    picture(0, new_cfg(0, 4, 1, 26), tq_stim::picture(
            0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_MIXED));
    env.drain();

    // S_COMMIT with the picture start: the commit waits for the next start
    env.fw.wait_writable(0);
    env.fw.shadow_bank(0, shadow);
    env.fw.program_bank(shadow, new_cfg(1, 4, 1, 38));
    tries = 0;
    while (env.sb.races_commit == 0 && tries < 4) begin
      gen_before   = env.sb.st[0].gen;
      env.src.hold = 1'b1;
      env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_MIXED));
      race_write(tq_regmap::stream_reg(0, 'h04), 32'h1, tries);
      env.drain();
      if (env.sb.races_commit > 0) begin
        env.fw.status(0, value);
        tq_tb_report::check(
            value[2] && value[15:8] == gen_before[7:0], $sformatf(
            "S_STATUS 0x%08h: a commit landing with the picture start was taken by it", value));
      end else begin
        // landed elsewhere: let a picture take it and load the shadow again
        env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_FLAT));
        env.drain();
        env.fw.wait_writable(0);
        env.fw.shadow_bank(0, shadow);
        env.fw.program_bank(shadow, new_cfg(1, 4, 1, 38));
      end
      tries++;
    end
    tq_tb_report::check(env.sb.races_commit > 0, "S_COMMIT never completed with a picture start");
    env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_MIXED));
    env.drain();

    // S_CTRL with the picture start: the picture samples the old ENABLE
    tries = 0;
    while (env.sb.races_ctrl == 0 && tries < 4) begin
      env.src.hold = 1'b1;
      env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_MIXED));
      race_write(tq_regmap::stream_reg(0, 'h00), 32'h0, tries);
      env.drain();
      setup_stream(0);
      tries++;
    end
    tq_tb_report::check(env.sb.races_ctrl > 0, "S_CTRL never completed with a picture start");
    $display("commit_race: %0d commit and %0d S_CTRL writes met a picture start",
             env.sb.races_commit, env.sb.races_ctrl);
    env.fw.enable(0, 1'b0);
    env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_FLAT));
    env.drain_dropped("disabled picture");
    tq_tb_report::check(env.sb.mbs_dropped >= 4, "picture after ENABLE cleared was not dropped");

    // a later picture pairs past any group still waiting
    setup_stream(0);
    env.send(tq_stim::picture(0, env.next_tag(0), new_cfg(0, 4, 1, 26), CONTENT_MIXED));
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // abort: a picture aborted under traffic, then aborts that name no open picture
  // ---------------------------------------------------------------------------
  task abort_after(int stream, int tag, int mbs);
    longint start = env.sb.mbs_accepted;
    int     guard = 0;
    while (env.sb.mbs_accepted < start + mbs && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.fw.write(17'h00014, {24'h0, 4'(tag), 1'b0, 3'(stream)});
  endtask

  task abort_test();
    tq_bank_cfg        cfg = new_cfg(1, 5, 3, 30, 1);
    bit         [31:0] value;
    int                tag;
    setup_stream(0);
    env.fw.load(0, cfg);

    for (int n = 0; n < 3; n++) begin
      tq_picture pic;
      tag = env.next_tag(0);
      pic = tq_stim::picture(0, tag, cfg, CONTENT_MIXED);
      tq_stim::add_cands(pic, -1);
      env.knobs.rec_ready_pct = (n == 1) ? 5 : 60;
      env.knobs.pix_ready_pct = (n == 2) ? 5 : 60;
      env.send(pic);
      abort_after(0, tag, 2 + 4 * n);

      // the second write names a picture that is no longer open
      env.fw.write(17'h00014, {24'h0, 4'(tag), 1'b0, 3'(0)});
      env.drain();
    end

    // an abort of a finished picture and of a stream that never started
    env.send(tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED));
    env.drain();
    env.fw.write(17'h00014, {24'h0, 4'(tags_of(0)), 1'b0, 3'(0)});
    env.fw.write(17'h00014, {24'h0, 4'(3), 1'b0, 3'(5)});
    read_err(value);
    tq_tb_report::check(value[5], $sformatf("ERR 0x%03h without ABORT_IGNORED", value));
    tq_tb_report::check(env.sb.abort_gen.num() == 3 && env.sb.aborts_ignored == 5, $sformatf(
                        "%0d aborts accepted and %0d ignored, expected 3 and 5",
                        env.sb.abort_gen.num(),
                        env.sb.aborts_ignored
                        ));

    // a clean picture after the aborts
    env.knobs.rec_ready_pct = 80;
    env.knobs.pix_ready_pct = 80;
    env.send(tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED));
    env.drain();
  endtask

  function int tags_of(int stream);
    return env.tags[stream];
  endfunction

  // ---------------------------------------------------------------------------
  // zero_cand: P pictures whose groups are empty
  // ---------------------------------------------------------------------------
  task zero_cand();
    setup_stream(0);
    for (int n = 0; n < 3; n++) begin
      tq_bank_cfg cfg = new_cfg(n % 2, 4 + n, 2, 22 + 6 * n, 1);
      tq_picture  pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
      tq_stim::randomize_qp(pic, 4);
      picture(0, cfg, pic);
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // regs: register map, banks, rejections, flags
  // ---------------------------------------------------------------------------
  task regs();
    int                stream = $urandom % 8;
    int                b0 = 2 * stream;
    int                b1 = 2 * stream + 1;
    bit         [31:0] value;
    bit         [31:0] words[2][512];
    bit         [31:0] scalars[9];
    int                bad;
    tq_bank_cfg        cfg0 = new_cfg(1, 4, 1, 30);
    tq_bank_cfg        cfg1 = new_cfg(0, 4, 1, 20);
    tq_picture         pic;
    int                hit_inflight = 0;

    // identity
    env.fw.read(17'h00000, value);
    env.fw.read(17'h00004, value);

    // every word of both banks, written and read back
    env.fw.status(stream, value);
    tq_tb_report::check(value[3] && !value[1] && !value[2], $sformatf(
                        "S_STATUS 0x%08h after reset", value));
    cfg0.scalar_words(scalars);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 9; i++) env.fw.write(tq_regmap::bank_reg(2 * stream + b, i), scalars[i]);
      for (int i = 0; i < 512; i++) begin
        words[b][i] = $urandom;
        env.fw.write(tq_regmap::table_word(2 * stream + b, i), words[b][i]);
      end
    end
    bad = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 9; i++) begin
        env.fw.read(tq_regmap::bank_reg(2 * stream + b, i), value);
        if (value != scalars[i]) bad++;
      end
      for (int i = 0; i < 512; i++) begin
        env.fw.read(tq_regmap::table_word(2 * stream + b, i), value);
        if (value != words[b][i]) bad++;
      end
    end
    tq_tb_report::check(bad == 0, $sformatf(
                        "%0d bank words of stream %0d read back wrong", bad, stream));

    // commit pending: both banks rejected, second commit ignored
    env.fw.program_bank(b0, cfg0);
    env.fw.commit(stream);
    env.fw.status(stream, value);
    tq_tb_report::check(value[2] && !value[3], $sformatf(
                        "S_STATUS 0x%08h with a commit pending", value));
    env.fw.write(tq_regmap::table_word(b0, 7), 32'h1234_5678, 1'b1);
    env.fw.write(tq_regmap::bank_reg(b1, 2), 32'h0000_0101, 1'b1);
    env.fw.commit(stream);
    env.fw.read(tq_regmap::stream_reg(stream, 'h0C), value);
    tq_tb_report::check(value[0] && value[2], $sformatf(
                        "S_ERR 0x%08h after rejected write and commit", value));
    read_err(value);
    tq_tb_report::check(value[6] && value[8], $sformatf(
                        "ERR 0x%08h after rejected write and commit", value));

    // picture start takes the commit; the active bank is then rejected
    setup_stream(stream);
    pic = tq_stim::picture(stream, env.next_tag(stream), cfg0, CONTENT_MIXED);
    env.send(pic);
    env.drain();
    env.fw.status(stream, value);
    tq_tb_report::check(value[1] && !value[2] && value[3] && value[15:8] == 1 && value[4],
                        $sformatf("S_STATUS 0x%08h after the first picture", value));
    env.fw.write(tq_regmap::table_word(b0, 3), 32'hDEAD_BEEF, 1'b1);
    env.fw.write(tq_regmap::bank_reg(b0, 0), scalars[0], 1'b1);

    // shadow accepted, then committed; the old bank stays rejected while its
    // MBs are in flight behind a slow output
    env.fw.program_bank(b1, cfg1);
    env.fw.readback_bank(b1, cfg1);
    env.fw.commit(stream);
    begin
      tq_picture first = tq_stim::picture(stream, env.next_tag(stream), cfg1, CONTENT_MIXED);
      pic = tq_stim::picture(stream, env.next_tag(stream), cfg0, CONTENT_MIXED);
      env.knobs.rec_ready_pct = 3;
      env.knobs.pix_ready_pct = 3;
      env.send(first);
      env.fw.wait_writable(stream);
      env.fw.program_bank(b0, cfg0);
      env.fw.commit(stream);
      env.send(pic);
      while (env.sb.st[stream].pending) @(posedge sys.clk);
      if (env.sb.bank_inflight[b1] > 0) begin
        bit err;
        hit_inflight++;
        env.apb.write(tq_regmap::table_word(b1, 9), 32'h0BAD_F00D, err);
        tq_tb_report::check(err, "write to a bank with MBs in flight accepted");
      end
      env.fw.status(stream, value);
      env.knobs.rec_ready_pct = 80;
      env.knobs.pix_ready_pct = 80;
    end
    env.drain();
    $display("regs: write to a bank with MBs in flight %0s", tq_tb_report::choose(
             hit_inflight > 0, "exercised", "not reached"));

    // bad addresses, read-only targets and partial strobes
    begin
      bit err;
      bit [31:0] unused;
      env.fw.write(17'h0000C, 32'h1FF);
      env.fw.read(17'h00018, value, 1'b1);
      tq_tb_report::check(value == 0, "unmapped read not zero");
      env.fw.read(17'h00200, value, 1'b1);
      env.fw.read(17'h18000, value, 1'b1);
      env.fw.read(tq_regmap::bank_reg(b0, 9), value, 1'b1);
      env.fw.write(17'h00000, 32'h0, 1'b1);
      env.fw.write(tq_regmap::stream_reg(stream, 'h08), 32'h0, 1'b1);
      env.apb.access(1'b1, 17'h00010, 32'hFFFF_FFFF, 4'h7, unused, err);
      tq_tb_report::check(err, "write with a strobe low completed without PSLVERR");
      env.fw.read(17'h00010, value);
      tq_tb_report::check(value == 0, $sformatf(
                          "IRQ_EN 0x%08h after a write with a strobe low", value));
      read_err(value);
      tq_tb_report::check(value[7], $sformatf("ERR 0x%08h without BAD_ADDRESS", value));
    end

    // write-one-to-clear and the interrupt
    env.fw.write(17'h00010, 32'h080);
    env.cycles(2);
    tq_tb_report::check(sys.irq === 1'b1, "irq low with BAD_ADDRESS set and enabled");
    env.fw.write(17'h0000C, 32'h000);
    read_err(value);
    tq_tb_report::check(value[7], "ERR bit cleared by writing zero");
    env.fw.write(17'h0000C, 32'h080);
    read_err(value);
    tq_tb_report::check(!value[7], $sformatf("ERR 0x%08h: BAD_ADDRESS survived its clear", value));
    env.cycles(2);
    tq_tb_report::check(sys.irq === 1'b0, "irq high after the enabled flag was cleared");
    env.fw.write(17'h0000C, 32'h1FF);
    read_err(value);
    tq_tb_report::check(value == 0, $sformatf("ERR 0x%08h after clearing all flags", value));
    env.fw.write(tq_regmap::stream_reg(stream, 'h0C), 32'h7);
    env.fw.read(tq_regmap::stream_reg(stream, 'h0C), value);
    tq_tb_report::check(value == 0, $sformatf("S_ERR 0x%08h after clearing all flags", value));
    env.fw.write(17'h00010, 32'h0);

    // PERF counters clear
    env.fw.write(17'h00030, 32'h1);
    for (int a = 'h20; a <= 'h2C; a += 4) begin
      env.fw.read(17'(a), value);
      tq_tb_report::check(value == 0, $sformatf(
                          "PERF register 0x%02h = %0d after the clear", a, value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // reset_mid: reset under traffic, then accesses in the first cycle after it
  // ---------------------------------------------------------------------------
  task assert_reset(int length);
    #2;
    sys.rst_n = 1'b0;
    repeat (length) @(posedge sys.clk);
    #2;
    sys.rst_n = 1'b1;
    $display("reset released at time %0t", $time);
  endtask

  task reset_mid();
    tq_bank_cfg        cfg = new_cfg(1, 4, 3, 28, 1);
    tq_bank_cfg        cfg2 = new_cfg(0, 5, 2, 32);
    tq_picture         pic;
    tq_mb_in           lone;
    bit         [31:0] value;
    bit                err;
    int                guard;

    setup_stream(0);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, 4);
    picture(0, cfg, pic);

    // both inputs mid-packet while both outputs are held
    guard = 0;
    forever begin
      while (!(env.src.mid_packet() && env.cand.mid_packet()) && guard < 100000) begin
        @(posedge sys.clk);
        guard++;
      end
      env.rec_mon.force_stall = 1'b1;
      env.pix_mon.force_stall = 1'b1;
      env.cycles(2);
      if (env.src.mid_packet() && env.cand.mid_packet() || guard >= 100000) break;
      env.rec_mon.force_stall = 1'b0;
      env.pix_mon.force_stall = 1'b0;
    end
    tq_tb_report::check(guard < 100000, "both inputs never mid-packet");
    $display(
        "reset_mid: reset with source beat %0d, candidate beat %0d, record beat %0d, pixel beat %0d",
        env.src.beat, env.cand.beat, env.rec_mon.partial.size(), env.pix_mon.partial.size());
    env.src.flush_req = 1'b1;
    env.cand.flush_req = 1'b1;
    env.src.hold_in_reset = 1'b0;
    env.cand.hold_in_reset = 1'b0;

    // First reset: a descriptor, a group header and an APB read are presented
    // throughout it, and none may be taken before the engine leaves reset.
    fork
      assert_reset(12);
      begin
        @(negedge sys.rst_n);
        repeat (3) @(posedge sys.clk);
        lone = tq_stim::new_mb(0, env.next_tag(0), 0, 0);
        tq_stim::fill(lone, CONTENT_RANDOM);
        env.send_mb(lone);
        env.apb.access(1'b0, 17'h00000, 32'h0, 4'h0, value, err, 1'b1);
        tq_tb_report::check(!err && value == 32'h54514D44, "APB read across the reset");
      end
    join
    env.rec_mon.force_stall = 1'b0;
    env.pix_mon.force_stall = 1'b0;
    env.drain_dropped("after the first reset");
    $display("reset_mid: first reset done at cycle %0d, %0d dropped", sys.cycle,
             env.sb.mbs_dropped);

    // Second reset: the first cycle after it carries an APB access and a beat.
    env.src.hold_in_reset  = 1'b1;
    env.cand.hold_in_reset = 1'b1;
    @(posedge sys.clk);
    assert_reset(6);
    lone = tq_stim::new_mb(0, env.next_tag(0), 0, 0);
    tq_stim::fill(lone, CONTENT_FLAT);
    env.send_mb(lone);
    do @(env.apb.vif.drv_cb); while (!sys.up_next());
    env.apb.access(1'b0, 17'h00000, 32'h0, 4'h0, value, err, 1'b1);
    tq_tb_report::check(!err && value == 32'h54514D44, "APB read in the first cycle after reset");
    env.drain_dropped("after the second reset");

    // the lone MBs found no bank
    tq_tb_report::check(env.sb.mbs_dropped == 2, $sformatf(
                        "%0d MBs dropped after the resets, expected 2", env.sb.mbs_dropped));
    env.fw.status(0, value);
    tq_tb_report::check(!value[1] && value[15:8] == 0, $sformatf(
                        "S_STATUS 0x%08h after reset", value));
    env.fw.read(tq_regmap::stream_reg(0, 'h0C), value);
    tq_tb_report::check(value[1], $sformatf("S_ERR 0x%08h: MB_DROPPED clear", value));

    // both banks rewritten, then a clean picture and a switch
    setup_stream(0);
    env.fw.program_bank(1, cfg);
    env.fw.program_bank(0, cfg2);
    env.fw.commit(0);
    env.send(tq_stim::picture(0, env.next_tag(0), cfg2, CONTENT_MIXED));
    env.fw.wait_writable(0);
    env.fw.commit(0);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    env.send(pic);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // streams: interleaved pictures, a disabled and an unconfigured stream
  // ---------------------------------------------------------------------------
  task streams();
    int        live     [2] = '{$urandom % 4, 4 + $urandom % 2};
    int        off = 6;
    int        bare = 7;
    bit [31:0] value;

    setup_stream(live[0]);
    setup_stream(live[1]);
    setup_stream(bare);
    env.fw.enable(off, 1'b0);
    env.fw.load(off, new_cfg(0, 4, 1, 30));

    for (int round = 0; round < 3; round++) begin
      foreach (live[k]) begin
        tq_bank_cfg cfg = random_cfg(k);
        tq_picture  pic = tq_stim::picture(live[k], env.next_tag(live[k]), cfg, CONTENT_MIXED);
        if (k == 1) tq_stim::add_cands(pic, -1);
        tq_stim::randomize_slices(pic, 10);
        picture(live[k], cfg, pic);
      end
      if (round == 0) begin
        env.send(tq_stim::picture(off, env.next_tag(off), new_cfg(0, 4, 1, 30), CONTENT_FLAT));
        env.send(tq_stim::picture(bare, env.next_tag(bare), new_cfg(0, 4, 2, 30), CONTENT_FLAT));
      end
    end
    env.drain();

    env.fw.read(tq_regmap::stream_reg(off, 'h0C), value);
    tq_tb_report::check(value[1], $sformatf("disabled stream S_ERR 0x%08h: MB_DROPPED clear", value
                        ));
    env.fw.read(tq_regmap::stream_reg(bare, 'h0C), value);
    tq_tb_report::check(value[1], $sformatf(
                        "unconfigured stream S_ERR 0x%08h: MB_DROPPED clear", value));
    foreach (live[k]) begin
      env.fw.read(tq_regmap::stream_reg(live[k], 'h0C), value);
      tq_tb_report::check(!value[1], $sformatf(
                          "stream %0d S_ERR 0x%08h: MB_DROPPED set", live[k], value));
    end
    read_err(value);
    tq_tb_report::check(value[4], $sformatf("ERR 0x%08h: MB_DROPPED clear", value));
    tq_tb_report::check(env.sb.mbs_dropped == 12, $sformatf(
                        "%0d MBs dropped, expected 12", env.sb.mbs_dropped));

    // the disabled stream enabled at its next picture start
    env.fw.enable(off, 1'b1);
    env.send(tq_stim::picture(off, env.next_tag(off), new_cfg(0, 4, 1, 30), CONTENT_MIXED));
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // perf: steady-state cycles per MB with no backpressure
  // ---------------------------------------------------------------------------
  task perf();
    tq_clip            clip = new();
    string             dir = "";
    string             name = "";
    string             path;
    int                w = 64;
    int                h = 48;
    int                ptype = 0;
    int                mbs = 0;
    tq_bank_cfg        cfg;
    bit         [31:0] value;
    bit         [31:0] perf_regs[4];
    longint            first;
    longint            last;
    int                skip = 4;
    int                per_mb;

    env.knobs.no_pressure();
    env.apply_knobs();
    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("CLIP=%s", name));
    void'($value$plusargs("W=%d", w));
    void'($value$plusargs("H=%d", h));
    void'($value$plusargs("PTYPE=%d", ptype));
    path = (dir == "" || name.substr(0, 0) == "/") ? name : {dir, "/", name};
    if (name == "" || !clip.load(path, w, h)) begin
      tq_tb_report::note_fail($sformatf("clip '%s' could not be read", path));
      return;
    end
    setup_stream(0);
    cfg = new_cfg(1, w / 16, h / 16, 28, ptype);
    env.fw.load(0, cfg);
    env.fw.write(17'h00030, 32'h1);
    for (int f = 0; f < clip.frames; f++) begin
      tq_picture pic = clip.picture(f, 0, env.next_tag(0), cfg);
      if (ptype == 1) tq_stim::add_cands(pic, 4);
      env.send(pic);
      mbs += pic.mbs.size();
    end
    env.drain();

    for (int i = 0; i < 4; i++) env.fw.read(17'h00020 + 17'(4 * i), perf_regs[i]);
    $display("PERF_MBS %0d PERF_BUSY %0d PERF_LAST %0d PERF_MAX %0d", perf_regs[0], perf_regs[1],
             perf_regs[2], perf_regs[3]);
    tq_tb_report::check(perf_regs[0] == mbs, $sformatf(
                        "PERF_MBS %0d, %0d MBs sent", perf_regs[0], mbs));
    tq_tb_report::check(
        perf_regs[2] > 0 && perf_regs[2] <= perf_regs[3] && perf_regs[3] <= perf_regs[1],
        "PERF_LAST, PERF_MAX and PERF_BUSY out of order");

    if (env.rec_mon.headers.size() <= skip + 1) begin
      tq_tb_report::note_fail("too few records to measure");
      return;
    end
    first  = env.rec_mon.headers[skip];
    last   = env.rec_mon.headers[env.rec_mon.headers.size()-1];
    per_mb = int'((last - first) / (env.rec_mon.headers.size() - 1 - skip));
    $display("cycles per MB: %0d (full policy, %s)", per_mb, tq_tb_report::choose(
             ptype != 0, "P, four candidates", "I"));
    tq_tb_report::check(per_mb <= 1050, $sformatf("%0d cycles per MB exceeds 1050", per_mb));
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  task run(string name);
    int pics = 4;
    int wide = 1;
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("WIDE=%d", wide));
    case (name)
      "clip_i":         clip_i();
      "rand_intra":     rand_intra(pics, wide != 0);
      "rand_init":      rand_intra(pics, 1'b0);
      "rand_inter":     rand_inter(pics);
      "cand_ignored":   cand_ignored();
      "edges":          edges();
      "plane_extreme":  plane_extreme();
      "qp_extremes":    qp_extremes();
      "commit_last_mb": commit_last_mb();
      "commit_race":    commit_race();
      "abort":          abort_test();
      "abort_out":      tq_abort_out_tests::launch(env);
      "rand_probe", "cand_framing_i", "regs_edges", "malformed_open", "malformed_restart",
          "group_window", "abort_burst", "abort_tail":
      tq_probe_tests::launch(env, name);
      "stray_closed", "cand_missing_rule", "abort_bank_race": tq_err_tests::launch(env, name);
      "wide_256":       tq_wide_tests::launch(env, name);
      "abort_stray_race": tq_race_tests::launch(env, name);
      "port_cycles":    tq_ports_tests::launch(env);
      "zero_cand":      zero_cand();
      "regs":           regs();
      "reset_mid":      reset_mid();
      "streams":        streams();
      "perf":           perf();
      "pruned_exits", "pruned_early", "pruned_edges", "pruned_mixed", "perf_pruned", "ratio",
          "pruned_clip_i", "pruned_clip_p", "pruned_rand_intra", "pruned_rand_inter",
          "pruned_slices", "pruned_plane", "pruned_qp":
      tq_pruned_tests::launch(env, name);
      "switch":         tq_switch_tests::launch(env, name);
      "switch_last_mb": tq_switch_tests::launch(env, name);
      "switch_policy":  tq_switch_tests::launch(env, "switch");
      "switch_pruned":  tq_switch_pruned_tests::launch(env);
      "table_traffic":  tq_table_tests::launch(env);
      default:          tq_tb_report::note_fail({"unknown test '", name, "'"});
    endcase
  endtask
endclass
