// =============================================================================
// tq_model_cfg.svh : configuration bank contents of the model
// =============================================================================

// -----------------------------------------------------------------------------
// Standard constants
// -----------------------------------------------------------------------------
// Forward multipliers and dequantizer bases by QP mod 6, in position class
// order (0 both even, 1 both odd, 2 mixed).
localparam int STD_QUANT_COEF[6][3] = '{
  '{13107, 5243, 8066},
  '{11916, 4660, 7490},
  '{10082, 4194, 6554},
  '{ 9362, 3647, 5825},
  '{ 8192, 3355, 5243},
  '{ 7282, 2893, 4559}
};

localparam int STD_VBASE[6][3] = '{
  '{10, 16, 13},
  '{11, 18, 14},
  '{13, 20, 16},
  '{14, 23, 18},
  '{16, 25, 20},
  '{18, 29, 23}
};

// raster position of each zigzag scan position
localparam int ZIGZAG[16] = '{0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

// default scaling lists, zigzag order
localparam int DEFAULT_INTRA_LIST[16] = '{6, 13, 13, 20, 20, 20, 28, 28, 28, 28, 32, 32, 32, 37, 37, 42};
localparam int DEFAULT_INTER_LIST[16] = '{10, 14, 14, 20, 20, 20, 24, 24, 24, 24, 27, 27, 27, 30, 30, 34};

// chroma QP for qPI 30 to 51
localparam int STD_CQP_HIGH[22] = '{
  29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
  36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39
};

// luma4x4BlkIdx to raster block (4 y + x in 4x4 units)
localparam int BLK_RASTER[16] = '{0, 1, 4, 5, 2, 3, 6, 7, 8, 9, 12, 13, 10, 11, 14, 15};

function automatic int pos_class(int pos);
  int x = pos % 4;
  int y = pos / 4;
  if (x % 2 == 0 && y % 2 == 0) return 0;
  if (x % 2 == 1 && y % 2 == 1) return 1;
  return 2;
endfunction

