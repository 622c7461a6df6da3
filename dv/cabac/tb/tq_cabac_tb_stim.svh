// =============================================================================
// tq_cabac_tb_stim.svh : pictures of records, synthetic and from clips
// =============================================================================

// -----------------------------------------------------------------------------
// One picture to send
// -----------------------------------------------------------------------------
class tqc_beats;
  bit [127:0] beat[$];
endclass

class tqc_frame;
  int width;
  int height;
  byte unsigned y[];
  byte unsigned cb[];
  byte unsigned cr[];

  function new(int width, int height);
    this.width = width;
    this.height = height;
    y  = new[256 * width * height];
    cb = new[64 * width * height];
    cr = new[64 * width * height];
  endfunction

  static function int clamp(int value, int high);
    return value < 0 ? 0 : (value > high ? high : value);
  endfunction

  function int luma(int x, int y_pos);
    return y[clamp(y_pos, 16 * height - 1) * 16 * width + clamp(x, 16 * width - 1)];
  endfunction

  function int chroma(int comp, int x, int y_pos);
    int at = clamp(y_pos, 8 * height - 1) * 8 * width + clamp(x, 8 * width - 1);
    return comp == 0 ? cb[at] : cr[at];
  endfunction
endclass

class tqc_pic;
  int stream;
  int tag;
  int width;
  int height;
  bit p_pic;
  bit idr;
  tqc_entry_t entries[$];
  tqc_beats records[$];
  tqc_frame recon;
endclass

// -----------------------------------------------------------------------------
// Record packing
// -----------------------------------------------------------------------------
// Fields the coder ignores (instance, generation, flags, candidates, cost,
// I4 modes, total_coeff) carry random values.
function automatic void tqc_pack_record(tqc_record r, ref bit [127:0] beats[$]);
  bit [127:0] b;
  beats.delete();
  b = {$urandom, $urandom, $urandom, $urandom};
  b[1:0]   = 2'(r.kind);
  b[4:2]   = 3'(r.stream);
  b[8:5]   = 4'(r.tag);
  b[16:9]  = 8'(r.mb_x);
  b[24:17] = 8'(r.mb_y);
  b[38:36] = 3'(r.mb_type);
  b[44:39] = 6'(r.qp);
  b[45]    = r.slice_start;
  b[46]    = r.pic_type;
  b[52:47] = 6'(r.cbp);
  b[54:53] = 2'(r.chroma_mode);
  b[56:55] = 2'(r.i16_mode);
  b[71:69] = 0;
  b[127:104] = 0;
  beats.push_back(b);

  b = {$urandom, $urandom, $urandom, $urandom};
  for (int k = 0; k < 16; k++) begin
    b[64+k] = r.mpm[k];
    b[80+3*k+:3] = 3'(r.rem[k]);
  end
  beats.push_back(b);
  b = {8'd0, $urandom, $urandom, $urandom, 24'($urandom)};
  beats.push_back(b);

  b = 0;
  for (int p = 0; p < 4; p++) begin
    b[28*p+:14] = 14'(r.mvx[p]);
    b[28*p+14+:14] = 14'(r.mvy[p]);
  end
  beats.push_back(b);
  b = 0;
  for (int p = 0; p < 4; p++) begin
    b[30*p+:15] = 15'(r.mvdx[p]);
    b[30*p+15+:15] = 15'(r.mvdy[p]);
  end
  beats.push_back(b);

  for (int half = 0; half < 2; half++) begin
    b = 0;
    for (int k = 0; k < 8; k++) b[16*k+:16] = 16'(r.luma_dc[8*half+k]);
    beats.push_back(b);
  end
  for (int blk = 0; blk < 16; blk++)
    for (int half = 0; half < 2; half++) begin
      b = 0;
      for (int k = 0; k < 8; k++) b[16*k+:16] = 16'(r.luma[blk][8*half+k]);
      beats.push_back(b);
    end
  b = 0;
  for (int c = 0; c < 4; c++) begin
    b[16*c+:16] = 16'(r.chroma_dc[0][c]);
    b[64+16*c+:16] = 16'(r.chroma_dc[1][c]);
  end
  beats.push_back(b);
  for (int comp = 0; comp < 2; comp++)
    for (int blk = 0; blk < 4; blk++)
      for (int half = 0; half < 2; half++) begin
        b = 0;
        for (int k = 0; k < 8; k++) b[16*k+:16] = 16'(r.chroma_ac[comp][blk][8*half+k]);
        beats.push_back(b);
      end
