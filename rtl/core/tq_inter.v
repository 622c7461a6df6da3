// =============================================================================
// tq_inter.v : chroma mode search and inter candidates
// =============================================================================

module tq_inter (
    clk,
    rst_n,
    cost_mb_start,
    cost_mb_abort,
    cost_mb_drop,
    cost_mb_pick,
    cost_mb_intra,
    ipred_ready,
    pre_s2_ncand,
    pre_s2_cand_hdr,
    inter_src_blk,
    pre_src_x,
    inter_cand_rd,
    inter_cand_idx,
    inter_cand_beat,
    pre_cand_data,
    ws_qp_y,
    ws_qp_cb,
    ws_qp_cr,
    ws_mf,
    ws_ls,
    ws_lambda,
    ws_token,
    ws_level,
    ws_last,
    ws_round_intra,
    ws_round_inter,
    ws_modebits1,
    ws_modebits2,
    nbr_avail,
    nbr_top_kind,
    nbr_left_kind,
    nbr_topright_kind,
    nbr_topleft_kind,
    nbr_top_nz,
    nbr_left_nz,
    nbr_top_nz_cb,
    nbr_top_nz_cr,
    nbr_left_nz_cb,
    nbr_left_nz_cr,
    nbr_top_mv,
    nbr_left_mv,
    nbr_topright_mv,
    nbr_topleft_mv,
    inter_ipc_valid,
    inter_ipc_mode,
    inter_ipc_blk,
    ipred_c_pred,
    pool_lb_valid,
    pool_lb_id,
    inter_lb_take,
    pool_cb_valid,
    pool_cb_id,
    inter_cb_take,
    inter_lfree,
    inter_cfree,
    inter_pw_lev_en,
    inter_pw_lev_chroma,
    inter_pw_lev_buf,
    inter_pw_lev_blk,
    inter_pw_lev,
    inter_pw_rec_en,
    inter_pw_rec_chroma,
    inter_pw_rec_buf,
    inter_pw_rec_blk,
    inter_pw_rec,
    inter_pw_dc_en,
    inter_pw_dc_comp,
    inter_pw_dc_buf,
    inter_pw_dc,
    inter_done,
    inter_c_cost,
    inter_c_mode,
    inter_c_buf,
    inter_c_nz,
    inter_c_cbp,
    inter_p_valid,
    inter_p_cost,
    inter_p_type,
    inter_p_cidx,
    inter_p_lbuf,
    inter_p_cbuf,
    inter_p_nz,
    inter_p_c_nz,
    inter_p_cbp,
    inter_p_mv,
    inter_p_mvd
);

  `include "tq_defs.vh"

  // ---------------------------------------------------------------------------
  // Local sizes
  // ---------------------------------------------------------------------------
  localparam integer BUF_W = 3;
  localparam integer POOL_BUFS = 8;
  localparam integer CAND_HDR_W = 2 + TQ_MAX_CANDS * TQ_MVP_W;  // {mvs, shape}
  localparam integer MVD_PAIR_W = 2 * TQ_MVD_W;
  localparam integer MVD_BITS_W = 10;
  localparam integer TAG_W = 16;
  localparam integer LIST_W = 3;
  localparam integer SRC_BLK_W = 5;
  localparam integer DIFF_BLK_W = 16 * (TQ_PIX_BITS + 1);  // rec - src, 9 bits a pixel
  localparam integer BEAT_W = 5;
  localparam integer LUMA_BLKS = 16;
  localparam integer CHROMA_BLKS = 8;
  localparam integer ALL_BLKS = LUMA_BLKS + CHROMA_BLKS;
  localparam integer NZ_ALL_W = ALL_BLKS * TQ_NZ_BITS;
  localparam integer NZ_LUMA_W = LUMA_BLKS * TQ_NZ_BITS;
  localparam integer NZ_CHROMA_W = CHROMA_BLKS * TQ_NZ_BITS;
  localparam integer CNT_W = 5;
  localparam integer CHROMA_SRC0 = 16;  // first chroma block of pre_src_x
  localparam integer SSD_ADD_LEVELS = 5;
  localparam integer RATE_ADD_LEVELS = 5;

  // tag fields
  localparam integer TAG_BLK_LSB = 0;  // [3:0]
  localparam integer TAG_CHROMA_BIT = 4;
  localparam integer TAG_CTX_BIT = 5;

  // TQR DC modes
  localparam [1:0] DCM_NONE = 2'd0;
  localparam [1:0] DCM_CHROMA = 2'd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // stage-2 control
  input wire cost_mb_start;
  input wire cost_mb_abort;
  input wire cost_mb_drop;
  input wire cost_mb_pick;
  input wire cost_mb_intra;
  input wire ipred_ready;

  // slot and buffers
  input wire [2:0] pre_s2_ncand;
  input wire [TQ_MAX_CANDS*CAND_HDR_W-1:0] pre_s2_cand_hdr;
  output wire [SRC_BLK_W-1:0] inter_src_blk;
  input wire [TQ_BLK_W-1:0] pre_src_x;
  output wire inter_cand_rd;
  output wire [1:0] inter_cand_idx;
  output wire [BEAT_W-1:0] inter_cand_beat;
  input wire [TQ_CAND_W-1:0] pre_cand_data;

  // working set
  input wire [TQ_QP_W-1:0] ws_qp_y;
  input wire [TQ_QP_W-1:0] ws_qp_cb;
  input wire [TQ_QP_W-1:0] ws_qp_cr;
  input wire [TQ_LISTS*TQ_BLKLEV_W-1:0] ws_mf;
  input wire [TQ_LISTS*TQ_BLKLEV_W-1:0] ws_ls;
  input wire [TQ_LAMBDA_BITS-1:0] ws_lambda;
  input wire [TQ_TOKEN_ENTRIES*8-1:0] ws_token;
  input wire [TQ_LEVEL_ENTRIES*8-1:0] ws_level;
  input wire [TQ_LAST_ENTRIES*8-1:0] ws_last;
  input wire [7:0] ws_round_intra;
  input wire [7:0] ws_round_inter;
  input wire [31:0] ws_modebits1;
  input wire [31:0] ws_modebits2;

  // neighbor context
  input wire [3:0] nbr_avail;
  input wire [TQ_KIND_W-1:0] nbr_top_kind;
  input wire [TQ_KIND_W-1:0] nbr_left_kind;
  input wire [TQ_KIND_W-1:0] nbr_topright_kind;
  input wire [TQ_KIND_W-1:0] nbr_topleft_kind;
  input wire [4*TQ_NZ_BITS-1:0] nbr_top_nz;
  input wire [4*TQ_NZ_BITS-1:0] nbr_left_nz;
  input wire [2*TQ_NZ_BITS-1:0] nbr_top_nz_cb;
  input wire [2*TQ_NZ_BITS-1:0] nbr_top_nz_cr;
  input wire [2*TQ_NZ_BITS-1:0] nbr_left_nz_cb;
  input wire [2*TQ_NZ_BITS-1:0] nbr_left_nz_cr;
  input wire [4*TQ_MVP_W-1:0] nbr_top_mv;
  input wire [4*TQ_MVP_W-1:0] nbr_left_mv;
  input wire [TQ_MVP_W-1:0] nbr_topright_mv;
  input wire [TQ_MVP_W-1:0] nbr_topleft_mv;

  // chroma predictor
  output wire inter_ipc_valid;
  output wire [1:0] inter_ipc_mode;
  output wire [2:0] inter_ipc_blk;
  input wire [TQ_BLK_W-1:0] ipred_c_pred;

  // pool allocation and frees
  input wire pool_lb_valid;
  input wire [BUF_W-1:0] pool_lb_id;
  output wire inter_lb_take;
  input wire pool_cb_valid;
  input wire [BUF_W-1:0] pool_cb_id;
  output wire inter_cb_take;
  output wire [POOL_BUFS-1:0] inter_lfree;
  output wire [POOL_BUFS-1:0] inter_cfree;

  // pool writes
  output wire inter_pw_lev_en;
  output wire inter_pw_lev_chroma;
  output wire [BUF_W-1:0] inter_pw_lev_buf;
  output wire [3:0] inter_pw_lev_blk;
  output wire [TQ_BLKLEV_W-1:0] inter_pw_lev;
  output wire inter_pw_rec_en;
  output wire inter_pw_rec_chroma;
  output wire [BUF_W-1:0] inter_pw_rec_buf;
  output wire [3:0] inter_pw_rec_blk;
  output wire [TQ_BLK_W-1:0] inter_pw_rec;
  output wire inter_pw_dc_en;
  output wire inter_pw_dc_comp;
  output wire [BUF_W-1:0] inter_pw_dc_buf;
  output wire [4*TQ_LEV_BITS-1:0] inter_pw_dc;

  // results
  output wire inter_done;
  output wire [TQ_COST_BITS-1:0] inter_c_cost;
  output wire [1:0] inter_c_mode;
  output wire [BUF_W-1:0] inter_c_buf;
  output wire [NZ_CHROMA_W-1:0] inter_c_nz;
  output wire [1:0] inter_c_cbp;
  output wire inter_p_valid;
  output wire [TQ_COST_BITS-1:0] inter_p_cost;
  output wire [TQ_MBTYPE_W-1:0] inter_p_type;
  output wire [1:0] inter_p_cidx;
  output wire [BUF_W-1:0] inter_p_lbuf;
  output wire [BUF_W-1:0] inter_p_cbuf;
  output wire [NZ_LUMA_W-1:0] inter_p_nz;
  output wire [NZ_CHROMA_W-1:0] inter_p_c_nz;
  output wire [5:0] inter_p_cbp;
  output wire [TQ_MAX_CANDS*TQ_MVP_W-1:0] inter_p_mv;
  output wire [TQ_MAX_CANDS*MVD_PAIR_W-1:0] inter_p_mvd;

  // ---------------------------------------------------------------------------
  // Job list
  // ---------------------------------------------------------------------------
  // A job is one chroma mode or one inter candidate. Jobs alternate between
  // two contexts, and context s owns TQR slot s.
  reg mb_act;
  reg ipred_ok;
  reg start_q;
  reg [3:0] cmode_left;
  reg [2:0] cand_next;
  reg [2:0] cand_total;
  reg next_ctx;

  reg [1:0] ctx_busy;
  reg [1:0] ctx_inter;
  reg [1:0] ctx_idx[0:1];
  reg [1:0] ctx_shape[0:1];
  reg [BUF_W-1:0] ctx_lbuf[0:1];
  reg [BUF_W-1:0] ctx_cbuf[0:1];

  wire chroma_left = |cmode_left;
  // An aborted MB runs its chroma modes, so a chroma buffer is always handed on, but no
  // further candidate
  wire cand_left = (cand_next < cand_total) && !cost_mb_abort;
  wire job_pending = mb_act && (chroma_left || cand_left);
  wire next_inter = !chroma_left;
  wire [1:0] next_mode = cmode_left[0] ? 2'd0 : cmode_left[1] ? 2'd1 : cmode_left[2] ? 2'd2 : 2'd3;
  wire [1:0] next_idx = next_inter ? cand_next[1:0] : next_mode;
  wire [1:0] next_shape = pre_s2_cand_hdr[CAND_HDR_W*cand_next[1:0]+:2];

  wire job_go;
  wire iss_act;

  assign job_go = job_pending && !iss_act && !ctx_busy[next_ctx] && pool_cb_valid &&
      (next_inter ? pool_lb_valid : ipred_ok);
  assign inter_cb_take = job_go;
  assign inter_lb_take = job_go && next_inter;

  // chroma modes by availability: DC always, H left, V top, plane all three
  wire [3:0] cmode_avail = {
    nbr_avail[TQ_AV_LEFT] && nbr_avail[TQ_AV_TOP] && nbr_avail[TQ_AV_TOPLEFT],
    nbr_avail[TQ_AV_TOP],
    nbr_avail[TQ_AV_LEFT],
    1'b1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_act     <= 1'b0;
      start_q    <= 1'b0;
      ipred_ok   <= 1'b0;
      cmode_left <= 4'd0;
      cand_next  <= 3'd0;
      cand_total <= 3'd0;
      next_ctx   <= 1'b0;
    end else begin
      start_q <= cost_mb_start;
      if (cost_mb_start) begin
        ipred_ok <= 1'b0;
      end else if (ipred_ready && !start_q) begin
        ipred_ok <= 1'b1;
      end

      if (cost_mb_start) begin
        mb_act     <= 1'b1;
        cmode_left <= cmode_avail;
        cand_next  <= 3'd0;
        cand_total <= (pre_s2_ncand > TQ_MAX_CANDS[2:0]) ? TQ_MAX_CANDS[2:0] : pre_s2_ncand;
        next_ctx   <= 1'b0;
      end else begin
        if (cost_mb_pick) begin
          mb_act <= 1'b0;
        end
        if (job_go) begin
          next_ctx <= ~next_ctx;
          if (next_inter) begin
            cand_next <= cand_next + 1'b1;
          end else begin
            cmode_left[next_mode] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_go) begin
      ctx_idx[next_ctx]   <= next_idx;
      ctx_shape[next_ctx] <= next_inter ? next_shape : 2'd0;
      ctx_cbuf[next_ctx]  <= pool_cb_id;
      ctx_lbuf[next_ctx]  <= pool_lb_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate fetch and issue arbiter
  // ---------------------------------------------------------------------------
  wire sel_p1;
  wire sel_p2;
  wire sel_ctx;
  wire sel_inter;
  wire sel_chroma;
  wire sel_comp_cr;
  wire [3:0] sel_blk;
  wire [TQ_BLK_W-1:0] cur_pred;
  wire dc_valid;
  wire dc_slot;
  wire dc_comp;

  tq_inter_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_go         (job_go),
      .next_ctx       (next_ctx),
      .next_inter     (next_inter),
      .next_idx       (next_idx),
      .ctx_inter      (ctx_inter),
      .pre_cand_data  (pre_cand_data),
      .dc_valid       (dc_valid),
      .dc_slot        (dc_slot),
      .dc_comp        (dc_comp),
      .inter_cand_rd  (inter_cand_rd),
      .inter_cand_idx (inter_cand_idx),
      .inter_cand_beat(inter_cand_beat),
      .inter_ipc_valid(inter_ipc_valid),
      .inter_ipc_mode (inter_ipc_mode),
      .inter_ipc_blk  (inter_ipc_blk),
      .issue_active   (iss_act),
      .sel_p1         (sel_p1),
      .sel_p2         (sel_p2),
      .sel_ctx        (sel_ctx),
      .sel_inter      (sel_inter),
      .sel_chroma     (sel_chroma),
      .sel_comp_cr    (sel_comp_cr),
      .sel_blk        (sel_blk),
      .sel_pred       (cur_pred)
  );

  // ---------------------------------------------------------------------------
  // TQR input stage
  // ---------------------------------------------------------------------------
  reg                 op_v_p2;
  reg                 op_pass2_p2;
  reg [          1:0] op_dcmode_p2;
  reg                 op_slot_p2;
  reg [          3:0] op_blk_p2;
  reg [   LIST_W-1:0] op_list_p2;
  reg [          1:0] op_comp_p2;  // 0 luma, 1 Cb, 2 Cr
  reg                 op_inter_p2;
  reg                 op_ipred_p2;
  reg [SRC_BLK_W-1:0] op_src_p2;
  reg [    TAG_W-1:0] op_tag_p2;
  reg [ TQ_BLK_W-1:0] op_pred_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_v_p2 <= 1'b0;
    end else begin
      op_v_p2 <= sel_p2 || sel_p1;
    end
  end

  always @(posedge clk) begin
    op_pass2_p2 <= sel_p2;
    op_dcmode_p2 <= sel_chroma ? DCM_CHROMA : DCM_NONE;
    op_slot_p2 <= sel_ctx;
    op_blk_p2 <= sel_blk;
    op_inter_p2 <= sel_inter;
    op_comp_p2 <= !sel_chroma ? 2'd0 : sel_comp_cr ? 2'd2 : 2'd1;
    op_list_p2   <= (sel_inter ? TQ_LIST_INTER_Y[LIST_W-1:0] : TQ_LIST_INTRA_Y[LIST_W-1:0]) +
        (!sel_chroma ? 3'd0 : sel_comp_cr ? 3'd2 : 3'd1);
    op_ipred_p2 <= !sel_p2 && !sel_inter;
    op_src_p2    <= sel_chroma ? (CHROMA_SRC0[SRC_BLK_W-1:0] + {2'b00, sel_blk[2:0]}) :
        {1'b0, sel_blk};
    op_tag_p2 <= {{(TAG_W - 6) {1'b0}}, sel_ctx, sel_chroma, sel_blk};
    op_pred_p2 <= cur_pred;
  end

  assign inter_src_blk = op_src_p2;

  wire [TQ_QP_W-1:0] in_qp = (op_comp_p2 == 2'd0) ? ws_qp_y :
      (op_comp_p2 == 2'd1) ? ws_qp_cb : ws_qp_cr;
  wire [7:0] in_round = op_inter_p2 ? ws_round_inter : ws_round_intra;
  reg [TQ_BLKLEV_W-1:0] in_mf;
  reg [TQ_BLKLEV_W-1:0] in_ls;
  integer l;

  always @(*) begin
    in_mf = ws_mf[TQ_BLKLEV_W-1:0];
    in_ls = ws_ls[TQ_BLKLEV_W-1:0];
    for (l = 1; l < TQ_LISTS; l = l + 1) begin
      if (op_list_p2 == l[LIST_W-1:0]) begin
        in_mf = ws_mf[TQ_BLKLEV_W*l+:TQ_BLKLEV_W];
        in_ls = ws_ls[TQ_BLKLEV_W*l+:TQ_BLKLEV_W];
      end
    end
  end
  wire [   TQ_BLK_W-1:0] in_pred = op_ipred_p2 ? ipred_c_pred : op_pred_p2;

  // ---------------------------------------------------------------------------
  // Second TQR loop
  // ---------------------------------------------------------------------------
  wire                   lev_valid;
  wire [      TAG_W-1:0] lev_tag;
  wire                   lev_pass2;
  wire [TQ_BLKLEV_W-1:0] lev;
  wire                   rec_valid;
  wire [      TAG_W-1:0] rec_tag;
  wire [   TQ_BLK_W-1:0] rec;
  wire [  DIFF_BLK_W-1:0] rec_diff;
  wire [      TAG_W-1:0] dc_tag;
  wire [TQ_BLKLEV_W-1:0] dc_lev;

  tq_tqr u_tqr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_v_p2),
      .in_tag   (op_tag_p2),
      .in_pass2 (op_pass2_p2),
      .in_dcmode(op_dcmode_p2),
      .in_slot  (op_slot_p2),
      .in_blk   (op_blk_p2),
      .in_pred  (in_pred),
      .in_src   (pre_src_x),
      .in_mf    (in_mf),
      .in_ls    (in_ls),
      .in_qp    (in_qp),
      .in_round (in_round),
      .lev_valid(lev_valid),
      .lev_tag  (lev_tag),
      .lev_pass2(lev_pass2),
      .lev      (lev),
      .rec_valid(rec_valid),
      .rec_tag  (rec_tag),
      .rec      (rec),
      .rec_diff (rec_diff),
      .dc_valid (dc_valid),
      .dc_slot  (dc_slot),
      .dc_comp  (dc_comp),
      .dc_tag   (dc_tag),
      .dc_lev   (dc_lev)
  );

  // ---------------------------------------------------------------------------
  // Results to the pool
  // ---------------------------------------------------------------------------
  wire lev_ctx = lev_tag[TAG_CTX_BIT];
  wire lev_chroma = lev_tag[TAG_CHROMA_BIT];
  wire rec_ctx = rec_tag[TAG_CTX_BIT];
  wire rec_chroma = rec_tag[TAG_CHROMA_BIT];

  assign inter_pw_lev_en = lev_valid && !lev_pass2;
  assign inter_pw_lev_chroma = lev_chroma;
  assign inter_pw_lev_buf = lev_chroma ? ctx_cbuf[lev_ctx] : ctx_lbuf[lev_ctx];
  assign inter_pw_lev_blk = lev_tag[TAG_BLK_LSB+:4];
  assign inter_pw_lev = lev;

  assign inter_pw_rec_en = rec_valid;
  assign inter_pw_rec_chroma = rec_chroma;
  assign inter_pw_rec_buf = rec_chroma ? ctx_cbuf[rec_ctx] : ctx_lbuf[rec_ctx];
  assign inter_pw_rec_blk = rec_tag[TAG_BLK_LSB+:4];
  assign inter_pw_rec = rec;

  assign inter_pw_dc_en = dc_valid;
  assign inter_pw_dc_comp = dc_comp;
  assign inter_pw_dc_buf = ctx_cbuf[dc_slot];
  assign inter_pw_dc = dc_lev[4*TQ_LEV_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Rate and SSD
  // ---------------------------------------------------------------------------
  wire                    blk_rate_valid;
  wire [       TAG_W-1:0] blk_rate_tag;
  wire [  TQ_NZ_BITS-1:0] blk_rate_tc;
  wire [TQ_RATE_BITS-1:0] blk_rate_rest;
  wire [TQ_RATE_BITS-1:0] blk_rate_bits;
  wire [             3:0] blk_rate_last;
  wire                    dc_rate_valid;
  wire [       TAG_W-1:0] dc_rate_tag;
  wire [  TQ_NZ_BITS-1:0] dc_rate_tc;
  wire [TQ_RATE_BITS-1:0] dc_rate_rest;
  wire [TQ_RATE_BITS-1:0] dc_rate_bits;
  wire [             3:0] dc_rate_last;
  wire                    ssd_valid;
  wire [       TAG_W-1:0] ssd_tag;
  wire [ TQ_SSD_BITS-1:0] ssd;

  tq_cost_rate u_rate_blk (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (lev_valid && !lev_pass2),
      .in_tag      (lev_tag),
      .in_cat      (lev_chroma ? TQ_CAT_CHROMA_AC : TQ_CAT_LUMA_4X4),
      .in_lev      (lev),
      .in_ctx_valid(1'b0),
      .in_ctx      (2'd0),
      .ws_token    (ws_token),
      .ws_level    (ws_level),
      .ws_last     (ws_last),
      .rate_valid  (blk_rate_valid),
      .rate_tag    (blk_rate_tag),
      .rate_tc     (blk_rate_tc),
      .rate_last   (blk_rate_last),
      .rate_rest   (blk_rate_rest),
      .rate_bits   (blk_rate_bits)
  );

  tq_cost_rate u_rate_dc (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (dc_valid),
      .in_tag      ({{(TAG_W - 2) {1'b0}}, dc_slot, dc_comp}),
      .in_cat      (TQ_CAT_CHROMA_DC),
      .in_lev      ({{(TQ_BLKLEV_W - 4 * TQ_LEV_BITS) {1'b0}}, dc_lev[4*TQ_LEV_BITS-1:0]}),
      .in_ctx_valid(1'b1),
      .in_ctx      (2'd0),
      .ws_token    (ws_token),
      .ws_level    (ws_level),
      .ws_last     (ws_last),
      .rate_valid  (dc_rate_valid),
      .rate_tag    (dc_rate_tag),
      .rate_tc     (dc_rate_tc),
      .rate_last   (dc_rate_last),
      .rate_rest   (dc_rate_rest),
      .rate_bits   (dc_rate_bits)
  );

  tq_cost_ssd #(
      .SUM_BITS(TQ_SSD_BITS)
  ) u_ssd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid),
      .in_tag   (rec_tag),
      .in_diff  (rec_diff),
      .ssd_valid(ssd_valid),
      .ssd_tag  (ssd_tag),
      .ssd_sum  (ssd)
  );

  // finalize pipeline
  // outputs of the shared units that this path does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{
    dc_tag,
    dc_lev[TQ_BLKLEV_W-1:4*TQ_LEV_BITS],
    blk_rate_bits,
    blk_rate_last,
    dc_rate_tag[TAG_W-1:2],
    dc_rate_rest,
    dc_rate_last
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Per-context accumulation
  // ---------------------------------------------------------------------------
  reg [NZ_ALL_W-1:0] ctx_tc[0:1];
  reg [TQ_RATE_BITS-1:0] ctx_rest[0:1];
  reg [TQ_RATE_BITS-1:0] ctx_dcr[0:1];
  reg [TQ_SSD_BITS-1:0] ctx_ssd[0:1];
  reg [CNT_W-1:0] ctx_nrate[0:1];
  reg [CNT_W-1:0] ctx_nssd[0:1];
  reg [1:0] ctx_ndc[0:1];
  reg [1:0] ctx_dcnz[0:1];  // {Cr, Cb} DC levels nonzero
  reg [1:0] ctx_mvd_ok;
  reg [TQ_MAX_CANDS*MVD_PAIR_W-1:0] ctx_mvd[0:1];
  reg [MVD_BITS_W-1:0] ctx_mvd_bits[0:1];

  wire [4:0] blk_idx = {
    blk_rate_tag[TAG_CHROMA_BIT],
    blk_rate_tag[TAG_CHROMA_BIT] ? 1'b0 : blk_rate_tag[3],
    blk_rate_tag[2:0]
  };
  wire blk_ctx = blk_rate_tag[TAG_CTX_BIT];
  wire dcr_ctx = dc_rate_tag[1];
  wire dcr_comp = dc_rate_tag[0];
  wire ssd_ctx = ssd_tag[TAG_CTX_BIT];

  // Each context has its own adders, so the result tags only pick the
  // register to write and stay off the carry chains.
  wire [TQ_SSD_BITS-1:0] ssd_sum[0:1];
  wire [TQ_RATE_BITS:0] rest_sum[0:1];
  wire [TQ_RATE_BITS:0] dcr_sum[0:1];
  genvar ci;
  generate
    for (ci = 0; ci < 2; ci = ci + 1) begin : g_ctx_add
      tq_add_prefix #(
          .WIDTH (TQ_SSD_BITS),
          .LEVELS(SSD_ADD_LEVELS)
      ) u_ssd_add (
          .a  (ctx_ssd[ci]),
          .b  (ssd),
          .sum(ssd_sum[ci])
      );

      tq_add_prefix #(
          .WIDTH (TQ_RATE_BITS + 1),
          .LEVELS(RATE_ADD_LEVELS)
      ) u_rest_add (
          .a  ({1'b0, ctx_rest[ci]}),
          .b  ({1'b0, blk_rate_rest}),
          .sum(rest_sum[ci])
      );

      tq_add_prefix #(
          .WIDTH (TQ_RATE_BITS + 1),
          .LEVELS(RATE_ADD_LEVELS)
      ) u_dcr_add (
          .a  ({1'b0, ctx_dcr[ci]}),
          .b  ({1'b0, dc_rate_bits}),
          .sum(dcr_sum[ci])
      );
    end
  endgenerate

  // MV prediction runs beside the first blocks of a candidate
  reg mvp_ctx;
  wire mvp_done;
  wire [TQ_MAX_CANDS*MVD_PAIR_W-1:0] mvp_mvd;
  wire [MVD_BITS_W-1:0] mvp_bits;

  tq_inter_mvp u_mvp (
      .clk              (clk),
      .rst_n            (rst_n),
      .mvp_start        (job_go && next_inter),
      .mvp_shape        (next_shape),
      .mvp_mvs          (pre_s2_cand_hdr[CAND_HDR_W*cand_next[1:0]+2+:TQ_MAX_CANDS*TQ_MVP_W]),
      .nbr_avail        (nbr_avail),
      .nbr_top_kind     (nbr_top_kind),
      .nbr_left_kind    (nbr_left_kind),
      .nbr_topright_kind(nbr_topright_kind),
      .nbr_topleft_kind (nbr_topleft_kind),
      .nbr_top_mv       (nbr_top_mv),
      .nbr_left_mv      (nbr_left_mv),
      .nbr_topright_mv  (nbr_topright_mv),
      .nbr_topleft_mv   (nbr_topleft_mv),
      .mvp_done         (mvp_done),
      .mvp_mvd          (mvp_mvd),
      .mvp_bits         (mvp_bits)
  );

  // oldest job, finalized first
  wire fin_ctx;
  wire fin_release;

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy   <= 2'b00;
      ctx_inter  <= 2'b00;
      ctx_mvd_ok <= 2'b00;
      mvp_ctx    <= 1'b0;
      for (c = 0; c < 2; c = c + 1) begin
        ctx_nrate[c] <= {CNT_W{1'b0}};
        ctx_nssd[c]  <= {CNT_W{1'b0}};
        ctx_ndc[c]   <= 2'd0;
        ctx_rest[c]  <= {TQ_RATE_BITS{1'b0}};
        ctx_dcr[c]   <= {TQ_RATE_BITS{1'b0}};
        ctx_ssd[c]   <= {TQ_SSD_BITS{1'b0}};
        ctx_dcnz[c]  <= 2'b00;
      end
    end else begin
      if (fin_release) begin
        ctx_busy[fin_ctx] <= 1'b0;
      end

      if (job_go) begin
        ctx_busy[next_ctx]   <= 1'b1;
        ctx_inter[next_ctx]  <= next_inter;
        ctx_mvd_ok[next_ctx] <= !next_inter;
        ctx_nrate[next_ctx]  <= {CNT_W{1'b0}};
        ctx_nssd[next_ctx]   <= {CNT_W{1'b0}};
        ctx_ndc[next_ctx]    <= 2'd0;
        ctx_rest[next_ctx]   <= {TQ_RATE_BITS{1'b0}};
        ctx_dcr[next_ctx]    <= {TQ_RATE_BITS{1'b0}};
        ctx_ssd[next_ctx]    <= {TQ_SSD_BITS{1'b0}};
        ctx_dcnz[next_ctx]   <= 2'b00;
        if (next_inter) begin
          mvp_ctx <= next_ctx;
        end
      end

      if (mvp_done) begin
        ctx_mvd_ok[mvp_ctx] <= 1'b1;
      end

      for (c = 0; c < 2; c = c + 1) begin
        if (blk_rate_valid && (blk_ctx == c[0])) begin
          ctx_nrate[c] <= ctx_nrate[c] + 1'b1;
          ctx_rest[c]  <= rest_sum[c][TQ_RATE_BITS] ? {TQ_RATE_BITS{1'b1}} :
              rest_sum[c][TQ_RATE_BITS-1:0];
        end
      end
      for (c = 0; c < 2; c = c + 1) begin
        if (dc_rate_valid && (dcr_ctx == c[0])) begin
          ctx_ndc[c] <= ctx_ndc[c] + 1'b1;
          ctx_dcr[c] <= dcr_sum[c][TQ_RATE_BITS] ? {TQ_RATE_BITS{1'b1}} : dcr_sum[c][TQ_RATE_BITS-1:0];
          ctx_dcnz[c][dcr_comp] <= (dc_rate_tc != {TQ_NZ_BITS{1'b0}});
        end
      end
      for (c = 0; c < 2; c = c + 1) begin
        if (ssd_valid && (ssd_ctx == c[0])) begin
          ctx_nssd[c] <= ctx_nssd[c] + 1'b1;
          ctx_ssd[c]  <= ssd_sum[c];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (blk_rate_valid) begin
      ctx_tc[blk_ctx][TQ_NZ_BITS*blk_idx+:TQ_NZ_BITS] <= blk_rate_tc;
    end
    if (mvp_done) begin
      ctx_mvd[mvp_ctx]      <= mvp_mvd;
      ctx_mvd_bits[mvp_ctx] <= mvp_bits;
    end
  end

  // every result of the job is in
  wire [1:0] ctx_ready;
  genvar gi;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_ready
      assign ctx_ready[gi] = ctx_busy[gi] && ctx_mvd_ok[gi] && (ctx_ndc[gi] == 2'd2) &&
          (ctx_nrate[gi] == (ctx_inter[gi] ? ALL_BLKS[CNT_W-1:0] : CHROMA_BLKS[CNT_W-1:0])) &&
          (ctx_nssd[gi] == (ctx_inter[gi] ? ALL_BLKS[CNT_W-1:0] : CHROMA_BLKS[CNT_W-1:0]));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Job cost and best alternatives
  // ---------------------------------------------------------------------------
  wire [1:0] fin_idx = ctx_idx[fin_ctx];

  tq_inter_fin u_fin (
      .clk           (clk),
      .rst_n         (rst_n),
      .cost_mb_start (cost_mb_start),
      .cost_mb_pick  (cost_mb_pick),
      .cost_mb_intra (cost_mb_intra),
      .cost_mb_drop  (cost_mb_drop),
      .jobs_idle     (mb_act && !job_pending && !iss_act && (ctx_busy == 2'b00)),
      .job_ready     (ctx_ready[fin_ctx]),
      .job_inter     (ctx_inter[fin_ctx]),
      .job_idx       (fin_idx),
      .job_shape     (ctx_shape[fin_ctx]),
      .job_lbuf      (ctx_lbuf[fin_ctx]),
      .job_cbuf      (ctx_cbuf[fin_ctx]),
      .job_tc        (ctx_tc[fin_ctx]),
      .job_rest      (ctx_rest[fin_ctx]),
      .job_dcr       (ctx_dcr[fin_ctx]),
      .job_ssd       (ctx_ssd[fin_ctx]),
      .job_dcnz      (ctx_dcnz[fin_ctx]),
      .job_mvd       (ctx_mvd[fin_ctx]),
      .job_mvd_bits  (ctx_mvd_bits[fin_ctx]),
      .job_mv        (pre_s2_cand_hdr[CAND_HDR_W*fin_idx+2+:TQ_MAX_CANDS*TQ_MVP_W]),
      .nbr_avail     (nbr_avail),
      .nbr_top_nz    (nbr_top_nz),
      .nbr_left_nz   (nbr_left_nz),
      .nbr_top_nz_cb (nbr_top_nz_cb),
      .nbr_top_nz_cr (nbr_top_nz_cr),
      .nbr_left_nz_cb(nbr_left_nz_cb),
      .nbr_left_nz_cr(nbr_left_nz_cr),
      .ws_token      (ws_token),
      .ws_lambda     (ws_lambda),
      .ws_modebits1  (ws_modebits1),
      .ws_modebits2  (ws_modebits2),
      .fin_ctx       (fin_ctx),
      .fin_release   (fin_release),
      .inter_lfree   (inter_lfree),
      .inter_cfree   (inter_cfree),
      .inter_done    (inter_done),
      .inter_c_cost  (inter_c_cost),
      .inter_c_mode  (inter_c_mode),
      .inter_c_buf   (inter_c_buf),
      .inter_c_nz    (inter_c_nz),
      .inter_c_cbp   (inter_c_cbp),
      .inter_p_valid (inter_p_valid),
      .inter_p_cost  (inter_p_cost),
      .inter_p_type  (inter_p_type),
      .inter_p_cidx  (inter_p_cidx),
      .inter_p_lbuf  (inter_p_lbuf),
      .inter_p_cbuf  (inter_p_cbuf),
      .inter_p_nz    (inter_p_nz),
      .inter_p_c_nz  (inter_p_c_nz),
      .inter_p_cbp   (inter_p_cbp),
      .inter_p_mv    (inter_p_mv),
      .inter_p_mvd   (inter_p_mvd)
  );

endmodule
