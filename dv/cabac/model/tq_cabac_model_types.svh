// =============================================================================
// tq_cabac_model_types.svh : queue entries, NAL units and records of the model
// =============================================================================

// -----------------------------------------------------------------------------
// Slice queue entry
// -----------------------------------------------------------------------------
// hdr holds the header bits in order, NAL header first. hdr_word(i) gives the
// HDRi register value, header bit 32i in bit 31.
class tqc_entry_t;
  bit hdr[$];
  int hdr_bits;
  int slice_type;
  int slice_qp;
  int init_idc;
  int tag;
  bit last_slice;
  int first_x;
  int first_y;
  int width;
  int height;

  function void put_bits(longint unsigned value, int count);
    for (int i = count - 1; i >= 0; i--) hdr.push_back((value >> i) & 1);
    hdr_bits = hdr.size();
  endfunction

  function bit [31:0] hdr_word(int index);
    bit [31:0] word = 0;
    for (int i = 0; i < 32; i++)
      if (32 * index + i < hdr.size()) word[31-i] = hdr[32*index+i];
    return word;
  endfunction

  function bit [31:0] slice_a();
    bit [31:0] word = 0;
    word[10:0]  = hdr_bits[10:0];
    word[11]    = slice_type[0];
    word[17:12] = slice_qp[5:0];
    word[19:18] = init_idc[1:0];
    word[23:20] = tag[3:0];
    word[24]    = last_slice;
    return word;
  endfunction

  function bit [31:0] slice_b();
    return {16'd0, first_y[7:0], first_x[7:0]};
  endfunction

  function bit [31:0] slice_c();
    return {8'd0, height[7:0], 7'd0, width[8:0]};
  endfunction

  function tqc_entry_t copy();
    tqc_entry_t e = new();
    e.hdr = hdr;
    e.hdr_bits = hdr_bits;
    e.slice_type = slice_type;
    e.slice_qp = slice_qp;
    e.init_idc = init_idc;
    e.tag = tag;
    e.last_slice = last_slice;
    e.first_x = first_x;
    e.first_y = first_y;
    e.width = width;
    e.height = height;
    return e;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Output NAL unit
// -----------------------------------------------------------------------------
// data holds the start code and every byte after it. A unit with discard set
// is the one that ends a cut picture; only its start code is specified.
// may_drop marks a complete unit of a picture that was cut later: the coder
// may instead have cut the picture before this unit ended, so the units of a
// cut picture on the output are a prefix of its complete units followed by
// the discard unit.
class tqc_nal_t;
  int stream;
  int tag;
  bit eop;
  bit discard;
  bit may_drop;
  int bin_count;
  int zero_words;
  byte unsigned data[$];
endclass

// -----------------------------------------------------------------------------
// Record fields
// -----------------------------------------------------------------------------
// Levels are in zigzag order as the record lists them: luma[blkIdx][k],
// chroma_ac[comp][blk][k], luma_dc[k], chroma_dc[comp][c].
class tqc_record;
  int kind;
  int stream;
  int tag;
  int mb_x;
  int mb_y;
  int mb_type;
  int qp;
  bit slice_start;
  bit pic_type;
  int cbp;
  int chroma_mode;
  int i16_mode;
  bit mpm[16];
  int rem[16];
  int mvx[4];
  int mvy[4];
  int mvdx[4];
  int mvdy[4];
  int luma_dc[16];
  int luma[16][16];
  int chroma_dc[2][4];
  int chroma_ac[2][4][16];

  static function int sext(longint unsigned value, int width);
    longint v = value & ((64'd1 << width) - 1);
    if (v >= (64'sd1 << (width - 1))) v -= (64'sd1 << width);
    return int'(v);
  endfunction

  function void parse_header(bit [127:0] h);
    kind        = h[1:0];
    stream      = h[4:2];
    tag         = h[8:5];
    mb_x        = h[16:9];
    mb_y        = h[24:17];
    mb_type     = h[38:36];
    qp          = h[44:39];
    slice_start = h[45];
    pic_type    = h[46];
    cbp         = h[52:47];
    chroma_mode = h[54:53];
    i16_mode    = h[56:55];
  endfunction

  function void parse(bit [127:0] beats[$]);
    parse_header(beats[0]);
    if (kind != 0 || beats.size() < 56) return;
    for (int b = 0; b < 16; b++) begin
      mpm[b] = beats[1][64+b];
      rem[b] = beats[1][80+3*b+:3];
    end
    for (int p = 0; p < 4; p++) begin
      mvx[p]  = sext(beats[3][28*p+:14], 14);
      mvy[p]  = sext(beats[3][28*p+14+:14], 14);
      mvdx[p] = sext(beats[4][30*p+:15], 15);
      mvdy[p] = sext(beats[4][30*p+15+:15], 15);
    end
    for (int k = 0; k < 16; k++) luma_dc[k] = sext(beats[5+k/8][16*(k%8)+:16], 16);
    for (int b = 0; b < 16; b++)
      for (int k = 0; k < 16; k++) luma[b][k] = sext(beats[7+2*b+k/8][16*(k%8)+:16], 16);
    for (int c = 0; c < 4; c++) begin
      chroma_dc[0][c] = sext(beats[39][16*c+:16], 16);
      chroma_dc[1][c] = sext(beats[39][64+16*c+:16], 16);
    end
    for (int comp = 0; comp < 2; comp++)
      for (int b = 0; b < 4; b++)
        for (int k = 0; k < 16; k++)
          chroma_ac[comp][b][k] = sext(beats[40+8*comp+2*b+k/8][16*(k%8)+:16], 16);
  endfunction
endclass