endfunction

function automatic bit [127:0] tqc_marker(int stream, int tag);
  bit [127:0] b = {$urandom, $urandom, $urandom, $urandom};
  b[1:0] = 2'd1;
  b[4:2] = 3'(stream);
  b[8:5] = 4'(tag);
  return b;
endfunction

// -----------------------------------------------------------------------------
// Synthetic MB header
// -----------------------------------------------------------------------------
// The type is drawn as a roll and mapped after randomize(), because a dist
// under an implication is unsatisfiable in Verilator's solver.
class tqc_syn_mb;
  rand int roll;
  rand int qp;
  rand int cbp_luma;
  rand int cbp_chroma;
  int mb_type;
  bit p_pic;
  int base_qp;

  constraint c_type {roll inside {[0 : 11]};}
  constraint c_qp {
    qp inside {[0 : 51]};
    qp >= base_qp - 4;
    qp <= base_qp + 4;
  }
  constraint c_cbp {
    cbp_luma inside {[0 : 15]};
    cbp_chroma inside {[0 : 2]};
    cbp_luma dist {0 := 2, 15 := 2, [1 : 14] := 6};
  }

  function void post_randomize();
    int p_types[12] = '{0, 0, 0, 0, 1, 2, 3, 3, 4, 4, 5, 5};
    mb_type = p_pic ? p_types[roll] : 4 + roll % 2;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Synthetic pictures
// -----------------------------------------------------------------------------
// Legal records that no encoder would choose. Intra modes are drawn from the
// modes whose samples are available, as a decoder requires, with the MPM
// flags and rem modes derived from the neighbors' modes.
localparam int TQC_LV_SMALL   = 0;
localparam int TQC_LV_EXTREME = 1;
localparam int TQC_LV_CARRY   = 2;
localparam int TQC_LV_DENSE15 = 3;

