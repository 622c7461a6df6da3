// =============================================================================
// tq_model_fn.svh : block-level arithmetic of the model
// =============================================================================
// Blocks are int arrays in raster order (4 y + x). Availability words use the
// {C, D, B, A} bit order of the engine (bit 0 left, 1 top, 2 top-left,
// 3 top-right).

localparam int AV_LEFT     = 0;
localparam int AV_TOP      = 1;
localparam int AV_TOPLEFT  = 2;
localparam int AV_TOPRIGHT = 3;

localparam longint unsigned COST_MAX = 64'hFFFF_FFFF;

// -----------------------------------------------------------------------------
// Clips, saturation and logarithm
// -----------------------------------------------------------------------------
function automatic int clip(int low, int high, int value);
  if (value < low) return low;
  if (value > high) return high;
  return value;
endfunction

function automatic int clip16(longint value);
  if (value < -32768) return -32768;
  if (value > 32767) return 32767;
  return int'(value);
endfunction

function automatic int abs_int(int value);
  return (value < 0) ? -value : value;
endfunction

function automatic int sat_rate(int value);
  return (value > 65535) ? 65535 : value;
endfunction

function automatic longint unsigned sat_cost(longint unsigned value);
  return (value > COST_MAX) ? COST_MAX : value;
endfunction

function automatic int floor_log2(int value);
  int result = 0;
  while (value > 1) begin
    value = value >> 1;
    result++;
  end
  return result;
endfunction

// -----------------------------------------------------------------------------
// Luma 4x4 prediction
// -----------------------------------------------------------------------------
// top[0..7] are p[0..7,-1], left[0..3] p[-1,0..3]. The caller applies the
// copy of p[3,-1] into E to H (i4_neighbors does).
function automatic bit i4_mode_ok(int mode, int av);
  bit left = av[AV_LEFT];
  bit top = av[AV_TOP];
  bit corner = av[AV_TOPLEFT];
  case (mode)
    0, 3, 7: return top;
    1, 8:    return left;
    2:       return 1'b1;
    4, 5, 6: return top && left && corner;
    default: return 1'b0;
  endcase
endfunction

function automatic void pred_i4(input int mode, input int top[8], input int left[4],
                                input int topleft, input int av, output int pred[16]);
  int pt[9];  // pt[i + 1] = p[i, -1], i = -1..7
  int pl[5];  // pl[j + 1] = p[-1, j], j = -1..3
  pt[0] = topleft;
  pl[0] = topleft;
  for (int i = 0; i < 8; i++) pt[i+1] = top[i];
  for (int j = 0; j < 4; j++) pl[j+1] = left[j];

  for (int y = 0; y < 4; y++)
    for (int x = 0; x < 4; x++) begin
      int value = 0;
      int z;
      case (mode)
        0: value = pt[x+1];
        1: value = pl[y+1];
        2: begin
          int sum_top = pt[1] + pt[2] + pt[3] + pt[4];
          int sum_left = pl[1] + pl[2] + pl[3] + pl[4];
          if (av[AV_TOP] && av[AV_LEFT]) value = (sum_top + sum_left + 4) >> 3;
          else if (av[AV_LEFT]) value = (sum_left + 2) >> 2;
          else if (av[AV_TOP]) value = (sum_top + 2) >> 2;
          else value = 128;
        end
        3: begin
          if (x == 3 && y == 3) value = (pt[7] + 3 * pt[8] + 2) >> 2;
          else value = (pt[x+y+1] + 2 * pt[x+y+2] + pt[x+y+3] + 2) >> 2;
        end
        4: begin
          if (x > y) value = (pt[x-y-1] + 2 * pt[x-y] + pt[x-y+1] + 2) >> 2;
          else if (x < y) value = (pl[y-x-1] + 2 * pl[y-x] + pl[y-x+1] + 2) >> 2;
          else value = (pt[1] + 2 * pt[0] + pl[1] + 2) >> 2;
        end
        5: begin
          z = 2 * x - y;
          if (z >= 0 && z % 2 == 0) value = (pt[x-(y>>1)] + pt[x-(y>>1)+1] + 1) >> 1;
          else if (z >= 0) value = (pt[x-(y>>1)-1] + 2 * pt[x-(y>>1)] + pt[x-(y>>1)+1] + 2) >> 2;
          else if (z == -1) value = (pl[1] + 2 * pl[0] + pt[1] + 2) >> 2;
          else value = (pl[y] + 2 * pl[y-1] + pl[y-2] + 2) >> 2;
        end
        6: begin
          z = 2 * y - x;
          if (z >= 0 && z % 2 == 0) value = (pl[y-(x>>1)] + pl[y-(x>>1)+1] + 1) >> 1;
          else if (z >= 0) value = (pl[y-(x>>1)-1] + 2 * pl[y-(x>>1)] + pl[y-(x>>1)+1] + 2) >> 2;
          else if (z == -1) value = (pl[1] + 2 * pl[0] + pt[1] + 2) >> 2;
          else value = (pt[x] + 2 * pt[x-1] + pt[x-2] + 2) >> 2;
        end
        7: begin
          if (y % 2 == 0) value = (pt[x+(y>>1)+1] + pt[x+(y>>1)+2] + 1) >> 1;
          else value = (pt[x+(y>>1)+1] + 2 * pt[x+(y>>1)+2] + pt[x+(y>>1)+3] + 2) >> 2;
        end
        8: begin
          z = x + 2 * y;
          if (z < 5 && z % 2 == 0) value = (pl[y+(x>>1)+1] + pl[y+(x>>1)+2] + 1) >> 1;
          else if (z < 5) value = (pl[y+(x>>1)+1] + 2 * pl[y+(x>>1)+2] + pl[y+(x>>1)+3] + 2) >> 2;
          else if (z == 5) value = (pl[3] + 3 * pl[4] + 2) >> 2;
          else value = pl[4];
        end
        default: value = 0;
      endcase
      pred[4*y+x] = value;
    end
