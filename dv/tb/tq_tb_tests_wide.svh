// =============================================================================
// tq_tb_tests_wide.svh : pictures at the widest width
// =============================================================================

class tq_wide_tests extends tq_err_tests;
  localparam int WIDTH = 256;
  localparam int HEIGHT = 2;
  localparam int ROW_LIMIT = 600000;

  tq_frame_store      store;
  tq_motion_estimator me;
  tq_clip             clip;

  // counts at the start of the current part
  longint             recs_base;
  longint             pix_base;
  longint             rec_headers_base;
  longint             pix_headers_base;
  int                 no_corner_base;
  longint             store_base;

  function new(tq_env env);
    super.new(env);
    store = new(env.pix_mon.vif, env.sys);
    me    = new();
    clip  = new();
    me.from_plusargs();
  endfunction

  static task launch(tq_env env, string name);
    tq_wide_tests t = new(env);
    fork
      t.store.run();
    join_none
    case (name)
      "wide_256": t.wide_256();
      default:    tq_tb_report::note_fail({"unknown wide test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function void restore_knobs();
    tq_tb_knobs fresh = new();
    fresh.from_plusargs();
    env.knobs.src_gap_pct    = fresh.src_gap_pct;
    env.knobs.cand_gap_pct   = fresh.cand_gap_pct;
    env.knobs.rec_ready_pct  = fresh.rec_ready_pct;
    env.knobs.pix_ready_pct  = fresh.pix_ready_pct;
    env.knobs.stall_permille = fresh.stall_permille;
    env.apply_knobs();
  endfunction

  function void mark();
    recs_base        = env.sb.recs_checked;
    pix_base         = env.sb.pix_checked;
    rec_headers_base = env.rec_mon.headers.size();
    pix_headers_base = env.pix_mon.headers.size();
    no_corner_base   = env.sb.no_corner_mbs;
    store_base       = store.packets;
  endfunction

  // After a drain: every MB of the part left once on each output, no marker
  // and no dropped MB, and the engine shows no flag, open picture or busy queue.
  task expect_clean(string part, int mbs);
    bit [31:0] value;
    longint    recs = env.sb.recs_checked - recs_base;
    longint    pixels = env.sb.pix_checked - pix_base;
    longint    rec_packets = env.rec_mon.headers.size() - rec_headers_base;
    longint    pix_packets = env.pix_mon.headers.size() - pix_headers_base;

    $display("%s: %0d MBs sent, %0d records and %0d pixel packets compared, %0d and %0d packets seen",
             part, mbs, recs, pixels, rec_packets, pix_packets);
    tq_tb_report::check(recs == mbs && pixels == mbs, $sformatf(
                        "%s: %0d records and %0d pixel packets compared, %0d MBs sent",
                        part, recs, pixels, mbs));
    tq_tb_report::check(rec_packets == mbs && pix_packets == mbs, $sformatf(
                        "%s: %0d record and %0d pixel packets seen, %0d MBs sent",
                        part, rec_packets, pix_packets, mbs));
    tq_tb_report::check(store.packets - store_base == mbs, $sformatf(
                        "%s: frame store took %0d pixel packets, %0d MBs sent",
                        part, store.packets - store_base, mbs));
    tq_tb_report::check(env.sb.abort_gen.num() == 0, $sformatf(
                        "%s: %0d pictures aborted", part, env.sb.abort_gen.num()));
    tq_tb_report::check(env.sb.mbs_dropped == 0, $sformatf(
                        "%s: %0d MBs dropped", part, env.sb.mbs_dropped));

    read_err(value);
    tq_tb_report::check(value == 0, $sformatf("%s: ERR 0x%03h, expected no flag", part, value));
    if (value != 0) clear_err();
    env.fw.read(17'h00008, value);
    tq_tb_report::check(value[8:0] == 0, $sformatf(
                        "%s: STATUS 0x%03h, expected no open picture and an idle queue",
                        part, value));
  endtask

  // The frame store takes the size of each picture when its first pixel packet
  // arrives, so a stream's next picture is announced only after that.
  task announce(tq_bank_cfg cfg, tq_picture pic, int previous_tag);
    int guard = 0;
    if (previous_tag >= 0) begin
      while (!((store.building[pic.stream] != null &&
                store.building[pic.stream].tag == previous_tag) ||
               (store.last[pic.stream] != null && store.last[pic.stream].tag == previous_tag)) &&
             guard < ROW_LIMIT) begin
        @(posedge sys.clk);
        guard++;
      end
      tq_tb_report::check(guard < ROW_LIMIT, $sformatf(
                          "stream %0d: picture of tag %0d never reached the pixel output",
                          pic.stream, previous_tag));
    end
    store.expect_picture(pic.stream, pic.tag, cfg.width_mbs, cfg.height_mbs);
  endtask

  task send_picture(tq_bank_cfg cfg, tq_picture pic, int previous_tag = -1);
    announce(cfg, pic, previous_tag);
    picture(pic.stream, cfg, pic);
  endtask

  task wait_left(longint count);
    int guard = 0;
    while ((env.sb.recs_checked < count || env.sb.pix_checked < count) && guard < ROW_LIMIT) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < ROW_LIMIT, $sformatf(
                        "only %0d records and %0d pixel packets of %0d left",
                        env.sb.recs_checked, env.sb.pix_checked, count));
  endtask

  function int type_of(int stream, int tag, int mbx, int mby);
    int key = tq_scoreboard::pos_key(stream, tag, mbx, mby);
    return env.sb.type_at.exists(key) ? env.sb.type_at[key] : -1;
  endfunction

  // MBs at the row ends and their neighbors must decide inter for the MV
  // predictor to show in the records. Positions are given as x, y pairs.
  function void expect_inter(string part, int stream, int tag, int positions[$]);
    for (int i = 0; i + 1 < positions.size(); i += 2) begin
      int mb_type = type_of(stream, tag, positions[i], positions[i+1]);
      tq_tb_report::check(mb_type >= 0 && mb_type < 4, $sformatf(
                          "%s: MB (%0d,%0d) decided type %0d, meant to be inter",
                          part, positions[i], positions[i+1], mb_type));
    end
  endfunction

  // Exact predictions at the row ends, with the given shapes at (254,1), whose
  // C is (255,0), and at (255,1), whose C lies outside the picture
  function void edge_cands(tq_picture pic, int intra_pct, int shape_254, int shape_255);
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      bit at_edge = mb.mbx <= 1 || mb.mbx >= WIDTH - 3;
      int shape = (mb.mbx + 2 * mb.mby) % 4;
      if (!at_edge && tq_stim::urange(0, 99) < intra_pct) continue;
      for (int k = 0; k < 256; k++) mb.y[k] = 8'($urandom);
      if (mb.mby == 1 && mb.mbx == WIDTH - 2) shape = shape_254;
      if (mb.mby == 1 && mb.mbx == WIDTH - 1) shape = shape_255;
      mvp_cands(mb, shape, !at_edge && mb.mbx % 7 == 3);
    end
  endfunction

  function bit load_clip();
    string dir = "";
    string name = "testsrc2_4096x32.yuv";
    string path;
    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("CLIP=%s", name));
    path = (dir == "" || name.substr(0, 0) == "/") ? name : {dir, "/", name};
    if (!clip.load(path, 16 * WIDTH, 16 * HEIGHT) || clip.frames < 2) begin
      tq_tb_report::note_fail($sformatf("clip '%s' could not be read as two %0dx%0d frames", path,
                                        16 * WIDTH, 16 * HEIGHT));
      return 1'b0;
    end
    $display("clip %s: %0d frames", path, clip.frames);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // wide_256
  // ---------------------------------------------------------------------------
  task wide_256();
    int         variant = $urandom % 4;
    int         narrow = 1 + $urandom % 7;
    int         edges[$];
    tq_bank_cfg cfg;
    tq_picture  pic;
    int         ref_tag;
    int         wide_tag;
    int         narrow_tag;
    int         sent;

    if (!load_clip()) return;
    setup_stream(0);
    setup_stream(narrow);

    // I picture, full policy, no backpressure
    env.knobs.no_pressure();
    env.apply_knobs();
    mark();
    cfg = new_cfg(variant, WIDTH, HEIGHT, 28);
    pic = clip.picture(0, 0, env.next_tag(0), cfg);
    send_picture(cfg, pic);
    env.drain();
    expect_clean("I picture", pic.mbs.size());
    ref_tag = pic.tag;
    restore_knobs();

    // P picture searched in that reconstruction, candidates up to column 255
    mark();
    cfg = new_cfg(variant ^ 1, WIDTH, HEIGHT, 30, 1);
    pic = clip.picture(1, 0, env.next_tag(0), cfg);
    if (store.last[0] == null || store.last[0].tag != ref_tag) begin
      tq_tb_report::note_fail("frame store holds no reconstruction of the I picture");
      return;
    end
    foreach (pic.mbs[i]) me.estimate(pic.mbs[i], store.last[0], ME_RANDOM);
    send_picture(cfg, pic);
    env.drain();
    expect_clean("clip P picture", pic.mbs.size());
    $display("clip P picture: motion estimator %0d candidates, %0d nonzero MVs", me.candidates,
             me.nonzero_mvs);
    tq_tb_report::check(me.candidates > 0, "motion estimator produced no candidate");

    // Exact predictions around both row ends. Row 1 enters only after row 0
    // has left both outputs, so (0,1) meets an idle engine.
    mark();
    cfg = new_cfg(variant, WIDTH, HEIGHT, 26, 1);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    edge_cands(pic, 15, 2, 0);
    announce(cfg, pic, -1);
    env.fw.load(0, cfg);
    for (int i = 0; i < WIDTH; i++) env.send_mb(pic.mbs[i]);
    wait_left(recs_base + WIDTH);
    for (int i = WIDTH; i < WIDTH * HEIGHT; i++) env.send_mb(pic.mbs[i]);
    env.drain();
    expect_clean("P picture, row 1 held", pic.mbs.size());
    edges = '{0, 0, 1, 0, WIDTH - 2, 0, WIDTH - 1, 0, 0, 1, 1, 1, WIDTH - 2, 1, WIDTH - 1, 1};
    expect_inter("P picture, row 1 held", 0, pic.tag, edges);

    // Two streams interleaved by picture, the wide ones in the pruned policy:
    // a slice from (255,0), so that (255,1) has A and B but not D, then a
    // slice from (0,1), so that row 1 sees nothing of row 0.
    mark();
    sent = 0;
    cfg  = random_cfg(1);
    pic  = tq_stim::picture(narrow, env.next_tag(narrow), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    send_picture(cfg, pic);
    narrow_tag = pic.tag;
    sent += pic.mbs.size();

    cfg = new_cfg(variant ^ 2, WIDTH, HEIGHT, 24, 1, 1);
    cfg.recommended_thresholds();
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_MIXED);
    edge_cands(pic, 40, 0, 3);
    pic.mbs[WIDTH-1].slice_start = 1;
    send_picture(cfg, pic);
    wide_tag = pic.tag;
    sent += pic.mbs.size();

    cfg = random_cfg(0);
    cfg.policy = 1;
    cfg.recommended_thresholds();
    pic = tq_stim::picture(narrow, env.next_tag(narrow), cfg, CONTENT_MIXED);
    send_picture(cfg, pic, narrow_tag);
    narrow_tag = pic.tag;
    sent += pic.mbs.size();

    cfg = new_cfg(variant ^ 3, WIDTH, HEIGHT, 30, 0, 1);
    cfg.set_thresholds(2, 2, 2, 8, 1'b1, 1'b1);
    pic = tq_stim::picture(0, env.next_tag(0), cfg, CONTENT_FLAT);
    foreach (pic.mbs[i]) begin
      if (tq_stim::urange(0, 3) == 0) tq_stim::fill(pic.mbs[i], CONTENT_MIXED);
      else
        tq_pruned_tests::fill_texture(pic.mbs[i], tq_stim::urange(0, 5), tq_stim::urange(16, 64),
                                      2);
    end
    tq_stim::randomize_qp(pic, 26);
    pic.mbs[WIDTH].slice_start = 1;
    send_picture(cfg, pic, wide_tag);
    sent += pic.mbs.size();

    cfg = random_cfg(1);
    pic = tq_stim::picture(narrow, env.next_tag(narrow), cfg, CONTENT_MIXED);
    tq_stim::add_cands(pic, -1);
    tq_stim::randomize_slices(pic, 20);
    send_picture(cfg, pic, narrow_tag);
    sent += pic.mbs.size();

    env.drain();
    expect_clean("interleaved streams", sent);
    tq_tb_report::check(env.sb.no_corner_mbs - no_corner_base == 1, $sformatf(
                        "interleaved streams: %0d pruned MBs had A and B but not D, expected 1",
                        env.sb.no_corner_mbs - no_corner_base));
    edges = '{WIDTH - 2, 0, WIDTH - 1, 0, WIDTH - 2, 1, WIDTH - 1, 1};
    expect_inter("interleaved streams", 0, wide_tag, edges);

    $display("wide_256: narrow pictures on stream %0d", narrow);
  endtask

endclass
