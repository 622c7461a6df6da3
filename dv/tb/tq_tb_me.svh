// =============================================================================
// tq_tb_me.svh : frame store, motion estimator and P-picture clip tests
// =============================================================================

// -----------------------------------------------------------------------------
// Reconstructed picture
// -----------------------------------------------------------------------------
class tq_frame;
  int           stream;
  int           tag;
  int           width_mbs;
  int           height_mbs;
  int           received;
  bit           seen       [];
  byte unsigned y          [];
  byte unsigned cb         [];
  byte unsigned cr         [];

  function new(int stream, int tag, int width_mbs, int height_mbs);
    this.stream     = stream;
    this.tag        = tag;
    this.width_mbs  = width_mbs;
    this.height_mbs = height_mbs;
    seen            = new[width_mbs * height_mbs];
    y               = new[256 * width_mbs * height_mbs];
    cb              = new[64 * width_mbs * height_mbs];
    cr              = new[64 * width_mbs * height_mbs];
  endfunction

  function bit complete();
    return received == width_mbs * height_mbs;
  endfunction

  static function int clamp(int value, int high);
    if (value < 0) return 0;
    if (value > high) return high;
    return value;
  endfunction

  // Coordinates outside the picture take the nearest edge sample, as the
  // standard does for every reference sample.
  function int luma(int x, int y_pos);
    int w = 16 * width_mbs;
    return y[clamp(y_pos, 16*height_mbs-1)*w+clamp(x, w-1)];
  endfunction

  function int chroma(int comp, int x, int y_pos);
    int w = 8 * width_mbs;
    int index = clamp(y_pos, 8 * height_mbs - 1) * w + clamp(x, w - 1);
    return (comp == 0) ? cb[index] : cr[index];
  endfunction
endclass

