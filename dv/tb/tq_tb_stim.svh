// =============================================================================
// tq_tb_stim.svh : pictures, macroblock content and clip reading
// =============================================================================

// -----------------------------------------------------------------------------
// Checks and the final summary
// -----------------------------------------------------------------------------
class tq_tb_report;
  static int passed;
  static int failed;
  static int shown;
  static int show_limit = 20;

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (shown < show_limit) $display("ERROR: %s", what);
      else if (shown == show_limit) $display("ERROR: further failures not shown");
      shown++;
    end
  endfunction

  static function void note_fail(string what);
    check(1'b0, what);
  endfunction

  // Picks between two strings without the padding some simulators give a
  // conditional operator on string literals.
  static function string choose(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random knobs of the drivers and monitors
// -----------------------------------------------------------------------------
class tq_tb_knobs;
  int src_gap_pct     = 10;     // chance of an idle cycle before a source beat
  int cand_gap_pct    = 10;
  int rec_ready_pct   = 80;     // chance of TREADY in a cycle
  int pix_ready_pct   = 80;
  int stall_permille  = 2;      // chance per cycle that a long stall starts
  int stall_max       = 1500;   // longest stall in cycles
  int watchdog_cycles = 40000;

  function void from_plusargs();
    void'($value$plusargs("SRC_GAP=%d", src_gap_pct));
    void'($value$plusargs("CAND_GAP=%d", cand_gap_pct));
    void'($value$plusargs("REC_READY=%d", rec_ready_pct));
    void'($value$plusargs("PIX_READY=%d", pix_ready_pct));
    void'($value$plusargs("STALL=%d", stall_permille));
    void'($value$plusargs("STALL_MAX=%d", stall_max));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
  endfunction

  function void no_pressure();
    src_gap_pct    = 0;
    cand_gap_pct   = 0;
    rec_ready_pct  = 100;
    pix_ready_pct  = 100;
    stall_permille = 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Picture parameters
// -----------------------------------------------------------------------------
class tq_pic_params;
  rand int width_mbs;
  rand int height_mbs;
  rand int pic_qp;
  rand int cb_offset;
  rand int cr_offset;
  rand int variant;

  constraint c_size {
    width_mbs inside {[4 : 8]};
    height_mbs inside {[1 : 3]};
  }
  constraint c_qp {
    pic_qp inside {[0 : 51]};
    cb_offset inside {[-12 : 12]};
    cr_offset inside {[-12 : 12]};
  }
  constraint c_variant {variant inside {[0 : 3]};}
endclass

// -----------------------------------------------------------------------------
// One picture of one stream
// -----------------------------------------------------------------------------
class tq_picture;
  int         stream;
  int         tag;
  tq_bank_cfg cfg;
  tq_mb_in    mbs[$];
endclass

// -----------------------------------------------------------------------------
// Content generators
// -----------------------------------------------------------------------------
typedef enum int {
  CONTENT_RANDOM,
  CONTENT_GRADIENT,
  CONTENT_FLAT,
  CONTENT_EXTREME,
  CONTENT_MIXED
} tq_content_e;

class tq_stim;

  static function int clip255(int value);
    if (value < 0) return 0;
    if (value > 255) return 255;
    return value;
  endfunction

  static function int urange(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // random pixels, optionally narrowed around a centre
  static function void fill_random(tq_mb_in mb);
    int centre = urange(0, 255);
    int spread = urange(1, 128);
    for (int i = 0; i < 256; i++) mb.y[i] = 8'(clip255(centre + urange(-spread, spread)));
    for (int i = 0; i < 64; i++) begin
      mb.cb[i] = 8'(clip255(centre + urange(-spread, spread)));
      mb.cr[i] = 8'(urange(0, 255));
    end
  endfunction

  // smooth plane with small noise
  static function void fill_gradient(tq_mb_in mb);
    int base = urange(32, 224);
    int gx = urange(-6, 6);
    int gy = urange(-6, 6);
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++)
    mb.y[16*r+c] = 8'(clip255(base + gx * (c - 8) + gy * (r - 8) + urange(-1, 1)));
    for (int r = 0; r < 8; r++)
    for (int c = 0; c < 8; c++) begin
      mb.cb[8*r+c] = 8'(clip255(128 + gx * (c - 4) + urange(-1, 1)));
      mb.cr[8*r+c] = 8'(clip255(128 + gy * (r - 4) + urange(-1, 1)));
    end
  endfunction

  static function void fill_flat(tq_mb_in mb);
    byte unsigned level = 8'(urange(0, 255));
    byte unsigned level_c = 8'(urange(0, 255));
    for (int i = 0; i < 256; i++) mb.y[i] = level;
    for (int i = 0; i < 64; i++) begin
      mb.cb[i] = level_c;
      mb.cr[i] = 8'(255 - level_c);
    end
  endfunction

  // Steep ramps and 0/255 edges, so that plane predictions leave 0..255.
  static function void fill_extreme(tq_mb_in mb, int mbx, int mby);
    int kind = urange(0, 3);
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++) begin
      int value;
      case (kind)
        0: value = ((mbx + mby) % 2 == 0) ? 17 * c : 255 - 17 * c;
        1: value = ((mbx + mby) % 2 == 0) ? 17 * r : 255 - 17 * r;
        2: value = (c + r < 16) ? 0 : 255;
        default: value = 8 * (c + r) + ((mbx % 2 == 0) ? 0 : -128);
      endcase
      mb.y[16*r+c] = 8'(clip255(value));
    end
    for (int r = 0; r < 8; r++)
    for (int c = 0; c < 8; c++) begin
      mb.cb[8*r+c] = 8'(clip255(((mbx % 2) == 0) ? 36 * c - 20 : 255 - 36 * r));
      mb.cr[8*r+c] = 8'(((r + c) < 8) ? 255 : 0);
    end
  endfunction

  // Picture-wide plane that saturates, so that neighbors predict the clipped
  // ramp through plane mode.
  static function void fill_ramp(tq_mb_in mb, int gx, int gy, int offset);
    for (int r = 0; r < 16; r++)
    for (int c = 0; c < 16; c++)
    mb.y[16*r+c] = 8'(clip255(offset + gx * (16 * mb.mbx + c) + gy * (16 * mb.mby + r)));
    for (int r = 0; r < 8; r++)
    for (int c = 0; c < 8; c++) begin
      mb.cb[8*r+c] = 8'(clip255(offset + 2 * gx * (8 * mb.mbx + c) + 2 * gy * (8 * mb.mby + r)));
      mb.cr[8*r+c] =
          8'(clip255(255 - offset - 2 * gx * (8 * mb.mbx + c) - 2 * gy * (8 * mb.mby + r)));
    end
  endfunction

  static function void fill(tq_mb_in mb, tq_content_e content);
    tq_content_e pick = content;
    if (content == CONTENT_MIXED) begin
      case (urange(
          0, 3
      ))
        0: pick = CONTENT_RANDOM;
        1: pick = CONTENT_GRADIENT;
        2: pick = CONTENT_FLAT;
        default: pick = CONTENT_EXTREME;
      endcase
    end
    case (pick)
      CONTENT_RANDOM:   fill_random(mb);
      CONTENT_GRADIENT: fill_gradient(mb);
      CONTENT_FLAT:     fill_flat(mb);
      default:          fill_extreme(mb, mb.mbx, mb.mby);
    endcase
  endfunction

  // Inter candidates: source plus noise, small MVs, unused partitions zero.
  static function void make_cands(tq_mb_in mb, int count);
    mb.ncand = count;
    for (int k = 0; k < 4; k++) begin
      int parts;
      mb.shape[k] = 0;
      for (int p = 0; p < 4; p++) begin
        mb.mvx[k][p] = 0;
        mb.mvy[k][p] = 0;
      end
      if (k >= count) continue;
      mb.shape[k] = urange(0, 3);
      parts = (mb.shape[k] == 0) ? 1 : (mb.shape[k] == 3) ? 4 : 2;
      for (int p = 0; p < parts; p++) begin
        mb.mvx[k][p] = urange(-64, 64);
        mb.mvy[k][p] = urange(-64, 64);
      end
      for (int i = 0; i < 256; i++) mb.py[k][i] = 8'(clip255(int'(mb.y[i]) + urange(-8, 8)));
      for (int i = 0; i < 64; i++) begin
        mb.pcb[k][i] = 8'(clip255(int'(mb.cb[i]) + urange(-4, 4)));
        mb.pcr[k][i] = 8'(clip255(int'(mb.cr[i]) + urange(-4, 4)));
      end
    end
  endfunction

  static function tq_mb_in new_mb(int stream, int tag, int mbx, int mby);
    tq_mb_in mb = new();
    mb.stream      = stream;
    mb.tag         = tag;
    mb.mbx         = mbx;
    mb.mby         = mby;
    mb.slice_start = (mbx == 0 && mby == 0) ? 1 : 0;
    mb.qp_delta    = 0;
    mb.ncand       = 0;
    for (int k = 0; k < 4; k++) mb.shape[k] = 0;
    return mb;
  endfunction

  // Builds a picture in raster order. Slice starts and QP deltas are left to
  // the caller.
  static function tq_picture picture(int stream, int tag, tq_bank_cfg cfg, tq_content_e content);
    tq_picture pic = new();
    pic.stream = stream;
    pic.tag    = tag;
    pic.cfg    = cfg;
    for (int mby = 0; mby < cfg.height_mbs; mby++)
    for (int mbx = 0; mbx < cfg.width_mbs; mbx++) begin
      tq_mb_in mb = new_mb(stream, tag, mbx, mby);
      fill(mb, content);
      pic.mbs.push_back(mb);
    end
    return pic;
  endfunction

  static function tq_picture ramp_picture(int stream, int tag, tq_bank_cfg cfg, int gx, int gy,
                                          int offset);
    tq_picture pic = new();
    pic.stream = stream;
    pic.tag    = tag;
    pic.cfg    = cfg;
    for (int mby = 0; mby < cfg.height_mbs; mby++)
    for (int mbx = 0; mbx < cfg.width_mbs; mbx++) begin
      tq_mb_in mb = new_mb(stream, tag, mbx, mby);
      fill_ramp(mb, gx, gy, offset);
      pic.mbs.push_back(mb);
    end
    return pic;
  endfunction

  // Random slice starts (chance in percent) and random QP deltas.
  static function void randomize_slices(tq_picture pic, int slice_pct);
    foreach (pic.mbs[i]) if (i > 0) pic.mbs[i].slice_start = (urange(0, 99) < slice_pct);
  endfunction

  static function void randomize_qp(tq_picture pic, int spread);
    foreach (pic.mbs[i]) begin
      int delta = urange(-spread, spread);
      if (delta < -26) delta = -26;
      if (delta > 25) delta = 25;
      pic.mbs[i].qp_delta = delta;
    end
  endfunction

  static function void add_cands(tq_picture pic, int count);
    foreach (pic.mbs[i]) make_cands(pic.mbs[i], (count < 0) ? urange(0, 4) : count);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Raw 4:2:0 clip
