// =============================================================================
// tq_tb_tests_switch.svh : stream and configuration switch tests
// =============================================================================

// -----------------------------------------------------------------------------
// Stage-2 timing probe
// -----------------------------------------------------------------------------
// Cycles are those of tq_switch_mon, which is bound into tq_top. Marks that
// have not happened yet are -1.
class tq_switch_start;
  longint cycle;
  int     stream;
  int     tag;
  int     mbx;
  int     mby;
  longint release_cycle;  // last cost_s2_release before this start
  longint full_cycle;  // first cycle after that release with pre_s2_valid
  longint src_idle;  // last cycle with s_src_tvalid low
  longint desc_origin;  // last (0,0) descriptor taken at the source port
  longint s1_origin;  // last pre_s1_start at (0,0)
  longint prev_start;
  longint releases;  // cost_s2_release pulses before this start
endclass

class tq_switch_probe;
  static bit             bound;
  static tq_switch_start starts[$];

  static function void stage2_start(longint cycle, int stream, int tag, int mbx, int mby,
                                    longint release_cycle, longint full_cycle, longint src_idle,
                                    longint desc_origin, longint s1_origin, longint prev_start,
                                    longint releases);
    tq_switch_start s = new();
    s.cycle         = cycle;
    s.stream        = stream;
    s.tag           = tag;
    s.mbx           = mbx;
    s.mby           = mby;
    s.release_cycle = release_cycle;
    s.full_cycle    = full_cycle;
    s.src_idle      = src_idle;
    s.desc_origin   = desc_origin;
    s.s1_origin     = s1_origin;
    s.prev_start    = prev_start;
    s.releases      = releases;
    starts.push_back(s);
  endfunction
endclass

// -----------------------------------------------------------------------------
// One planned picture
// -----------------------------------------------------------------------------
class tq_switch_pic;
  int         index;
  int         stream;
  int         tag;
  bit         commit;
  bit         first;  // the stream's first picture, committed at setup
  bit         scalars_only;  // scalar fields only, so that the shadow is written quickly
  int         prev_same;  // plan index of the stream's previous picture
  int         prev_commit;  // plan index of the stream's previous commit
  int         abort_after;  // MBs taken before the abort, 0 for none
  tq_bank_cfg cfg;
  tq_picture  pic;
  bit         programmed;
  bit         ready;
  bit         aborted;
  int         abort_delay;  // cycles from the MB taken to the ABORT write completing
  int         writes;
endclass

// -----------------------------------------------------------------------------
// Bubbles of one kind of gap
// -----------------------------------------------------------------------------
class tq_gap_stats;
  int             count;
  longint         total;
  int             worst;
  tq_switch_start worst_at;

  function void add(tq_switch_start s);
    int gap = int'(s.cycle - s.release_cycle - 1);
    count++;
    total += gap;
    if (worst_at == null || gap > worst) begin
      worst    = gap;
      worst_at = s;
    end
  endfunction

  function real mean();
    return (count == 0) ? 0.0 : real'(total) / real'(count);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