endfunction

// Neighbor samples of luma block blk (luma4x4BlkIdx) from the MB context and
// the reconstruction of earlier blocks of the same MB (rec, 16x16 raster).
// mb_top holds 20 samples: the row above and the four top-right samples.
function automatic void i4_neighbors(input int mb_top[20], input int mb_left[16],
                                     input int mb_topleft, input int mb_av,
                                     input int rec[256], input int blk,
                                     output int top[8], output int left[4],
                                     output int topleft, output int av);
  int raster = BLK_RASTER[blk];
  int bx = raster % 4;
  int by = raster / 4;
  int x0 = 4 * bx;
  int y0 = 4 * by;
  bit left_ok, top_ok, corner_ok, right_ok;

  left_ok = (bx > 0) || mb_av[AV_LEFT];
  top_ok = (by > 0) || mb_av[AV_TOP];
  if (bx > 0 && by > 0) corner_ok = 1'b1;
  else if (by > 0) corner_ok = mb_av[AV_LEFT];
  else if (bx > 0) corner_ok = mb_av[AV_TOP];
  else corner_ok = mb_av[AV_TOPLEFT];
  if (by == 0) right_ok = (bx < 3) ? mb_av[AV_TOP] : mb_av[AV_TOPRIGHT];
  else if (bx == 3) right_ok = 1'b0;
  else begin
    // the block above-right must come earlier in luma4x4BlkIdx order
    int above_right = 4 * (by - 1) + bx + 1;
    int index = 0;
    for (int k = 0; k < 16; k++) if (BLK_RASTER[k] == above_right) index = k;
    right_ok = (index < blk);
  end

  for (int i = 0; i < 8; i++) begin
    int x = x0 + i;
    if (by == 0) top[i] = (x < 20) ? mb_top[x] : 0;
    else top[i] = (x < 16) ? rec[16*(y0-1)+x] : 0;
  end
  if (top_ok && !right_ok)
    for (int i = 4; i < 8; i++) top[i] = top[3];
  for (int j = 0; j < 4; j++) left[j] = (bx == 0) ? mb_left[y0+j] : rec[16*(y0+j)+x0-1];
  if (bx == 0 && by == 0) topleft = mb_topleft;
  else if (by == 0) topleft = mb_top[x0-1];
  else if (bx == 0) topleft = mb_left[y0-1];
  else topleft = rec[16*(y0-1)+x0-1];

  av = 0;
  av[AV_LEFT] = left_ok;
  av[AV_TOP] = top_ok;
  av[AV_TOPLEFT] = corner_ok;
  av[AV_TOPRIGHT] = right_ok && top_ok;