// -----------------------------------------------------------------------------
class tq_clip;
  int           width;
  int           height;
  int           frames;
  byte unsigned data[$];

  function bit load(string path, int w, int h);
    int fd;
    int value;
    width  = w;
    height = h;
    data.delete();
    fd = $fopen(path, "rb");
    if (fd == 0) return 0;
    value = $fgetc(fd);
    while (value >= 0) begin
      data.push_back(8'(value));
      value = $fgetc(fd);
    end
    $fclose(fd);
    frames = data.size() / (w * h * 3 / 2);
    return frames > 0;
  endfunction

  function tq_picture picture(int frame, int stream, int tag, tq_bank_cfg cfg);
    tq_picture pic = new();
    int frame_base = frame * width * height * 3 / 2;
    int cb_base = frame_base + width * height;
    int cr_base = cb_base + width * height / 4;
    pic.stream = stream;
    pic.tag    = tag;
    pic.cfg    = cfg;
    for (int mby = 0; mby < height / 16; mby++)
    for (int mbx = 0; mbx < width / 16; mbx++) begin
      tq_mb_in mb = tq_stim::new_mb(stream, tag, mbx, mby);
      for (int r = 0; r < 16; r++)
      for (int c = 0; c < 16; c++) mb.y[16*r+c] = data[frame_base+(16*mby+r)*width+16*mbx+c];
      for (int r = 0; r < 8; r++)
      for (int c = 0; c < 8; c++) begin
        mb.cb[8*r+c] = data[cb_base+(8*mby+r)*(width/2)+8*mbx+c];
        mb.cr[8*r+c] = data[cr_base+(8*mby+r)*(width/2)+8*mbx+c];
      end
      pic.mbs.push_back(mb);
    end
    return pic;
  endfunction
endclass
