// =============================================================================
// tq_cabac_model_residual.svh : residual block binarization and contexts
// =============================================================================

class tqc_residual;

  // ---------------------------------------------------------------------------
  // Context offsets per category
  // ---------------------------------------------------------------------------
  static function int cbf_base(int cat);
    return 85 + 4 * cat;
  endfunction

  static function int sig_base(int cat);
    case (cat)
      0: return 105;
      1: return 105 + 15;
      2: return 105 + 29;
      3: return 105 + 44;
      default: return 105 + 47;
    endcase
  endfunction

  static function int last_base(int cat);
    return sig_base(cat) + 61;
  endfunction

  static function int abs_base(int cat);
    case (cat)
      0: return 227;
      1: return 227 + 10;
      2: return 227 + 20;
      3: return 227 + 30;
      default: return 227 + 39;
    endcase
  endfunction

  static function tqc_bin_t regular(bit val, int ctx);
    tqc_bin_t b;
    b.val = val;
    b.mode = TQC_M_REGULAR;
    b.ctx = ctx[8:0];
    return b;
  endfunction

  static function tqc_bin_t bypass(bit val);
    tqc_bin_t b;
    b.val = val;
    b.mode = TQC_M_BYPASS;
    b.ctx = 0;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // residual_block_cabac
  // ---------------------------------------------------------------------------
  // Chroma DC of 4:2:0 has NumC8x8 of 1, so its map contexts are Min(i, 2).
  static function void block(int cat, int level[16], int max_num_coeff, bit code_cbf,
                             int cbf_ctx_inc, ref tqc_bin_t q[$]);
    int last;
    int map_inc;
    int eq1;
    int gt1;
    int value;
    int prefix;
    int suffix;
    int k;
    int magnitude;

    last = -1;
    for (int i = 0; i < max_num_coeff; i++) if (level[i] != 0) last = i;

    if (code_cbf) q.push_back(regular(last >= 0, cbf_base(cat) + cbf_ctx_inc));
    if (last < 0) return;

    // significance map
    for (int i = 0; i < max_num_coeff - 1; i++) begin
      map_inc = (cat == 3) ? (i < 2 ? i : 2) : i;
      q.push_back(regular(level[i] != 0, sig_base(cat) + map_inc));
      if (level[i] != 0) begin
        q.push_back(regular(i == last, last_base(cat) + map_inc));
        if (i == last) break;
      end
    end

    // levels in reverse scan order
    eq1 = 0;
    gt1 = 0;
    for (int i = last; i >= 0; i--) begin
      if (level[i] == 0) continue;
      magnitude = level[i] < 0 ? -level[i] : level[i];
      value = magnitude - 1;
      prefix = value < 14 ? value : 14;

      for (int bin = 0; bin < 14 && bin <= prefix; bin++) begin
        int inc;
        if (bin == 0) inc = (gt1 != 0) ? 0 : (1 + eq1 < 4 ? 1 + eq1 : 4);
        else inc = 5 + (gt1 < 4 - (cat == 3) ? gt1 : 4 - (cat == 3));
        q.push_back(regular(bin < prefix, abs_base(cat) + inc));
      end

      if (value >= 14) begin
        suffix = value - 14;
        k = 0;
        while (suffix >= (1 << k)) begin
          q.push_back(bypass(1));
          suffix -= 1 << k;
          k++;
        end
        q.push_back(bypass(0));
        while (k > 0) begin
          k--;
          q.push_back(bypass((suffix >> k) & 1));
        end
      end

      q.push_back(bypass(level[i] < 0));
      if (magnitude == 1) eq1++;
      else gt1++;
    end
  endfunction
endclass