// -----------------------------------------------------------------------------
// Frame store fed by the pixel output
// -----------------------------------------------------------------------------
class tq_frame_store;
  virtual tq_axis_rx_if #(128)         vif;
  virtual tq_sys_if                    sys;
  int                                  geo_tag   [8];
  int                                  geo_width [8];
  int                                  geo_height[8];
  tq_frame                             building  [8];
  tq_frame                             last      [8];
  bit                          [127:0] partial   [$];
  longint                              packets;
  longint                              markers;
  longint                              pictures;

  function new(virtual tq_axis_rx_if #(128) vif, virtual tq_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    foreach (geo_tag[s]) geo_tag[s] = -1;
  endfunction

  // Firmware tells the store the size of each picture it will receive.
  function void expect_picture(int stream, int tag, int width_mbs, int height_mbs);
    geo_tag[stream]    = tag;
    geo_width[stream]  = width_mbs;
    geo_height[stream] = height_mbs;
  endfunction

  // Passive tap on the pixel output. TREADY is read directly because its
  // driver changes it one time unit after the edge.
  task run();
    forever begin
      @(vif.rcv_cb);
      if (!sys.rst_n) begin
        partial.delete();
      end else if (vif.rcv_cb.tvalid && vif.tready) begin
        partial.push_back(vif.rcv_cb.tdata);
        if (vif.rcv_cb.tlast) begin
          take(partial);
          partial.delete();
        end
      end
    end
  endtask

  function void take(bit [127:0] beats[$]);
    bit      [127:0] h = beats[0];
    int              stream = h[4:2];
    int              tag = h[8:5];
    int              mbx = h[16:9];
    int              mby = h[24:17];
    tq_frame         f;
    int              index;
    string           what;

    // abort marker
    if (h[1:0] == 2'd1) begin
      markers++;
      if (building[stream] != null && building[stream].tag == tag) building[stream] = null;
      return;
    end

    packets++;
    what = $sformatf("frame store: stream %0d tag %0d mb (%0d,%0d)", stream, tag, mbx, mby);
    if (beats.size() != 25) begin
      tq_tb_report::note_fail($sformatf("%s: packet of %0d beats", what, beats.size()));
      return;
    end

    // picture start
    f = building[stream];
    if (f == null || f.tag != tag) begin
      if (geo_tag[stream] != tag) begin
        tq_tb_report::note_fail({what, ": no picture of this tag expected"});
        return;
      end
      f = new(stream, tag, geo_width[stream], geo_height[stream]);
      building[stream] = f;
    end
    if (mbx >= f.width_mbs || mby >= f.height_mbs) begin
      tq_tb_report::note_fail({what, ": outside the picture"});
      return;
    end
    index = mby * f.width_mbs + mbx;
    tq_tb_report::check(!f.seen[index], {what, ": received twice"});
    if (!f.seen[index]) f.received++;
    f.seen[index] = 1'b1;

    // luma rows, then chroma row pairs
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++) f.y[(16*mby+r)*16*f.width_mbs+16*mbx+c] = beats[1+r][8*c+:8];
    for (int pair = 0; pair < 4; pair++)
    for (int half = 0; half < 2; half++)
    for (int c = 0; c < 8; c++) begin
      int row = 2 * pair + half;
      int at = (8 * mby + row) * 8 * f.width_mbs + 8 * mbx + c;
      f.cb[at] = beats[17+pair][64*half+8*c+:8];
      f.cr[at] = beats[21+pair][64*half+8*c+:8];
    end

    if (f.complete()) begin
      last[stream]     = f;
      building[stream] = null;
      pictures++;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Motion estimator
// -----------------------------------------------------------------------------
typedef enum int {
  ME_FOUR,   // one candidate of each shape, in shape order
  ME_RANDOM  // random count, order and duplicates
} tq_me_mode_e;

class tq_motion_estimator;
  int                 range                 = 8;
  int                 zero_pct              = 5;
  int                 fewer_pct             = 20;
  int                 duplicate_pct         = 15;

  // statistics
  int                 mbs;
  int                 candidates;
  int                 zero_groups;
  int                 fewer_groups;
  int                 duplicates;
  int                 nonzero_mvs;
  int                 shape_count  [ 4];

  // search window and SAD of every 4x4 block at every displacement
  local int           span;
  local byte unsigned window       [];
  local int           sad4         [16] [];

  function void from_plusargs();
    void'($value$plusargs("ME_RANGE=%d", range));
    void'($value$plusargs("ME_ZERO=%d", zero_pct));
    void'($value$plusargs("ME_FEWER=%d", fewer_pct));
    void'($value$plusargs("ME_DUP=%d", duplicate_pct));
  endfunction

  static function int parts_of(int shape);
    return (shape == 0) ? 1 : (shape == 3) ? 4 : 2;
  endfunction

  // Partition rectangle in pixels
  static function void part_rect(int shape, int part, output int x, output int y, output int w,
                                 output int h);
    case (shape)
      0: begin
        x = 0;
        y = 0;
        w = 16;
        h = 16;
      end
      1: begin
        x = 0;
        y = 8 * part;
        w = 16;
        h = 8;
      end
      2: begin
        x = 8 * part;
        y = 0;
        w = 8;
        h = 16;
      end
      default: begin
        x = 8 * (part % 2);
        y = 8 * (part / 2);
        w = 8;
        h = 8;
      end
    endcase
  endfunction

  local function void load_window(tq_mb_in mb, tq_frame ref_pic);
    int positions = (2 * range + 1) * (2 * range + 1);
    span   = 16 + 2 * range;
    window = new[span * span];
    for (int r = 0; r < span; r++)
    for (int c = 0; c < span; c++)
    window[r*span+c] = 8'(ref_pic.luma(16 * mb.mbx - range + c, 16 * mb.mby - range + r));

    for (int b = 0; b < 16; b++) begin
      int bx = 4 * (b % 4);
      int by = 4 * (b / 4);
      sad4[b] = new[positions];
      for (int dy = -range; dy <= range; dy++)
      for (int dx = -range; dx <= range; dx++) begin
        int sad = 0;
        for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++) begin
          int s = mb.y[16*(by+r)+bx+c];
          int p = window[(by+r+dy+range)*span+bx+c+dx+range];
          sad += (s > p) ? s - p : p - s;
        end
        sad4[b][(dy+range)*(2*range+1)+dx+range] = sad;
      end
    end
  endfunction

  // Least SAD over the window. A tie goes to the shorter vector, then to the
  // first in raster order of the window.
  local function void search(int shape, int part, output int best_dx, output int best_dy);
    int px, py, pw, ph;
    int best = -1;
    int best_len = 0;
    part_rect(shape, part, px, py, pw, ph);
    best_dx = 0;
    best_dy = 0;
    for (int dy = -range; dy <= range; dy++)
    for (int dx = -range; dx <= range; dx++) begin
      int pos = (dy + range) * (2 * range + 1) + dx + range;
      int sad = 0;
      int len = ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
      for (int b = 0; b < 16; b++) begin
        int bx = 4 * (b % 4);
        int by = 4 * (b / 4);
        if (bx >= px && bx < px + pw && by >= py && by < py + ph) sad += sad4[b][pos];
      end
      if (best < 0 || sad < best || (sad == best && len < best_len)) begin
        best     = sad;
        best_len = len;
        best_dx  = dx;
        best_dy  = dy;
      end
    end
  endfunction

  // Candidate slot k with the given shape, searched partition by partition.
  // Luma is fetched at the integer vector. Chroma uses the eighth-pel
  // bilinear interpolation of the standard with the same vector, which lands
  // on whole or half chroma samples.
  local function void build(tq_mb_in mb, tq_frame ref_pic, int k, int shape);
    mb.shape[k] = shape;
    for (int p = 0; p < 4; p++) begin
      mb.mvx[k][p] = 0;
      mb.mvy[k][p] = 0;
    end
    for (int p = 0; p < parts_of(shape); p++) begin
      int px, py, pw, ph;
      int dx, dy;
      int mvx, mvy;
      search(shape, p, dx, dy);
      mvx = 4 * dx;
      mvy = 4 * dy;
      mb.mvx[k][p] = mvx;
      mb.mvy[k][p] = mvy;
      if (mvx != 0 || mvy != 0) nonzero_mvs++;
      part_rect(shape, p, px, py, pw, ph);

      // luma
      for (int r = py; r < py + ph; r++)
      for (int c = px; c < px + pw; c++) mb.py[k][16*r+c] = window[(r+dy+range)*span+c+dx+range];
      check_partition(mb, ref_pic, k, px, py, pw, ph);

      // chroma
      for (int comp = 0; comp < 2; comp++)
      for (int r = py / 2; r < (py + ph) / 2; r++)
      for (int c = px / 2; c < (px + pw) / 2; c++) begin
        int x_int = 8 * mb.mbx + c + (mvx >>> 3);
        int y_int = 8 * mb.mby + r + (mvy >>> 3);
        int x_frac = mvx & 7;
        int y_frac = mvy & 7;
        int a = ref_pic.chroma(comp, x_int, y_int);
        int b = ref_pic.chroma(comp, x_int + 1, y_int);
        int c_s = ref_pic.chroma(comp, x_int, y_int + 1);
        int d = ref_pic.chroma(comp, x_int + 1, y_int + 1);
        int value = ((8 - x_frac) * (8 - y_frac) * a + x_frac * (8 - y_frac) * b +
                     (8 - x_frac) * y_frac * c_s + x_frac * y_frac * d + 32) >> 6;
        if (comp == 0) mb.pcb[k][8*r+c] = 8'(value);
        else mb.pcr[k][8*r+c] = 8'(value);
      end
    end
  endfunction

  // The vector found must do no worse than the zero vector, with both SADs
  // taken straight from the reference picture.
  local function void check_partition(tq_mb_in mb, tq_frame ref_pic, int k, int px, int py, int pw,
                                      int ph);
    int found = 0;
    int zero = 0;
    for (int r = py; r < py + ph; r++)
    for (int c = px; c < px + pw; c++) begin
      int s = mb.y[16*r+c];
      int p = mb.py[k][16*r+c];
      int z = ref_pic.luma(16 * mb.mbx + c, 16 * mb.mby + r);
      found += (s > p) ? s - p : p - s;
      zero += (s > z) ? s - z : z - s;
    end
    tq_tb_report::check(found <= zero, $sformatf(
                        "motion search at mb (%0d,%0d): SAD %0d above the zero vector's %0d",
                        mb.mbx,
                        mb.mby,
                        found,
                        zero
                        ));
  endfunction

  local function void copy_candidate(tq_mb_in mb, int from, int to);
    mb.shape[to] = mb.shape[from];
    for (int p = 0; p < 4; p++) begin
      mb.mvx[to][p] = mb.mvx[from][p];
      mb.mvy[to][p] = mb.mvy[from][p];
    end
    mb.py[to]  = mb.py[from];
    mb.pcb[to] = mb.pcb[from];
    mb.pcr[to] = mb.pcr[from];
  endfunction

  // Fills the candidate group of one MB against the reference picture.
  function void estimate(tq_mb_in mb, tq_frame ref_pic, tq_me_mode_e mode);
    int shapes[4] = '{0, 1, 2, 3};
    int count = 4;

    mbs++;
    for (int k = 0; k < 4; k++) begin
      mb.shape[k] = 0;
      for (int p = 0; p < 4; p++) begin
        mb.mvx[k][p] = 0;
        mb.mvy[k][p] = 0;
      end
    end

    if (mode == ME_RANDOM) begin
      int roll = $urandom % 100;
      if (roll < zero_pct) count = 0;
      else if (roll < zero_pct + fewer_pct) count = 1 + $urandom % 3;
      for (int i = 3; i > 0; i--) begin
        int j = $urandom % (i + 1);
        int t = shapes[i];
        shapes[i] = shapes[j];
        shapes[j] = t;
      end
    end
    mb.ncand = count;
    if (count == 0) begin
      zero_groups++;
      return;
    end
    if (count < 4) fewer_groups++;

    load_window(mb, ref_pic);
    for (int k = 0; k < count; k++) begin
      build(mb, ref_pic, k, shapes[k]);
      shape_count[shapes[k]]++;
    end
    candidates += count;

    // A copy of an earlier candidate ties with it at every cost.
    if (mode == ME_RANDOM && count >= 2 && ($urandom % 100) < duplicate_pct) begin
      int to = 1 + $urandom % (count - 1);
      int from = $urandom % to;
      shape_count[mb.shape[to]]--;
      copy_candidate(mb, from, to);
      shape_count[mb.shape[to]]++;
      duplicates++;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// P-picture clip tests
