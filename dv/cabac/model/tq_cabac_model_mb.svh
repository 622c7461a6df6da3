// =============================================================================
// tq_cabac_model_mb.svh : macroblock syntax and neighbor context of the model
// =============================================================================

// MB kinds kept for the neighbors
localparam int TQC_K_SKIP  = 0;
localparam int TQC_K_INTER = 1;
localparam int TQC_K_I4    = 2;
localparam int TQC_K_I16   = 3;

// luma4x4BlkIdx to raster 4x4 block
localparam int TQC_BLK_RASTER[16] = '{0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15};

// -----------------------------------------------------------------------------
// State of one coded MB, as its neighbors see it
// -----------------------------------------------------------------------------
class tqc_mb_state;
  int kind;
  int cbp_luma;
  int cbp_chroma;
  int chroma_mode;
  bit cbf_dc;
  bit cbf_luma[16];      // raster 4x4
  bit cbf_cdc[2];
  bit cbf_cac[2][4];     // raster 2x2
  int amvd[2][16];       // |mvd| per raster 4x4, x and y
  int mvx[16];
  int mvy[16];
endclass

// -----------------------------------------------------------------------------
// One picture: slice state and the syntax of each MB
// -----------------------------------------------------------------------------
// code_mb() leaves the bins of one MB in mb_bins, end_of_slice_flag included, and keeps
// the MB for its neighbors. start_slice() must come before the first MB of
// every slice.
class tqc_picture;
  int width;
  int height;
  bit p_slice;
  int slice_first;
  int qp_prev;
  bit qpd_prev_nonzero;
  bit last_skip;
  tqc_bin_t mb_bins[$];
  tqc_mb_state mbs[];

  function new(int width, int height);
    this.width = width;
    this.height = height;
    mbs = new[width * height];
  endfunction

  function void start_slice(bit p_slice, int first_addr, int slice_qp);
    this.p_slice = p_slice;
    slice_first = first_addr;
    qp_prev = slice_qp;
    qpd_prev_nonzero = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbors
  // ---------------------------------------------------------------------------
  protected function tqc_mb_state neighbor(int addr, int dx, int dy);
    int x = addr % width + dx;
    int y = addr / width + dy;
    int n;
    if (x < 0 || x >= width || y < 0) return null;
    n = y * width + x;
    if (n < slice_first || n >= addr) return null;
    return mbs[n];
  endfunction

  // Luma 4x4 block left of (or above) raster block r: the MB holding it and
  // the raster index in that MB. mb is null when it is unavailable.
  protected function void luma_left(int addr, tqc_mb_state cur, int r, output tqc_mb_state mb,
                                    output int nr);
    if (r % 4 > 0) begin
      mb = cur;
      nr = r - 1;
    end else begin
      mb = neighbor(addr, -1, 0);
      nr = r + 3;
    end
  endfunction

  protected function void luma_up(int addr, tqc_mb_state cur, int r, output tqc_mb_state mb,
                                  output int nr);
    if (r / 4 > 0) begin
      mb = cur;
      nr = r - 4;
    end else begin
      mb = neighbor(addr, 0, -1);
      nr = r + 12;
    end
  endfunction

  protected function void chroma_left(int addr, tqc_mb_state cur, int b, output tqc_mb_state mb,
                                      output int nb);
    if (b % 2 > 0) begin
      mb = cur;
      nb = b - 1;
    end else begin
      mb = neighbor(addr, -1, 0);
      nb = b + 1;
    end
  endfunction

  protected function void chroma_up(int addr, tqc_mb_state cur, int b, output tqc_mb_state mb,
                                    output int nb);
    if (b / 2 > 0) begin
      mb = cur;
      nb = b - 2;
    end else begin
      mb = neighbor(addr, 0, -1);
      nb = b + 2;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bin helpers
  // ---------------------------------------------------------------------------
  protected function void put(bit val, int ctx);
    mb_bins.push_back(tqc_residual::regular(val, ctx));
  endfunction

  protected function void put_bypass(bit val);
    mb_bins.push_back(tqc_residual::bypass(val));
  endfunction

  protected function void put_terminate(bit val);
    tqc_bin_t b;
    b.val = val;
    b.mode = TQC_M_TERMINATE;
    b.ctx = TQC_M_CTX_END;
    mb_bins.push_back(b);
  endfunction

  // UEG3 of mvd, signed, uCoff 9
  protected function void mvd_bins(int value, int base, int inc0);
    int magnitude = value < 0 ? -value : value;
    int prefix = magnitude < 9 ? magnitude : 9;
    int suffix;
    int k;
    for (int bin = 0; bin < 9 && bin <= prefix; bin++) begin
      int inc = (bin == 0) ? inc0 : (bin < 4 ? bin + 2 : 6);
      put(bin < prefix, base + inc);
    end
    if (magnitude >= 9) begin
      suffix = magnitude - 9;
      k = 3;
      while (suffix >= (1 << k)) begin
        put_bypass(1);
        suffix -= 1 << k;
        k++;
      end
      put_bypass(0);
      while (k > 0) begin
        k--;
        put_bypass((suffix >> k) & 1);
      end
    end
    if (magnitude != 0) put_bypass(value < 0);
  endfunction

  static function int wrap_qpd(int delta);
    int d = (delta + 26) % 52;
    if (d < 0) d += 52;
    return d - 26;
  endfunction

  // ---------------------------------------------------------------------------
  // coded_block_flag conditions
  // ---------------------------------------------------------------------------
  protected function int cbf_term(tqc_mb_state mb, bit value, bit intra);
    if (mb == null) return intra ? 1 : 0;
    return value ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One MB
  // ---------------------------------------------------------------------------
  function void code_mb(tqc_record r, bit eos);
    int addr = r.mb_y * width + r.mb_x;
    tqc_mb_state cur = new();
    tqc_mb_state left = neighbor(addr, -1, 0);
    tqc_mb_state up = neighbor(addr, 0, -1);
    bit intra = r.mb_type >= 4;
    bit i16 = r.mb_type == 5;
    int luma = r.cbp & 15;
    int chroma = (r.cbp >> 4) & 3;
    int parts;
    int inc;
    bit skip;

    mb_bins.delete();
    if (i16 && luma != 0) luma = 15;
    cur.kind = i16 ? TQC_K_I16 : (r.mb_type == 4 ? TQC_K_I4 : TQC_K_INTER);
    cur.cbp_luma = luma;
    cur.cbp_chroma = chroma;
    cur.chroma_mode = intra ? r.chroma_mode : 0;
    parts = (r.mb_type == 0) ? 1 : (r.mb_type == 3 ? 4 : 2);

    // motion of every 4x4 block
    for (int b = 0; b < 16; b++) begin
      int p;
      case (r.mb_type)
        0: p = 0;
        1: p = b / 8;
        2: p = (b % 4) / 2;
        3: p = 2 * (b / 8) + (b % 4) / 2;
        default: p = -1;
      endcase
      cur.mvx[b] = p >= 0 ? r.mvx[p] : 0;
      cur.mvy[b] = p >= 0 ? r.mvy[p] : 0;
      cur.amvd[0][b] = 0;
      cur.amvd[1][b] = 0;
    end

    // skip decision
    skip = 0;
    if (p_slice && r.mb_type == 0 && luma == 0 && chroma == 0) begin
      bit pred_zero = left == null || up == null
          || (left.kind <= TQC_K_INTER && left.mvx[3] == 0 && left.mvy[3] == 0)
          || (up.kind <= TQC_K_INTER && up.mvx[12] == 0 && up.mvy[12] == 0);
      if (pred_zero) skip = r.mvx[0] == 0 && r.mvy[0] == 0;
      else skip = r.mvdx[0] == 0 && r.mvdy[0] == 0;
    end

    // mb_skip_flag
    if (p_slice) begin
      inc = ((left != null && left.kind != TQC_K_SKIP) ? 1 : 0)
          + ((up != null && up.kind != TQC_K_SKIP) ? 1 : 0);
      put(skip, 11 + inc);
    end
    if (skip) begin
      cur.kind = TQC_K_SKIP;
      qpd_prev_nonzero = 0;
      mbs[addr] = cur;
      last_skip = 1;
      put_terminate(eos);
      return;
    end
    last_skip = 0;

    // mb_type
    if (!p_slice) begin
      inc = ((left != null && left.kind != TQC_K_I4) ? 1 : 0)
          + ((up != null && up.kind != TQC_K_I4) ? 1 : 0);
      intra_type_bins(i16, luma, chroma, r.i16_mode, 3 + inc, 0);
    end else if (intra) begin
      put(1, 14);
      intra_type_bins(i16, luma, chroma, r.i16_mode, 17, 1);
    end else begin
      put(0, 14);
      case (r.mb_type)
        0: begin put(0, 15); put(0, 16); end
        1: begin put(1, 15); put(1, 17); end
        2: begin put(1, 15); put(0, 17); end
        default: begin put(0, 15); put(1, 16); end
      endcase
    end

    // mb_pred or sub_mb_pred
    if (r.mb_type == 3) for (int i = 0; i < 4; i++) put(1, 21);
    if (intra) begin
      if (!i16)
        for (int b = 0; b < 16; b++) begin
          put(r.mpm[b], 68);
          if (!r.mpm[b]) for (int k = 0; k < 3; k++) put((r.rem[b] >> k) & 1, 69);
        end
      inc = ((left != null && left.kind >= TQC_K_I4 && left.chroma_mode != 0) ? 1 : 0)
          + ((up != null && up.kind >= TQC_K_I4 && up.chroma_mode != 0) ? 1 : 0);
      put(r.chroma_mode > 0, 64 + inc);
      if (r.chroma_mode > 0) put(r.chroma_mode > 1, 67);
      if (r.chroma_mode > 1) put(r.chroma_mode > 2, 67);
    end else begin
      for (int p = 0; p < parts; p++) begin
        int top_left;
        case (r.mb_type)
          0: top_left = 0;
          1: top_left = 8 * p;
          2: top_left = 2 * p;
          default: top_left = 8 * (p / 2) + 2 * (p % 2);
        endcase
        for (int comp = 0; comp < 2; comp++) begin
          tqc_mb_state na, nb;
          int ra, rb, sum;
          int value = comp == 0 ? r.mvdx[p] : r.mvdy[p];
          luma_left(addr, cur, top_left, na, ra);
          luma_up(addr, cur, top_left, nb, rb);
          sum = (na != null ? na.amvd[comp][ra] : 0) + (nb != null ? nb.amvd[comp][rb] : 0);
          mvd_bins(value, comp == 0 ? 40 : 47, sum < 3 ? 0 : (sum <= 32 ? 1 : 2));
        end
        for (int b = 0; b < 16; b++) begin
          bit covered;
          case (r.mb_type)
            0: covered = 1;
            1: covered = b / 8 == p;
            2: covered = (b % 4) / 2 == p;
            default: covered = 2 * (b / 8) + (b % 4) / 2 == p;
          endcase
          if (covered) begin
            cur.amvd[0][b] = r.mvdx[p] < 0 ? -r.mvdx[p] : r.mvdx[p];
            cur.amvd[1][b] = r.mvdy[p] < 0 ? -r.mvdy[p] : r.mvdy[p];
          end
        end
      end
    end

    // coded_block_pattern
    if (!i16) begin
      for (int b8 = 0; b8 < 4; b8++) begin
        int cond_a, cond_b;
        if (b8 % 2 == 1) cond_a = ((luma >> (b8 - 1)) & 1) ? 0 : 1;
        else if (left == null) cond_a = 0;
        else if (left.kind == TQC_K_SKIP) cond_a = 1;
        else cond_a = ((left.cbp_luma >> (b8 + 1)) & 1) ? 0 : 1;
        if (b8 >= 2) cond_b = ((luma >> (b8 - 2)) & 1) ? 0 : 1;
        else if (up == null) cond_b = 0;
        else if (up.kind == TQC_K_SKIP) cond_b = 1;
        else cond_b = ((up.cbp_luma >> (b8 + 2)) & 1) ? 0 : 1;
        put((luma >> b8) & 1, 73 + cond_a + 2 * cond_b);
      end
      inc = ((left != null && left.kind != TQC_K_SKIP && left.cbp_chroma != 0) ? 1 : 0)
          + ((up != null && up.kind != TQC_K_SKIP && up.cbp_chroma != 0) ? 2 : 0);
      put(chroma != 0, 77 + inc);
      if (chroma != 0) begin
        inc = ((left != null && left.kind != TQC_K_SKIP && left.cbp_chroma == 2) ? 1 : 0)
            + ((up != null && up.kind != TQC_K_SKIP && up.cbp_chroma == 2) ? 2 : 0);
        put(chroma == 2, 81 + inc);
      end
    end

    // mb_qp_delta
    if (i16 || luma != 0 || chroma != 0) begin
      int delta = wrap_qpd(r.qp - qp_prev);
      int mapped = delta > 0 ? 2 * delta - 1 : -2 * delta;
      for (int bin = 0; bin <= mapped; bin++) begin
        int ctx = bin == 0 ? 60 + (qpd_prev_nonzero ? 1 : 0) : (bin == 1 ? 62 : 63);
        put(bin < mapped, ctx);
      end
      qp_prev = r.qp;
      qpd_prev_nonzero = delta != 0;
    end else begin
      qpd_prev_nonzero = 0;
    end

    // residual
    residual(r, addr, cur, left, up, intra, i16, luma, chroma);

    mbs[addr] = cur;
    put_terminate(eos);
  endfunction

  // I mb_type bins from the prefix-free part on; in P slices (suffix) the
  // contexts are those of offset 17.
  protected function void intra_type_bins(bit i16, int luma, int chroma,
                             int mode, int ctx0, bit suffix);
    if (!i16) begin
      put(0, ctx0);
      return;
    end
    put(1, ctx0);
    put_terminate(0);
    if (!suffix) begin
      put(luma != 0, 6);
      put(chroma != 0, 7);
      if (chroma != 0) put(chroma == 2, 8);
      put((mode >> 1) & 1, 9);
      put(mode & 1, 10);
    end else begin
      put(luma != 0, 18);
      put(chroma != 0, 19);
      if (chroma != 0) put(chroma == 2, 19);
      put((mode >> 1) & 1, 20);
      put(mode & 1, 20);
    end
  endfunction

  protected function void residual(tqc_record r, int addr, tqc_mb_state cur, tqc_mb_state left,
                                   tqc_mb_state up, bit intra, bit i16, int luma, int chroma);
    int level[16];
    int inc;
    bit any;

    // luma DC
    cur.cbf_dc = 0;
    if (i16) begin
      inc = cbf_term(left, left != null && left.kind == TQC_K_I16 && left.cbf_dc, intra)
          + 2 * cbf_term(up, up != null && up.kind == TQC_K_I16 && up.cbf_dc, intra);
      any = 0;
      for (int k = 0; k < 16; k++) begin
        level[k] = r.luma_dc[k];
        if (level[k] != 0) any = 1;
      end
      tqc_residual::block(0, level, 16, 1, inc, mb_bins);
      cur.cbf_dc = any;
    end

    // luma 4x4 or AC
    for (int b = 0; b < 16; b++) cur.cbf_luma[b] = 0;
    for (int blk = 0; blk < 16; blk++) begin
      int raster = TQC_BLK_RASTER[blk];
      tqc_mb_state na, nb;
      int ra, rb;
      if (((luma >> (blk / 4)) & 1) == 0) continue;
      luma_left(addr, cur, raster, na, ra);
      luma_up(addr, cur, raster, nb, rb);
      inc = cbf_term(na, na != null && na.cbf_luma[ra], intra)
          + 2 * cbf_term(nb, nb != null && nb.cbf_luma[rb], intra);
      any = 0;
      for (int k = 0; k < 16; k++) level[k] = 0;
      if (i16) for (int k = 0; k < 15; k++) level[k] = r.luma[blk][k+1];
      else for (int k = 0; k < 16; k++) level[k] = r.luma[blk][k];
      for (int k = 0; k < 16; k++) if (level[k] != 0) any = 1;
      tqc_residual::block(i16 ? 1 : 2, level, i16 ? 15 : 16, 1, inc, mb_bins);
      cur.cbf_luma[raster] = any;
    end

    // chroma DC
    for (int comp = 0; comp < 2; comp++) begin
      cur.cbf_cdc[comp] = 0;
      for (int b = 0; b < 4; b++) cur.cbf_cac[comp][b] = 0;
    end
    if (chroma != 0)
      for (int comp = 0; comp < 2; comp++) begin
        inc = cbf_term(left, left != null && left.cbf_cdc[comp], intra)
            + 2 * cbf_term(up, up != null && up.cbf_cdc[comp], intra);
        any = 0;
        for (int k = 0; k < 16; k++) level[k] = 0;
        for (int k = 0; k < 4; k++) begin
          level[k] = r.chroma_dc[comp][k];
          if (level[k] != 0) any = 1;
        end
        tqc_residual::block(3, level, 4, 1, inc, mb_bins);
        cur.cbf_cdc[comp] = any;
      end

    // chroma AC
    if (chroma == 2)
      for (int comp = 0; comp < 2; comp++)
        for (int b = 0; b < 4; b++) begin
          tqc_mb_state na, nb;
          int ba, bb;
          chroma_left(addr, cur, b, na, ba);
          chroma_up(addr, cur, b, nb, bb);
          inc = cbf_term(na, na != null && na.cbf_cac[comp][ba], intra)
              + 2 * cbf_term(nb, nb != null && nb.cbf_cac[comp][bb], intra);
          any = 0;
          for (int k = 0; k < 16; k++) level[k] = 0;
          for (int k = 0; k < 15; k++) begin
            level[k] = r.chroma_ac[comp][b][k+1];
            if (level[k] != 0) any = 1;
          end
          tqc_residual::block(4, level, 15, 1, inc, mb_bins);
          cur.cbf_cac[comp][b] = any;
        end
  endfunction
endclass
