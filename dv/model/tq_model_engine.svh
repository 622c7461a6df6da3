// =============================================================================
// tq_model_engine.svh : MB decision and reconstruction of the model
// =============================================================================

// -----------------------------------------------------------------------------
// Job results
// -----------------------------------------------------------------------------
// Luma result of one alternative: levels per raster block and raster
// position, DC levels (I_16x16) by block position, reconstruction and
// total_coeff per raster block (AC only for I_16x16).
class tq_luma_res;
  int lev[16][16];
  int dc_lev[16];
  int rec[256];
  int nz[16];
  int mode[16];
  bit mpm_flag[16];
  int rem[16];
  int ssd;
  int rate;
  longint unsigned cost;
endclass

// Chroma result: component 0 Cb, 1 Cr, blocks raster inside a component.
class tq_chroma_res;
  int lev[8][16];
  int dc_lev[2][4];
  int rec[2][64];
  int nz[8];
  int ssd;
  int rate;
  int cbp;
  longint unsigned cost;
endclass

// -----------------------------------------------------------------------------
// Engine
// -----------------------------------------------------------------------------
// Transaction-level model of the engine under the full and pruned policies.
//   reset()           engine reset, forgets the current picture
//   process(...)      decides and reconstructs one MB in arrival order and
//                     returns its record and pixel packet. gen and cfg are
//                     those of the bank the engine resolved for the MB, flags
//                     the record flags (NOCAND, IGNORED) and ncand the number
//                     of candidates bound. An MB at (0,0) starts a picture.
//                     Neighbors never processed in the current picture
//                     (dropped or aborted MBs) are unavailable.
//   drop(mb, cfg)     an accepted MB that was dropped (malformed packet)
//   abort_marker(...) the one-beat marker both outputs carry after an abort
// The block arithmetic is in package functions (pred_i4, i4_neighbors,
// pred_i16, pred_chroma, fwd4x4, quant4x4, dequant4x4, inv4x4, tqr_block,
// luma_dc, chroma_dc, block_rate, mvd_bits) for the unit testbenches, and so
// are those of the pruned policy (spp_costs, spp_rank, reference_checks,
// i4_candidate_list, satd16).
class tq_model;
  local int pic_w;
  local int pic_h;
  local int slice_first;
  local byte unsigned pic_y[];
  local byte unsigned pic_cb[];
  local byte unsigned pic_cr[];
  local bit mb_done[];
  local int mb_kind[];
  local int mb_i4[];
  local int mb_nz[];
  local int mb_nzc[];
  local int mb_mvx[];
  local int mb_mvy[];

  // current MB
  local int cur_x, cur_y, cur_addr, cur_qp;
  local int cur_qpc[2];
  local tq_bank_cfg cur_cfg;
  local int src_y[256];
  local int src_c[2][64];
  local int ctx_top[20];
  local int ctx_left[16];
  local int ctx_topleft;
  local int ctx_av;
  local int ctx_top_c[2][8];
  local int ctx_left_c[2][8];
  local int ctx_topleft_c[2];

  function new();
    reset();
  endfunction

  function void reset();
    pic_w = 0;
    pic_h = 0;
    slice_first = 0;
    pic_y.delete();
    pic_cb.delete();
    pic_cr.delete();
    mb_done.delete();
    mb_kind.delete();
    mb_i4.delete();
    mb_nz.delete();
    mb_nzc.delete();
    mb_mvx.delete();
    mb_mvy.delete();
  endfunction

  local function void start_picture(tq_bank_cfg cfg);
    int count;
    pic_w = cfg.width_mbs;
    pic_h = cfg.height_mbs;
    count = pic_w * pic_h;
    pic_y = new[count * 256];
    pic_cb = new[count * 64];
    pic_cr = new[count * 64];
    mb_done = new[count];
    mb_kind = new[count];
    mb_i4 = new[count * 16];
    mb_nz = new[count * 16];
    mb_nzc = new[count * 8];
    mb_mvx = new[count * 16];
    mb_mvy = new[count * 16];
    foreach (mb_done[i]) mb_done[i] = 1'b0;
    slice_first = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbor access
  // ---------------------------------------------------------------------------
  local function bit mb_ok(int mx, int my);
    int addr;
    if (mx < 0 || my < 0 || mx >= pic_w || my >= pic_h) return 1'b0;
    addr = my * pic_w + mx;
    return (addr >= slice_first) && (addr < cur_addr) && mb_done[addr];
  endfunction

  // 4x4 block (x4, y4) relative to the current MB, for positions outside it
  local function bit nb_block(int x4, int y4, output int addr, output int raster);
    int mx = cur_x + ((x4 < 0) ? -1 : (x4 > 3) ? 1 : 0);
    int my = cur_y + ((y4 < 0) ? -1 : 0);
    addr = 0;
    raster = 4 * ((y4 + 4) % 4) + ((x4 + 4) % 4);
    if (!mb_ok(mx, my)) return 1'b0;
    addr = my * pic_w + mx;
    return 1'b1;
  endfunction

  local function int luma_context(int raster, int nz[16]);
    int bx = raster % 4;
    int by = raster / 4;
    int addr, blk;
    bit a_ok, b_ok;
    int na = 0;
    int nb = 0;
    if (bx > 0) begin
      a_ok = 1'b1;
      na = nz[raster-1];
    end else begin
      a_ok = nb_block(-1, by, addr, blk);
      if (a_ok) na = mb_nz[16*addr+blk];
    end
    if (by > 0) begin
      b_ok = 1'b1;
      nb = nz[raster-4];
    end else begin
      b_ok = nb_block(bx, -1, addr, blk);
      if (b_ok) nb = mb_nz[16*addr+blk];
    end
    return context_class(a_ok, na, b_ok, nb);
  endfunction

  local function int chroma_context(int comp, int blk, int nz[8]);
    int bx = blk % 2;
    int by = blk / 2;
    bit a_ok, b_ok;
    int na = 0;
    int nb = 0;
    if (bx > 0) begin
      a_ok = 1'b1;
      na = nz[4*comp+2*by];
    end else begin
      a_ok = mb_ok(cur_x - 1, cur_y);
      if (a_ok) na = mb_nzc[8*(cur_addr-1)+4*comp+2*by+1];
    end
    if (by > 0) begin
      b_ok = 1'b1;
      nb = nz[4*comp+bx];
    end else begin
      b_ok = mb_ok(cur_x, cur_y - 1);
      if (b_ok) nb = mb_nzc[8*(cur_addr-pic_w)+4*comp+2+bx];
    end
    return context_class(a_ok, na, b_ok, nb);
  endfunction

  // I4 mode of a neighbor block for the most probable mode, -1 if unavailable
  local function int i4_neighbor_mode(int x4, int y4, tq_luma_res res);
    int addr, blk;
    if (x4 >= 0 && y4 >= 0) return res.mode[4*y4+x4];
    if (!nb_block(x4, y4, addr, blk)) return -1;
    if (mb_kind[addr] != 0) return 2;
    return mb_i4[16*addr+blk];
  endfunction

  local function void load_context();
    bit a_ok = mb_ok(cur_x - 1, cur_y);
    bit b_ok = mb_ok(cur_x, cur_y - 1);
    bit c_ok = mb_ok(cur_x + 1, cur_y - 1);
    bit d_ok = mb_ok(cur_x - 1, cur_y - 1);
    int stride = 16 * pic_w;
    int cstride = 8 * pic_w;
    int px = 16 * cur_x;
    int py = 16 * cur_y;
    int cx = 8 * cur_x;
    int cy = 8 * cur_y;

    ctx_av = 0;
    ctx_av[AV_LEFT] = a_ok;
    ctx_av[AV_TOP] = b_ok;
    ctx_av[AV_TOPLEFT] = d_ok;
    ctx_av[AV_TOPRIGHT] = c_ok;

    for (int i = 0; i < 20; i++) ctx_top[i] = 0;
    for (int i = 0; i < 16; i++) ctx_left[i] = 0;
    ctx_topleft = 0;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 8; i++) begin
        ctx_top_c[c][i] = 0;
        ctx_left_c[c][i] = 0;
      end
      ctx_topleft_c[c] = 0;
    end

    if (b_ok) begin
      for (int i = 0; i < 16; i++) ctx_top[i] = pic_y[(py-1)*stride+px+i];
      for (int i = 0; i < 8; i++) begin
        ctx_top_c[0][i] = pic_cb[(cy-1)*cstride+cx+i];
        ctx_top_c[1][i] = pic_cr[(cy-1)*cstride+cx+i];
      end
    end
    if (c_ok) for (int i = 16; i < 20; i++) ctx_top[i] = pic_y[(py-1)*stride+px+i];
    if (a_ok) begin
      for (int i = 0; i < 16; i++) ctx_left[i] = pic_y[(py+i)*stride+px-1];
      for (int i = 0; i < 8; i++) begin
        ctx_left_c[0][i] = pic_cb[(cy+i)*cstride+cx-1];
        ctx_left_c[1][i] = pic_cr[(cy+i)*cstride+cx-1];
      end
    end
    if (d_ok) begin
      ctx_topleft = pic_y[(py-1)*stride+px-1];
      ctx_topleft_c[0] = pic_cb[(cy-1)*cstride+cx-1];
      ctx_topleft_c[1] = pic_cr[(cy-1)*cstride+cx-1];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Luma jobs
  // ---------------------------------------------------------------------------
  local function void luma_tables(int list, output int mf[16], output int ls[16]);
    for (int i = 0; i < 16; i++) begin
      mf[i] = cur_cfg.mf[list][cur_qp%6][i];
      ls[i] = cur_cfg.ls(list, cur_qp, i);
    end
  endfunction

  local function longint unsigned lr(int rate);
    return lambda_rate(cur_cfg.lambda[cur_qp], sat_rate(rate));
  endfunction

  // I4 mode of a neighbor block for the candidate list, -1 when the block is
  // unavailable or its MB is not I_NxN (no DC substitution)
  local function int i4_listed_mode(int x4, int y4, tq_luma_res res);
    int addr, blk;
    if (x4 >= 0 && y4 >= 0) return res.mode[4*y4+x4];
    if (!nb_block(x4, y4, addr, blk)) return -1;
    if (mb_kind[addr] != 0) return -1;
    return mb_i4[16*addr+blk];
  endfunction

  // The chain codes the blocks in order. In the pruned policy each block runs
  // only its candidate list, and with early termination the chain stops once
  // its accumulated cost passes i16_luma. Every available mode is still
  // costed here to find the blocks where the list left out the best mode,
  // which does not change the decision.
  local function tq_luma_res i4_chain(tq_mb_out out, bit pruned, bit early,
                                      longint unsigned i16_luma);
    tq_luma_res res = new();
    int mf[16], ls[16];
    longint unsigned total = 0;
    luma_tables(0, mf, ls);
    for (int i = 0; i < 16; i++) begin
      res.mode[i] = 2;
      res.nz[i] = 0;
      out.i4_rule[i] = 0;
      out.i4_outside[i] = 1'b0;
      out.i4_p_to_dc[i] = 1'b0;
    end
    out.i4_blocks = 0;
    out.early_stop = 0;

    for (int blk = 0; blk < 16; blk++) begin
      int raster = BLK_RASTER[blk];
      int bx = raster % 4;
      int by = raster / 4;
      int top[8], left[4], topleft, av;
      int src[16];
      int mode_a, mode_b, mpm, rule;
      bit listed[9];
      longint unsigned cost[9];
      int lev[9][16];
      int rec[9][16];
      int nz_block[9];
      int best_mode = -1;
      int full_best = -1;

      i4_neighbors(ctx_top, ctx_left, ctx_topleft, ctx_av, res.rec, blk, top, left, topleft, av);
      take_block(src_y, 16, raster, src);
      mode_a = i4_neighbor_mode(bx - 1, by, res);
      mode_b = i4_neighbor_mode(bx, by - 1, res);
      if (mode_a < 0 || mode_b < 0) mpm = 2;
      else mpm = (mode_a < mode_b) ? mode_a : mode_b;

      // every available mode
      for (int mode = 0; mode < 9; mode++) begin
        int pred[16];
        int nz[16];
        int ctx, rate;
        cost[mode] = 0;
        if (!i4_mode_ok(mode, av)) continue;
        pred_i4(mode, top, left, topleft, av, pred);
        tqr_block(src, pred, mf, ls, cur_qp, cur_cfg.round_intra, 1'b0, 0, lev[mode], rec[mode]);
        nz = res.nz;
        nz[raster] = total_coeff(lev[mode], 2);
        nz_block[mode] = nz[raster];
        ctx = luma_context(raster, nz);
        rate = block_rate(lev[mode], 2, ctx, cur_cfg)
             + ((mode == mpm) ? cur_cfg.bits_i4_mpm : cur_cfg.bits_i4_rem);
        cost[mode] = sat_cost(block_ssd(src, rec[mode]) + lr(rate));
        if (full_best < 0 || cost[mode] < cost[full_best]) full_best = mode;
      end

      // modes the policy evaluates
      if (pruned) begin
        rule = i4_candidate_list(src, top, left, topleft, av, i4_listed_mode(bx - 1, by, res),
                                 i4_listed_mode(bx, by - 1, res), mpm, cur_cfg, listed,
                                 out.i4_p_to_dc[blk]);
        out.i4_rule[blk] = rule;
      end else begin
        for (int mode = 0; mode < 9; mode++) listed[mode] = i4_mode_ok(mode, av);
      end
      for (int mode = 0; mode < 9; mode++) begin
        if (!listed[mode]) continue;
        out.i4_blk.push_back(blk);
        out.i4_mode.push_back(mode);
        out.i4_cost.push_back(cost[mode]);
        out.rd_evals++;
        if (best_mode < 0 || cost[mode] < cost[best_mode]) best_mode = mode;
      end
      out.i4_outside[blk] = (best_mode != full_best);

      res.mode[raster] = best_mode;
      res.mpm_flag[raster] = (best_mode == mpm);
      res.rem[raster] = (best_mode == mpm) ? 0 : (best_mode < mpm) ? best_mode : best_mode - 1;
      res.lev[raster] = lev[best_mode];
      res.nz[raster] = nz_block[best_mode];
      put_block(res.rec, 16, raster, rec[best_mode]);
      total = sat_cost(total + cost[best_mode]);
      out.i4_blocks = blk + 1;

      // early termination against the I16 luma cost
      if (pruned && early && sat_cost(total + lr(cur_cfg.bits_mb_i4)) > i16_luma) begin
        out.early_stop = blk + 1;
        break;
      end
    end
    res.ssd = 0;
    for (int i = 0; i < 256; i++) res.ssd += (src_y[i] - res.rec[i]) * (src_y[i] - res.rec[i]);
    res.cost = sat_cost(total + lr(cur_cfg.bits_mb_i4));
    for (int i = 0; i < 16; i++) res.dc_lev[i] = 0;
    return res;
  endfunction

  local function tq_luma_res i16_job(int mode);
    tq_luma_res res = new();
    int mf[16], ls[16];
    int pred[256];
    int dc_in[16], dc_out[16];
    int rate, ctx, addr, blk;
    bit a_ok, b_ok;
    int na = 0;
    int nb = 0;
    int top[16];
    luma_tables(0, mf, ls);
    for (int i = 0; i < 16; i++) top[i] = ctx_top[i];
    pred_i16(mode, top, ctx_left, ctx_topleft, ctx_av, pred);

    for (int raster = 0; raster < 16; raster++) begin
      int src[16], pb[16], r[16], w[16];
      take_block(src_y, 16, raster, src);
      take_block(pred, 16, raster, pb);
      for (int i = 0; i < 16; i++) r[i] = src[i] - pb[i];
      fwd4x4(r, w);
      dc_in[raster] = w[0];
    end
    luma_dc(dc_in, mf[0], ls[0], cur_qp, cur_cfg.round_intra, res.dc_lev, dc_out);

    for (int raster = 0; raster < 16; raster++) begin
      int src[16], pb[16], lev[16], rec[16];
      take_block(src_y, 16, raster, src);
      take_block(pred, 16, raster, pb);
      tqr_block(src, pb, mf, ls, cur_qp, cur_cfg.round_intra, 1'b1, dc_out[raster], lev, rec);
      res.lev[raster] = lev;
      res.nz[raster] = total_coeff(lev, 1);
      put_block(res.rec, 16, raster, rec);
      res.mode[raster] = 2;
      res.mpm_flag[raster] = 1'b0;
      res.rem[raster] = 0;
    end

    // DC context from block 0's neighbors
    a_ok = nb_block(-1, 0, addr, blk);
    if (a_ok) na = mb_nz[16*addr+blk];
    b_ok = nb_block(0, -1, addr, blk);
    if (b_ok) nb = mb_nz[16*addr+blk];
    rate = block_rate(res.dc_lev, 0, context_class(a_ok, na, b_ok, nb), cur_cfg);
    for (int raster = 0; raster < 16; raster++) begin
      ctx = luma_context(raster, res.nz);
      rate += block_rate(res.lev[raster], 1, ctx, cur_cfg);
    end
    rate += cur_cfg.bits_mb_i16;

    res.ssd = 0;
    for (int i = 0; i < 256; i++) res.ssd += (src_y[i] - res.rec[i]) * (src_y[i] - res.rec[i]);
    res.rate = sat_rate(rate);
    res.cost = sat_cost(res.ssd + lr(rate));
    return res;
  endfunction

  // Single-pass luma of an inter candidate, without its mode and MVD bits
  local function tq_luma_res inter_luma(byte unsigned pred_y[256]);
    tq_luma_res res = new();
    int mf[16], ls[16];
    int rate = 0;
    luma_tables(3, mf, ls);
    for (int raster = 0; raster < 16; raster++) begin
      int src[16], pb[16], lev[16], rec[16];
      take_block(src_y, 16, raster, src);
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++)
          pb[4*y+x] = pred_y[16*(4*(raster/4)+y)+4*(raster%4)+x];
      tqr_block(src, pb, mf, ls, cur_qp, cur_cfg.round_inter, 1'b0, 0, lev, rec);
      res.lev[raster] = lev;
      res.nz[raster] = total_coeff(lev, 2);
      put_block(res.rec, 16, raster, rec);
      res.mode[raster] = 2;
      res.mpm_flag[raster] = 1'b0;
      res.rem[raster] = 0;
    end
    for (int raster = 0; raster < 16; raster++)
      rate += block_rate(res.lev[raster], 2, luma_context(raster, res.nz), cur_cfg);
    for (int i = 0; i < 16; i++) res.dc_lev[i] = 0;
    res.ssd = 0;
    for (int i = 0; i < 256; i++) res.ssd += (src_y[i] - res.rec[i]) * (src_y[i] - res.rec[i]);
    res.rate = sat_rate(rate);
    return res;
  endfunction

  // ---------------------------------------------------------------------------
  // Chroma job
  // ---------------------------------------------------------------------------
  // Two passes per component with the DC path. list_base is 1 for intra and
  // 4 for inter. The rate covers the DC and AC levels, not the mode bits.
  local function tq_chroma_res chroma_job(int pred[2][64], int list_base, int round);
    tq_chroma_res res = new();
    int rate = 0;
    bit any_ac = 1'b0;
    bit any_dc = 1'b0;
    for (int comp = 0; comp < 2; comp++) begin
      int list = list_base + comp;
      int qpc = cur_qpc[comp];
      int mf[16], ls[16];
      int dc_in[4], dc_out[4];
      int plane[256], pred_plane[256], rec_plane[256];
      for (int i = 0; i < 16; i++) begin
        mf[i] = cur_cfg.mf[list][qpc%6][i];
        ls[i] = cur_cfg.ls(list, qpc, i);
      end
      for (int i = 0; i < 256; i++) begin
        plane[i] = (i < 64) ? src_c[comp][i] : 0;
        pred_plane[i] = (i < 64) ? pred[comp][i] : 0;
        rec_plane[i] = 0;
      end
      for (int blk = 0; blk < 4; blk++) begin
        int src[16], pb[16];
        take_block(plane, 8, blk, src);
        take_block(pred_plane, 8, blk, pb);
        dc_in[blk] = block_dc(src, pb);
      end
      chroma_dc(dc_in, mf[0], ls[0], qpc, round, res.dc_lev[comp], dc_out);
      for (int blk = 0; blk < 4; blk++) begin
        int src[16], pb[16], lev[16], rec[16];
        take_block(plane, 8, blk, src);
        take_block(pred_plane, 8, blk, pb);
        tqr_block(src, pb, mf, ls, qpc, round, 1'b1, dc_out[blk], lev, rec);
        res.lev[4*comp+blk] = lev;
        res.nz[4*comp+blk] = total_coeff(lev, 4);
        put_block(rec_plane, 8, blk, rec);
      end
      for (int i = 0; i < 64; i++) res.rec[comp][i] = rec_plane[i];
    end

    res.ssd = 0;
    for (int comp = 0; comp < 2; comp++) begin
      int dc_lev[16];
      for (int i = 0; i < 16; i++) dc_lev[i] = (i < 4) ? res.dc_lev[comp][i] : 0;
      rate += block_rate(dc_lev, 3, 0, cur_cfg);
      for (int blk = 0; blk < 4; blk++)
        rate += block_rate(res.lev[4*comp+blk], 4, chroma_context(comp, blk, res.nz), cur_cfg);
      for (int i = 0; i < 64; i++)
        res.ssd += (src_c[comp][i] - res.rec[comp][i]) * (src_c[comp][i] - res.rec[comp][i]);
      for (int i = 0; i < 4; i++) if (res.dc_lev[comp][i] != 0) any_dc = 1'b1;
    end
    for (int i = 0; i < 8; i++) if (res.nz[i] != 0) any_ac = 1'b1;
    res.cbp = any_ac ? 2 : any_dc ? 1 : 0;
    res.rate = sat_rate(rate);
    return res;
  endfunction

  // ---------------------------------------------------------------------------
  // Motion vector prediction
  // ---------------------------------------------------------------------------
  // Motion data of 4x4 block (x4, y4) relative to the MB. Inside the MB only
  // partitions decoded earlier are available. ref is 0 for an inter block and
  // -1 for an intra one, which gives MV 0.
  local function bit mv_neighbor(int x4, int y4, int mvx[16], int mvy[16], bit done[16],
                                 output int ref_index, output int nx, output int ny);
    int addr, blk;
    ref_index = -1;
    nx = 0;
    ny = 0;
    if (x4 >= 0 && x4 < 4 && y4 >= 0) begin
      if (!done[4*y4+x4]) return 1'b0;
      ref_index = 0;
      nx = mvx[4*y4+x4];
      ny = mvy[4*y4+x4];
      return 1'b1;
    end
    if (x4 > 3 && y4 >= 0) return 1'b0;
    if (!nb_block(x4, y4, addr, blk)) return 1'b0;
    if (mb_kind[addr] == 2) begin
      ref_index = 0;
      nx = mb_mvx[16*addr+blk];
      ny = mb_mvy[16*addr+blk];
    end
    return 1'b1;
  endfunction

  local function int median3(int a, int b, int c);
    int low = (a < b) ? a : b;
    int high = (a < b) ? b : a;
    if (c < low) return low;
    if (c > high) return high;
    return c;
  endfunction

  local function void mv_predict(int shape, int part, int mvx[16], int mvy[16], bit done[16],
                                 output int px, output int py);
    int x, y, w;
    bit a_ok, b_ok, c_ok;
    int ref_a, ref_b, ref_c;
    int ax, ay, bx, by, cx, cy;
    case (shape)
      0: begin x = 0; y = 0; w = 4; end
      1: begin x = 0; y = 2 * part; w = 4; end
      2: begin x = 2 * part; y = 0; w = 2; end
      default: begin x = 2 * (part % 2); y = 2 * (part / 2); w = 2; end
    endcase
    a_ok = mv_neighbor(x - 1, y, mvx, mvy, done, ref_a, ax, ay);
    b_ok = mv_neighbor(x, y - 1, mvx, mvy, done, ref_b, bx, by);
    c_ok = mv_neighbor(x + w, y - 1, mvx, mvy, done, ref_c, cx, cy);
    if (!c_ok) c_ok = mv_neighbor(x - 1, y - 1, mvx, mvy, done, ref_c, cx, cy);

    if (shape == 1 && part == 0 && ref_b == 0) begin
      px = bx;
      py = by;
      return;
    end
    if (shape == 1 && part == 1 && ref_a == 0) begin
      px = ax;
      py = ay;
      return;
    end
    if (shape == 2 && part == 0 && ref_a == 0) begin
      px = ax;
      py = ay;
      return;
    end
    if (shape == 2 && part == 1 && ref_c == 0) begin
      px = cx;
      py = cy;
      return;
    end

    if (!b_ok && !c_ok && a_ok) begin
      bx = ax;
      by = ay;
      cx = ax;
      cy = ay;
      ref_b = ref_a;
      ref_c = ref_a;
    end
    if (ref_a == 0 && ref_b != 0 && ref_c != 0) begin
      px = ax;
      py = ay;
    end else if (ref_a != 0 && ref_b == 0 && ref_c != 0) begin
      px = bx;
      py = by;
    end else if (ref_a != 0 && ref_b != 0 && ref_c == 0) begin
      px = cx;
      py = cy;
    end else begin
      px = median3(ax, bx, cx);
      py = median3(ay, by, cy);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  function tq_mb_out process(tq_mb_in mb, tq_bank_cfg cfg, int gen, int instance_id,
                             int flags, int ncand);
    tq_mb_out out = new();
    tq_luma_res i4_res, i16_res[4], cand_luma[4], win_luma;
    tq_chroma_res chroma_res[4], cand_chroma[4], best_chroma, win_chroma;
    longint unsigned cand_cost[4];
    int cand_mvx[4][4], cand_mvy[4][4], cand_mvdx[4][4], cand_mvdy[4][4];
    int cand_blk_mvx[4][16], cand_blk_mvy[4][16];
    int best_i16 = -1;
    int best_c = -1;
    int slice_bit, evaluated, win_type, win_cidx, i16_mode, chroma_mode;
    longint unsigned win_cost, i16_cost, intra_chroma_cost;
    bit [127:0] header;
    bit [127:0] beat;

    bit pruned = (cfg.policy & 1) != 0;
    longint unsigned i16_luma;

    // picture, slice and QP
    if (mb.mbx == 0 && mb.mby == 0) start_picture(cfg);
    cur_cfg = cfg;
    cur_x = mb.mbx;
    cur_y = mb.mby;
    cur_addr = cur_y * pic_w + cur_x;
    slice_bit = (mb.slice_start != 0 || cur_addr == 0) ? 1 : 0;
    if (slice_bit) slice_first = cur_addr;
    cur_qp = clip(0, 51, cfg.pic_qp + mb.qp_delta);
    cur_qpc[0] = cfg.qp_chroma(cur_qp, 0);
    cur_qpc[1] = cfg.qp_chroma(cur_qp, 1);
    for (int i = 0; i < 256; i++) src_y[i] = mb.y[i];
    for (int i = 0; i < 64; i++) begin
      src_c[0][i] = mb.cb[i];
      src_c[1][i] = mb.cr[i];
    end
    load_context();

    // intra chroma
    for (int mode = 0; mode < 4; mode++) begin
      int pred[2][64];
      if (!chroma_mode_ok(mode, ctx_av)) continue;
      for (int comp = 0; comp < 2; comp++)
        pred_chroma(mode, ctx_top_c[comp], ctx_left_c[comp], ctx_topleft_c[comp], ctx_av,
                    pred[comp]);
      chroma_res[mode] = chroma_job(pred, 1, cfg.round_intra);
      chroma_res[mode].cost = sat_cost(chroma_res[mode].ssd
                                       + lr(chroma_res[mode].rate + cfg.bits_chroma[mode]));
      out.chroma_mode_eval.push_back(mode);
      out.chroma_cost_eval.push_back(chroma_res[mode].cost);
      out.rd_evals++;
      if (best_c < 0 || chroma_res[mode].cost < chroma_res[best_c].cost) best_c = mode;
    end
    best_chroma = chroma_res[best_c];
    intra_chroma_cost = best_chroma.cost;

    // intra 16x16: every available mode by RD, or the least SATD alone in the
    // pruned policy. The RD of the other modes only finds the best by RD.
    out.policy = cfg.policy & 1;
    out.satd_mode = -1;
    out.i16_rd_best = -1;
    for (int mode = 0; mode < 4; mode++) begin
      out.satd[mode] = -1;
      if (!i16_mode_ok(mode, ctx_av)) continue;
      i16_res[mode] = i16_job(mode);
      if (out.i16_rd_best < 0 || i16_res[mode].cost < i16_res[out.i16_rd_best].cost)
        out.i16_rd_best = mode;
      begin
        int top[16], pred[256];
        for (int i = 0; i < 16; i++) top[i] = ctx_top[i];
        pred_i16(mode, top, ctx_left, ctx_topleft, ctx_av, pred);
        out.satd[mode] = satd16(src_y, pred);
      end
      if (out.satd_mode < 0 || out.satd[mode] < out.satd[out.satd_mode]) out.satd_mode = mode;
    end
    best_i16 = pruned ? out.satd_mode : out.i16_rd_best;
    for (int mode = 0; mode < 4; mode++) begin
      if (!i16_mode_ok(mode, ctx_av) || (pruned && mode != best_i16)) continue;
      out.i16_mode_eval.push_back(mode);
      out.i16_cost_eval.push_back(i16_res[mode].cost);
      out.rd_evals++;
    end
    i16_luma = i16_res[best_i16].cost;

    // intra 4x4
    i4_res = i4_chain(out, pruned, cfg.early_term(), i16_luma);

    // inter candidates
    evaluated = 0;
    if (cfg.pic_type == 1 && (flags & 1) == 0) evaluated = ncand;
    out.rd_evals += evaluated;
    for (int c = 0; c < evaluated; c++) begin
      int parts;
      bit done[16];
      int pred[2][64];
      int rate;
      for (int i = 0; i < 16; i++) begin
        done[i] = 1'b0;
        cand_blk_mvx[c][i] = 0;
        cand_blk_mvy[c][i] = 0;
      end
      parts = (mb.shape[c] == 0) ? 1 : (mb.shape[c] == 3) ? 4 : 2;
      rate = cfg.bits_inter[mb.shape[c]];
      for (int p = 0; p < 4; p++) begin
        cand_mvx[c][p] = 0;
        cand_mvy[c][p] = 0;
        cand_mvdx[c][p] = 0;
        cand_mvdy[c][p] = 0;
      end
      for (int p = 0; p < parts; p++) begin
        int px, py;
        mv_predict(mb.shape[c], p, cand_blk_mvx[c], cand_blk_mvy[c], done, px, py);
        cand_mvx[c][p] = mb.mvx[c][p];
        cand_mvy[c][p] = mb.mvy[c][p];
        cand_mvdx[c][p] = mb.mvx[c][p] - px;
        cand_mvdy[c][p] = mb.mvy[c][p] - py;
        rate += mvd_bits(cand_mvdx[c][p]) + mvd_bits(cand_mvdy[c][p]);
        for (int raster = 0; raster < 16; raster++) begin
          int bx = raster % 4;
          int by = raster / 4;
          bit covered;
          case (mb.shape[c])
            0: covered = 1'b1;
            1: covered = (by / 2 == p);
            2: covered = (bx / 2 == p);
            default: covered = ((by / 2) * 2 + bx / 2 == p);
          endcase
          if (covered) begin
            done[raster] = 1'b1;
            cand_blk_mvx[c][raster] = mb.mvx[c][p];
            cand_blk_mvy[c][raster] = mb.mvy[c][p];
          end
        end
      end
      cand_luma[c] = inter_luma(mb.py[c]);
      for (int i = 0; i < 64; i++) begin
        pred[0][i] = mb.pcb[c][i];
        pred[1][i] = mb.pcr[c][i];
      end
      cand_chroma[c] = chroma_job(pred, 4, cfg.round_inter);
      rate += cand_luma[c].rate + cand_chroma[c].rate;
      cand_cost[c] = sat_cost(cand_luma[c].ssd + cand_chroma[c].ssd + lr(rate));
    end

    // MB decision in tie order
    win_type = -1;
    win_cidx = 0;
    win_cost = 0;
    for (int shape = 0; shape < 4; shape++)
      for (int c = 0; c < evaluated; c++) begin
        if (mb.shape[c] != shape) continue;
        out.alt_cost.push_back(cand_cost[c]);
        out.alt_type.push_back(shape);
        out.alt_cidx.push_back(c);
        out.alt_stopped.push_back(1'b0);
        if (win_type < 0 || cand_cost[c] < win_cost) begin
          win_type = shape;
          win_cidx = c;
          win_cost = cand_cost[c];
        end
      end
    begin
      longint unsigned i4_total = sat_cost(i4_res.cost + intra_chroma_cost);
      bit stopped = out.early_stop != 0;
      out.alt_cost.push_back(i4_total);
      out.alt_type.push_back(4);
      out.alt_cidx.push_back(0);
      out.alt_stopped.push_back(stopped);
      if (!stopped && (win_type < 0 || i4_total < win_cost)) begin
        win_type = 4;
        win_cidx = 0;
        win_cost = i4_total;
      end
    end
    foreach (out.i16_mode_eval[i]) begin
      out.alt_cost.push_back(sat_cost(out.i16_cost_eval[i] + intra_chroma_cost));
      out.alt_type.push_back(5);
      out.alt_cidx.push_back(0);
      out.alt_stopped.push_back(1'b0);
    end
    i16_cost = sat_cost(i16_res[best_i16].cost + intra_chroma_cost);
    if (win_type < 0 || i16_cost < win_cost) begin
      win_type = 5;
      win_cidx = 0;
      win_cost = i16_cost;
    end

    if (win_type < 4) begin
      win_luma = cand_luma[win_cidx];
      win_chroma = cand_chroma[win_cidx];
      chroma_mode = 0;
    end else begin
      win_luma = (win_type == 4) ? i4_res : i16_res[best_i16];
      win_chroma = best_chroma;
      chroma_mode = best_c;
    end
    i16_mode = (win_type == 5) ? best_i16 : 0;

    // coded block pattern
    out.cbp = 0;
    for (int raster = 0; raster < 16; raster++) begin
      int quadrant = 2 * (raster / 8) + (raster % 4) / 2;
      if (win_luma.nz[raster] != 0) out.cbp |= (1 << quadrant);
    end
    if (win_type == 5 && out.cbp != 0) out.cbp = 'hF;
    out.cbp |= win_chroma.cbp << 4;

    // record header
    header = 0;
    header[1:0] = 2'd0;
    header[4:2] = mb.stream[2:0];
    header[8:5] = mb.tag[3:0];
    header[16:9] = mb.mbx[7:0];
    header[24:17] = mb.mby[7:0];
    header[27:25] = instance_id[2:0];
    header[35:28] = gen[7:0];
    header[38:36] = win_type[2:0];
    header[44:39] = cur_qp[5:0];
    header[45] = slice_bit[0];
    header[46] = cfg.pic_type[0];
    header[52:47] = out.cbp[5:0];
    header[54:53] = chroma_mode[1:0];
    header[56:55] = i16_mode[1:0];
    header[63:57] = flags[6:0];
    header[65:64] = (win_type < 4) ? win_cidx[1:0] : 2'd0;
    header[68:66] = evaluated[2:0];
    header[103:72] = win_cost[31:0];
    out.rec.push_back(header);

    // modes
    beat = 0;
    if (win_type == 4)
      for (int blk = 0; blk < 16; blk++) begin
        int raster = BLK_RASTER[blk];
        beat[4*blk+:4] = i4_res.mode[raster][3:0];
        beat[64+blk] = i4_res.mpm_flag[raster];
        beat[80+3*blk+:3] = i4_res.rem[raster][2:0];
      end
    out.rec.push_back(beat);

    // total_coeff
    beat = 0;
    for (int blk = 0; blk < 16; blk++) beat[5*blk+:5] = win_luma.nz[BLK_RASTER[blk]][4:0];
    for (int i = 0; i < 8; i++) beat[80+5*i+:5] = win_chroma.nz[i][4:0];
    out.rec.push_back(beat);

    // MVs and MVDs
    beat = 0;
    if (win_type < 4)
      for (int p = 0; p < 4; p++) begin
        beat[28*p+:14] = cand_mvx[win_cidx][p][13:0];
        beat[28*p+14+:14] = cand_mvy[win_cidx][p][13:0];
      end
    out.rec.push_back(beat);
    beat = 0;
    if (win_type < 4)
      for (int p = 0; p < 4; p++) begin
        beat[30*p+:15] = cand_mvdx[win_cidx][p][14:0];
        beat[30*p+15+:15] = cand_mvdy[win_cidx][p][14:0];
      end
    out.rec.push_back(beat);

    // levels
    for (int half = 0; half < 2; half++) begin
      beat = 0;
      if (win_type == 5)
        for (int k = 0; k < 8; k++) beat[16*k+:16] = win_luma.dc_lev[ZIGZAG[8*half+k]][15:0];
      out.rec.push_back(beat);
    end
    for (int blk = 0; blk < 16; blk++)
      for (int half = 0; half < 2; half++) begin
        beat = 0;
        for (int k = 0; k < 8; k++)
          beat[16*k+:16] = win_luma.lev[BLK_RASTER[blk]][ZIGZAG[8*half+k]][15:0];
        out.rec.push_back(beat);
      end
    beat = 0;
    for (int i = 0; i < 4; i++) begin
      beat[16*i+:16] = win_chroma.dc_lev[0][i][15:0];
      beat[64+16*i+:16] = win_chroma.dc_lev[1][i][15:0];
    end
    out.rec.push_back(beat);
    for (int blk = 0; blk < 8; blk++)
      for (int half = 0; half < 2; half++) begin
        beat = 0;
        for (int k = 0; k < 8; k++) beat[16*k+:16] = win_chroma.lev[blk][ZIGZAG[8*half+k]][15:0];
        out.rec.push_back(beat);
      end

    // pixel packet
    out.pix.push_back({92'd0, header[35:0]});
    for (int row = 0; row < 16; row++) begin
      beat = 0;
      for (int x = 0; x < 16; x++) beat[8*x+:8] = win_luma.rec[16*row+x][7:0];
      out.pix.push_back(beat);
    end
    for (int comp = 0; comp < 2; comp++)
      for (int pair = 0; pair < 4; pair++) begin
        beat = 0;
        for (int x = 0; x < 16; x++) beat[8*x+:8] = win_chroma.rec[comp][16*pair+x][7:0];
        out.pix.push_back(beat);
      end

    // write-back of the neighbor state
    begin
      int stride = 16 * pic_w;
      int cstride = 8 * pic_w;
      for (int y = 0; y < 16; y++)
        for (int x = 0; x < 16; x++) pic_y[(16*cur_y+y)*stride+16*cur_x+x] = win_luma.rec[16*y+x][7:0];
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) begin
          pic_cb[(8*cur_y+y)*cstride+8*cur_x+x] = win_chroma.rec[0][8*y+x][7:0];
          pic_cr[(8*cur_y+y)*cstride+8*cur_x+x] = win_chroma.rec[1][8*y+x][7:0];
        end
      mb_kind[cur_addr] = (win_type == 4) ? 0 : (win_type == 5) ? 1 : 2;
      for (int i = 0; i < 16; i++) begin
        mb_i4[16*cur_addr+i] = (win_type == 4) ? i4_res.mode[i] : 2;
        mb_nz[16*cur_addr+i] = win_luma.nz[i];
        mb_mvx[16*cur_addr+i] = (win_type < 4) ? cand_blk_mvx[win_cidx][i] : 0;
        mb_mvy[16*cur_addr+i] = (win_type < 4) ? cand_blk_mvy[win_cidx][i] : 0;
      end
      for (int i = 0; i < 8; i++) mb_nzc[8*cur_addr+i] = win_chroma.nz[i];
      mb_done[cur_addr] = 1'b1;
    end

    out.mb_type = win_type;
    out.cost = win_cost;
    out.qp = cur_qp;
    out.cand_index = (win_type < 4) ? win_cidx : 0;
    out.abort_marker = 1'b0;
    return out;
  endfunction

  // An MB whose descriptor was accepted but which was then dropped (a
  // malformed source packet). It still opens the picture at (0,0) and still
  // starts a slice, but stays unavailable to its neighbors.
  function void drop(tq_mb_in mb, tq_bank_cfg cfg);
    if (mb.mbx == 0 && mb.mby == 0) start_picture(cfg);
    cur_x = mb.mbx;
    cur_y = mb.mby;
    cur_addr = cur_y * pic_w + cur_x;
    if (mb.slice_start != 0 || cur_addr == 0) slice_first = cur_addr;
  endfunction

  function tq_mb_out abort_marker(int stream, int tag, int gen, int instance_id);
    tq_mb_out out = new();
    bit [127:0] header = 0;
    header[1:0] = 2'd1;
    header[4:2] = stream[2:0];
    header[8:5] = tag[3:0];
    header[27:25] = instance_id[2:0];
    header[35:28] = gen[7:0];
    out.rec.push_back(header);
    out.pix.push_back(header);
    out.mb_type = 0;
    out.cost = 0;
    out.abort_marker = 1'b1;
    return out;
  endfunction
endclass