endfunction

// -----------------------------------------------------------------------------
// Luma 16x16 and chroma prediction
// -----------------------------------------------------------------------------
function automatic bit i16_mode_ok(int mode, int av);
  case (mode)
    0: return av[AV_TOP];
    1: return av[AV_LEFT];
    2: return 1'b1;
    3: return av[AV_TOP] && av[AV_LEFT] && av[AV_TOPLEFT];
    default: return 1'b0;
  endcase
endfunction

// chroma modes: 0 DC, 1 horizontal, 2 vertical, 3 plane
function automatic bit chroma_mode_ok(int mode, int av);
  case (mode)
    0: return 1'b1;
    1: return av[AV_LEFT];
    2: return av[AV_TOP];
    3: return av[AV_TOP] && av[AV_LEFT] && av[AV_TOPLEFT];
    default: return 1'b0;
  endcase
endfunction

function automatic void pred_i16(input int mode, input int top[16], input int left[16],
                                 input int topleft, input int av, output int pred[256]);
  int sum_top = 0;
  int sum_left = 0;
  int dc;
  int grad_h = 0;
  int grad_v = 0;
  int a, b, c;
  for (int i = 0; i < 16; i++) begin
    sum_top += top[i];
    sum_left += left[i];
  end
  if (av[AV_TOP] && av[AV_LEFT]) dc = (sum_top + sum_left + 16) >> 5;
  else if (av[AV_LEFT]) dc = (sum_left + 8) >> 4;
  else if (av[AV_TOP]) dc = (sum_top + 8) >> 4;
  else dc = 128;
  for (int k = 0; k < 8; k++) begin
    int far_top = (6 - k >= 0) ? top[6-k] : topleft;
    int far_left = (6 - k >= 0) ? left[6-k] : topleft;
    grad_h += (k + 1) * (top[8+k] - far_top);
    grad_v += (k + 1) * (left[8+k] - far_left);
  end
  a = 16 * (left[15] + top[15]);
  b = (5 * grad_h + 32) >>> 6;
  c = (5 * grad_v + 32) >>> 6;
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
      case (mode)
        0: pred[16*y+x] = top[x];
        1: pred[16*y+x] = left[y];
        2: pred[16*y+x] = dc;
        default: pred[16*y+x] = clip(0, 255, (a + b * (x - 7) + c * (y - 7) + 16) >>> 5);
      endcase
endfunction

function automatic void pred_chroma(input int mode, input int top[8], input int left[8],
                                    input int topleft, input int av, output int pred[64]);
  int grad_h = 0;
  int grad_v = 0;
  int a, b, c;
  for (int k = 0; k < 4; k++) begin
    int far_top = (2 - k >= 0) ? top[2-k] : topleft;
    int far_left = (2 - k >= 0) ? left[2-k] : topleft;
    grad_h += (k + 1) * (top[4+k] - far_top);
    grad_v += (k + 1) * (left[4+k] - far_left);
  end
  a = 16 * (left[7] + top[7]);
  b = (34 * grad_h + 32) >>> 6;
  c = (34 * grad_v + 32) >>> 6;
  for (int blk = 0; blk < 4; blk++) begin
    int bx = blk % 2;
    int by = blk / 2;
    int sum_top = 0;
    int sum_left = 0;
    int dc;
    bit top_ok = av[AV_TOP];
    bit left_ok = av[AV_LEFT];
    for (int i = 0; i < 4; i++) begin
      sum_top += top[4*bx+i];
      sum_left += left[4*by+i];
    end
    if (bx == by) begin
      if (top_ok && left_ok) dc = (sum_top + sum_left + 4) >> 3;
      else if (left_ok) dc = (sum_left + 2) >> 2;
      else if (top_ok) dc = (sum_top + 2) >> 2;
      else dc = 128;
    end else if (bx == 1) begin
      if (top_ok) dc = (sum_top + 2) >> 2;
      else if (left_ok) dc = (sum_left + 2) >> 2;
      else dc = 128;
    end else begin
      if (left_ok) dc = (sum_left + 2) >> 2;
      else if (top_ok) dc = (sum_top + 2) >> 2;
      else dc = 128;
    end
    for (int j = 0; j < 4; j++)
      for (int i = 0; i < 4; i++) begin
        int x = 4 * bx + i;
        int y = 4 * by + j;
        case (mode)
          0: pred[8*y+x] = dc;
          1: pred[8*y+x] = left[y];
          2: pred[8*y+x] = top[x];
          default: pred[8*y+x] = clip(0, 255, (a + b * (x - 3) + c * (y - 3) + 16) >>> 5);
        endcase
      end
  end
