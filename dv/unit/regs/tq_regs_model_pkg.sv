// =============================================================================
// tq_regs_model_pkg.sv : expected register contents and working set
// =============================================================================

package tq_regs_model_pkg;

  class tq_regs_model;

    // -------------------------------------------------------------------------
    // Layout of a bank's table RAM (word offsets)
    // -------------------------------------------------------------------------
    localparam int WORDS = 512;
    localparam int BANKS = 16;
    localparam int TBL_MF = 'h000;
    localparam int TBL_SLIST = 'h120;
    localparam int TBL_VBASE = 'h138;
    localparam int TBL_CQPMAP = 'h140;
    localparam int TBL_LAMBDA = 'h150;
    localparam int TBL_TOKEN = 'h170;
    localparam int TBL_LEVEL = 'h1C8;
    localparam int TBL_LAST = 'h1DC;
    localparam int CQPMAP_WORDS = 13;

    // field masks of the scalar registers, by register index
    localparam bit [31:0] SCALAR_MASK[9] = '{
        32'h00FF_01FF,
        32'h1F1F_3F03,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0003
    };

    bit [31:0] table_word[BANKS][WORDS];
    bit [31:0] scalar[BANKS][9];

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    // Random table contents with chroma QP map entries kept inside 0..51.
    function bit [31:0] random_word(int word);
      bit [31:0] value;
      value = $urandom;
      if (word >= TBL_CQPMAP && word < TBL_CQPMAP + CQPMAP_WORDS) begin
        for (int b = 0; b < 4; b++) value[8*b+:8] = 8'($urandom_range(0, 51));
      end
      return value;
    endfunction

    function bit [31:0] random_scalar(int index);
      bit [31:0] value;
      value = $urandom & SCALAR_MASK[index];
      if (index == 0) begin
        value[8:0]   = 9'($urandom_range(4, 256));
        value[23:16] = 8'($urandom_range(1, 144));
      end
      if (index == 1) begin
        value[13:8]  = 6'($urandom_range(0, 51));
        value[20:16] = 5'($signed($urandom_range(0, 24)) - 12);
        value[28:24] = 5'($signed($urandom_range(0, 24)) - 12);
      end
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Table entries
    // -------------------------------------------------------------------------
    function int entry8(int bank, int base, int index);
      return int'(table_word[bank][base+index/4][8*(index%4)+:8]);
    endfunction

    function int entry16(int bank, int base, int index);
      return int'(table_word[bank][base+index/2][16*(index%2)+:16]);
    endfunction

    function int list_qp(int bank, int qp, int list);
      case (list % 3)
        1: return chroma_qp(bank, qp, 0);
        2: return chroma_qp(bank, qp, 1);
        default: return qp;
      endcase
    endfunction

    function int clip_qp(int value);
      if (value < 0) return 0;
      if (value > 51) return 51;
      return value;
    endfunction

    function int offset(int bank, int comp);
      bit [4:0] field;
      field = comp == 0 ? scalar[bank][1][20:16] : scalar[bank][1][28:24];
      return int'($signed(field));
    endfunction

    function int chroma_qp(int bank, int qp, int comp);
      return entry8(bank, TBL_CQPMAP, clip_qp(qp + offset(bank, comp))) % 64;
    endfunction

    function int mf(int bank, int qp, int list, int pos);
      return entry16(bank, TBL_MF, (list * 6 + list_qp(bank, qp, list) % 6) * 16 + pos);
    endfunction

    function int pos_class(int pos);
      int x = pos % 4;
      int y = pos / 4;
      if (x % 2 == 0 && y % 2 == 0) return 0;
      if (x % 2 == 1 && y % 2 == 1) return 1;
      return 2;
    endfunction

    function int ls(int bank, int qp, int list, int pos);
      int weight = entry8(bank, TBL_SLIST, list * 16 + pos);
      int v = int'(table_word[bank][TBL_VBASE+list_qp(bank, qp, list)%6][8*pos_class(pos)+:8]);
      return weight * v;
    endfunction

    function int lambda(int bank, int qp);
      return entry16(bank, TBL_LAMBDA, qp);
    endfunction

    function int token(int bank, int index);
      return entry8(bank, TBL_TOKEN, index);
    endfunction

    function int level(int bank, int index);
      return entry8(bank, TBL_LEVEL, index);
    endfunction

    function int last(int bank, int index);
      return entry8(bank, TBL_LAST, index);
    endfunction

    function int width(int bank);
      return int'(scalar[bank][0][8:0]);
    endfunction

    function int height(int bank);
      return int'(scalar[bank][0][23:16]);
    endfunction

    function int pic_qp(int bank);
      return int'(scalar[bank][1][13:8]);
    endfunction

  endclass

endpackage
