// =============================================================================
// tq_cabac_model_arith.svh : binary arithmetic encoder of the model
// =============================================================================

class tqc_arith;
  byte unsigned bytes[$];
  int bin_count;

  protected int unsigned low;
  protected int unsigned range;
  protected int outstanding;
  protected bit first_bit;
  protected bit [7:0] part;
  protected int part_bits;
  protected int state[1024];
  protected bit mps[1024];

  function new();
    start_slice(0, 0, 26);
  endfunction

  // ---------------------------------------------------------------------------
  // Slice start
  // ---------------------------------------------------------------------------
  // Contexts 0 to 275 are the ones of the subset (no 8x8 transform, frame
  // coding only). Context 276 is only coded in terminate mode.
  function void start_slice(bit p_slice, int init_idc, int slice_qp);
    int col;
    int qp;
    int pre;
    col = p_slice ? init_idc + 1 : 0;
    qp = slice_qp < 0 ? 0 : (slice_qp > 51 ? 51 : slice_qp);
    for (int ctx = 0; ctx < 1024; ctx++) begin
      state[ctx] = 0;
      mps[ctx] = 0;
    end
    for (int ctx = 0; ctx < 276; ctx++) begin
      // I slices have no table for the P-only contexts 11 to 59
      if (col == 0 && ctx >= 11 && ctx <= 59) continue;
      pre = ((tqc_init_m(col, ctx) * qp) >>> 4) + tqc_init_n(col, ctx);
      pre = pre < 1 ? 1 : (pre > 126 ? 126 : pre);
      if (pre <= 63) begin
        state[ctx] = 63 - pre;
        mps[ctx] = 0;
      end else begin
        state[ctx] = pre - 64;
        mps[ctx] = 1;
      end
    end
    low = 0;
    range = 510;
    outstanding = 0;
    first_bit = 1;
    part = 0;
    part_bits = 0;
    bytes.delete();
    bin_count = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Bit output
  // ---------------------------------------------------------------------------
  protected function void write_bit(bit b);
    part = {part[6:0], b};
    part_bits++;
    if (part_bits == 8) begin
      bytes.push_back(part);
      part = 0;
      part_bits = 0;
    end
  endfunction

  protected function void put_bit(bit b);
    if (first_bit) first_bit = 0;
    else write_bit(b);
    while (outstanding > 0) begin
      write_bit(!b);
      outstanding--;
    end
  endfunction

  protected function void renorm();
    while (range < 256) begin
      if (low < 256) put_bit(0);
      else if (low >= 512) begin
        low -= 512;
        put_bit(1);
      end else begin
        low -= 256;
        outstanding++;
      end
      range <<= 1;
      low <<= 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One bin
  // ---------------------------------------------------------------------------
  function void code(tqc_bin_t b);
    int unsigned lps;
    int ctx;
    ctx = b.ctx;
    bin_count++;
    case (b.mode)
      TQC_M_REGULAR: begin
        lps = tqc_range_lps(state[ctx], (range >> 6) & 3);
        range -= lps;
        if (b.val != mps[ctx]) begin
          low += range;
          range = lps;
          if (state[ctx] == 0) mps[ctx] = !mps[ctx];
          state[ctx] = tqc_trans_lps(state[ctx]);
        end else begin
          state[ctx] = tqc_trans_mps(state[ctx]);
        end
        renorm();
      end
      TQC_M_BYPASS: begin
        low <<= 1;
        if (b.val) low += range;
        if (low >= 1024) begin
          put_bit(1);
          low -= 1024;
        end else if (low < 512) begin
          put_bit(0);
        end else begin
          low -= 512;
          outstanding++;
        end
      end
      default: begin
        range -= 2;
        if (b.val) begin
          low += range;
          flush();
        end else begin
          renorm();
        end
      end
    endcase
  endfunction

  // The last bit written is the stop bit, then zero bits to the byte boundary.
  protected function void flush();
    range = 2;
    renorm();
    put_bit((low >> 9) & 1);
    write_bit((low >> 8) & 1);
    write_bit(1);
    while (part_bits != 0) write_bit(0);
  endfunction

  function int ctx_state(int ctx);
    return state[ctx];
  endfunction

  function bit ctx_mps(int ctx);
    return mps[ctx];
  endfunction
endclass