endfunction

// 4x4 block bx, by (raster 0..15 for luma, 0..3 for chroma) out of an MB plane
function automatic void take_block(input int plane[256], input int stride, input int blk,
                                   output int block[16]);
  int per_row = stride / 4;
  int x0 = 4 * (blk % per_row);
  int y0 = 4 * (blk / per_row);
  for (int y = 0; y < 4; y++)
    for (int x = 0; x < 4; x++) block[4*y+x] = plane[stride*(y0+y)+x0+x];
endfunction

function automatic void put_block(ref int plane[256], input int stride, input int blk,
                                  input int block[16]);
  int per_row = stride / 4;
  int x0 = 4 * (blk % per_row);
  int y0 = 4 * (blk / per_row);
  for (int y = 0; y < 4; y++)
    for (int x = 0; x < 4; x++) plane[stride*(y0+y)+x0+x] = block[4*y+x];
endfunction

// -----------------------------------------------------------------------------
// Transforms, quantizer and dequantizer
// -----------------------------------------------------------------------------
function automatic void fwd4x4(input int r[16], output int w[16]);
  int tmp[16];
  for (int y = 0; y < 4; y++) begin
    int s03 = r[4*y+0] + r[4*y+3];
    int d03 = r[4*y+0] - r[4*y+3];
    int s12 = r[4*y+1] + r[4*y+2];
    int d12 = r[4*y+1] - r[4*y+2];
    tmp[4*y+0] = s03 + s12;
    tmp[4*y+1] = 2 * d03 + d12;
    tmp[4*y+2] = s03 - s12;
    tmp[4*y+3] = d03 - 2 * d12;
  end
  for (int x = 0; x < 4; x++) begin
    int s03 = tmp[x] + tmp[12+x];
    int d03 = tmp[x] - tmp[12+x];
    int s12 = tmp[4+x] + tmp[8+x];
    int d12 = tmp[4+x] - tmp[8+x];
    w[x] = s03 + s12;
    w[4+x] = 2 * d03 + d12;
    w[8+x] = s03 - s12;
    w[12+x] = d03 - 2 * d12;
  end
endfunction

