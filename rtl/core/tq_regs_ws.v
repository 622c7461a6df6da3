// =============================================================================
// tq_regs_ws.v : per-macroblock working-set fetch and store
// =============================================================================

module tq_regs_ws (
    input  wire          clk,
    input  wire          rst_n,
    // slot ring
    input  wire          pre_s1_start,
    input  wire          pre_s1_slot,
    input  wire [   1:0] pre_s1_qid,
    input  wire          pre_s2_slot,
    output wire [   1:0] regs_ws_done,
    // queue entry read
    output wire [   1:0] fetch_qid,
    input  wire [   2:0] entry_stream,
    input  wire [   3:0] entry_tag,
    input  wire [   7:0] entry_mbx,
    input  wire [   7:0] entry_mby,
    input  wire          entry_slice,
    input  wire [   3:0] entry_bank,
    input  wire [   7:0] entry_gen,
    input  wire [   5:0] entry_qp,
    input  wire          entry_ptype,
    input  wire [   8:0] entry_width,
    input  wire [   7:0] entry_height,
    // bank scalar read
    output wire [   3:0] fetch_bank,
    input  wire          bank_policy,
    input  wire [   4:0] bank_cb_offset,
    input  wire [   4:0] bank_cr_offset,
    input  wire [  15:0] bank_round,
    input  wire [  31:0] bank_modebits0,
    input  wire [  31:0] bank_modebits1,
    input  wire [  31:0] bank_modebits2,
    input  wire [  31:0] bank_thr0,
    input  wire [  31:0] bank_thr1,
    input  wire [   1:0] bank_thr2,
    // table RAM quads, shared with APB
    output wire          fetch_req,
    output wire [  10:0] fetch_row,
    input  wire          tbl_grant,
    input  wire [ 127:0] tbl_quad,
    // working set of the stage-2 slot, pre_s2_slot one cycle ahead
    output wire [   5:0] ws_qp_y,
    output wire [   5:0] ws_qp_cb,
    output wire [   5:0] ws_qp_cr,
    output wire [1535:0] ws_mf,
    output wire [1535:0] ws_ls,
    output wire [  15:0] ws_lambda,
    output wire [2719:0] ws_token,
    output wire [ 639:0] ws_level,
    output wire [ 639:0] ws_last,
    output wire [   7:0] ws_round_intra,
    output wire [   7:0] ws_round_inter,
    output wire [  31:0] ws_modebits0,
    output wire [  31:0] ws_modebits1,
    output wire [  31:0] ws_modebits2,
    output wire [  31:0] ws_thr0,
    output wire [  31:0] ws_thr1,
    output wire [  31:0] ws_thr2,
    output wire          ws_policy,
    output wire          ws_ptype,
    output wire [   8:0] ws_width,
    output wire [   7:0] ws_height,
    output wire [   2:0] ws_stream,
    output wire [   3:0] ws_tag,
    output wire [   7:0] ws_mbx,
    output wire [   7:0] ws_mby,
    output wire          ws_slice,
    output wire [   7:0] ws_gen,
    output wire [   1:0] ws_qid
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Fetch phases and sizes
  // ---------------------------------------------------------------------------
  localparam [2:0] PH_MAP = 3'd0;
  localparam [2:0] PH_VBASE = 3'd1;
  localparam [2:0] PH_RATE = 3'd2;
  localparam [2:0] PH_LAMBDA = 3'd3;
  localparam [2:0] PH_SLIST = 3'd4;
  localparam [2:0] PH_MF = 3'd5;

  localparam integer INDEX_W = 5;
  localparam integer ROW_W = 7;
  localparam integer QUAD_W = TQ_TBL_QUAD_W;
  localparam integer QUAD_WORDS = TQ_TBL_LANES;

  // quad rows inside a bank, every table quad-aligned
  localparam [ROW_W-1:0] ROW_MF = TQ_TBL_MF[8:2];
  localparam [ROW_W-1:0] ROW_SLIST = TQ_TBL_SLIST[8:2];
  localparam [ROW_W-1:0] ROW_VBASE = TQ_TBL_VBASE[8:2];
  localparam [ROW_W-1:0] ROW_CQPMAP = TQ_TBL_CQPMAP[8:2];
  localparam [ROW_W-1:0] ROW_LAMBDA = TQ_TBL_LAMBDA[8:2];
  localparam [ROW_W-1:0] ROW_RATE = TQ_TBL_TOKEN[8:2];

  localparam integer TOKEN_WORDS = TQ_TOKEN_ENTRIES / 4;
  localparam integer RATE_WORDS = TOKEN_WORDS + (TQ_LEVEL_ENTRIES + TQ_LAST_ENTRIES) / 4;
  localparam integer RATE_QUADS = (TQ_TBL_LAST + TQ_LAST_ENTRIES / 4 - TQ_TBL_TOKEN) / QUAD_WORDS;
  localparam integer TOKEN_TAIL_QUAD = TOKEN_WORDS / QUAD_WORDS;
  localparam integer TOKEN_TAIL_WORD = TOKEN_TAIL_QUAD * QUAD_WORDS;
  localparam integer LEVEL_QUAD = (TQ_TBL_LEVEL - TQ_TBL_TOKEN) / QUAD_WORDS;
  localparam integer VBASE_WORDS = 6;

  localparam [INDEX_W-1:0] LAST_MAP = 5'd1;
  localparam [INDEX_W-1:0] LAST_VBASE = 5'd1;
  localparam [INDEX_W-1:0] LAST_RATE = RATE_QUADS[INDEX_W-1:0] - 5'd1;
  localparam [INDEX_W-1:0] LAST_LAMBDA = 5'd0;
  localparam [INDEX_W-1:0] TOKEN_TAIL = TOKEN_TAIL_QUAD[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LEVEL_START = LEVEL_QUAD[INDEX_W-1:0];
  localparam [INDEX_W-1:0] LAST_SLIST = TQ_LISTS[INDEX_W-1:0] - 5'd1;
  localparam [INDEX_W-1:0] LAST_MF = 2 * TQ_LISTS[INDEX_W-1:0] - 5'd1;

  localparam integer MF_W = TQ_LISTS * 16 * TQ_MF_BITS;
  localparam integer LS_W = TQ_LISTS * 16 * TQ_LS_BITS;
  localparam integer LIST_LS_W = 16 * TQ_LS_BITS;
  localparam integer TOKEN_W = TQ_TOKEN_ENTRIES * 8;
  localparam integer LEVEL_W = TQ_LEVEL_ENTRIES * 8;
  localparam integer LAST_W = TQ_LAST_ENTRIES * 8;
  localparam integer RATE_W = RATE_WORDS * 32;
  localparam integer VWORD_W = 24;
  localparam integer ROUND_INTER_LSB = 8;

  // ---------------------------------------------------------------------------
  // QP arithmetic
  // ---------------------------------------------------------------------------
  // q mod 6 without a divider: q / 6 equals (43 q) >> 8 for q below 64.
  // Only the low bits of 6 (q / 6) are needed, because the remainder is below 8.
  /* verilator lint_off UNUSEDSIGNAL */
  function [2:0] mod6;
    input [5:0] q;
    reg [11:0] product;
    reg [ 2:0] quotient_low;
    begin
      product      = {6'd0, q} * 12'd43;
      quotient_low = product[10:8];
      mod6         = q[2:0] - ({quotient_low[0], 2'b00} + {quotient_low[1:0], 1'b0});
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // 0 with x and y even, 1 with both odd, 2 otherwise
  function [1:0] position_class;
    input x_odd;
    input y_odd;
    begin
      if (!x_odd && !y_odd) begin
        position_class = 2'd0;
      end else if (x_odd && y_odd) begin
        position_class = 2'd1;
      end else begin
        position_class = 2'd2;
      end
    end
  endfunction

  // colour component of a scaling list
  function [1:0] list_comp;
    input [2:0] list;
    begin
      case (list)
        TQ_LIST_INTRA_CB[2:0], TQ_LIST_INTER_CB[2:0]: list_comp = 2'd1;
        TQ_LIST_INTRA_CR[2:0], TQ_LIST_INTER_CR[2:0]: list_comp = 2'd2;
        default:                                      list_comp = 2'd0;
      endcase
    end
  endfunction

  function [5:0] chroma_qpi;
    input [5:0] qp;
    input [4:0] offset;
    reg [7:0] sum;
    begin
      sum = {2'b00, qp} + {{3{offset[4]}}, offset};
      if (sum[7]) begin
        chroma_qpi = 6'd0;
      end else if (sum[6:0] > TQ_QP_MAX[6:0]) begin
        chroma_qpi = TQ_QP_MAX[5:0];
      end else begin
        chroma_qpi = sum[5:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Launch and pending start
  // ---------------------------------------------------------------------------
  reg busy_q;
  reg prep_q;
  reg slot_q;
  reg pend_valid_q;
  reg pend_slot_q;
  reg [1:0] pend_qid_q;
  reg gen_done_q;
  reg addr_valid_q;
  reg rd1_valid_q;
  reg rd2_valid_q;
  reg [1:0] done_q;

  wire finish = busy_q && !prep_q && gen_done_q && !addr_valid_q && !rd1_valid_q && !rd2_valid_q;
  wire launch_start = pre_s1_start && (!busy_q || finish || (pre_s1_slot == slot_q));
  wire launch_pend = !launch_start && pend_valid_q && (!busy_q || finish);
  wire launch = launch_start || launch_pend;
  wire launch_slot = launch_start ? pre_s1_slot : pend_slot_q;
  wire [1:0] launch_qid = launch_start ? pre_s1_qid : pend_qid_q;

  assign fetch_qid = launch_qid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_slot_q  <= 1'b0;
      pend_qid_q   <= 2'd0;
    end else if (launch_start) begin
      if (pend_valid_q && pend_slot_q == pre_s1_slot) begin
        pend_valid_q <= 1'b0;
      end
    end else if (launch_pend) begin
      pend_valid_q <= 1'b0;
    end else if (pre_s1_start) begin
      pend_valid_q <= 1'b1;
      pend_slot_q  <= pre_s1_slot;
      pend_qid_q   <= pre_s1_qid;
    end
  end

  // done flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 2'b00;
    end else begin
      if (finish && !(pre_s1_start && pre_s1_slot == slot_q)) begin
        done_q[slot_q] <= 1'b1;
      end
      if (pre_s1_start) begin
        done_q[pre_s1_slot] <= 1'b0;
      end
    end
  end

  assign regs_ws_done = done_q;

  // ---------------------------------------------------------------------------
  // Fetch context
  // ---------------------------------------------------------------------------
  reg [3:0] bank_q;
  reg [5:0] qp_q;
  reg [5:0] qpi_cb_q;
  reg [5:0] qpi_cr_q;
  reg [2:0] mod_y_q;
  reg [2:0] mod_cb_q;
  reg [2:0] mod_cr_q;
  reg [VWORD_W-1:0] vbase_q[0:VBASE_WORDS-1];
  reg [2:0] phase_q;
  reg [INDEX_W-1:0] index_q;

  assign fetch_bank = bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      prep_q <= 1'b0;
      slot_q <= 1'b0;
      bank_q <= 4'd0;
      qp_q   <= 6'd0;
    end else if (launch) begin
      busy_q <= 1'b1;
      prep_q <= 1'b1;
      slot_q <= launch_slot;
      bank_q <= entry_bank;
      qp_q   <= entry_qp;
    end else begin
      prep_q <= 1'b0;
      if (finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (prep_q) begin
      qpi_cb_q <= chroma_qpi(qp_q, bank_cb_offset);
      qpi_cr_q <= chroma_qpi(qp_q, bank_cr_offset);
      mod_y_q  <= mod6(qp_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Quad issue
  // ---------------------------------------------------------------------------
  reg [INDEX_W-1:0] phase_last;
  reg [ROW_W-1:0] row;
  wire [2:0] mf_list = index_q[3:1];
  wire [1:0] mf_comp = list_comp(mf_list);
  reg [2:0] mf_mod;
  wire [ROW_W-1:0] mf_list_row = {1'b0, mf_list, 3'd0} + {2'd0, mf_list, 2'd0};
  wire [ROW_W-1:0] mf_row = mf_list_row + {3'd0, mf_mod, index_q[0]};
  wire [1:0] map_quad = index_q[0] ? qpi_cr_q[5:4] : qpi_cb_q[5:4];

  always @(*) begin
    case (mf_comp)
      2'd1:    mf_mod = mod_cb_q;
      2'd2:    mf_mod = mod_cr_q;
      default: mf_mod = mod_y_q;
    endcase
  end

  always @(*) begin
    case (phase_q)
      PH_MAP: begin
        phase_last = LAST_MAP;
        row = ROW_CQPMAP + {5'd0, map_quad};
      end
      PH_VBASE: begin
        phase_last = LAST_VBASE;
        row = ROW_VBASE + {6'd0, index_q[0]};
      end
      PH_RATE: begin
        phase_last = LAST_RATE;
        row = ROW_RATE + {2'd0, index_q};
      end
      PH_LAMBDA: begin
        phase_last = LAST_LAMBDA;
        row = ROW_LAMBDA + {4'd0, qp_q[5:3]};
      end
      PH_SLIST: begin
        phase_last = LAST_SLIST;
        row = ROW_SLIST + {4'd0, index_q[2:0]};
      end
      default: begin
        phase_last = LAST_MF;
        row = ROW_MF + mf_row;
      end
    endcase
  end

  // The row is registered before the RAM, so the sums above stay off the APB address mux.
  // The scaling lists and multipliers need the chroma map words, which the rate quads
  // in between give time to return.
  reg  [TQ_TBL_ROW_AW-1:0] row_q;
  reg  [              2:0] addr_phase_q;
  reg  [      INDEX_W-1:0] addr_index_q;
  wire                     issue = addr_valid_q && tbl_grant;
  wire                     gen_step = busy_q && !prep_q && !gen_done_q && (!addr_valid_q || issue);

  assign fetch_req = addr_valid_q;
  assign fetch_row = row_q;

  reg [        2:0] rd1_phase_q;
  reg [INDEX_W-1:0] rd1_index_q;
  reg [        2:0] rd2_phase_q;
  reg [INDEX_W-1:0] rd2_index_q;
  reg [ QUAD_W-1:0] rd2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_MAP;
      index_q      <= {INDEX_W{1'b0}};
      gen_done_q   <= 1'b0;
      addr_valid_q <= 1'b0;
      rd1_valid_q  <= 1'b0;
      rd2_valid_q  <= 1'b0;
    end else if (launch) begin
      phase_q      <= PH_MAP;
      index_q      <= {INDEX_W{1'b0}};
      gen_done_q   <= 1'b0;
      addr_valid_q <= 1'b0;
      rd1_valid_q  <= 1'b0;
      rd2_valid_q  <= 1'b0;
    end else begin
      rd1_valid_q <= issue;
      rd2_valid_q <= rd1_valid_q;
      if (gen_step) begin
        addr_valid_q <= 1'b1;
      end else if (issue) begin
        addr_valid_q <= 1'b0;
      end
      if (gen_step) begin
        if (index_q == phase_last) begin
          index_q <= {INDEX_W{1'b0}};
          if (phase_q == PH_MF) begin
            gen_done_q <= 1'b1;
          end else begin
            phase_q <= phase_q + 3'd1;
          end
        end else begin
          index_q <= index_q + 5'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_step) begin
      row_q        <= {bank_q, row};
      addr_phase_q <= phase_q;
      addr_index_q <= index_q;
    end
  end

  // read data is registered once before it is used
  always @(posedge clk) begin
    if (issue) begin
      rd1_phase_q <= addr_phase_q;
      rd1_index_q <= addr_index_q;
    end
    if (rd1_valid_q) begin
      rd2_phase_q <= rd1_phase_q;
      rd2_index_q <= rd1_index_q;
      rd2_data_q  <= tbl_quad;
    end
  end

  // ---------------------------------------------------------------------------
  // Quad processing
  // ---------------------------------------------------------------------------
  // chroma QP map entry qPI sits in byte qPI mod 16 of its quad
  wire    [3:0] map_byte = rd2_index_q[0] ? qpi_cr_q[3:0] : qpi_cb_q[3:0];
  wire    [5:0] map_qp = rd2_data_q[{map_byte, 3'b000}+:TQ_QP_W];
  wire          take_map = rd2_valid_q && rd2_phase_q == PH_MAP;
  wire          take_vbase = rd2_valid_q && rd2_phase_q == PH_VBASE;
  wire          take_slist = rd2_valid_q && rd2_phase_q == PH_SLIST;
  integer       v;

  always @(posedge clk) begin
    if (take_map && !rd2_index_q[0]) begin
      mod_cb_q <= mod6(map_qp);
    end
    if (take_map && rd2_index_q[0]) begin
      mod_cr_q <= mod6(map_qp);
    end
    for (v = 0; v < VBASE_WORDS; v = v + 1) begin
      if (take_vbase && rd2_index_q[0] == (v >= QUAD_WORDS)) begin
        vbase_q[v] <= rd2_data_q[(v%QUAD_WORDS)*32+:VWORD_W];
      end
    end
  end

  // the three free words after the token table are dropped
  wire [  INDEX_W-1:0] level_quad = rd2_index_q - LEVEL_START;

  // Level scales of one list, base byte by position class. The base word of the list is
  // selected a cycle ahead, while its quad is in the RAM, so the multiply starts from flops.
  wire [          1:0] ls_comp = list_comp(rd1_index_q[2:0]);
  reg  [          2:0] ls_mod;
  reg  [  VWORD_W-1:0] ls_vbase_q;
  reg                  ls_valid_q;
  reg  [          2:0] ls_list_q;
  wire [LIST_LS_W-1:0] ls_quad;

  always @(*) begin
    case (ls_comp)
      2'd1:    ls_mod = mod_cb_q;
      2'd2:    ls_mod = mod_cr_q;
      default: ls_mod = mod_y_q;
    endcase
  end

  // ls_mod is below 6, and the last word stands for the codes above it so that no read
  // passes the end of vbase_q
  reg [VWORD_W-1:0] ls_vbase;

  always @(*) begin
    case (ls_mod)
      3'd0:    ls_vbase = vbase_q[0];
      3'd1:    ls_vbase = vbase_q[1];
      3'd2:    ls_vbase = vbase_q[2];
      3'd3:    ls_vbase = vbase_q[3];
      3'd4:    ls_vbase = vbase_q[4];
      default: ls_vbase = vbase_q[VBASE_WORDS-1];
    endcase
  end

  always @(posedge clk) begin
    if (rd1_valid_q && rd1_phase_q == PH_SLIST) begin
      ls_vbase_q <= ls_vbase;
    end
  end

  // The multiply stops at its carry-save rows, and the carry add is done a cycle later on
  // the way into the halves. A base byte loads up to eight multipliers and each product is
  // stored in twelve places, and the two do not fit in one cycle together. finish does not
  // wait for this stage, because the last list is stored two cycles after its quad and the
  // twelve multiplier quads are read after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q <= 1'b0;
    end else begin
      ls_valid_q <= take_slist && !launch;
    end
  end

  always @(posedge clk) begin
    if (take_slist) begin
      ls_list_q <= rd2_index_q[2:0];
    end
  end

  // 3:2 compression of three rows, carry row above the sum row
  /* verilator lint_off UNUSEDSIGNAL */
  function [2*TQ_LS_BITS-1:0] compress;
    input [TQ_LS_BITS-1:0] a;
    input [TQ_LS_BITS-1:0] b;
    input [TQ_LS_BITS-1:0] c;
    reg [TQ_LS_BITS-1:0] major;
    begin
      major    = (a & b) | (a & c) | (b & c);
      compress = {major[TQ_LS_BITS-2:0], 1'b0, a ^ b ^ c};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar k;
  genvar r;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_ls_pos
      localparam [1:0] CLASS = position_class(k % 2 == 1, k / 4 % 2 == 1);

      wire [           7:0] weight = rd2_data_q[k*8+:8];
      wire [           7:0] base = ls_vbase_q[CLASS*8+:8];

      wire [TQ_LS_BITS-1:0] partial                       [0:7];
      wire [TQ_LS_BITS-1:0] sum_0;
      wire [TQ_LS_BITS-1:0] carry_0;
      wire [TQ_LS_BITS-1:0] sum_1;
      wire [TQ_LS_BITS-1:0] carry_1;
      wire [TQ_LS_BITS-1:0] sum_2;
      wire [TQ_LS_BITS-1:0] carry_2;
      wire [TQ_LS_BITS-1:0] sum_3;
      wire [TQ_LS_BITS-1:0] carry_3;
      wire [TQ_LS_BITS-1:0] sum_4;
      wire [TQ_LS_BITS-1:0] carry_4;
      wire [TQ_LS_BITS-1:0] sum_5;
      wire [TQ_LS_BITS-1:0] carry_5;
      reg  [TQ_LS_BITS-1:0] sum_q;
      reg  [TQ_LS_BITS-1:0] carry_q;

      for (r = 0; r < 8; r = r + 1) begin : g_row
        assign partial[r] = base[r] ? {{(TQ_LS_BITS - 8) {1'b0}}, weight} << r : {TQ_LS_BITS{1'b0}};
      end

      // eight rows to two in four levels
      assign {carry_0, sum_0} = compress(partial[0], partial[1], partial[2]);
      assign {carry_1, sum_1} = compress(partial[3], partial[4], partial[5]);
      assign {carry_2, sum_2} = compress(sum_0, carry_0, sum_1);
      assign {carry_3, sum_3} = compress(carry_1, partial[6], partial[7]);
      assign {carry_4, sum_4} = compress(sum_2, carry_2, sum_3);
      assign {carry_5, sum_5} = compress(sum_4, carry_4, carry_3);

      always @(posedge clk) begin
        if (take_slist) begin
          sum_q   <= sum_5;
          carry_q <= carry_5;
        end
      end

      assign ls_quad[k*TQ_LS_BITS+:TQ_LS_BITS] = sum_q + carry_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot halves
  // ---------------------------------------------------------------------------
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      reg  [       TQ_QP_W-1:0] qp_y_q;
      reg  [       TQ_QP_W-1:0] qp_cb_q;
      reg  [       TQ_QP_W-1:0] qp_cr_q;
      reg  [          MF_W-1:0] mf_q;
      reg  [          LS_W-1:0] ls_q;
      reg  [TQ_LAMBDA_BITS-1:0] lambda_q;
      reg  [        RATE_W-1:0] rate_q;
      reg  [              15:0] round_q;
      reg  [              31:0] modebits0_q;
      reg  [              31:0] modebits1_q;
      reg  [              31:0] modebits2_q;
      reg  [              31:0] thr0_q;
      reg  [              31:0] thr1_q;
      reg  [               1:0] thr2_q;
      reg                       policy_q;
      reg                       ptype_q;
      reg  [ TQ_WIDTH_MB_W-1:0] width_q;
      reg  [TQ_HEIGHT_MB_W-1:0] height_q;
      reg  [   TQ_STREAM_W-1:0] stream_q;
      reg  [      TQ_TAG_W-1:0] tag_q;
      reg  [      TQ_MBX_W-1:0] mbx_q;
      reg  [      TQ_MBY_W-1:0] mby_q;
      reg                       slice_q;
      reg  [      TQ_GEN_W-1:0] gen_q;
      reg  [               1:0] qid_q;

      wire                      mine = rd2_valid_q && (slot_q == h);
      wire                      mine_ls = ls_valid_q && (slot_q == h);

      // Halves are written by the fetch before regs_ws_done lets stage 2 read them.
      always @(posedge clk) begin
        if (launch && launch_slot == h) begin
          qp_y_q   <= entry_qp;
          ptype_q  <= entry_ptype;
          width_q  <= entry_width;
          height_q <= entry_height;
          stream_q <= entry_stream;
          tag_q    <= entry_tag;
          mbx_q    <= entry_mbx;
          mby_q    <= entry_mby;
          slice_q  <= entry_slice;
          gen_q    <= entry_gen;
          qid_q    <= launch_qid;
        end

        if (prep_q && slot_q == h) begin
          round_q     <= bank_round;
          modebits0_q <= bank_modebits0;
          modebits1_q <= bank_modebits1;
          modebits2_q <= bank_modebits2;
          thr0_q      <= bank_thr0;
          thr1_q      <= bank_thr1;
          thr2_q      <= bank_thr2;
          policy_q    <= bank_policy;
        end

        if (mine) begin
          case (rd2_phase_q)
            PH_MAP: begin
              if (rd2_index_q[0]) begin
                qp_cr_q <= map_qp;
              end else begin
                qp_cb_q <= map_qp;
              end
            end
            PH_RATE: begin
              if (rd2_index_q < TOKEN_TAIL) begin
                rate_q[rd2_index_q*QUAD_W+:QUAD_W] <= rd2_data_q;
              end else if (rd2_index_q == TOKEN_TAIL) begin
                rate_q[TOKEN_TAIL_WORD*32+:32] <= rd2_data_q[31:0];
              end else begin
                rate_q[TOKEN_WORDS*32+level_quad*QUAD_W+:QUAD_W] <= rd2_data_q;
              end
            end
            PH_LAMBDA: lambda_q <= rd2_data_q[{qp_q[2:0], 4'b0000}+:TQ_LAMBDA_BITS];
            PH_MF:     mf_q[rd2_index_q[3:0]*QUAD_W+:QUAD_W] <= rd2_data_q;
            default:   ;
          endcase
        end

        if (mine_ls) begin
          ls_q[ls_list_q*LIST_LS_W+:LIST_LS_W] <= ls_quad;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage-2 view
  // ---------------------------------------------------------------------------
  // pre_s2_slot names the slot that stage 2 holds in the next cycle, so the view is registered
  // and no flop drives the select of several thousand bits. A half is written only before its
  // done flag rises, which is one cycle after the last write, so the view is never behind.
  reg [       TQ_QP_W-1:0] view_qp_y_q;
  reg [       TQ_QP_W-1:0] view_qp_cb_q;
  reg [       TQ_QP_W-1:0] view_qp_cr_q;
  reg [          MF_W-1:0] view_mf_q;
  reg [          LS_W-1:0] view_ls_q;
  reg [        RATE_W-1:0] view_rate_q;
  reg [              15:0] view_round_q;
  reg [              31:0] view_modebits0_q;
  reg [              31:0] view_modebits1_q;
  reg [              31:0] view_modebits2_q;
  reg [              31:0] view_thr0_q;
  reg [              31:0] view_thr1_q;
  reg [               1:0] view_thr2_q;
  reg                      view_policy_q;
  reg                      view_ptype_q;
  reg [ TQ_WIDTH_MB_W-1:0] view_width_q;
  reg [TQ_HEIGHT_MB_W-1:0] view_height_q;
  reg [   TQ_STREAM_W-1:0] view_stream_q;
  reg [      TQ_TAG_W-1:0] view_tag_q;
  reg [      TQ_MBX_W-1:0] view_mbx_q;
  reg [      TQ_MBY_W-1:0] view_mby_q;
  reg                      view_slice_q;
  reg [      TQ_GEN_W-1:0] view_gen_q;
  reg [               1:0] view_qid_q;

  // Lambda feeds every lambda-rate multiplier of stage 2. It stays a narrow mux behind the
  // registered slot, because synthesis can copy a mux to split that fan-out but not a flop.
  reg                      s2_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_slot_q <= 1'b0;
    end else begin
      s2_slot_q <= pre_s2_slot;
    end
  end

  always @(posedge clk) begin
    view_qp_y_q      <= pre_s2_slot ? g_half[1].qp_y_q : g_half[0].qp_y_q;
    view_qp_cb_q     <= pre_s2_slot ? g_half[1].qp_cb_q : g_half[0].qp_cb_q;
    view_qp_cr_q     <= pre_s2_slot ? g_half[1].qp_cr_q : g_half[0].qp_cr_q;
    view_mf_q        <= pre_s2_slot ? g_half[1].mf_q : g_half[0].mf_q;
    view_ls_q        <= pre_s2_slot ? g_half[1].ls_q : g_half[0].ls_q;
    view_rate_q      <= pre_s2_slot ? g_half[1].rate_q : g_half[0].rate_q;
    view_round_q     <= pre_s2_slot ? g_half[1].round_q : g_half[0].round_q;
    view_modebits0_q <= pre_s2_slot ? g_half[1].modebits0_q : g_half[0].modebits0_q;
    view_modebits1_q <= pre_s2_slot ? g_half[1].modebits1_q : g_half[0].modebits1_q;
    view_modebits2_q <= pre_s2_slot ? g_half[1].modebits2_q : g_half[0].modebits2_q;
    view_thr0_q      <= pre_s2_slot ? g_half[1].thr0_q : g_half[0].thr0_q;
    view_thr1_q      <= pre_s2_slot ? g_half[1].thr1_q : g_half[0].thr1_q;
    view_thr2_q      <= pre_s2_slot ? g_half[1].thr2_q : g_half[0].thr2_q;
    view_policy_q    <= pre_s2_slot ? g_half[1].policy_q : g_half[0].policy_q;
    view_ptype_q     <= pre_s2_slot ? g_half[1].ptype_q : g_half[0].ptype_q;
    view_width_q     <= pre_s2_slot ? g_half[1].width_q : g_half[0].width_q;
    view_height_q    <= pre_s2_slot ? g_half[1].height_q : g_half[0].height_q;
    view_stream_q    <= pre_s2_slot ? g_half[1].stream_q : g_half[0].stream_q;
    view_tag_q       <= pre_s2_slot ? g_half[1].tag_q : g_half[0].tag_q;
    view_mbx_q       <= pre_s2_slot ? g_half[1].mbx_q : g_half[0].mbx_q;
    view_mby_q       <= pre_s2_slot ? g_half[1].mby_q : g_half[0].mby_q;
    view_slice_q     <= pre_s2_slot ? g_half[1].slice_q : g_half[0].slice_q;
    view_gen_q       <= pre_s2_slot ? g_half[1].gen_q : g_half[0].gen_q;
    view_qid_q       <= pre_s2_slot ? g_half[1].qid_q : g_half[0].qid_q;
  end

  assign ws_qp_y        = view_qp_y_q;
  assign ws_qp_cb       = view_qp_cb_q;
  assign ws_qp_cr       = view_qp_cr_q;
  assign ws_mf          = view_mf_q;
  assign ws_ls          = view_ls_q;
  assign ws_lambda      = s2_slot_q ? g_half[1].lambda_q : g_half[0].lambda_q;
  assign ws_token       = view_rate_q[TOKEN_W-1:0];
  assign ws_level       = view_rate_q[TOKEN_W+:LEVEL_W];
  assign ws_last        = view_rate_q[TOKEN_W+LEVEL_W+:LAST_W];
  assign ws_round_intra = view_round_q[ROUND_INTER_LSB-1:0];
  assign ws_round_inter = view_round_q[ROUND_INTER_LSB+:8];
  assign ws_modebits0   = view_modebits0_q;
  assign ws_modebits1   = view_modebits1_q;
  assign ws_modebits2   = view_modebits2_q;
  assign ws_thr0        = view_thr0_q;
  assign ws_thr1        = view_thr1_q;
  assign ws_thr2        = {30'd0, view_thr2_q};
  assign ws_policy      = view_policy_q;
  assign ws_ptype       = view_ptype_q;
  assign ws_width       = view_width_q;
  assign ws_height      = view_height_q;
  assign ws_stream      = view_stream_q;
  assign ws_tag         = view_tag_q;
  assign ws_mbx         = view_mbx_q;
  assign ws_mby         = view_mby_q;
  assign ws_slice       = view_slice_q;
  assign ws_gen         = view_gen_q;
  assign ws_qid         = view_qid_q;

endmodule