class tq_switch_tests extends tq_tests;
  localparam int BUBBLE_LIMIT = 40;
  localparam int SWITCH_TARGET = 200;
  localparam int LOOKAHEAD = 3;  // pictures queued at the source ahead of the one entering

  tq_switch_pic plan[$];
  bit policy_change;
  int commit_pct = 50;
  int repeat_pct = 15;
  int abort_pct = 5;
  int ready_min = 20;  // least TREADY chance drawn for an output, percent
  int apb_writes;
  int changed[string];  // commits that changed each field
  int writes_running;  // shadow words written while the stream had a picture open
  int commits_open;  // commits written while the stream's previous picture was open
  int aborts_taken;
  int abort_delay_worst;
  longint held[2];  // output cycles with TVALID high and TREADY low, record and pixel
  int switches_into[8];  // measured switches by new stream
  bit [127:0] headers[2][$];  // record, pixel
  longint header_cycles[2][$];

  // stage-2 split of the switch bubbles
  tq_gap_stats switches;
  tq_gap_stats boundaries;  // picture starts that are no switch
  tq_gap_stats mb_gaps;  // MB starts inside a picture
  longint wait_s1_total;
  int wait_s1_worst;
  longint margin_total;
  int margin_least;

  function new(tq_env env);
    super.new(env);
    switches     = new();
    boundaries   = new();
    mb_gaps      = new();
    margin_least = 32'h7FFF_FFFF;
  endfunction

  static task launch(tq_env env, string name);
    tq_switch_tests t = new(env);
    case (name)
      "switch": t.switch_random();
      default:  t.switch_last_mb();
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  function tq_bank_cfg first_cfg();
    int         variant = tq_stim::urange(0, 3);
    tq_bank_cfg cfg;
    if (variant == 3) variant = 2 + $urandom % 60;
    cfg = new_cfg(variant, 4, 1, tq_stim::urange(10, 45), $urandom % 2);
    pick_size(cfg);
    if (variant < 2) begin
      cfg.cb_qp_offset = tq_stim::urange(-12, 12);
      cfg.cr_qp_offset = tq_stim::urange(-12, 12);
    end
    if (policy_change) cfg.policy = $urandom % 2;
    return cfg;
  endfunction

  // Half the pictures are 64 pixels wide.
  function void pick_size(tq_bank_cfg cfg);
    cfg.width_mbs  = ($urandom % 2 == 0) ? 4 : tq_stim::urange(5, 6);
    cfg.height_mbs = tq_stim::urange(1, 3);
  endfunction

  // A new configuration for the stream's shadow: one to three of the fields
  // and tables firmware changes between pictures.
  function tq_bank_cfg mutate(tq_bank_cfg from, bit scalars_only);
    tq_bank_cfg cfg = new from;
    int         count = tq_stim::urange(1, 3);
    if ($urandom % 2 == 0) pick_size(cfg);
    if ($urandom % 3 == 0) cfg.pic_type = 1 - cfg.pic_type;
    if (policy_change && $urandom % 3 == 0) cfg.policy = 1 - cfg.policy;
    for (int n = 0; n < count; n++) begin
      case ($urandom % (scalars_only ? 3 : 7))
        0: cfg.pic_qp = tq_stim::urange(0, 51);
        1: begin
          cfg.cb_qp_offset = tq_stim::urange(-12, 12);
          cfg.cr_qp_offset = tq_stim::urange(-12, 12);
        end
        2: begin
          cfg.round_intra = tq_stim::urange(0, 255);
          cfg.round_inter = tq_stim::urange(0, 255);
        end
        3: new_lists(cfg);
        4: new_lambda(cfg);
        5: new_rate_tables(cfg);
        default: begin
          cfg.bits_i4_mpm = tq_stim::urange(0, 255);
          cfg.bits_i4_rem = tq_stim::urange(0, 255);
          cfg.bits_mb_i4  = tq_stim::urange(0, 255);
          cfg.bits_mb_i16 = tq_stim::urange(0, 255);
          for (int i = 0; i < 4; i++) begin
            cfg.bits_chroma[i] = tq_stim::urange(0, 255);
            cfg.bits_inter[i]  = tq_stim::urange(0, 255);
          end
        end
      endcase
    end
    return cfg;
  endfunction

  // What a commit changes, taken from the words firmware writes rather than
  // from the draw, which can leave a field as it was.
  function void note_changes(tq_bank_cfg from, tq_bank_cfg to);
    bit [31:0] old_scalars[9];
    bit [31:0] new_scalars[9];
    bit [31:0] old_words  [512];
    bit [31:0] new_words  [512];
    from.scalar_words(old_scalars);
    to.scalar_words(new_scalars);
    from.table_words(old_words);
    to.table_words(new_words);

    // PIC_SIZE, PIC_CTRL, ROUND and MODEBITS0 to 2
    if (old_scalars[0] != new_scalars[0]) changed["size"]++;
    if (old_scalars[1][0] != new_scalars[1][0]) changed["type"]++;
    if (old_scalars[1][1] != new_scalars[1][1]) changed["policy"]++;
    if (old_scalars[1][13:8] != new_scalars[1][13:8]) changed["qp"]++;
    if (old_scalars[1][28:16] != new_scalars[1][28:16]) changed["chroma-offsets"]++;
    if (old_scalars[2] != new_scalars[2]) changed["rounding"]++;
    if (old_scalars[3] != new_scalars[3] || old_scalars[4] != new_scalars[4] ||
        old_scalars[5] != new_scalars[5])
      changed["mode-bits"]++;

    // multipliers and scaling lists, lambda, token, level and last bits
    if (words_differ(old_words, new_words, 'h000, 'h138)) changed["scaling-lists"]++;
    if (words_differ(old_words, new_words, 'h150, 'h16A)) changed["lambda"]++;
    if (words_differ(old_words, new_words, 'h170, 'h1F0)) changed["coefficient-bits"]++;
  endfunction

  static function bit words_differ(bit [31:0] a[512], bit [31:0] b[512], int first, int last);
    for (int i = first; i < last; i++) if (a[i] != b[i]) return 1'b1;
    return 1'b0;
  endfunction

  // flat, default or random scaling lists, with their multipliers
  function void new_lists(tq_bank_cfg cfg);
    int kind = $urandom % 3;
    for (int list = 0; list < 6; list++)
    for (int k = 0; k < 16; k++) begin
      if (kind == 0) cfg.slist[list][ZIGZAG[k]] = 16;
      else if (kind == 1)
        cfg.slist[list][ZIGZAG[k]] = (list < 3) ? DEFAULT_INTRA_LIST[k] : DEFAULT_INTER_LIST[k];
      else cfg.slist[list][ZIGZAG[k]] = tq_stim::urange(4, 64);
    end
    cfg.derive_mf();
  endfunction

  // the table scaled by 1/4 to 4, or random
  function void new_lambda(tq_bank_cfg cfg);
    int scale = tq_stim::urange(1, 16);
    bit random_table = ($urandom % 4 == 0);
    for (int q = 0; q < 52; q++) begin
      int value = random_table ? tq_stim::urange(0, 65535) : cfg.lambda[q] * scale / 4;
      cfg.lambda[q] = (value > 65535) ? 65535 : value;
    end
  endfunction

  // token, level and last-position bits, perturbed or random
  function void new_rate_tables(tq_bank_cfg cfg);
    bit random_table = ($urandom % 2 == 0);
    for (int cat = 0; cat < 5; cat++) begin
      for (int ctx = 0; ctx < 4; ctx++)
      for (int tc = 0; tc < 17; tc++)
      cfg.token[cat][ctx][tc] = random_table ? tq_stim::urange(0, 255) :
          tq_stim::clip255(cfg.token[cat][ctx][tc] + tq_stim::urange(-12, 12));
      for (int m = 0; m < 16; m++) begin
        cfg.level[cat][m] = random_table ? tq_stim::urange(0, 255) :
            tq_stim::clip255(cfg.level[cat][m] + tq_stim::urange(-12, 12));
        cfg.last[cat][m] = random_table ? tq_stim::urange(0, 255) :
            tq_stim::clip255(cfg.last[cat][m] + tq_stim::urange(-12, 12));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Firmware
  // ---------------------------------------------------------------------------
  // Writes only the words of the shadow that differ from what it holds, as
  // firmware that keeps an image of each bank does.
  task write_shadow(int stream, tq_bank_cfg cfg, output int writes);
    bit [31:0] scalars[  9];
    bit [31:0] words  [512];
    int        bank;
    writes = 0;
    env.fw.wait_writable(stream);
    env.fw.shadow_bank(stream, bank);
    cfg.scalar_words(scalars);
    cfg.table_words(words);
    for (int i = 0; i < 9; i++) begin
      if (scalars[i] === env.sb.bank_scalar[bank][i]) continue;
      env.fw.write(tq_regmap::bank_reg(bank, i), scalars[i]);
      note_running(stream);
      writes++;
    end
    for (int i = 0; i < 512; i++) begin
      if (words[i] === env.sb.bank_table[bank][i]) continue;
      env.fw.write(tq_regmap::table_word(bank, i), words[i]);
      note_running(stream);
      writes++;
    end
    env.sb.note_bank(bank, cfg);
  endtask

  function void note_running(int stream);
    if (env.sb.st[stream].open_tags.size() > 0) writes_running++;
  endfunction

  function int started();
    return env.sb.starts_gen.size();
  endfunction

  task wait_started(int index);
    while (started() <= index) @(posedge sys.clk);
  endtask

  // Shadows are written in plan order. A stream's next shadow waits for its
  // previous commit to be written, or the write would land in the bank that
  // commit is about to make active.
  task programmer();
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      if (!e.commit || e.first) continue;
      while (!plan[e.prev_commit].ready) @(posedge sys.clk);
      write_shadow(e.stream, e.cfg, e.writes);
      apb_writes += e.writes;
      e.programmed = 1'b1;
    end
  endtask

  // The commit goes in once the stream's previous picture has started, so
  // that this picture is the one to take it.
  task committer();
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      if (e.ready) continue;
      while (!e.programmed) @(posedge sys.clk);
      wait_started(e.prev_same);
      env.fw.commit(e.stream);
      if (env.sb.is_open(e.stream, plan[e.prev_same].tag)) commits_open++;
      e.ready = 1'b1;
    end
  endtask

  // The ABORT write goes ahead of the shadow writes that wait for the bus.
  // Behind a whole shadow write it could complete after the picture closed,
  // and the interface then ignores it. At least one MB of the picture is
  // still to enter, so the picture stays open far longer than the write takes.
  task aborter(tq_switch_pic e);
    tq_mb_in mb = e.pic.mbs[e.abort_after-1];
    int guard = 0;
    longint taken;
    while (!(env.sb.last_desc != null && env.sb.last_desc.mb == mb) && guard < 400000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 400000, $sformatf(
                        "picture %0d: MB %0d never taken before its abort", e.index, e.abort_after
                        ));
    taken = sys.cycle;
    env.fw.abort(e.stream, e.tag);
    e.abort_delay = int'(sys.cycle - taken);
    if (e.abort_delay > abort_delay_worst) abort_delay_worst = e.abort_delay;

    // The scoreboard takes the write at the same edge, in no fixed order, and
    // holds the abort only if the picture was open under the interface's rule.
    env.cycles(2);
    e.aborted = env.sb.abort_gen.exists(16 * e.stream + e.tag);
    if (e.aborted) aborts_taken++;
    tq_tb_report::check(e.aborted, $sformatf(
                        "abort of picture %0d (stream %0d tag %0d) completed %0d cycles after MB %0d was taken, with the picture closed",
                        e.index,
                        e.stream,
                        e.tag,
                        e.abort_delay,
                        e.abort_after
                        ));
  endtask

  // output cycles held by backpressure
  task watch_held(bit is_pix);
    virtual tq_axis_rx_if #(128) vif = is_pix ? env.pix_mon.vif : env.rec_mon.vif;
    forever begin
      @(vif.rcv_cb);
      if (vif.rcv_cb.tvalid && !vif.tready) held[is_pix]++;
    end
  endtask

  // Pictures go to the source in plan order, a few ahead of the one entering,
  // so that the source input never runs dry while firmware keeps up.
  task feeder();
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      tq_picture    pic;
      while (!e.ready || i - started() >= LOOKAHEAD) @(posedge sys.clk);
      e.tag = env.next_tag(e.stream);
      pic   = tq_stim::picture(e.stream, e.tag, e.cfg, CONTENT_MIXED);
      tq_stim::randomize_slices(pic, 10);
      tq_stim::randomize_qp(pic, tq_stim::urange(0, 8));
      if (e.cfg.pic_type == 1) tq_stim::add_cands(pic, -1);
      e.pic = pic;
      pressure();
      env.send(pic);
      if (e.abort_after > 0)
        fork
          aborter(e);
        join_none
    end
  endtask

  // random backpressure on both outputs, changed with every picture
  function void pressure();
    env.knobs.rec_ready_pct  = tq_stim::urange(ready_min, 100);
    env.knobs.pix_ready_pct  = tq_stim::urange(ready_min, 100);
    env.knobs.stall_permille = tq_stim::urange(0, 2);
    env.knobs.stall_max      = 400;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  // Rounds of the eight streams in random order. Now and then a stream runs
  // twice in a row, so that some picture starts switch by the commit alone and
  // some do not switch at all.
  function void make_plan(int count);
    int         order      [$];
    int         last_pic   [8];
    int         last_commit[8];
    tq_bank_cfg last_cfg   [8];

    while (order.size() < count) begin
      int perm[8];
      foreach (perm[k]) perm[k] = k;
      for (int k = 7; k > 0; k--) begin
        int j = $urandom % (k + 1);
        int t = perm[k];
        perm[k] = perm[j];
        perm[j] = t;
      end
      foreach (perm[k]) begin
        order.push_back(perm[k]);
        if (tq_stim::urange(0, 99) < repeat_pct) order.push_back(perm[k]);
      end
    end
    foreach (last_pic[s]) begin
      last_pic[s]    = -1;
      last_commit[s] = -1;
    end

    for (int i = 0; i < count; i++) begin
      tq_switch_pic e = new();
      int           s = order[i];
      e.index       = i;
      e.stream      = s;
      e.prev_same   = last_pic[s];
      e.prev_commit = last_commit[s];
      if (last_pic[s] < 0) begin
        e.commit = 1'b1;
        e.first  = 1'b1;
        e.ready  = 1'b1;
        e.cfg    = first_cfg();
      end else begin
        e.commit = tq_stim::urange(0, 99) < commit_pct;
        e.scalars_only = e.prev_same == i - 1 && plan[i-1].commit;
        if (e.commit) begin
          e.cfg = mutate(last_cfg[s], e.scalars_only);
          note_changes(last_cfg[s], e.cfg);
        end else begin
          e.cfg = last_cfg[s];
        end
        e.ready = !e.commit;
      end
      if (i >= 8 && tq_stim::urange(0, 99) < abort_pct)
        e.abort_after = tq_stim::urange(1, e.cfg.width_mbs * e.cfg.height_mbs - 2);
      last_pic[s] = i;
      last_cfg[s] = e.cfg;
      if (e.commit) last_commit[s] = i;
      plan.push_back(e);
    end
  endfunction

  // Both banks of every stream get a full image, because table RAM is
  // undefined after power-up and later writes are differences only.
  task setup_banks();
    bit done[8];
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      if (!e.first) continue;
      setup_stream(e.stream);
      env.fw.program_bank(2 * e.stream + 1, e.cfg);
      env.fw.load(e.stream, e.cfg);
      done[e.stream] = 1'b1;
    end
    foreach (done[s])
      if (!done[s]) tq_tb_report::note_fail($sformatf("stream %0d has no picture in the plan", s));
  endtask

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  // A gap counts only when the source input was valid in every cycle from
  // the start of the MB before it. The candidate input has no gaps either,
  // so its TVALID falls only once every group sent has been taken.
  function bit source_full(tq_switch_start s);
    return s.src_idle < s.prev_start;
  endfunction

  // Stage 2 waits after the release until the new MB's slot shows full.
  // The margin is how long before the release stage 1 began that MB.
  function void stage1_split(tq_switch_start s);
    longint full = (s.full_cycle < 0) ? s.cycle : s.full_cycle;
    int     wait_s1 = int'(full - s.release_cycle - 1);
    int     margin = int'(s.release_cycle - s.s1_origin);
    wait_s1_total += wait_s1;
    margin_total += margin;
    if (wait_s1 > wait_s1_worst) wait_s1_worst = wait_s1;
    if (margin < margin_least) margin_least = margin;
  endfunction

  function string describe(tq_switch_start s);
    if (s == null) return "none";
    return $sformatf(
        "stream %0d tag %0d: release at %0d, descriptor at %0d, stage-1 start at %0d, slot full at %0d, stage-2 start at %0d",
        s.stream,
        s.tag,
        s.release_cycle,
        s.desc_origin,
        s.s1_origin,
        s.full_cycle,
        s.cycle
    );
  endfunction

  // Walks the stage-2 starts in order against the plan. Every picture that
  // was not aborted must reach stage 2 whole, in plan order, and its MBs must
  // start in raster order, which also shows that the probe names each MB
  // right.
  function void in_order(tq_switch_pic pic, int next_addr);
    if (pic == null || pic.aborted) return;
    tq_tb_report::check(next_addr == pic.cfg.width_mbs * pic.cfg.height_mbs, $sformatf(
                        "picture %0d (stream %0d tag %0d): %0d of %0d MBs started stage 2",
                        pic.index,
                        pic.stream,
                        pic.tag,
                        next_addr,
                        pic.cfg.width_mbs * pic.cfg.height_mbs
                        ));
  endfunction

  // Between two MB starts with no abort near them, stage 2 releases exactly
  // once, so that a release pulse that stuck or repeated cannot shorten a
  // measured gap. A dropped MB can add a release of its own.
  function void one_release(tq_switch_start earlier, tq_switch_start s);
    tq_tb_report::check(s.releases == earlier.releases + 1, $sformatf(
                        "%0d releases between the stage-2 starts at %0d and %0d",
                        s.releases - earlier.releases,
                        earlier.cycle,
                        s.cycle
                        ));
  endfunction

  function void measure(output int next_to_abort, output int starved);
    tq_switch_start starts        [$] = tq_switch_probe::starts;
    tq_switch_pic   entering;
    int             next_addr = 0;
    int             p = 0;
    next_to_abort = 0;
    starved       = 0;

    foreach (starts[k]) begin
      tq_switch_start s = starts[k];
      int             q;
      tq_switch_pic   prev;
      if (k > 0)
        tq_tb_report::check(s.release_cycle > s.prev_start, $sformatf(
                            "stage 2 started an MB at %0d with no release since its start at %0d",
                            s.cycle,
                            s.prev_start
                            ));

      // the next MB of the picture in stage 2
      if (s.mbx != 0 || s.mby != 0) begin
        bit expected = entering != null && s.stream == entering.stream &&
            s.tag == entering.tag && s.mby * entering.cfg.width_mbs + s.mbx == next_addr;
        tq_tb_report::check(expected, $sformatf(
                            "stage 2 started stream %0d tag %0d (%0d,%0d) out of order",
                            s.stream,
                            s.tag,
                            s.mbx,
                            s.mby
                            ));
        next_addr++;
        if (k > 0 && entering != null && !entering.aborted) one_release(starts[k-1], s);
        if (k > 0 && source_full(s)) mb_gaps.add(s);
        continue;
      end

      // a picture's first MB
      in_order(entering, next_addr);
      q = p;
      while (q < plan.size() && !(plan[q].stream == s.stream && plan[q].tag == s.tag)) q++;
      if (q == plan.size()) begin
        tq_tb_report::note_fail(
            $sformatf(
            "stage 2 started stream %0d tag %0d, which is not the next picture", s.stream, s.tag));
        entering = null;
        continue;
      end
      for (int j = p; j < q; j++)
      tq_tb_report::check(
          plan[j].aborted, $sformatf(
          "picture %0d (stream %0d tag %0d) never reached stage 2", j, plan[j].stream, plan[j].tag
          ));
      p         = q + 1;
      entering  = plan[q];
      next_addr = 1;
      if (q == 0) continue;

      prev = plan[q-1];
      if (prev.aborted) begin
        next_to_abort++;
        continue;
      end
      if (!source_full(s)) begin
        starved++;
        $display("switch: picture %0d of stream %0d not measured, source idle at %0d (%s)", q,
                 entering.stream, s.src_idle, describe(s));
        continue;
      end
      one_release(starts[k-1], s);
      if (prev.stream != entering.stream || entering.commit) begin
        switches.add(s);
        switches_into[entering.stream]++;
        stage1_split(s);
      end else begin
        boundaries.add(s);
      end
    end
    in_order(entering, next_addr);
    for (int j = p; j < plan.size(); j++)
    tq_tb_report::check(
        plan[j].aborted, $sformatf(
        "picture %0d (stream %0d tag %0d) never reached stage 2", j, plan[j].stream, plan[j].tag));
  endfunction

  // The generation each picture started with shows that every planned
  // commit, and no other, was taken by its picture.
  function void check_generations();
    int gen_of[$];
    tq_tb_report::check(started() == plan.size(), $sformatf(
                        "%0d picture starts for %0d planned pictures", started(), plan.size()));
    foreach (plan[i]) begin
      tq_switch_pic e = plan[i];
      int           expected;
      if (i >= started()) break;
      gen_of.push_back(env.sb.starts_gen[i]);
      expected = e.first ? 1 : (gen_of[e.prev_same] + (e.commit ? 1 : 0)) % 256;
      tq_tb_report::check(gen_of[i] == expected, $sformatf(
                          "picture %0d of stream %0d started generation %0d, expected %0d",
                          i,
                          e.stream,
                          gen_of[i],
                          expected
                          ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // switch: streams and configurations switched under backpressure
  // ---------------------------------------------------------------------------
  task switch_random();
    int pics = 260;
    int next_to_abort;
    int starved;
    int commits = 0;
    int aborts = 0;
    int same_stream = 0;
    string required[4] = '{"qp", "scaling-lists", "lambda", "coefficient-bits"};

    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("COMMIT_PCT=%d", commit_pct));
    void'($value$plusargs("ABORT_PCT=%d", abort_pct));
    void'($value$plusargs("READY_MIN=%d", ready_min));
    policy_change = $test$plusargs("SWITCH_POLICY");
    env.knobs.src_gap_pct = 0;
    env.knobs.cand_gap_pct = 0;
    env.apply_knobs();
    tq_tb_report::check(tq_switch_probe::bound, "switch monitor not bound into tq_top");

    make_plan(pics);
    foreach (plan[i]) begin
      if (plan[i].commit && !plan[i].first) commits++;
      if (plan[i].abort_after > 0) aborts++;
      if (i > 0 && plan[i].stream == plan[i-1].stream) same_stream++;
    end
    $display(
        "switch: %0d pictures planned, %0d commits after the first, %0d aborts, %0d pairs of one stream, policy change %0s",
        pics, commits, aborts, same_stream, tq_tb_report::choose(policy_change, "on", "off"));
    setup_banks();
    tq_switch_probe::starts.delete();

    fork
      watch_held(1'b0);
      watch_held(1'b1);
    join_none
    fork
      programmer();
      committer();
      feeder();
    join
    env.drain();

    check_generations();
    measure(next_to_abort, starved);
    report_figures(next_to_abort, starved);
    $display(
        "switch: %0d of %0d aborts taken, each ABORT write completed at most %0d cycles after its MB was taken",
        aborts_taken, aborts, abort_delay_worst);
    $display(
        "switch: %0d shadow words written while their stream had a picture open, %0d commits while its previous picture was open",
        writes_running, commits_open);
    $display("switch: outputs held by backpressure in %0d record and %0d pixel cycles", held[0],
             held[1]);
    $display("switch: switches into streams 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
             switches_into[0], switches_into[1], switches_into[2], switches_into[3],
             switches_into[4], switches_into[5], switches_into[6], switches_into[7]);

    // the stimulus reached every case the switch test names
    tq_tb_report::check(aborts_taken == aborts, $sformatf(
                        "%0d of %0d planned aborts taken", aborts_taken, aborts));
    tq_tb_report::check(writes_running > 0 && commits_open > 0, $sformatf(
                        "%0d shadow words and %0d commits written while their stream ran",
                        writes_running,
                        commits_open
                        ));
    tq_tb_report::check(held[0] > 0 && held[1] > 0, $sformatf(
                        "outputs held in %0d record and %0d pixel cycles", held[0], held[1]));
    foreach (switches_into[stream])
    tq_tb_report::check(switches_into[stream] > 0, $sformatf(
                        "no switch into stream %0d measured", stream));
    foreach (required[i])
    tq_tb_report::check(times(required[i]) > 0, $sformatf("no commit changed %s", required[i]));
    if (policy_change)
      tq_tb_report::check(times("policy") > 0, "no commit changed the policy");

    tq_tb_report::check(switches.count > SWITCH_TARGET, $sformatf(
                        "%0d switches measured, not over %0d", switches.count, SWITCH_TARGET));
    tq_tb_report::check(switches.worst <= BUBBLE_LIMIT, $sformatf(
                        "worst switch took %0d bubbles, limit %0d (%s)",
                        switches.worst,
                        BUBBLE_LIMIT,
                        describe(
                            switches.worst_at
                        )
                        ));
  endtask

  function int times(string field);
    return changed.exists(field) ? changed[field] : 0;
  endfunction

  function void report_figures(int next_to_abort, int starved);
    real wait_mean = (switches.count == 0) ? 0.0 : real'(wait_s1_total) / real'(switches.count);
    $display("switch: %0d switches measured, bubbles per switch mean %0.1f, worst %0d (limit %0d)",
             switches.count, switches.mean(), switches.worst, BUBBLE_LIMIT);
    $display("switch: worst switch %s", describe(switches.worst_at));
    $display(
        "switch: after the release, stage 2 waited for the new MB's slot %0.1f cycles on average, %0d at worst",
        wait_mean, wait_s1_worst);
    $display(
        "switch: the new picture's first MB began stage 1 %0.1f cycles before the release on average, %0d at the least",
        (switches.count == 0) ? 0.0 : real'(margin_total) / real'(switches.count), margin_least);
    $display("switch: %0d picture starts without a switch, bubbles mean %0.1f, worst %0d",
             boundaries.count, boundaries.mean(), boundaries.worst);
    $display("switch: %0d MB starts inside pictures, bubbles mean %0.1f, worst %0d", mb_gaps.count,
             mb_gaps.mean(), mb_gaps.worst);
    $display(
        "switch: not measured: %0d starts after an aborted picture, %0d with the source input idle",
        next_to_abort, starved);
    $display("switch: %0d shadow words written after setup", apb_writes);
    $display(
        "switch: commits changed size %0d, type %0d, policy %0d, qp %0d, chroma offsets %0d, rounding %0d, scaling lists %0d, lambda %0d, coefficient bits %0d, mode bits %0d",
        times("size"), times("type"), times("policy"), times("qp"), times("chroma-offsets"), times(
        "rounding"), times("scaling-lists"), times("lambda"), times("coefficient-bits"), times(
        "mode-bits"));
  endfunction

  // ---------------------------------------------------------------------------
  // switch_last_mb: commit and stream switch on the last MB, output stalled
  // ---------------------------------------------------------------------------
  // Headers of every packet leaving one output, with the cycle of the header.
  task watch_headers(bit is_pix);
    virtual tq_axis_rx_if #(128) vif = is_pix ? env.pix_mon.vif : env.rec_mon.vif;
    bit mid = 1'b0;
    forever begin
      @(vif.rcv_cb);
      if (vif.rcv_cb.tvalid && vif.tready) begin
        if (!mid) begin
          headers[is_pix].push_back(vif.rcv_cb.tdata);
          header_cycles[is_pix].push_back(sys.cycle);
        end
        mid = !vif.rcv_cb.tlast;
      end
    end
  endtask

  function longint header_of(bit is_pix, int stream, int tag, int mbx, int mby, output int gen);
    for (int i = 0; i < headers[is_pix].size(); i++) begin
      bit [127:0] h = headers[is_pix][i];
      if (h[1:0] == 2'd0 && h[4:2] == stream && h[8:5] == tag && h[16:9] == mbx &&
          h[24:17] == mby) begin
        gen = h[35:28];
        return header_cycles[is_pix][i];
      end
    end
    gen = -1;
    return -1;
  endfunction

  task wait_taken(tq_mb_in mb, string what);
    int guard = 0;
    while (!(env.sb.last_desc != null && env.sb.last_desc.mb == mb) && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 200000, {what, " never taken"});
  endtask

  task stall(int which, bit on);
    if (which != 1) env.rec_mon.force_stall = on;
    if (which != 0) env.pix_mon.force_stall = on;
  endtask

  task switch_last_mb();
    int stream_a = $urandom % 8;
    int stream_b = (stream_a + 1 + $urandom % 7) % 8;
    tq_bank_cfg cfg[8];
    string outputs[3] = '{"record", "pixel", "record and pixel"};
    int measured = 0;

    env.knobs.no_pressure();
    env.apply_knobs();
    tq_tb_report::check(tq_switch_probe::bound, "switch monitor not bound into tq_top");
    fork
      watch_headers(1'b0);
      watch_headers(1'b1);
    join_none

    // both streams committed once and run one picture each
    foreach (cfg[s]) begin
      if (s != stream_a && s != stream_b) continue;
      cfg[s] = new_cfg(s % 2, 4, 2, 26 + s, 1);
      setup_stream(s);
      env.fw.program_bank(2 * s + 1, cfg[s]);
      env.fw.load(s, cfg[s]);
      env.send(tq_stim::picture(s, env.next_tag(s), cfg[s], CONTENT_MIXED));
    end
    env.drain();

    // Round r stalls the output named by outputs[r]. The last round also
    // commits the old stream on its last MB, for its next picture.
    for (int r = 0; r < 3; r++) begin
      int                old_stream = (r % 2 == 0) ? stream_a : stream_b;
      int                new_stream = (r % 2 == 0) ? stream_b : stream_a;
      int                gen_old = env.sb.st[old_stream].gen;
      int                gen_new = env.sb.st[new_stream].gen;
      int                writes;
      tq_bank_cfg        next_new = mutate(cfg[new_stream], 1'b0);
      tq_bank_cfg        next_old;
      tq_picture         pic_a;
      tq_picture         pic_b;
      tq_mb_in           last;
      bit         [31:0] value;
      longint            b_start;
      longint            last_rec;
      longint            last_pix;
      int                gen_seen;
      int                starts_before = tq_switch_probe::starts.size();

      next_new.width_mbs  = 4;
      next_new.height_mbs = 1 + r % 2;
      write_shadow(new_stream, next_new, writes);
      if (r == 2) begin
        next_old = mutate(cfg[old_stream], 1'b0);
        next_old.width_mbs = 4;
        write_shadow(old_stream, next_old, writes);
      end

      // the two pictures back to back, so that the source stays valid
      pic_a =
          tq_stim::picture(old_stream, env.next_tag(old_stream), cfg[old_stream], CONTENT_MIXED);
      pic_b = tq_stim::picture(new_stream, env.next_tag(new_stream), next_new, CONTENT_MIXED);
      if (cfg[old_stream].pic_type == 1) tq_stim::add_cands(pic_a, -1);
      if (next_new.pic_type == 1) tq_stim::add_cands(pic_b, -1);
      last = pic_a.mbs[pic_a.mbs.size()-1];
      env.send(pic_a);
      env.send(pic_b);

      // The commits land while the last MB of A is in stage 1 and the
      // output is held, so picture B cannot start before them.
      wait_taken(last, "last MB of picture A");
      stall(r, 1'b1);
      env.fw.commit(new_stream);
      if (r == 2) env.fw.commit(old_stream);
      env.fw.status(new_stream, value);
      tq_tb_report::check(value[2] && value[15:8] == gen_new[7:0], $sformatf(
                          "round %0d: S_STATUS 0x%08h of stream %0d after the commit on the last MB",
                          r,
                          value,
                          new_stream
                          ));
      env.cycles(1500);
      stall(r, 1'b0);

      // picture B starts with the last MB of A still inside, then the output
      // is held again for a long time
      wait_taken(pic_b.mbs[0], "first MB of picture B");
      b_start = sys.cycle;
      stall(r, 1'b1);
      env.cycles(3000);
      stall(r, 1'b0);
      env.drain();

      // last MB of A: old generation; picture B: the new one
      last_rec = header_of(1'b0, old_stream, pic_a.tag, last.mbx, last.mby, gen_seen);
      tq_tb_report::check(gen_seen == gen_old, $sformatf(
                          "round %0d: record of the last MB of A has generation %0d, expected %0d",
                          r,
                          gen_seen,
                          gen_old
                          ));
      last_pix = header_of(1'b1, old_stream, pic_a.tag, last.mbx, last.mby, gen_seen);
      tq_tb_report::check(gen_seen == gen_old, $sformatf(
                          "round %0d: pixel packet of the last MB of A has generation %0d, expected %0d",
                          r,
                          gen_seen,
                          gen_old
                          ));
      tq_tb_report::check(last_rec > b_start && last_pix > b_start, $sformatf(
                          "round %0d: picture B started at %0d, after the last MB of A left (record %0d, pixel %0d)",
                          r,
                          b_start,
                          last_rec,
                          last_pix
                          ));
      foreach (pic_b.mbs[i]) begin
        int gen_rec;
        int gen_pix;
        void'(header_of(1'b0, new_stream, pic_b.tag, pic_b.mbs[i].mbx, pic_b.mbs[i].mby, gen_rec));
        void'(header_of(1'b1, new_stream, pic_b.tag, pic_b.mbs[i].mbx, pic_b.mbs[i].mby, gen_pix));
        tq_tb_report::check(gen_rec == (gen_new + 1) % 256 && gen_pix == (gen_new + 1) % 256,
                            $sformatf(
                            "round %0d: MB (%0d,%0d) of B has generations %0d and %0d, expected %0d",
                            r,
                            pic_b.mbs[i].mbx,
                            pic_b.mbs[i].mby,
                            gen_rec,
                            gen_pix,
                            gen_new + 1
                            ));
      end

      // bubbles of the switch from the last MB of A to the first of B
      for (int k = starts_before; k < tq_switch_probe::starts.size(); k++) begin
        tq_switch_start s = tq_switch_probe::starts[k];
        int             gap = int'(s.cycle - s.release_cycle - 1);
        if (!(s.stream == new_stream && s.tag == pic_b.tag && s.mbx == 0 && s.mby == 0)) continue;
        measured++;
        if (k > 0) one_release(tq_switch_probe::starts[k-1], s);
        $display("switch_last_mb: round %0d, %0s output stalled: %0d bubbles (%s)", r, outputs[r],
                 gap, describe(s));
        tq_tb_report::check(source_full(s), $sformatf(
                            "round %0d: source input idle before the switch", r));
        tq_tb_report::check(
            gap <= BUBBLE_LIMIT, $sformatf(
            "round %0d: switch on the last MB took %0d bubbles, limit %0d", r, gap, BUBBLE_LIMIT));
      end
      cfg[new_stream] = next_new;

      // the old stream takes its commit with its next picture
      if (r == 2) begin
        tq_picture pic_c = tq_stim::picture(
            old_stream, env.next_tag(old_stream), next_old, CONTENT_MIXED
        );
        if (next_old.pic_type == 1) tq_stim::add_cands(pic_c, -1);
        env.send(pic_c);
        env.drain();
        void'(header_of(1'b0, old_stream, pic_c.tag, 0, 0, gen_seen));
        tq_tb_report::check(gen_seen == (gen_old + 1) % 256, $sformatf(
                            "next picture of stream %0d has generation %0d, expected %0d",
                            old_stream,
                            gen_seen,
                            gen_old + 1
                            ));
        cfg[old_stream] = next_old;
      end
    end
    tq_tb_report::check(measured == 3, $sformatf("%0d of 3 switches measured", measured));
  endtask
endclass