function automatic int quant_coef(int w, int mf, int qp, int round);
  int qbits = 15 + qp / 6;
  longint f = longint'(round) << (qbits - 8);
  longint magnitude = (longint'(abs_int(w)) * mf + f) >> qbits;
  return (w < 0) ? -int'(magnitude) : int'(magnitude);
endfunction

// Quantize 16 positions. dc_zero clears position 0 for the DC paths.
function automatic void quant4x4(input int w[16], input int mf[16], input int qp,
                                 input int round, input bit dc_zero, output int z[16]);
  for (int i = 0; i < 16; i++) z[i] = quant_coef(w[i], mf[i], qp, round);
  if (dc_zero) z[0] = 0;
endfunction

function automatic int dequant_coef(int z, int ls, int qp);
  longint product = longint'(z) * ls;
  if (qp >= 24) return clip16(product << (qp / 6 - 4));
  return clip16((product + (longint'(1) << (3 - qp / 6))) >>> (4 - qp / 6));
endfunction

function automatic void dequant4x4(input int z[16], input int ls[16], input int qp,
                                   output int d[16]);
  for (int i = 0; i < 16; i++) d[i] = dequant_coef(z[i], ls[i], qp);
endfunction

function automatic void inv4x4(input int d[16], output int res[16]);
  int tmp[16];
  for (int y = 0; y < 4; y++) begin
    int e0 = d[4*y+0] + d[4*y+2];
    int e1 = d[4*y+0] - d[4*y+2];
    int e2 = (d[4*y+1] >>> 1) - d[4*y+3];
    int e3 = d[4*y+1] + (d[4*y+3] >>> 1);
    tmp[4*y+0] = e0 + e3;
    tmp[4*y+1] = e1 + e2;
    tmp[4*y+2] = e1 - e2;
    tmp[4*y+3] = e0 - e3;
  end
  for (int x = 0; x < 4; x++) begin
    int e0 = tmp[x] + tmp[8+x];
    int e1 = tmp[x] - tmp[8+x];
    int e2 = (tmp[4+x] >>> 1) - tmp[12+x];
    int e3 = tmp[4+x] + (tmp[12+x] >>> 1);
    res[x] = (e0 + e3 + 32) >>> 6;
    res[4+x] = (e1 + e2 + 32) >>> 6;
    res[8+x] = (e1 - e2 + 32) >>> 6;
    res[12+x] = (e0 - e3 + 32) >>> 6;
  end
endfunction

function automatic void hadamard4x4(input int c[16], output int t[16]);
  int tmp[16];
  for (int y = 0; y < 4; y++) begin
    int s01 = c[4*y+0] + c[4*y+1];
    int d01 = c[4*y+0] - c[4*y+1];
    int s23 = c[4*y+2] + c[4*y+3];
    int d23 = c[4*y+2] - c[4*y+3];
    tmp[4*y+0] = s01 + s23;
    tmp[4*y+1] = s01 - s23;
    tmp[4*y+2] = d01 - d23;
    tmp[4*y+3] = d01 + d23;
  end
  for (int x = 0; x < 4; x++) begin
    int s01 = tmp[x] + tmp[4+x];
    int d01 = tmp[x] - tmp[4+x];
    int s23 = tmp[8+x] + tmp[12+x];
    int d23 = tmp[8+x] - tmp[12+x];
    t[x] = s01 + s23;
    t[4+x] = s01 - s23;
    t[8+x] = d01 - d23;
    t[12+x] = d01 + d23;
  end
endfunction

// Luma DC path: c holds W[0] of the 16 blocks by block position (raster).
// z are the DC levels and dc the dequantized values for position 0.
function automatic void luma_dc(input int c[16], input int mf0, input int ls0, input int qp,
                                input int round, output int z[16], output int dc[16]);
  int t[16];
  int g[16];
  int qbits = 15 + qp / 6;
  longint f = longint'(round) << (qbits - 8);
  hadamard4x4(c, t);
  for (int i = 0; i < 16; i++) begin
    longint magnitude;
    t[i] = t[i] >>> 1;
    magnitude = (longint'(abs_int(t[i])) * mf0 + 2 * f) >> (qbits + 1);
    z[i] = (t[i] < 0) ? -int'(magnitude) : int'(magnitude);
  end
  hadamard4x4(z, g);
  for (int i = 0; i < 16; i++) begin
    longint product;
    g[i] = clip16(g[i]);
    product = longint'(g[i]) * ls0;
    if (qp >= 36) dc[i] = clip16(product << (qp / 6 - 6));
    else dc[i] = clip16((product + (longint'(1) << (5 - qp / 6))) >>> (6 - qp / 6));
  end
endfunction

// Chroma DC path: c holds W[0] of the four blocks of one component, raster.
function automatic void chroma_dc(input int c[4], input int mf0, input int ls0, input int qpc,
                                  input int round, output int z[4], output int dc[4]);
  int t[4];
  int g[4];
  int qbits = 15 + qpc / 6;
  longint f = longint'(round) << (qbits - 8);
  t[0] = c[0] + c[1] + c[2] + c[3];
  t[1] = c[0] - c[1] + c[2] - c[3];
  t[2] = c[0] + c[1] - c[2] - c[3];
  t[3] = c[0] - c[1] - c[2] + c[3];
  for (int i = 0; i < 4; i++) begin
    longint magnitude = (longint'(abs_int(t[i])) * mf0 + 2 * f) >> (qbits + 1);
    z[i] = (t[i] < 0) ? -int'(magnitude) : int'(magnitude);
  end
  g[0] = z[0] + z[1] + z[2] + z[3];
  g[1] = z[0] - z[1] + z[2] - z[3];
  g[2] = z[0] + z[1] - z[2] - z[3];
  g[3] = z[0] - z[1] - z[2] + z[3];
  for (int i = 0; i < 4; i++) dc[i] = clip16(((longint'(g[i]) * ls0) << (qpc / 6)) >>> 5);
endfunction

// One pass of the TQR loop for one block. With dc_zero the level at
// position 0 is cleared and dc_value replaces the dequantized DC.
function automatic void tqr_block(input int src[16], input int pred[16], input int mf[16],
                                  input int ls[16], input int qp, input int round,
                                  input bit dc_zero, input int dc_value,
                                  output int lev[16], output int rec[16]);
  int r[16];
  int w[16];
  int d[16];
  int res[16];
  for (int i = 0; i < 16; i++) r[i] = src[i] - pred[i];
  fwd4x4(r, w);
  quant4x4(w, mf, qp, round, dc_zero, lev);
  dequant4x4(lev, ls, qp, d);
  if (dc_zero) d[0] = dc_value;
  inv4x4(d, res);
  for (int i = 0; i < 16; i++) rec[i] = clip(0, 255, pred[i] + res[i]);
endfunction

function automatic int block_dc(input int src[16], input int pred[16]);
  int sum = 0;
  for (int i = 0; i < 16; i++) sum += src[i] - pred[i];
  return sum;
endfunction

function automatic int block_ssd(input int src[16], input int rec[16]);
  int sum = 0;
  for (int i = 0; i < 16; i++) sum += (src[i] - rec[i]) * (src[i] - rec[i]);
  return sum;
endfunction

// -----------------------------------------------------------------------------
// Rate
// -----------------------------------------------------------------------------
function automatic int context_class(bit a_ok, int na, bit b_ok, int nb);
  int nc;
  if (a_ok && b_ok) nc = (na + nb + 1) >> 1;
  else if (a_ok) nc = na;
  else if (b_ok) nc = nb;
  else nc = 0;
  if (nc < 2) return 0;
  if (nc < 4) return 1;
  if (nc < 8) return 2;
  return 3;
endfunction

function automatic int mvd_bits(int v);
  int k = (v > 0) ? 2 * v - 1 : -2 * v;
  return 4 * (2 * floor_log2(k + 1) + 1);
endfunction

// total_coeff of a block in the count of its category: AC categories skip
// position 0, chroma DC counts lev[0..3]
function automatic int total_coeff(input int lev[16], input int cat);
  int count = 0;
  int first = (cat == 1 || cat == 4) ? 1 : 0;
  int size = (cat == 3) ? 4 : 16;
  for (int i = first; i < size; i++) if (lev[i] != 0) count++;
  return count;
endfunction

// Rate of one block in quarter bits. lev is raster except for chroma DC,
// where lev[0..3] are c0..c3.
function automatic int block_rate(input int lev[16], input int cat, input int ctx,
                                  tq_bank_cfg cfg);
  int first = (cat == 1 || cat == 4) ? 1 : 0;
  int size = (cat == 3) ? 4 : 16;
  int tc = 0;
  int last_pos = 0;
  int sum = 0;
  for (int k = first; k < size; k++) begin
    int value = (cat == 3) ? lev[k] : lev[ZIGZAG[k]];
    if (value != 0) begin
      int m = abs_int(value);
      tc++;
      last_pos = k;
      if (m < 15) sum += cfg.level[cat][m];
      else sum += cfg.level[cat][15] + 4 * (2 * floor_log2(m - 14) + 1);
    end
  end
  if (tc == 0) return cfg.token[cat][ctx][0];
  return sat_rate(cfg.token[cat][ctx][tc] + cfg.last[cat][last_pos] + sum);
endfunction

function automatic longint unsigned lambda_rate(int lambda, int rate);
  return (longint'(lambda) * rate) >> 4;
endfunction

// -----------------------------------------------------------------------------
// Pruned policy
// -----------------------------------------------------------------------------
// Similar-predicted-pixel cost of every I4 mode from the source block alone.
// Pixels a to p are src[0] to src[15].
function automatic void spp_costs(input int src[16], output int cost[9]);
  int a = src[0], b = src[1], c = src[2], d = src[3];
  int e = src[4], f = src[5], g = src[6], h = src[7];
  int i = src[8], j = src[9], k = src[10], l = src[11];
  int m = src[12], n = src[13], o = src[14], p = src[15];
  cost[0] = abs_int(a - m) + abs_int(b - n) + abs_int(c - o) + abs_int(d - p)
          + abs_int(e - m) + abs_int(d - l);
  cost[1] = abs_int(a - d) + abs_int(e - h) + abs_int(i - l) + abs_int(m - p)
          + abs_int(b - d) + abs_int(m - o);
  cost[2] = abs_int(a - p) + abs_int(d - m) + abs_int(f - p) + abs_int(g - m)
          + abs_int(e - l) + abs_int(h - i);
  cost[3] = abs_int(d - m) + abs_int(c - i) + abs_int(h - n) + abs_int(j - d)
          + abs_int(g - m);
  cost[4] = abs_int(a - p) + abs_int(b - l) + abs_int(e - o) + abs_int(f - p)
          + abs_int(a - k);
  cost[5] = abs_int(a - j) + abs_int(e - n) + abs_int(b - k) + abs_int(f - o)
          + abs_int(c - l) + abs_int(g - p);
  cost[6] = abs_int(a - g) + abs_int(b - h) + abs_int(e - k) + abs_int(f - l)
          + abs_int(i - o) + abs_int(j - p);
  cost[7] = abs_int(b - i) + abs_int(f - m) + abs_int(c - j) + abs_int(g - n)
          + abs_int(d - k) + abs_int(h - n);
  cost[8] = abs_int(d - f) + abs_int(c - e) + abs_int(h - j) + abs_int(g - i)
          + abs_int(l - n) + abs_int(k - m);
endfunction

// Lowest and second-lowest SPP cost among the available modes, a tie to the
// lower mode. m2 is -1 when DC is the only available mode.
function automatic void spp_rank(input int cost[9], input int av, output int m1,
                                 output int mc1, output int m2, output int mc2);
  m1 = -1;
  m2 = -1;
  for (int mode = 0; mode < 9; mode++)
    if (i4_mode_ok(mode, av) && (m1 < 0 || cost[mode] < cost[m1])) m1 = mode;
  for (int mode = 0; mode < 9; mode++)
    if (mode != m1 && i4_mode_ok(mode, av) && (m2 < 0 || cost[mode] < cost[m2])) m2 = mode;
  mc1 = cost[m1];
  mc2 = (m2 < 0) ? 0 : cost[m2];
endfunction

// Reference checks on the reconstructed samples A to D (top[0..3]), I to L
// (left[0..3]) and M (topleft). A check whose samples are unavailable fails.
function automatic void reference_checks(input int top[8], input int left[4], input int topleft,
                                         input int av, input int t_mad, input int t_madh,
                                         input int t_madv, output bit mad_pass,
                                         output bit madh_pass, output bit madv_pass);
  bit top_ok = av[AV_TOP];
  bit left_ok = av[AV_LEFT];
  bit all_ok = av[AV_TOP] && av[AV_LEFT] && av[AV_TOPLEFT];
  longint sum_h = abs_int(top[0] - top[1]) + abs_int(top[1] - top[2]) + abs_int(top[2] - top[3]);
  longint sum_v = abs_int(left[0] - left[1]) + abs_int(left[1] - left[2])
                + abs_int(left[2] - left[3]);
  longint sum_c = abs_int(topleft - top[0]) + abs_int(topleft - left[0]);
  longint sum = (top_ok ? sum_h : 0) + (left_ok ? sum_v : 0) + (all_ok ? sum_c : 0);
  longint count = (top_ok ? 3 : 0) + (left_ok ? 3 : 0) + (all_ok ? 2 : 0);
  mad_pass  = (count > 0) && (sum < longint'(t_mad) * count);
  madh_pass = top_ok && (sum_h < 3 * longint'(t_madh));
  madv_pass = left_ok && (sum_v < 3 * longint'(t_madv));
endfunction

// Neighbors in the circular direction order 8, 1, 6, 4, 5, 0, 7, 3. DC has none.
function automatic bit i4_adjacent(int mode_a, int mode_b);
  int order[9] = '{-1, -1, -1, -1, -1, -1, -1, -1, -1};
  order[8] = 0;
  order[1] = 1;
  order[6] = 2;
  order[4] = 3;
  order[5] = 4;
  order[0] = 5;
  order[7] = 6;
  order[3] = 7;
  if (mode_a < 0 || mode_a > 8 || mode_b < 0 || mode_b > 8) return 1'b0;
  if (order[mode_a] < 0 || order[mode_b] < 0) return 1'b0;
  return abs_int(order[mode_a] - order[mode_b]) == 1 || abs_int(order[mode_a] - order[mode_b]) == 7;
endfunction

// Candidate list of one block in the pruned policy as flags by mode, and the
// rule (1 to 7) that gave it. mode_a and mode_b are the left and top block
// modes without the DC substitution (-1 for none), mpm the most probable mode.
// p_to_dc is set when rule 7 lists DC in place of an unavailable MPM.
function automatic int i4_candidate_list(input int src[16], input int top[8], input int left[4],
                                         input int topleft, input int av, input int mode_a,
                                         input int mode_b, input int mpm, input tq_bank_cfg cfg,
                                         output bit listed[9], output bit p_to_dc);
  int spp[9];
  int m1, mc1, m2, mc2;
  int rule;
  bit mad_pass, madh_pass, madv_pass;
  for (int mode = 0; mode < 9; mode++) listed[mode] = 1'b0;
  p_to_dc = 1'b0;
  spp_costs(src, spp);
  spp_rank(spp, av, m1, mc1, m2, mc2);
  reference_checks(top, left, topleft, av, cfg.t_mad(), cfg.t_madh(), cfg.t_madv(), mad_pass,
                   madh_pass, madv_pass);

  if (m2 < 0) rule = 1;
  else if (mad_pass) rule = 2;
  else if (madh_pass && (m1 == 0 || m1 == 3 || m1 == 7)) rule = 3;
  else if (madv_pass && (m1 == 1 || m1 == 8)) rule = 4;
  else if (cfg.neighbor_exit() && (mode_a == m1 || mode_b == m1)) rule = 5;
  else if (mc2 - mc1 < cfg.t_close() && i4_adjacent(m1, m2)) rule = 6;
  else rule = 7;

  listed[m1] = 1'b1;
  if (rule == 7) begin
    listed[m2] = 1'b1;
    listed[i4_mode_ok(mpm, av) ? mpm : 2] = 1'b1;
    p_to_dc = !i4_mode_ok(mpm, av);
  end
  return rule;
endfunction

// 16x16 SATD of one I16 prediction: AC of every block's Hadamard plus the
// second Hadamard over the block DCs shifted right by 2.
function automatic int satd16(input int src[256], input int pred[256]);
  int dc[16];
  int second[16];
  int total = 0;
  for (int raster = 0; raster < 16; raster++) begin
    int sb[16], pb[16], r[16], t[16];
    take_block(src, 16, raster, sb);
    take_block(pred, 16, raster, pb);
    for (int i = 0; i < 16; i++) r[i] = sb[i] - pb[i];
    hadamard4x4(r, t);
    for (int i = 1; i < 16; i++) total += abs_int(t[i]);
    dc[raster] = t[0] >>> 2;
  end
  hadamard4x4(dc, second);
  for (int i = 0; i < 16; i++) total += abs_int(second[i]);
  return total;
endfunction
