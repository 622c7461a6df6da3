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
    // table RAM, shared with APB
    output wire          fetch_req,
    output wire [  12:0] fetch_addr,
    input  wire          tbl_grant,
    input  wire [  31:0] tbl_rdata,
    // working set of slot pre_s2_slot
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
  localparam [2:0] PH_SLIST = 3'd2;
  localparam [2:0] PH_MF = 3'd3;
  localparam [2:0] PH_LAMBDA = 3'd4;
  localparam [2:0] PH_RATE = 3'd5;

  localparam [6:0] LAST_MAP = 7'd1;
  localparam [6:0] LAST_VBASE = 7'd2;
  localparam [6:0] LAST_SLIST = 7'd23;
  localparam [6:0] LAST_MF = 7'd47;
  localparam [6:0] LAST_LAMBDA = 7'd0;
  localparam integer TOKEN_WORDS = TQ_TOKEN_ENTRIES / 4;
  localparam integer LEVEL_GAP = TQ_TBL_LEVEL - TQ_TBL_TOKEN - TOKEN_WORDS;
  localparam integer RATE_WORDS = TOKEN_WORDS + (TQ_LEVEL_ENTRIES + TQ_LAST_ENTRIES) / 4;
  localparam [6:0] LAST_RATE = RATE_WORDS[6:0] - 7'd1;

  localparam integer MF_W = TQ_LISTS * 16 * TQ_MF_BITS;
  localparam integer LS_W = TQ_LISTS * 16 * TQ_LS_BITS;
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
  reg [VWORD_W-1:0] vword_q[0:2];
  reg [2:0] phase_q;
  reg [6:0] index_q;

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
  // Read issue
  // ---------------------------------------------------------------------------
  reg  [6:0] phase_last;
  reg  [8:0] word;
  wire [2:0] mf_list = index_q[5:3];
  wire [1:0] mf_comp = list_comp(mf_list);
  reg  [2:0] mod_sel;
  wire [8:0] mf_row = {1'b0, mf_list, 5'd0} + {2'b00, mf_list, 4'd0} + {3'd0, mod_sel, 3'd0};

  always @(*) begin
    case (phase_q == PH_MF ? mf_comp : index_q[1:0])
      2'd1:    mod_sel = mod_cb_q;
      2'd2:    mod_sel = mod_cr_q;
      default: mod_sel = mod_y_q;
    endcase
  end

  always @(*) begin
    case (phase_q)
      PH_MAP: begin
        phase_last = LAST_MAP;
        word = TQ_TBL_CQPMAP[8:0] + {5'd0, index_q[0] ? qpi_cr_q[5:2] : qpi_cb_q[5:2]};
      end
      PH_VBASE: begin
        phase_last = LAST_VBASE;
        word = TQ_TBL_VBASE[8:0] + {6'd0, mod_sel};
      end
      PH_SLIST: begin
        phase_last = LAST_SLIST;
        word = TQ_TBL_SLIST[8:0] + {2'd0, index_q};
      end
      PH_MF: begin
        phase_last = LAST_MF;
        word = TQ_TBL_MF[8:0] + mf_row + {6'd0, index_q[2:0]};
      end
      PH_LAMBDA: begin
        phase_last = LAST_LAMBDA;
        word = TQ_TBL_LAMBDA[8:0] + {4'd0, qp_q[5:1]};
      end
      // the free words between the token and level tables are skipped
      default: begin
        phase_last = LAST_RATE;
        word = TQ_TBL_TOKEN[8:0] + {2'd0, index_q} +
            (index_q >= TOKEN_WORDS[6:0] ? LEVEL_GAP[8:0] : 9'd0);
      end
    endcase
  end

  // The table address is registered before the RAM, so the word sums above stay off the APB
  // address mux. The dequantizer bases need the chroma map words, so they wait until the
  // map has been read back.
  reg         map_done_q;
  reg  [12:0] addr_q;
  reg  [ 2:0] addr_phase_q;
  reg  [ 6:0] addr_index_q;
  wire        issue = addr_valid_q && tbl_grant;
  wire        gen_hold = (phase_q == PH_VBASE) && !map_done_q;
  wire        gen_step = busy_q && !prep_q && !gen_done_q && !gen_hold && (!addr_valid_q || issue);

  assign fetch_req  = addr_valid_q;
  assign fetch_addr = addr_q;

  reg [ 2:0] rd1_phase_q;
  reg [ 6:0] rd1_index_q;
  reg [ 2:0] rd2_phase_q;
  reg [ 6:0] rd2_index_q;
  reg [31:0] rd2_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PH_MAP;
      index_q      <= 7'd0;
      gen_done_q   <= 1'b0;
      addr_valid_q <= 1'b0;
      rd1_valid_q  <= 1'b0;
      rd2_valid_q  <= 1'b0;
    end else if (launch) begin
      phase_q      <= PH_MAP;
      index_q      <= 7'd0;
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
          index_q <= 7'd0;
          if (phase_q == PH_RATE) begin
            gen_done_q <= 1'b1;
          end else begin
            phase_q <= phase_q + 3'd1;
          end
        end else begin
          index_q <= index_q + 7'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gen_step) begin
      addr_q       <= {bank_q, word};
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
      rd2_data_q  <= tbl_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Word processing
  // ---------------------------------------------------------------------------
  wire [1:0] map_lane = rd2_index_q[0] ? qpi_cr_q[1:0] : qpi_cb_q[1:0];
  wire [5:0] map_qp = rd2_data_q[{map_lane, 3'b000}+:TQ_QP_W];
  wire       take_map = rd2_valid_q && rd2_phase_q == PH_MAP;
  wire       take_vbase = rd2_valid_q && rd2_phase_q == PH_VBASE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_done_q <= 1'b0;
    end else if (launch) begin
      map_done_q <= 1'b0;
    end else if (take_map && rd2_index_q[0]) begin
      map_done_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_map && !rd2_index_q[0]) begin
      mod_cb_q <= mod6(map_qp);
    end
    if (take_map && rd2_index_q[0]) begin
      mod_cr_q <= mod6(map_qp);
    end
    if (take_vbase) begin
      vword_q[rd2_index_q[1:0]] <= rd2_data_q[VWORD_W-1:0];
    end
  end

  // level scales of one scaling-list word, four positions of row j
  wire    [        2:0] ls_list = rd2_index_q[4:2];
  wire                  ls_row_odd = rd2_index_q[0];
  wire    [VWORD_W-1:0] ls_vword = vword_q[list_comp(ls_list)];
  reg     [       63:0] ls_word;
  reg     [        1:0] ls_class;
  reg     [        7:0] ls_base;
  integer               lane;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if (lane[0] == 1'b0 && !ls_row_odd) begin
        ls_class = 2'd0;
      end else if (lane[0] == 1'b1 && ls_row_odd) begin
        ls_class = 2'd1;
      end else begin
        ls_class = 2'd2;
      end
      ls_base = ls_vword[{ls_class, 3'b000}+:8];
      ls_word[lane*16+:16] = rd2_data_q[lane*8+:8] * ls_base;
    end
  end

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
            PH_SLIST:  ls_q[rd2_index_q[4:0]*64+:64] <= ls_word;
            PH_MF:     mf_q[rd2_index_q[5:0]*32+:32] <= rd2_data_q;
            PH_LAMBDA: lambda_q <= qp_y_q[0] ? rd2_data_q[31:16] : rd2_data_q[15:0];
            PH_RATE:   rate_q[rd2_index_q*32+:32] <= rd2_data_q;
            default:   ;
          endcase
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage-2 view
  // ---------------------------------------------------------------------------
  wire [RATE_W-1:0] rate_sel = pre_s2_slot ? g_half[1].rate_q : g_half[0].rate_q;
  wire [15:0] round_sel = pre_s2_slot ? g_half[1].round_q : g_half[0].round_q;

  assign ws_qp_y        = pre_s2_slot ? g_half[1].qp_y_q : g_half[0].qp_y_q;
  assign ws_qp_cb       = pre_s2_slot ? g_half[1].qp_cb_q : g_half[0].qp_cb_q;
  assign ws_qp_cr       = pre_s2_slot ? g_half[1].qp_cr_q : g_half[0].qp_cr_q;
  assign ws_mf          = pre_s2_slot ? g_half[1].mf_q : g_half[0].mf_q;
  assign ws_ls          = pre_s2_slot ? g_half[1].ls_q : g_half[0].ls_q;
  assign ws_lambda      = pre_s2_slot ? g_half[1].lambda_q : g_half[0].lambda_q;
  assign ws_token       = rate_sel[TOKEN_W-1:0];
  assign ws_level       = rate_sel[TOKEN_W+:LEVEL_W];
  assign ws_last        = rate_sel[TOKEN_W+LEVEL_W+:LAST_W];
  assign ws_round_intra = round_sel[ROUND_INTER_LSB-1:0];
  assign ws_round_inter = round_sel[ROUND_INTER_LSB+:8];
  assign ws_modebits0   = pre_s2_slot ? g_half[1].modebits0_q : g_half[0].modebits0_q;
  assign ws_modebits1   = pre_s2_slot ? g_half[1].modebits1_q : g_half[0].modebits1_q;
  assign ws_modebits2   = pre_s2_slot ? g_half[1].modebits2_q : g_half[0].modebits2_q;
  assign ws_thr0        = pre_s2_slot ? g_half[1].thr0_q : g_half[0].thr0_q;
  assign ws_thr1        = pre_s2_slot ? g_half[1].thr1_q : g_half[0].thr1_q;
  assign ws_thr2        = {30'd0, pre_s2_slot ? g_half[1].thr2_q : g_half[0].thr2_q};
  assign ws_policy      = pre_s2_slot ? g_half[1].policy_q : g_half[0].policy_q;
  assign ws_ptype       = pre_s2_slot ? g_half[1].ptype_q : g_half[0].ptype_q;
  assign ws_width       = pre_s2_slot ? g_half[1].width_q : g_half[0].width_q;
  assign ws_height      = pre_s2_slot ? g_half[1].height_q : g_half[0].height_q;
  assign ws_stream      = pre_s2_slot ? g_half[1].stream_q : g_half[0].stream_q;
  assign ws_tag         = pre_s2_slot ? g_half[1].tag_q : g_half[0].tag_q;
  assign ws_mbx         = pre_s2_slot ? g_half[1].mbx_q : g_half[0].mbx_q;
  assign ws_mby         = pre_s2_slot ? g_half[1].mby_q : g_half[0].mby_q;
  assign ws_slice       = pre_s2_slot ? g_half[1].slice_q : g_half[0].slice_q;
  assign ws_gen         = pre_s2_slot ? g_half[1].gen_q : g_half[0].gen_q;
  assign ws_qid         = pre_s2_slot ? g_half[1].qid_q : g_half[0].qid_q;

endmodule