class tqc_syn_gen;
  int slice_pct = 10;
  bit one_mb_slices;
  int skip_pct = 20;
  bit qp_extremes;
  int level_mode = TQC_LV_SMALL;
  int mvd_large_pct = 5;
  int i16_partial_pct;
  int garbage_pct = 20;
  int slice_qp_pct = 30;
  int intra_dense;
  int extra_starts[$];
  int skip_at[$];
  int type_count[6];
  int skip_like;
  int partial_i16;

  protected int w;
  protected int h;
  protected int kind[];    // 0 inter, 1 I_NxN, 2 I_16x16
  protected int sfirst[];
  protected int modes[];
  protected tqc_syn_mb mb;

  function new();
    mb = new();
  endfunction

  protected function bit avail(int cur, int x, int y);
    if (x < 0 || y < 0 || x >= w || y >= h) return 0;
    return y * w + x >= sfirst[cur] && y * w + x < cur;
  endfunction

  protected function int i4_neighbor_mode(int cur, int gx, int gy);
    int mx = gx >>> 2;
    int my = gy >>> 2;
    if (gx < 0 || gy < 0) return -1;
    if (mx != cur % w || my != cur / w) begin
      if (!avail(cur, mx, my)) return -1;
      if (kind[my*w+mx] != 1) return 2;
    end
    return modes[gy*4*w+gx];
  endfunction

  protected function void pick_i4(int cur, tqc_record r);
    int mx = cur % w;
    int my = cur / w;
    bit left_mb = avail(cur, mx - 1, my);
    bit top_mb = avail(cur, mx, my - 1);
    bit corner_mb = avail(cur, mx - 1, my - 1);
    for (int b = 0; b < 16; b++) begin
      int col = 2 * ((b / 4) % 2) + (b % 4) % 2;
      int row = 2 * ((b / 4) / 2) + (b % 4) / 2;
      int gx = 4 * mx + col;
      int gy = 4 * my + row;
      int ma = i4_neighbor_mode(cur, gx - 1, gy);
      int mb_mode = i4_neighbor_mode(cur, gx, gy - 1);
      int pred = (ma < 0 || mb_mode < 0) ? 2 : (ma < mb_mode ? ma : mb_mode);
      bit top = row > 0 || top_mb;
      bit left = col > 0 || left_mb;
      bit corner = row > 0 && col > 0 ? 1 : (row > 0 ? left_mb : (col > 0 ? top_mb : corner_mb));
      int legal[$];
      int mode;
      legal.push_back(2);
      if (top) legal = {legal, 0, 3, 7};
      if (left) legal = {legal, 1, 8};
      if (top && left && corner) legal = {legal, 4, 5, 6};
      mode = chance(40) ? pred : legal[$urandom % legal.size()];
      if (mode != pred && !(mode inside {legal})) mode = 2;
      modes[gy*4*w+gx] = mode;
      r.mpm[b] = mode == pred;
      r.rem[b] = mode == pred ? 0 : (mode < pred ? mode : mode - 1);
    end
  endfunction

  // levels of one block; first is 1 for blocks whose scan position 0 is not
  // coded, and count is the number of levels in it
  protected function void fill_levels(ref int lv[16], input int first, input int count);
    for (int k = 0; k < 16; k++) lv[k] = 0;
    if (level_mode == TQC_LV_DENSE15 || (level_mode == TQC_LV_CARRY && chance(25))) begin
      int mag = level_mode == TQC_LV_DENSE15 ? 15 : 32767;
      for (int k = first; k < 16; k++) lv[k] = chance(50) ? mag : -mag;
      return;
    end
    if (!chance(60)) return;
    for (int n = 0; n < urange(1, count); n++) begin
      int k = urange(first, 15);
      int v;
      if (level_mode == TQC_LV_EXTREME && chance(15))
        v = chance(50) ? 32767 - urange(0, 3) : urange(14, 20);
      else v = chance(80) ? urange(1, 2) : urange(3, 200);
      lv[k] = chance(50) ? v : -v;
    end
  endfunction

  protected function void garbage(ref int lv[16]);
    for (int k = 0; k < 16; k++) lv[k] = chance(30) ? urange(-40, 40) : 0;
  endfunction

  protected function int mvd_value();
    int v = chance(mvd_large_pct) ? urange(4096, 8191) : (chance(30) ? 0 : urange(1, 80));
    return chance(50) ? v : -v;
  endfunction

  function tqc_pic build(int stream, int tag, int width, int height, bit p_pic, bit idr,
                         int frame_num, int base_qp, tqc_h264_writer writer);
    tqc_pic pic = new();
    int first = 0;
    int slices[$];
    int nslices;
    w = width;
    h = height;
    kind = new[w * h];
    sfirst = new[w * h];
    modes = new[16 * w * h];
    pic.stream = stream;
    pic.tag = tag;
    pic.width = w;
    pic.height = h;
    pic.p_pic = p_pic;
    pic.idr = idr;

    for (int a = 0; a < w * h; a++)
      if (a == 0 || one_mb_slices || a inside {extra_starts} || chance(slice_pct))
        slices.push_back(a);
    nslices = slices.size();
    foreach (slices[i]) begin
      int sqp = chance(slice_qp_pct) ? urange(0, 51) : base_qp;
      pic.entries.push_back(writer.slice(p_pic, idr, frame_num, slices[i] % w, slices[i] / w, sqp,
                                         urange(0, 2), tag, i == nslices - 1));
    end

    for (int a = 0; a < w * h; a++) begin
      tqc_record r = new();
      tqc_beats beats = new();
      int parts;
      bit skip_case;
      if (a inside {slices}) first = a;
      sfirst[a] = first;

      mb.p_pic = p_pic;
      mb.base_qp = qp_extremes ? 25 : (base_qp < 4 ? 4 : (base_qp > 47 ? 47 : base_qp));
      if (mb.randomize() != 1) tqc_report::fail("synthetic MB randomize failed");
      r.kind = 0;
      r.stream = stream;
      r.tag = tag;
      r.mb_x = a % w;
      r.mb_y = a / w;
      r.slice_start = a == first;
      r.pic_type = p_pic;
      r.mb_type = mb.mb_type;
      r.qp = qp_extremes ? ((a % w) % 2 == 0 ? 0 : 51) : mb.qp;
      r.cbp = mb.cbp_luma | (mb.cbp_chroma << 4);
      if (intra_dense > 0 && chance(intra_dense)) r.mb_type = chance(50) ? 4 : 5;
      if (i16_partial_pct > 0 && chance(i16_partial_pct)) begin
        int bits[$] = '{1, 2, 4, 8, 3, 5, 6, 9, 10, 12, 7, 11, 13, 14};
        r.mb_type = 5;
        r.cbp = bits[$urandom % bits.size()] | (mb.cbp_chroma << 4);
        partial_i16++;
      end
      skip_case = p_pic && (a inside {skip_at} || chance(skip_pct));
      if (skip_case) begin
        r.mb_type = 0;
        r.cbp = 0;
        skip_like++;
      end
      if (level_mode == TQC_LV_DENSE15 || level_mode == TQC_LV_CARRY) begin
        r.cbp = 6'h2F;
        if (!p_pic || chance(50)) r.mb_type = chance(70) ? 4 : 5;
      end
      if (qp_extremes && r.cbp == 0 && r.mb_type != 5) r.cbp = 1;
      type_count[r.mb_type]++;
      kind[a] = r.mb_type == 4 ? 1 : (r.mb_type == 5 ? 2 : 0);

      // prediction modes
      if (r.mb_type >= 4) begin
        int mx = a % w;
        int my = a / w;
        bit left = avail(a, mx - 1, my);
        bit top = avail(a, mx, my - 1);
        bit corner = avail(a, mx - 1, my - 1);
        int cm[$] = '{0};
        int im[$] = '{2};
        if (left) begin
          cm.push_back(1);
          im.push_back(1);
        end
        if (top) begin
          cm.push_back(2);
          im.push_back(0);
        end
        if (left && top && corner) begin
          cm.push_back(3);
          im.push_back(3);
        end
        r.chroma_mode = cm[$urandom % cm.size()];
        if (r.mb_type == 5) r.i16_mode = im[$urandom % im.size()];
        if (r.mb_type == 4) pick_i4(a, r);
      end

      // motion
      parts = r.mb_type == 0 ? 1 : (r.mb_type == 3 ? 4 : (r.mb_type < 3 ? 2 : 0));
      for (int p = 0; p < parts; p++) begin
        r.mvdx[p] = mvd_value();
        r.mvdy[p] = mvd_value();
        r.mvx[p] = chance(30) ? 0 : urange(-300, 300);
        r.mvy[p] = chance(30) ? 0 : urange(-120, 120);
      end
      if (skip_case && a inside {skip_at}) begin
        r.mvx[0] = 0;
        r.mvy[0] = 0;
        r.mvdx[0] = 0;
        r.mvdy[0] = 0;
      end else if (skip_case) begin
        case (urange(0, 2))
          0: begin
            r.mvx[0] = 0;
            r.mvy[0] = 0;
          end
          1: begin
            r.mvdx[0] = 0;
            r.mvdy[0] = 0;
          end
          default: ;
        endcase
      end

      // levels, and values the coder must ignore where nothing is coded
      for (int b = 0; b < 16; b++) begin
        bit covered = ((r.cbp >> (b / 4)) & 1) != 0 || (r.mb_type == 5 && (r.cbp & 15) != 0);
        if (covered) begin
          fill_levels(r.luma[b], r.mb_type == 5 ? 1 : 0, r.mb_type == 5 ? 15 : 16);
          if (r.mb_type == 5 && chance(garbage_pct)) r.luma[b][0] = urange(-9, 9);
        end else if (chance(garbage_pct)) garbage(r.luma[b]);
      end
      if (r.mb_type == 5) fill_levels(r.luma_dc, 0, 16);
      else if (chance(garbage_pct)) garbage(r.luma_dc);
      for (int comp = 0; comp < 2; comp++) begin
        int dc[16];
        if ((r.cbp >> 4) != 0) begin
          fill_levels(dc, 12, 4);
          for (int c = 0; c < 4; c++) r.chroma_dc[comp][c] = dc[12+c];
        end
        for (int b = 0; b < 4; b++) begin
          if ((r.cbp >> 4) == 2) begin
            fill_levels(r.chroma_ac[comp][b], 1, 15);
            if (chance(garbage_pct)) r.chroma_ac[comp][b][0] = urange(-9, 9);
          end else if (chance(garbage_pct)) garbage(r.chroma_ac[comp][b]);
        end
      end

      tqc_pack_record(r, beats.beat);
      pic.records.push_back(beats);
    end
    return pic;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Clips through the Tambaqui-MD model
