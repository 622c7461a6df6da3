// =============================================================================
// tq_cabac_se_res.v : residual block bins of one MB
// =============================================================================

module tq_cabac_se_res (
    clk,
    rst_n,
    res_clear,
    res_arm,
    res_prime,
    res_go,
    res_adv,
    mb_slot,
    mb_i16,
    mb_cbp,
    mb_sig,
    mb_lastpos,
    mb_cbf,
    nbr_cbf_a,
    nbr_cbf_b,
    rd_data,
    res_rd_valid,
    res_rd_slot,
    res_rd_beat,
    res_rd_busy,
    res_bin_valid,
    res_bin_val,
    res_bin_mode,
    res_bin_ctx,
    res_bin_last
);

  `include "tq_cabac_defs.vh"

  localparam integer NBLK = TQC_BLOCKS;
  localparam integer BEATQ_DEPTH = 4;
  localparam integer LEVQ_DEPTH = 8;
  localparam integer LEVQ_AW = 3;
  localparam integer ABS_W = TQC_LEVEL_W;
  localparam integer SUF_W = TQC_LEVEL_W - 1;

  // emitter phases
  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_CBF = 4'd1;
  localparam [3:0] PH_SIG = 4'd2;
  localparam [3:0] PH_LAST = 4'd3;
  localparam [3:0] PH_PRE = 4'd4;
  localparam [3:0] PH_SUF1 = 4'd5;
  localparam [3:0] PH_SUF0 = 4'd6;
  localparam [3:0] PH_SUFB = 4'd7;
  localparam [3:0] PH_SIGN = 4'd8;

  // context offsets of the standard
  localparam [8:0] CTX_CBF = 9'd85;
  localparam [8:0] CTX_SIG = 9'd105;
  localparam [8:0] CTX_LAST = 9'd166;
  localparam [8:0] CTX_ABS = 9'd227;

  input wire clk;
  input wire rst_n;
  input wire res_clear;
  input wire res_arm;
  input wire res_prime;
  input wire res_go;
  input wire res_adv;
  input wire [TQC_SLOT_W-1:0] mb_slot;
  input wire mb_i16;
  input wire [5:0] mb_cbp;
  input wire [NBLK*16-1:0] mb_sig;
  input wire [NBLK*4-1:0] mb_lastpos;
  input wire [NBLK-1:0] mb_cbf;
  input wire [TQC_NCBF_W-1:0] nbr_cbf_a;
  input wire [TQC_NCBF_W-1:0] nbr_cbf_b;
  input wire [TQC_REC_W-1:0] rd_data;
  output reg res_rd_valid;
  output reg [TQC_SLOT_W-1:0] res_rd_slot;
  output reg [TQC_BEAT_W-1:0] res_rd_beat;
  output wire res_rd_busy;
  output wire res_bin_valid;
  output reg res_bin_val;
  output reg [1:0] res_bin_mode;
  output reg [TQC_CTX_W-1:0] res_bin_ctx;
  output wire res_bin_last;

  integer b;
  integer k;

  // ---------------------------------------------------------------------------
  // Per-block static view of the MB
  // ---------------------------------------------------------------------------
  reg [NBLK-1:0] present;
  reg [NBLK-1:0] hi_nz;
  reg [NBLK-1:0] lo_nz;
  reg [NBLK*8-1:0] hi_lanes;
  reg [NBLK*8-1:0] lo_lanes;
  reg [NBLK*3-1:0] blk_cat;
  reg [NBLK*2-1:0] blk_inc;
  wire [NBLK*TQC_BEAT_W-1:0] blk_beat;

  reg [3:0] luma;
  reg [1:0] cx;
  reg [1:0] cy;
  reg [1:0] xm;
  reg [1:0] ym;
  reg cond_a;
  reg cond_b;
  integer cbase;

  always @(*) begin
    for (b = 0; b < NBLK; b = b + 1) begin
      lo_lanes[8*b+:8] = mb_sig[16*b+:8];
      hi_lanes[8*b+:8] = mb_sig[16*b+8+:8];
    end

    // chroma DC blocks share beat 39, Cb in lanes 0-3 and Cr in lanes 4-7
    lo_lanes[8*TQC_BLK_CB_DC+:8] = {4'd0, mb_sig[16*TQC_BLK_CB_DC+:4]};
    lo_lanes[8*TQC_BLK_CR_DC+:8] = {mb_sig[16*TQC_BLK_CR_DC+:4], 4'd0};
    hi_lanes[8*TQC_BLK_CB_DC+:8] = 8'd0;
    hi_lanes[8*TQC_BLK_CR_DC+:8] = 8'd0;

    for (b = 0; b < NBLK; b = b + 1) begin
      hi_nz[b] = |hi_lanes[8*b+:8];
      lo_nz[b] = |lo_lanes[8*b+:8];
    end
  end

  // block presence and category
  always @(*) begin
    present[TQC_BLK_LUMA_DC] = mb_i16;
    blk_cat[3*TQC_BLK_LUMA_DC+:3] = 3'd0;
    for (b = 0; b < 16; b = b + 1) begin
      present[TQC_BLK_LUMA+b] = mb_cbp[b/4];
      blk_cat[3*(TQC_BLK_LUMA+b)+:3] = mb_i16 ? 3'd1 : 3'd2;
    end
    present[TQC_BLK_CB_DC] = mb_cbp[5:4] != 2'd0;
    present[TQC_BLK_CR_DC] = mb_cbp[5:4] != 2'd0;
    blk_cat[3*TQC_BLK_CB_DC+:3] = 3'd3;
    blk_cat[3*TQC_BLK_CR_DC+:3] = 3'd3;
    for (b = 0; b < 8; b = b + 1) begin
      present[TQC_BLK_CB_AC+b] = mb_cbp[5:4] == 2'd2;
      blk_cat[3*(TQC_BLK_CB_AC+b)+:3] = 3'd4;
    end
  end

  // first beat of each block in the record
  genvar g;
  generate
    for (g = 0; g < NBLK; g = g + 1) begin : g_beat
      localparam integer FIRST = (g == TQC_BLK_LUMA_DC) ? TQC_BEAT_LUMA_DC :
          (g < TQC_BLK_CB_DC) ? TQC_BEAT_LUMA + 2 * (g - TQC_BLK_LUMA) :
          (g < TQC_BLK_CB_AC) ? TQC_BEAT_CHROMA_DC : TQC_BEAT_CHROMA_AC + 2 * (g - TQC_BLK_CB_AC);
      assign blk_beat[TQC_BEAT_W*g+:TQC_BEAT_W] = FIRST[TQC_BEAT_W-1:0];
    end
  endgenerate

  // coded_block_flag ctxIdxInc, condTermFlagA + 2 x condTermFlagB
  always @(*) begin
    blk_inc[2*TQC_BLK_LUMA_DC+:2] = {nbr_cbf_b[TQC_NCBF_LUMA_DC], nbr_cbf_a[TQC_NCBF_LUMA_DC]};
    blk_inc[2*TQC_BLK_CB_DC+:2]   = {nbr_cbf_b[TQC_NCBF_CB_DC], nbr_cbf_a[TQC_NCBF_CB_DC]};
    blk_inc[2*TQC_BLK_CR_DC+:2]   = {nbr_cbf_b[TQC_NCBF_CR_DC], nbr_cbf_a[TQC_NCBF_CR_DC]};

    // luma, blkIdx bits are {y1, x1, y0, x0}
    for (b = 0; b < 16; b = b + 1) begin
      luma = b[3:0];
      cx   = {luma[2], luma[0]};
      cy   = {luma[3], luma[1]};
      xm   = cx - 2'd1;
      ym   = cy - 2'd1;
      if (cx == 2'd0) begin
        cond_a = nbr_cbf_a[TQC_NCBF_LUMA+{30'd0, cy}];
      end else begin
        cond_a = mb_cbf[TQC_BLK_LUMA+{28'd0, cy[1], xm[1], cy[0], xm[0]}];
      end
      if (cy == 2'd0) begin
        cond_b = nbr_cbf_b[TQC_NCBF_LUMA+{30'd0, cx}];
      end else begin
        cond_b = mb_cbf[TQC_BLK_LUMA+{28'd0, ym[1], cx[1], ym[0], cx[0]}];
      end
      blk_inc[2*(TQC_BLK_LUMA+b)+:2] = {cond_b, cond_a};
    end

    // chroma AC, 2x2 raster inside each component
    for (k = 0; k < 2; k = k + 1) begin
      cbase = (k == 0) ? TQC_BLK_CB_AC : TQC_BLK_CR_AC;
      for (b = 0; b < 4; b = b + 1) begin
        if (b[0] == 1'b0) begin
          cond_a = nbr_cbf_a[((k==0)?TQC_NCBF_CB_AC : TQC_NCBF_CR_AC)+b/2];
        end else begin
          cond_a = mb_cbf[cbase+b-1];
        end
        if (b[1] == 1'b0) begin
          cond_b = nbr_cbf_b[((k==0)?TQC_NCBF_CB_AC : TQC_NCBF_CR_AC)+b%2];
        end else begin
          cond_b = mb_cbf[cbase+b-2];
        end
        blk_inc[2*(cbase+b)+:2] = {cond_b, cond_a};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record buffer reads, upper half of a block first
  // ---------------------------------------------------------------------------
  reg [NBLK-1:0] rd_mask_q;
  reg rd_hi_done_q;
  reg [2:0] rd_pend_q;
  reg [7:0] rd_lanes_q;
  reg rd_final_q;
  reg ret_valid_q;
  reg [7:0] ret_lanes_q;
  reg ret_final_q;

  wire [NBLK-1:0] rd_onehot = lowest_set(rd_mask_q);
  reg rd_sel_hi;
  reg rd_sel_lo;
  reg [7:0] rd_sel_hi_lanes;
  reg [7:0] rd_sel_lo_lanes;
  reg [TQC_BEAT_W-1:0] rd_sel_beat;

  always @(*) begin
    rd_sel_hi = 1'b0;
    rd_sel_lo = 1'b0;
    rd_sel_hi_lanes = 8'd0;
    rd_sel_lo_lanes = 8'd0;
    rd_sel_beat = {TQC_BEAT_W{1'b0}};
    for (b = 0; b < NBLK; b = b + 1) begin
      rd_sel_hi = rd_sel_hi | (rd_onehot[b] & hi_nz[b]);
      rd_sel_lo = rd_sel_lo | (rd_onehot[b] & lo_nz[b]);
      rd_sel_hi_lanes = rd_sel_hi_lanes | ({8{rd_onehot[b]}} & hi_lanes[8*b+:8]);
      rd_sel_lo_lanes = rd_sel_lo_lanes | ({8{rd_onehot[b]}} & lo_lanes[8*b+:8]);
      rd_sel_beat = rd_sel_beat | ({TQC_BEAT_W{rd_onehot[b]}} & blk_beat[TQC_BEAT_W*b+:TQC_BEAT_W]);
    end
  end

  wire rd_need_hi = rd_sel_hi && !rd_hi_done_q;
  wire rd_room = rd_pend_q < BEATQ_DEPTH[2:0];
  wire rd_any = rd_mask_q != {NBLK{1'b0}};
  wire rd_issue = rd_any && rd_room && (rd_need_hi || rd_sel_lo);
  wire rd_block_done = !rd_need_hi || !rd_sel_lo;
  wire rd_step = rd_any && (rd_room || !(rd_need_hi || rd_sel_lo));

  wire beat_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mask_q    <= {NBLK{1'b0}};
      rd_hi_done_q <= 1'b0;
      rd_pend_q    <= 3'd0;
      res_rd_valid <= 1'b0;
      res_rd_slot  <= {TQC_SLOT_W{1'b0}};
      res_rd_beat  <= {TQC_BEAT_W{1'b0}};
      rd_lanes_q   <= 8'd0;
      rd_final_q   <= 1'b0;
      ret_valid_q  <= 1'b0;
      ret_lanes_q  <= 8'd0;
      ret_final_q  <= 1'b0;
    end else if (res_clear || res_arm) begin
      rd_mask_q    <= res_arm ? (mb_cbf & present) : {NBLK{1'b0}};
      rd_hi_done_q <= 1'b0;
      rd_pend_q    <= 3'd0;
      res_rd_valid <= 1'b0;
      res_rd_slot  <= mb_slot;
      ret_valid_q  <= 1'b0;
    end else begin
      res_rd_valid <= rd_issue;
      ret_valid_q  <= res_rd_valid;
      ret_lanes_q  <= rd_lanes_q;
      ret_final_q  <= rd_final_q;
      rd_pend_q    <= rd_pend_q + {2'd0, rd_issue} - {2'd0, beat_pop};
      if (rd_issue) begin
        res_rd_beat <= rd_sel_beat + {{(TQC_BEAT_W - 1) {1'b0}}, rd_need_hi};
        rd_lanes_q  <= rd_need_hi ? rd_sel_hi_lanes : rd_sel_lo_lanes;
        rd_final_q  <= !rd_need_hi || !rd_sel_lo;
      end
      if (rd_step) begin
        if (rd_block_done) begin
          rd_mask_q    <= rd_mask_q & ~rd_onehot;
          rd_hi_done_q <= 1'b0;
        end else begin
          rd_hi_done_q <= 1'b1;
        end
      end
    end
  end

  assign res_rd_busy = res_rd_valid || ret_valid_q;

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------
  reg [TQC_REC_W-1:0] bq_data[0:BEATQ_DEPTH-1];
  reg [7:0] bq_lanes[0:BEATQ_DEPTH-1];
  reg [BEATQ_DEPTH-1:0] bq_final;
  reg [BEATQ_DEPTH-1:0] bq_single;
  reg [1:0] bq_wptr_q;
  reg [1:0] bq_rptr_q;
  reg [2:0] bq_count_q;

  wire bq_head_valid = bq_count_q != 3'd0;
  wire [7:0] bq_head_lanes = bq_lanes[bq_rptr_q];
  wire [TQC_REC_W-1:0] bq_head_data = bq_data[bq_rptr_q];
  wire bq_head_final = bq_final[bq_rptr_q];

  // Each entry keeps a flag for one lane or none left, so that the pop
  // decision does not wait for the lane search.
  wire bq_head_single = bq_single[bq_rptr_q];
  wire ret_single = (ret_lanes_q & (ret_lanes_q - 8'd1)) == 8'd0;

  // highest lane of the head beat
  reg [2:0] x_lane;
  always @(*) begin
    x_lane = 3'd0;
    for (b = 0; b < 8; b = b + 1) begin
      if (bq_head_lanes[b]) x_lane = b[2:0];
    end
  end

  wire [7:0] x_rest = bq_head_lanes & ~(8'd1 << x_lane);
  wire x_rest_single = (x_rest & (x_rest - 8'd1)) == 8'd0;
  reg [4:0] lv_pend_q;
  wire x_fire = bq_head_valid && (lv_pend_q < LEVQ_DEPTH[4:0]) && !res_clear && !res_arm;
  assign beat_pop = x_fire && bq_head_single;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_wptr_q  <= 2'd0;
      bq_rptr_q  <= 2'd0;
      bq_count_q <= 3'd0;
      bq_final   <= {BEATQ_DEPTH{1'b0}};
      bq_single  <= {BEATQ_DEPTH{1'b0}};
      for (k = 0; k < BEATQ_DEPTH; k = k + 1) begin
        bq_lanes[k] <= 8'd0;
      end
    end else if (res_clear || res_arm) begin
      bq_wptr_q  <= 2'd0;
      bq_rptr_q  <= 2'd0;
      bq_count_q <= 3'd0;
    end else begin
      if (ret_valid_q) begin
        bq_lanes[bq_wptr_q]  <= ret_lanes_q;
        bq_final[bq_wptr_q]  <= ret_final_q;
        bq_single[bq_wptr_q] <= ret_single;
        bq_wptr_q           <= bq_wptr_q + 2'd1;
      end
      if (x_fire) begin
        if (beat_pop) begin
          bq_rptr_q <= bq_rptr_q + 2'd1;
        end else begin
          bq_lanes[bq_rptr_q]  <= x_rest;
          bq_single[bq_rptr_q] <= x_rest_single;
        end
      end
      bq_count_q <= bq_count_q + {2'd0, ret_valid_q} - {2'd0, beat_pop};
    end
  end

  always @(posedge clk) begin
    if (ret_valid_q) begin
      bq_data[bq_wptr_q] <= rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Level preparation, two stages
  // ---------------------------------------------------------------------------
  reg p1_valid_q;
  reg p1_last_q;
  reg [TQC_LEVEL_W-1:0] p1_level_q;
  reg p2_valid_q;
  reg p2_last_q;
  reg p2_sign_q;
  reg [ABS_W-1:0] p2_abs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else if (res_clear || res_arm) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= x_fire;
      p2_valid_q <= p1_valid_q;
    end
  end

  always @(posedge clk) begin
    p1_level_q <= bq_head_data[TQC_LEVEL_W*x_lane+:TQC_LEVEL_W];
    p1_last_q  <= bq_head_final && bq_head_single;
    p2_sign_q  <= p1_level_q[TQC_LEVEL_W-1];
    p2_abs_q   <= p1_level_q[TQC_LEVEL_W-1] ? (~p1_level_q + 1'b1) : p1_level_q;
    p2_last_q  <= p1_last_q;
  end

  // prefix ones, suffix presence, Exp-Golomb value and its top bit
  wire p2_suf = p2_abs_q > 16'd14;
  wire [3:0] p2_ones = p2_suf ? 4'd14 : (p2_abs_q[3:0] - 4'd1);
  wire [SUF_W-1:0] p2_w = p2_abs_q[SUF_W-1:0] - 15'd14;
  reg [3:0] p2_msb;
  always @(*) begin
    p2_msb = 4'd0;
    for (b = 0; b < SUF_W; b = b + 1) begin
      if (p2_w[b]) p2_msb = b[3:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Level queue
  // ---------------------------------------------------------------------------
  localparam integer LQ_W = 1 + 1 + 1 + 1 + 4 + 4 + SUF_W;

  reg [LQ_W-1:0] lq_mem[0:LEVQ_DEPTH-1];
  reg [LEVQ_AW-1:0] lq_wptr_q;
  reg [LEVQ_AW-1:0] lq_rptr_q;
  reg [LEVQ_AW:0] lq_count_q;
  wire lq_pop;

  wire lq_head_valid = lq_count_q != {(LEVQ_AW + 1) {1'b0}};
  wire [LQ_W-1:0] lq_head = lq_mem[lq_rptr_q];
  wire lv_sign = lq_head[LQ_W-1];
  wire lv_last = lq_head[LQ_W-2];
  wire lv_eq1 = lq_head[LQ_W-3];
  wire lv_suf = lq_head[LQ_W-4];
  wire [3:0] lv_ones = lq_head[LQ_W-5-:4];
  wire [3:0] lv_msb = lq_head[LQ_W-9-:4];
  wire [SUF_W-1:0] lv_w = lq_head[SUF_W-1:0];
  wire [15:0] lv_w_pad = {1'b0, lv_w};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wptr_q  <= {LEVQ_AW{1'b0}};
      lq_rptr_q  <= {LEVQ_AW{1'b0}};
      lq_count_q <= {(LEVQ_AW + 1) {1'b0}};
      lv_pend_q  <= 5'd0;
    end else if (res_clear || res_arm) begin
      lq_wptr_q  <= {LEVQ_AW{1'b0}};
      lq_rptr_q  <= {LEVQ_AW{1'b0}};
      lq_count_q <= {(LEVQ_AW + 1) {1'b0}};
      lv_pend_q  <= 5'd0;
    end else begin
      if (p2_valid_q) lq_wptr_q <= lq_wptr_q + 1'b1;
      if (lq_pop) lq_rptr_q <= lq_rptr_q + 1'b1;
      lq_count_q <= lq_count_q + {{LEVQ_AW{1'b0}}, p2_valid_q} - {{LEVQ_AW{1'b0}}, lq_pop};
      lv_pend_q  <= lv_pend_q + {4'd0, x_fire} - {4'd0, lq_pop};
    end
  end

  always @(posedge clk) begin
    if (p2_valid_q) begin
      lq_mem[lq_wptr_q] <= {p2_sign_q, p2_last_q, p2_abs_q == 16'd1, p2_suf, p2_ones, p2_msb, p2_w};
    end
  end

  // ---------------------------------------------------------------------------
  // Next block, loaded while the current one is coded
  // ---------------------------------------------------------------------------
  reg [NBLK-1:0] rem_q;
  reg nxt_valid_q;
  reg [2:0] nxt_cat_q;
  reg nxt_cbf_q;
  reg [1:0] nxt_inc_q;
  reg [15:0] nxt_sig_q;
  reg [3:0] nxt_lastpos_q;

  wire [NBLK-1:0] ld_src = res_prime ? present : rem_q;
  wire [NBLK-1:0] ld_onehot = lowest_set(ld_src);
  reg [2:0] ld_cat;
  reg ld_cbf;
  reg [1:0] ld_inc;
  reg [15:0] ld_sig;
  reg [3:0] ld_lastpos;

  always @(*) begin
    ld_cat = 3'd0;
    ld_cbf = 1'b0;
    ld_inc = 2'd0;
    ld_sig = 16'd0;
    ld_lastpos = 4'd0;
    for (b = 0; b < NBLK; b = b + 1) begin
      ld_cat = ld_cat | ({3{ld_onehot[b]}} & blk_cat[3*b+:3]);
      ld_cbf = ld_cbf | (ld_onehot[b] & mb_cbf[b]);
      ld_inc = ld_inc | ({2{ld_onehot[b]}} & blk_inc[2*b+:2]);
      ld_sig = ld_sig | ({16{ld_onehot[b]}} & mb_sig[16*b+:16]);
      ld_lastpos = ld_lastpos | ({4{ld_onehot[b]}} & mb_lastpos[4*b+:4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Bin emitter
  // ---------------------------------------------------------------------------
  reg [3:0] ph_q;
  reg [2:0] cur_cat_q;
  reg [15:0] cur_sig_q;
  reg [3:0] cur_lastidx_q;
  reg [3:0] cur_iend_q;
  reg [3:0] map_i_q;
  reg [3:0] lev_j_q;
  reg [3:0] suf_cnt_q;
  reg [1:0] eq1_q;
  reg [2:0] gt1_q;

  wire nxt_ac = (nxt_cat_q == 3'd1) || (nxt_cat_q == 3'd4);
  wire cur_dc2 = cur_cat_q == 3'd3;

  // map and level context bases per category
  reg [8:0] sig_base;
  reg [8:0] last_base;
  reg [8:0] abs_base;
  always @(*) begin
    case (cur_cat_q)
      3'd0: begin
        sig_base  = CTX_SIG;
        last_base = CTX_LAST;
        abs_base  = CTX_ABS;
      end
      3'd1: begin
        sig_base  = CTX_SIG + 9'd15;
        last_base = CTX_LAST + 9'd15;
        abs_base  = CTX_ABS + 9'd10;
      end
      3'd2: begin
        sig_base  = CTX_SIG + 9'd29;
        last_base = CTX_LAST + 9'd29;
        abs_base  = CTX_ABS + 9'd20;
      end
      3'd3: begin
        sig_base  = CTX_SIG + 9'd44;
        last_base = CTX_LAST + 9'd44;
        abs_base  = CTX_ABS + 9'd30;
      end
      default: begin
        sig_base  = CTX_SIG + 9'd47;
        last_base = CTX_LAST + 9'd47;
        abs_base  = CTX_ABS + 9'd39;
      end
    endcase
  end

  wire [3:0] map_inc = (cur_dc2 && (map_i_q > 4'd2)) ? 4'd2 : map_i_q;
  wire [2:0] inc_first = (gt1_q != 3'd0) ? 3'd0 : ({1'b0, eq1_q} + 3'd1);
  wire [2:0] gt1_cap = cur_dc2 ? 3'd3 : 3'd4;
  wire [3:0] inc_rest = 4'd5 + {1'b0, (gt1_q > gt1_cap) ? gt1_cap : gt1_q};
  wire [3:0] pre_inc = (lev_j_q == 4'd0) ? {1'b0, inc_first} : inc_rest;

  reg ph_ready;
  always @(*) begin
    res_bin_val  = 1'b0;
    res_bin_mode = TQC_MODE_REGULAR;
    res_bin_ctx  = {TQC_CTX_W{1'b0}};
    ph_ready     = 1'b1;
    case (ph_q)
      PH_CBF: begin
        res_bin_val = nxt_cbf_q;
        res_bin_ctx = CTX_CBF + {4'd0, nxt_cat_q, 2'd0} + {7'd0, nxt_inc_q};
      end
      PH_SIG: begin
        res_bin_val = cur_sig_q[0];
        res_bin_ctx = sig_base + {5'd0, map_inc};
      end
      PH_LAST: begin
        res_bin_val = map_i_q == cur_lastidx_q;
        res_bin_ctx = last_base + {5'd0, map_inc};
      end
      PH_PRE: begin
        ph_ready    = lq_head_valid;
        res_bin_val = lev_j_q < lv_ones;
        res_bin_ctx = abs_base + {5'd0, pre_inc};
      end
      PH_SUF1: begin
        res_bin_val  = 1'b1;
        res_bin_mode = TQC_MODE_BYPASS;
      end
      PH_SUF0: begin
        res_bin_val  = 1'b0;
        res_bin_mode = TQC_MODE_BYPASS;
      end
      PH_SUFB: begin
        res_bin_val  = lv_w_pad[suf_cnt_q];
        res_bin_mode = TQC_MODE_BYPASS;
      end
      PH_SIGN: begin
        res_bin_val  = lv_sign;
        res_bin_mode = TQC_MODE_BYPASS;
      end
      default: begin
        ph_ready = 1'b0;
      end
    endcase
  end

  assign res_bin_valid = res_go && ph_ready;
  wire fire = res_bin_valid && res_adv;
  assign lq_pop = fire && (ph_q == PH_SIGN);

  wire more_after_cbf = rem_q != {NBLK{1'b0}};
  assign res_bin_last = fire && (((ph_q == PH_CBF) && !nxt_cbf_q && !more_after_cbf) ||
                                 ((ph_q == PH_SIGN) && lv_last && !nxt_valid_q));

  wire load_nxt = res_prime || (fire && (ph_q == PH_CBF));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q         <= {NBLK{1'b0}};
      nxt_valid_q   <= 1'b0;
      nxt_cat_q     <= 3'd0;
      nxt_cbf_q     <= 1'b0;
      nxt_inc_q     <= 2'd0;
      nxt_sig_q     <= 16'd0;
      nxt_lastpos_q <= 4'd0;
    end else if (res_clear || res_arm) begin
      rem_q       <= {NBLK{1'b0}};
      nxt_valid_q <= 1'b0;
    end else if (load_nxt) begin
      rem_q         <= ld_src & ~ld_onehot;
      nxt_valid_q   <= ld_src != {NBLK{1'b0}};
      nxt_cat_q     <= ld_cat;
      nxt_cbf_q     <= ld_cbf;
      nxt_inc_q     <= ld_inc;
      nxt_sig_q     <= ld_sig;
      nxt_lastpos_q <= ld_lastpos;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_q          <= PH_IDLE;
      cur_cat_q     <= 3'd0;
      cur_sig_q     <= 16'd0;
      cur_lastidx_q <= 4'd0;
      cur_iend_q    <= 4'd0;
      map_i_q       <= 4'd0;
      lev_j_q       <= 4'd0;
      suf_cnt_q     <= 4'd0;
      eq1_q         <= 2'd0;
      gt1_q         <= 3'd0;
    end else if (res_clear || res_arm) begin
      ph_q <= PH_IDLE;
    end else if (res_prime) begin
      ph_q <= (present != {NBLK{1'b0}}) ? PH_CBF : PH_IDLE;
    end else if (fire) begin
      case (ph_q)
        PH_CBF: begin
          cur_cat_q     <= nxt_cat_q;
          cur_sig_q     <= nxt_ac ? {1'b0, nxt_sig_q[15:1]} : nxt_sig_q;
          cur_lastidx_q <= nxt_lastpos_q - {3'd0, nxt_ac};
          cur_iend_q    <= (nxt_cat_q == 3'd3) ? 4'd2 : (nxt_ac ? 4'd13 : 4'd14);
          map_i_q       <= 4'd0;
          lev_j_q       <= 4'd0;
          eq1_q         <= 2'd0;
          gt1_q         <= 3'd0;
          if (nxt_cbf_q) begin
            ph_q <= PH_SIG;
          end else begin
            ph_q <= more_after_cbf ? PH_CBF : PH_IDLE;
          end
        end
        PH_SIG: begin
          if (cur_sig_q[0]) begin
            ph_q <= PH_LAST;
          end else if (map_i_q == cur_iend_q) begin
            ph_q <= PH_PRE;
          end else begin
            map_i_q   <= map_i_q + 4'd1;
            cur_sig_q <= {1'b0, cur_sig_q[15:1]};
          end
        end
        PH_LAST: begin
          if ((map_i_q == cur_lastidx_q) || (map_i_q == cur_iend_q)) begin
            ph_q <= PH_PRE;
          end else begin
            ph_q      <= PH_SIG;
            map_i_q   <= map_i_q + 4'd1;
            cur_sig_q <= {1'b0, cur_sig_q[15:1]};
          end
        end
        PH_PRE: begin
          if (!lv_suf && (lev_j_q == lv_ones)) begin
            ph_q <= PH_SIGN;
          end else if (lv_suf && (lev_j_q == 4'd13)) begin
            ph_q      <= (lv_msb == 4'd0) ? PH_SUF0 : PH_SUF1;
            suf_cnt_q <= lv_msb;
          end else begin
            lev_j_q <= lev_j_q + 4'd1;
          end
        end
        PH_SUF1: begin
          if (suf_cnt_q == 4'd1) begin
            ph_q <= PH_SUF0;
          end
          suf_cnt_q <= suf_cnt_q - 4'd1;
        end
        PH_SUF0: begin
          if (lv_msb == 4'd0) begin
            ph_q <= PH_SIGN;
          end else begin
            ph_q      <= PH_SUFB;
            suf_cnt_q <= lv_msb - 4'd1;
          end
        end
        PH_SUFB: begin
          if (suf_cnt_q == 4'd0) begin
            ph_q <= PH_SIGN;
          end
          suf_cnt_q <= suf_cnt_q - 4'd1;
        end
        PH_SIGN: begin
          lev_j_q <= 4'd0;
          if (lv_eq1) begin
            if (eq1_q != 2'd3) eq1_q <= eq1_q + 2'd1;
          end else begin
            if (gt1_q != 3'd4) gt1_q <= gt1_q + 3'd1;
          end
          if (lv_last) begin
            ph_q <= nxt_valid_q ? PH_CBF : PH_IDLE;
          end else begin
            ph_q <= PH_PRE;
          end
        end
        default: begin
          ph_q <= PH_IDLE;
        end
      endcase
    end
  end

  // lowest set bit, from an OR of the bits below each one rather than an add
  function [NBLK-1:0] lowest_set;
    input [NBLK-1:0] mask;
    integer i;
    integer j;
    reg below;
    begin
      lowest_set = {NBLK{1'b0}};
      for (i = 0; i < NBLK; i = i + 1) begin
        below = 1'b0;
        for (j = 0; j < i; j = j + 1) begin
          below = below | mask[j];
        end
        lowest_set[i] = mask[i] && !below;
      end
    end
  endfunction

endmodule