// -----------------------------------------------------------------------------
class tq_me_tests extends tq_tests;
  tq_frame_store      store;
  tq_motion_estimator me;

  function new(tq_env env);
    super.new(env);
    store = new(env.pix_mon.vif, env.sys);
    me    = new();
    me.from_plusargs();
  endfunction

  static task launch(tq_env env, string name);
    tq_me_tests t = new(env);
    fork
      t.store.run();
    join_none
    case (name)
      "clip_p": t.clip_p();
      default:  t.perf_p();
    endcase
  endtask

  function bit load_clip(tq_clip clip, output int w, output int h);
    string dir = "";
    string name = "";
    string path;
    w = 64;
    h = 48;
    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("CLIP=%s", name));
    void'($value$plusargs("W=%d", w));
    void'($value$plusargs("H=%d", h));
    path = (dir == "" || name.substr(0, 0) == "/") ? name : {dir, "/", name};
    if (name == "" || !clip.load(path, w, h)) begin
      tq_tb_report::note_fail($sformatf("clip '%s' could not be read", path));
      return 1'b0;
    end
    $display("clip %s: %0dx%0d, %0d frames", path, w, h, clip.frames);
    return 1'b1;
  endfunction

  // Motion search against the last reconstruction of stream 0, which must be
  // the picture sent just before.
  function bit search_picture(tq_picture pic, int ref_tag, tq_me_mode_e mode);
    tq_frame ref_pic = store.last[0];
    if (ref_pic == null || ref_pic.tag != ref_tag) begin
      tq_tb_report::note_fail($sformatf(
                              "frame store holds no complete reconstruction of tag %0d", ref_tag));
      return 1'b0;
    end
    foreach (pic.mbs[i]) me.estimate(pic.mbs[i], ref_pic, mode);
    return 1'b1;
  endfunction

  // Sends one picture and waits until its last pixel packet has left, so that
  // the next picture can search its reconstruction.
  task send_and_drain(tq_bank_cfg cfg, tq_picture pic);
    store.expect_picture(0, pic.tag, cfg.width_mbs, cfg.height_mbs);
    picture(0, cfg, pic);
    env.drain();
    if (store.last[0] == null || store.last[0].tag != pic.tag) begin
      tq_tb_report::note_fail(
          $sformatf("frame store: picture of tag %0d not complete after the drain", pic.tag));
      return;
    end
    fidelity(cfg, pic, store.last[0]);
  endtask

  // Mean absolute difference between source and reconstruction per component
  function void fidelity(tq_bank_cfg cfg, tq_picture pic, tq_frame f);
    longint sum                       [3] = '{0, 0, 0};
    bit     qp_zero = cfg.pic_qp == 0;
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      if (mb.qp_delta > 0) qp_zero = 1'b0;
      for (int r = 0; r < 16; r++)
      for (int c = 0; c < 16; c++) begin
        int s = mb.y[16*r+c];
        int p = f.luma(16 * mb.mbx + c, 16 * mb.mby + r);
        sum[0] += (s > p) ? s - p : p - s;
      end
      for (int comp = 0; comp < 2; comp++)
      for (int r = 0; r < 8; r++)
      for (int c = 0; c < 8; c++) begin
        int s = (comp == 0) ? mb.cb[8*r+c] : mb.cr[8*r+c];
        int p = f.chroma(comp, 8 * mb.mbx + c, 8 * mb.mby + r);
        sum[1+comp] += (s > p) ? s - p : p - s;
      end
    end
    $display("tag %0d, %s picture, QP %0d: mean absolute error Y %0.2f, Cb %0.2f, Cr %0.2f",
             pic.tag, tq_tb_report::choose(cfg.pic_type != 0, "P", "I"), cfg.pic_qp,
             real'(sum[0]) / (256.0 * pic.mbs.size()), real'(sum[1]) / (64.0 * pic.mbs.size()),
             real'(sum[2]) / (64.0 * pic.mbs.size()));

    // At QP 0 the reconstruction is within a level of the source, so a larger
    // error means the store placed the pixels wrongly.
    if (qp_zero)
      tq_tb_report::check(
          sum[0] <= 256 * pic.mbs.size() && sum[1] <= 64 * pic.mbs.size() &&
          sum[2] <= 64 * pic.mbs.size(),
          $sformatf(
          "frame store: tag %0d at QP 0 differs from its source by more than one level on average",
          pic.tag
          ));
  endfunction

  function void summary(string test);
    $display(
        "%s: motion estimator %0d MBs, %0d candidates, %0d groups empty, %0d short, %0d duplicates, %0d nonzero MVs",
        test, me.mbs, me.candidates, me.zero_groups, me.fewer_groups, me.duplicates,
        me.nonzero_mvs);
    $display("%s: candidate shapes 16x16 %0d, 16x8 %0d, 8x16 %0d, 8x8 %0d", test,
             me.shape_count[0], me.shape_count[1], me.shape_count[2], me.shape_count[3]);
    $display("%s: frame store %0d pictures, %0d packets, %0d abort markers", test, store.pictures,
             store.packets, store.markers);
  endfunction

  // ---------------------------------------------------------------------------
  // clip_p: an I picture, then P pictures searched in the reconstruction
  // ---------------------------------------------------------------------------
  task clip_p();
    tq_clip clip = new();
    int     w;
    int     h;
    int     pics;
    int     qps           [$];
    int     qp_arg;
    int     ref_tag = -1;
    int     slice_pct = 0;
    int     qp_spread = 0;
    longint sent = 0;

    if (!load_clip(clip, w, h)) return;
    pics = clip.frames + 1;
    void'($value$plusargs("PICS=%d", pics));
    qps = '{26, 34, 20, 42};
    if ($value$plusargs("QP=%d", qp_arg)) qps = '{qp_arg};
    void'($value$plusargs("SLICES=%d", slice_pct));
    void'($value$plusargs("QP_SPREAD=%d", qp_spread));
    setup_stream(0);

    for (int n = 0; n < pics; n++) begin
      int         ptype = (n == 0) ? 0 : 1;
      tq_bank_cfg cfg = new_cfg(n % 2, w / 16, h / 16, qps[n%qps.size()], ptype);
      tq_picture  pic = clip.picture(n % clip.frames, 0, env.next_tag(0), cfg);
      tq_stim::randomize_slices(pic, slice_pct);
      tq_stim::randomize_qp(pic, qp_spread);
      if (ptype == 1 && !search_picture(pic, ref_tag, ME_RANDOM)) return;
      send_and_drain(cfg, pic);
      sent += pic.mbs.size();
      ref_tag = pic.tag;
    end

    summary("clip_p");
    tq_tb_report::check(store.packets == sent, $sformatf(
                        "frame store received %0d pixel packets, %0d MBs sent", store.packets, sent
                        ));
    tq_tb_report::check(env.sb.recs_checked == sent && env.sb.pix_checked == sent, $sformatf(
                        "%0d records and %0d pixel packets compared, %0d MBs sent",
                        env.sb.recs_checked,
                        env.sb.pix_checked,
                        sent
                        ));
    tq_tb_report::check(me.candidates > 0, "motion estimator produced no candidate");
  endtask

  // ---------------------------------------------------------------------------
  // perf_p: record interval of P pictures with four candidates on every MB
  // ---------------------------------------------------------------------------
  task perf_p();
    tq_clip clip = new();
    int     w;
    int     h;
    int     pics = 3;
    int     skip = 3;
    int     ref_tag = -1;
    longint cycles = 0;
    longint intervals = 0;
    longint per_mb;

    env.knobs.no_pressure();
    env.apply_knobs();
    if (!load_clip(clip, w, h)) return;
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("SKIP=%d", skip));
    setup_stream(0);

    for (int n = 0; n < pics; n++) begin
      int         ptype = (n == 0) ? 0 : 1;
      tq_bank_cfg cfg = new_cfg(1, w / 16, h / 16, 28, ptype);
      tq_picture  pic = clip.picture(n % clip.frames, 0, env.next_tag(0), cfg);
      int         first;
      int         last;
      if (ptype == 1 && !search_picture(pic, ref_tag, ME_FOUR)) return;
      first = env.rec_mon.headers.size() + skip;
      send_and_drain(cfg, pic);
      last = env.rec_mon.headers.size() - 1;
      ref_tag = pic.tag;

      // steady state inside the picture
      if (ptype == 1 && last > first) begin
        cycles += env.rec_mon.headers[last] - env.rec_mon.headers[first];
        intervals += last - first;
      end
    end

    summary("perf_p");
    tq_tb_report::check(me.candidates == 4 * me.mbs, $sformatf(
                        "%0d candidates for %0d MBs", me.candidates, me.mbs));
    if (intervals == 0) begin
      tq_tb_report::note_fail("too few records to measure");
      return;
    end
    per_mb = cycles / intervals;
    $display("cycles per MB: %0d (full policy, P, four candidates)", per_mb);
    tq_tb_report::check(per_mb <= 1050, $sformatf("%0d cycles per MB exceeds 1050", per_mb));
  endtask
endclass