// -----------------------------------------------------------------------------
class tqc_clip;
  int width;
  int height;
  int frames;
  byte unsigned data[$];

  function bit load(string path, int width, int height);
    int fd = $fopen(path, "rb");
    int value;
    this.width = width;
    this.height = height;
    if (fd == 0) return 0;
    value = $fgetc(fd);
    while (value >= 0) begin
      data.push_back(8'(value));
      value = $fgetc(fd);
    end
    $fclose(fd);
    frames = data.size() / (width * height * 3 / 2);
    return frames > 0;
  endfunction

  function void fill(tq_mb_in mb, int n);
    int base = (n % frames) * width * height * 3 / 2;
    int cb_base = base + width * height;
    int cr_base = cb_base + width * height / 4;
    for (int r = 0; r < 16; r++)
      for (int c = 0; c < 16; c++) mb.y[16*r+c] = data[base+(16*mb.mby+r)*width+16*mb.mbx+c];
    for (int r = 0; r < 8; r++)
      for (int c = 0; c < 8; c++) begin
        mb.cb[8*r+c] = data[cb_base+(8*mb.mby+r)*(width/2)+8*mb.mbx+c];
        mb.cr[8*r+c] = data[cr_base+(8*mb.mby+r)*(width/2)+8*mb.mbx+c];
      end
  endfunction
endclass

class tqc_md_source;
  tq_model md;
  int search_range = 4;
  int slice_pct = 12;
  int slice_qp_pct = 30;
  int qp_spread;
  bit mid_start = 1;
  int extra_starts[$];

  function new();
    md = new();
  endfunction

  // Integer search, one candidate of each partition shape. Each partition
  // takes the least SAD in the window, the shorter vector on a tie.
  protected function void search(tq_mb_in mb, tqc_frame ref_pic);
    int side = 2 * search_range + 1;
    int sad4[16][];
    for (int b = 0; b < 16; b++) begin
      sad4[b] = new[side * side];
      for (int i = 0; i < side * side; i++) begin
        int dx = i % side - search_range;
        int dy = i / side - search_range;
        int sad = 0;
        for (int k = 0; k < 16; k++) begin
          int x = 4 * (b % 4) + k % 4;
          int y = 4 * (b / 4) + k / 4;
          int diff = int'(mb.y[16*y+x]) - ref_pic.luma(16 * mb.mbx + x + dx, 16 * mb.mby + y + dy);
          sad += diff < 0 ? -diff : diff;
        end
        sad4[b][i] = sad;
      end
    end
    mb.ncand = 4;
    for (int shape = 0; shape < 4; shape++) begin
      int parts = shape == 0 ? 1 : (shape == 3 ? 4 : 2);
      mb.shape[shape] = shape;
      for (int p = 0; p < 4; p++) begin
        mb.mvx[shape][p] = 0;
        mb.mvy[shape][p] = 0;
      end
      for (int p = 0; p < parts; p++) begin
        int x0 = shape == 2 || shape == 3 ? 8 * (p % 2) : 0;
        int y0 = shape == 1 ? 8 * p : (shape == 3 ? 8 * (p / 2) : 0);
        int pw = shape == 0 || shape == 1 ? 16 : 8;
        int ph = shape == 0 || shape == 2 ? 16 : 8;
        int best = -1;
        int best_len = 0;
        int best_i = 0;
        for (int i = 0; i < side * side; i++) begin
          int dx = i % side - search_range;
          int dy = i / side - search_range;
          int len = (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
          int sad = 0;
          for (int b = 0; b < 16; b++)
            if (4 * (b % 4) >= x0 && 4 * (b % 4) < x0 + pw && 4 * (b / 4) >= y0
                && 4 * (b / 4) < y0 + ph)
              sad += sad4[b][i];
          if (best < 0 || sad < best || (sad == best && len < best_len)) begin
            best = sad;
            best_len = len;
            best_i = i;
          end
        end
        predict(mb, ref_pic, shape, p, x0, y0, pw, ph, best_i % side - search_range,
                best_i / side - search_range);
      end
    end
  endfunction

  // luma at the integer vector, chroma by the standard's bilinear filter
  protected function void predict(tq_mb_in mb, tqc_frame ref_pic, int shape, int p, int x0,
                                  int y0, int pw, int ph, int dx, int dy);
    int mvx = 4 * dx;
    int mvy = 4 * dy;
    mb.mvx[shape][p] = mvx;
    mb.mvy[shape][p] = mvy;
    for (int y = y0; y < y0 + ph; y++)
      for (int x = x0; x < x0 + pw; x++)
        mb.py[shape][16*y+x] = 8'(ref_pic.luma(16 * mb.mbx + x + dx, 16 * mb.mby + y + dy));
    for (int comp = 0; comp < 2; comp++)
      for (int y = y0 / 2; y < (y0 + ph) / 2; y++)
        for (int x = x0 / 2; x < (x0 + pw) / 2; x++) begin
          int xi = 8 * mb.mbx + x + (mvx >>> 3);
          int yi = 8 * mb.mby + y + (mvy >>> 3);
          int xf = mvx & 7;
          int yf = mvy & 7;
          int value = ((8 - xf) * (8 - yf) * ref_pic.chroma(comp, xi, yi)
                       + xf * (8 - yf) * ref_pic.chroma(comp, xi + 1, yi)
                       + (8 - xf) * yf * ref_pic.chroma(comp, xi, yi + 1)
                       + xf * yf * ref_pic.chroma(comp, xi + 1, yi + 1) + 32) >> 6;
          if (comp == 0) mb.pcb[shape][8*y+x] = 8'(value);
          else mb.pcr[shape][8*y+x] = 8'(value);
        end
  endfunction

  function tqc_pic build(int stream, int tag, tqc_clip clip, int n, bit p_pic, bit idr,
                         int frame_num, int qp, tqc_frame ref_pic, tqc_h264_writer writer);
    tqc_pic pic = new();
    tq_bank_cfg cfg = new();
    int w = clip.width / 16;
    int h = clip.height / 16;
    int starts[$];
    pic.stream = stream;
    pic.tag = tag;
    pic.width = w;
    pic.height = h;
    pic.p_pic = p_pic;
    pic.idr = idr;
    pic.recon = new(w, h);
    cfg.load_defaults(0);
    cfg.width_mbs = w;
    cfg.height_mbs = h;
    cfg.pic_qp = qp;
    cfg.pic_type = p_pic;
    cfg.cb_qp_offset = 0;
    cfg.cr_qp_offset = 0;

    for (int a = 0; a < w * h; a++)
      if (a == 0 || (mid_start && a == (w * h) / 2) || a inside {extra_starts} || chance(slice_pct))
        starts.push_back(a);
    foreach (starts[i]) begin
      int sqp = chance(slice_qp_pct) ? urange(0, 51) : qp;
      pic.entries.push_back(writer.slice(p_pic, idr, frame_num, starts[i] % w, starts[i] / w, sqp,
                                         urange(0, 2), tag, i == starts.size() - 1));
    end

    for (int a = 0; a < w * h; a++) begin
      tq_mb_in mb = new();
      tq_mb_out out;
      tqc_beats beats = new();
      mb.stream = stream;
      mb.tag = tag;
      mb.mbx = a % w;
      mb.mby = a / w;
      mb.slice_start = a inside {starts};
      mb.qp_delta = qp_spread > 0 ? urange(-qp_spread, qp_spread) : 0;
      mb.ncand = 0;
      for (int k = 0; k < 4; k++) mb.shape[k] = 0;
      clip.fill(mb, n);
      if (p_pic) search(mb, ref_pic);
      out = md.process(mb, cfg, 0, 0, 0, mb.ncand);
      if (out.rec.size() != 56 || out.pix.size() != 25)
        tqc_report::fail($sformatf("Tambaqui-MD model gave %0d record and %0d pixel beats",
                                   out.rec.size(), out.pix.size()));
      beats.beat = out.rec;
      pic.records.push_back(beats);
      for (int r = 0; r < 16; r++)
        for (int x = 0; x < 16; x++)
          pic.recon.y[(16*mb.mby+r)*16*w+16*mb.mbx+x] = out.pix[1+r][8*x+:8];
      for (int pair = 0; pair < 4; pair++)
        for (int half = 0; half < 2; half++)
          for (int x = 0; x < 8; x++) begin
            int at = (8 * mb.mby + 2 * pair + half) * 8 * w + 8 * mb.mbx + x;
            pic.recon.cb[at] = out.pix[17+pair][64*half+8*x+:8];
            pic.recon.cr[at] = out.pix[21+pair][64*half+8*x+:8];
          end
    end
    return pic;
  endfunction
endclass