// -----------------------------------------------------------------------------
// Bank contents
// -----------------------------------------------------------------------------
// One bank as firmware writes it. The scalar fields map to the bank registers
// (thr[0..2] are the raw THR0..THR2 words, cb/cr offsets are signed -12..12,
// policy 0 full and 1 pruned).
// Tables are indexed as in the table RAM layout: mf[list][qp mod 6][position],
// slist[list][position], vbase[qp mod 6][class], cqpmap[qPI], lambda[qp],
// token[cat][ctx][tc], level[cat][magnitude], last[cat][scan position].
//   load_defaults(variant)  0 flat lists and standard tables, 1 default
//                           scaling lists, 2 and up pseudo-random stress tables
//                           that also draw the rounding, mode bits and chroma
//                           QP offsets (picture fields are left alone)
//   scalar_words(w)         PIC_SIZE to THR2 register values
//   table_words(w)          the bank's 512-word table RAM image, free_words
//                           included
//   ls(list, qp, pos)       level scale weight x v that the engine forms
//   qp_chroma(qp, comp)     chroma QP of component 0 (Cb) or 1 (Cr)
//   t_mad() to neighbor_exit()  pruned-policy fields of THR0 to THR2
//   apply_plusargs()        policy and thresholds from the run options
class tq_bank_cfg;
  int width_mbs, height_mbs, pic_type, policy, pic_qp, cb_qp_offset, cr_qp_offset;
  int round_intra, round_inter;
  int bits_i4_mpm, bits_i4_rem, bits_mb_i4, bits_mb_i16;
  int bits_chroma[4];
  int bits_inter[4];
  int thr[3];
  int mf[6][6][16];
  int slist[6][16];
  int vbase[6][3];
  int cqpmap[52];
  int lambda[52];
  int token[5][4][17];
  int level[5][16];
  int last[5][16];
  bit [31:0] free_words[int];  // contents of words outside every table

  local int unsigned rng_state;

  function new();
    width_mbs    = 4;
    height_mbs   = 1;
    pic_type     = 0;
    policy       = 0;
    pic_qp       = 28;
    cb_qp_offset = 0;
    cr_qp_offset = 0;
    load_defaults(0);
  endfunction

  // xorshift32, so that both simulators build the same tables
  local function int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  local function int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function int ls(int list, int qp, int pos);
    return slist[list][pos] * vbase[qp % 6][pos_class(pos)];
  endfunction

  function int qp_chroma(int qp, int comp);
    int offset = (comp == 0) ? cb_qp_offset : cr_qp_offset;
    int index = qp + offset;
    if (index < 0) index = 0;
    if (index > 51) index = 51;
    return cqpmap[index];
  endfunction

  // Multipliers follow the lists, MF = quant_coef x 16 / weight.
  function void derive_mf();
    for (int list = 0; list < 6; list++)
      for (int q = 0; q < 6; q++)
        for (int pos = 0; pos < 16; pos++) begin
          int value = STD_QUANT_COEF[q][pos_class(pos)] * 16 / slist[list][pos];
          mf[list][q][pos] = (value > 65535) ? 65535 : value;
        end
  endfunction

  function void load_defaults(int variant);
    rng_state = 32'h9E3779B9 ^ (variant * 32'h85EBCA6B);
    if (rng_state == 0) rng_state = 1;

    // scaling lists
    for (int list = 0; list < 6; list++)
      for (int k = 0; k < 16; k++) begin
        if (variant == 0) slist[list][ZIGZAG[k]] = 16;
        else if (variant == 1)
          slist[list][ZIGZAG[k]] = (list < 3) ? DEFAULT_INTRA_LIST[k] : DEFAULT_INTER_LIST[k];
        else slist[list][ZIGZAG[k]] = random_range(4, 64);
      end
    derive_mf();

    // dequantizer base and chroma QP map
    for (int q = 0; q < 6; q++)
      for (int c = 0; c < 3; c++) vbase[q][c] = STD_VBASE[q][c];
    for (int i = 0; i < 52; i++) cqpmap[i] = (i < 30) ? i : STD_CQP_HIGH[i-30];

    // lambda, 14.2 fixed point
    for (int q = 0; q < 52; q++) begin
      real value = 0.85 * (2.0 ** ((q - 12) / 3.0)) * 4.0;
      int rounded = int'($floor(value + 0.5));
      lambda[q] = (rounded > 65535) ? 65535 : rounded;
    end

    // rate tables in quarter bits
    for (int cat = 0; cat < 5; cat++) begin
      for (int ctx = 0; ctx < 4; ctx++)
        for (int tc = 0; tc < 17; tc++) begin
          int value = 6 + 9 * tc + 6 * (3 - ctx);
          token[cat][ctx][tc] = (value > 255) ? 255 : value;
        end
      for (int m = 0; m < 16; m++) begin
        level[cat][m] = (m == 0) ? 0 : ((4 + 8 * m > 255) ? 255 : 4 + 8 * m);
        last[cat][m]  = 2 + 2 * m;
      end
    end

    round_intra  = 85;
    round_inter  = 43;
    bits_i4_mpm  = 4;
    bits_i4_rem  = 16;
    bits_mb_i4   = 4;
    bits_mb_i16  = 24;
    bits_chroma  = '{4, 12, 12, 20};
    bits_inter   = '{4, 12, 12, 28};
    thr          = '{32'h0010_0008, 32'h0004_0008, 32'h0000_0003};

    if (variant >= 2) begin
      for (int q = 0; q < 52; q++) lambda[q] = random_range(0, 65535);
      for (int cat = 0; cat < 5; cat++) begin
        for (int ctx = 0; ctx < 4; ctx++)
          for (int tc = 0; tc < 17; tc++) token[cat][ctx][tc] = random_range(0, 255);
        for (int m = 0; m < 16; m++) begin
          level[cat][m] = random_range(0, 255);
          last[cat][m]  = random_range(0, 255);
        end
      end
      round_intra  = random_range(0, 255);
      round_inter  = random_range(0, 255);
      bits_i4_mpm  = random_range(0, 255);
      bits_i4_rem  = random_range(0, 255);
      bits_mb_i4   = random_range(0, 255);
      bits_mb_i16  = random_range(0, 255);
      for (int i = 0; i < 4; i++) begin
        bits_chroma[i] = random_range(0, 255);
        bits_inter[i]  = random_range(0, 255);
      end
      cb_qp_offset = random_range(-12, 12);
      cr_qp_offset = random_range(-12, 12);
      set_thresholds(random_range(0, 12), random_range(0, 12), random_range(0, 12),
                     random_range(0, 40), random_range(0, 1), random_range(0, 1));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pruned-policy thresholds
  // ---------------------------------------------------------------------------
  function int t_mad();
    return thr[0] & 'hFFFF;
  endfunction

  function int t_madh();
    return (thr[0] >> 16) & 'hFFFF;
  endfunction

  function int t_madv();
    return thr[1] & 'hFFFF;
  endfunction

  function int t_close();
    return (thr[1] >> 16) & 'hFFFF;
  endfunction

  function bit early_term();
    return thr[2][0];
  endfunction

  function bit neighbor_exit();
    return thr[2][1];
  endfunction

  function void set_thresholds(int mad, int madh, int madv, int close, bit early, bit neighbor);
    thr[0] = (mad & 'hFFFF) | ((madh & 'hFFFF) << 16);
    thr[1] = (madv & 'hFFFF) | ((close & 'hFFFF) << 16);
    thr[2] = {30'd0, neighbor, early};
  endfunction

  // thresholds recommended for the pruned policy
  function void recommended_thresholds();
    set_thresholds(3, 0, 3, 0, 1'b1, 1'b0);
  endfunction

  // Run options: +POLICY=0|1, +THR=recommended, and +T_MAD, +T_MADH, +T_MADV,
  // +T_CLOSE, +EARLY_TERM, +NEIGHBOR_EXIT for single fields. A test can force
  // the policy of every bank it builds through forced_policy.
  static int forced_policy = -1;

  function void apply_plusargs();
    string preset;
    int value;
    if (forced_policy >= 0) policy = forced_policy;
    if ($value$plusargs("POLICY=%d", value)) policy = value & 1;
    if ($value$plusargs("THR=%s", preset) && preset == "recommended") recommended_thresholds();
    if ($value$plusargs("T_MAD=%d", value)) thr[0] = (thr[0] & 'hFFFF_0000) | (value & 'hFFFF);
    if ($value$plusargs("T_MADH=%d", value)) thr[0] = (thr[0] & 'hFFFF) | ((value & 'hFFFF) << 16);
    if ($value$plusargs("T_MADV=%d", value)) thr[1] = (thr[1] & 'hFFFF_0000) | (value & 'hFFFF);
    if ($value$plusargs("T_CLOSE=%d", value)) thr[1] = (thr[1] & 'hFFFF) | ((value & 'hFFFF) << 16);
    if ($value$plusargs("EARLY_TERM=%d", value)) thr[2][0] = value[0];
    if ($value$plusargs("NEIGHBOR_EXIT=%d", value)) thr[2][1] = value[0];
  endfunction

  function void scalar_words(output bit [31:0] w[9]);
    w[0] = (width_mbs & 'h1FF) | ((height_mbs & 'hFF) << 16);
    w[1] = (pic_type & 1) | ((policy & 1) << 1) | ((pic_qp & 'h3F) << 8)
         | ((cb_qp_offset & 'h1F) << 16) | ((cr_qp_offset & 'h1F) << 24);
    w[2] = (round_intra & 'hFF) | ((round_inter & 'hFF) << 8);
    w[3] = (bits_i4_mpm & 'hFF) | ((bits_i4_rem & 'hFF) << 8)
         | ((bits_mb_i4 & 'hFF) << 16) | ((bits_mb_i16 & 'hFF) << 24);
    w[4] = 0;
    w[5] = 0;
    for (int i = 0; i < 4; i++) begin
      w[4] |= (bits_chroma[i] & 'hFF) << (8 * i);
      w[5] |= (bits_inter[i] & 'hFF) << (8 * i);
    end
    for (int i = 0; i < 3; i++) w[6+i] = thr[i];
  endfunction

  local function void put(ref bit [31:0] w[512], input int base, input int index,
                          input int per_word, input int value);
    int width = 32 / per_word;
    int word = base + index / per_word;
    int lsb = (index % per_word) * width;
    bit [31:0] mask = ((64'd1 << width) - 1) << lsb;
    w[word] = (w[word] & ~mask) | ((value << lsb) & mask);
  endfunction

  function void table_words(output bit [31:0] w[512]);
    bit [31:0] image[512];
    for (int i = 0; i < 512; i++) image[i] = 0;
    for (int list = 0; list < 6; list++)
      for (int q = 0; q < 6; q++)
        for (int pos = 0; pos < 16; pos++) put(image, 'h000, (list * 6 + q) * 16 + pos, 2, mf[list][q][pos]);
    for (int list = 0; list < 6; list++)
      for (int pos = 0; pos < 16; pos++) put(image, 'h120, list * 16 + pos, 4, slist[list][pos]);
    for (int q = 0; q < 6; q++)
      for (int c = 0; c < 3; c++) put(image, 'h138, q * 4 + c, 4, vbase[q][c]);
    for (int i = 0; i < 52; i++) put(image, 'h140, i, 4, cqpmap[i]);
    for (int i = 0; i < 52; i++) put(image, 'h150, i, 2, lambda[i]);
    for (int cat = 0; cat < 5; cat++)
      for (int ctx = 0; ctx < 4; ctx++)
        for (int tc = 0; tc < 17; tc++) put(image, 'h170, (cat * 4 + ctx) * 17 + tc, 4, token[cat][ctx][tc]);
    for (int cat = 0; cat < 5; cat++)
      for (int m = 0; m < 16; m++) begin
        put(image, 'h1C8, cat * 16 + m, 4, level[cat][m]);
        put(image, 'h1DC, cat * 16 + m, 4, last[cat][m]);
      end
    foreach (free_words[i]) image[i] = free_words[i];
    w = image;
  endfunction
endclass
