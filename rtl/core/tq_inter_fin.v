// =============================================================================
// tq_inter_fin.v : job rate, cost and best-alternative selection
// =============================================================================

module tq_inter_fin (
    clk,
    rst_n,
    cost_mb_start,
    cost_mb_pick,
    cost_mb_intra,
    cost_mb_drop,
    jobs_idle,
    job_ready,
    job_inter,
    job_idx,
    job_shape,
    job_lbuf,
    job_cbuf,
    job_tc,
    job_rest,
    job_dcr,
    job_ssd,
    job_dcnz,
    job_mvd,
    job_mvd_bits,
    job_mv,
    nbr_avail,
    nbr_top_nz,
    nbr_left_nz,
    nbr_top_nz_cb,
    nbr_top_nz_cr,
    nbr_left_nz_cb,
    nbr_left_nz_cr,
    ws_token,
    ws_lambda,
    ws_modebits1,
    ws_modebits2,
    fin_ctx,
    fin_release,
    inter_lfree,
    inter_cfree,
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
  `include "tq_func.vh"

  localparam integer BUF_W = 3;
  localparam integer POOL_BUFS = 8;
  localparam integer MVD_PAIR_W = 2 * TQ_MVD_W;
  localparam integer MVD_BITS_W = 10;
  localparam integer LUMA_BLKS = 16;
  localparam integer CHROMA_BLKS = 8;
  localparam integer ALL_BLKS = LUMA_BLKS + CHROMA_BLKS;
  localparam integer NZ_ALL_W = ALL_BLKS * TQ_NZ_BITS;
  localparam integer NZ_LUMA_W = LUMA_BLKS * TQ_NZ_BITS;
  localparam integer NZ_CHROMA_W = CHROMA_BLKS * TQ_NZ_BITS;
  localparam integer LR_FULL_W = TQ_LAMBDA_BITS + TQ_RATE_BITS;
  localparam integer LR_LEVELS = 6;
  localparam integer J_W = LR_FULL_W + 1;
  localparam integer J_LEVELS = 6;
  localparam integer RATE_LEVELS = 5;

  // Unsaturated job rate: rest and DC bits below 2^16 each, mode bits below
  // 2^8, MVD bits below 2^10 and six step sums below 2^10 each.
  localparam integer RATE_ACC_W = TQ_RATE_BITS + 2;

  // one-hot steps: luma rows 0 to 3, then Cb and Cr
  localparam integer STEPS = 6;
  localparam integer STEP_CB = 4;
  localparam integer STEP_CR = 5;
  localparam [STEPS-1:0] STEP_ROW0_HOT = 6'b000001;
  localparam [STEPS-1:0] STEP_CB_HOT = 6'b010000;

  // signed width of J compared with a held best
  localparam integer CMP_W = TQ_COST_BITS + TQ_LR_SHIFT + 2;

  // states
  localparam integer FIN_ST_W = 4;
  localparam [FIN_ST_W-1:0] FIN_IDLE = 4'd0;
  localparam [FIN_ST_W-1:0] FIN_INIT = 4'd1;
  localparam [FIN_ST_W-1:0] FIN_TOKEN = 4'd2;
  localparam [FIN_ST_W-1:0] FIN_LOOKUP = 4'd3;
  localparam [FIN_ST_W-1:0] FIN_TOKEN_SUM = 4'd4;
  localparam [FIN_ST_W-1:0] FIN_RATE = 4'd5;
  localparam [FIN_ST_W-1:0] FIN_MUL = 4'd6;
  localparam [FIN_ST_W-1:0] FIN_SUM = 4'd7;
  localparam [FIN_ST_W-1:0] FIN_PICK = 4'd8;

  input wire clk;
  input wire rst_n;
  input wire cost_mb_start;
  input wire cost_mb_pick;
  input wire cost_mb_intra;
  input wire cost_mb_drop;

  // oldest job, shown for context fin_ctx
  input wire jobs_idle;
  input wire job_ready;
  input wire job_inter;
  input wire [1:0] job_idx;
  input wire [1:0] job_shape;
  input wire [BUF_W-1:0] job_lbuf;
  input wire [BUF_W-1:0] job_cbuf;
  input wire [NZ_ALL_W-1:0] job_tc;
  input wire [TQ_RATE_BITS-1:0] job_rest;
  input wire [TQ_RATE_BITS-1:0] job_dcr;
  input wire [TQ_SSD_BITS-1:0] job_ssd;
  input wire [1:0] job_dcnz;
  input wire [TQ_MAX_CANDS*MVD_PAIR_W-1:0] job_mvd;
  input wire [MVD_BITS_W-1:0] job_mvd_bits;
  input wire [TQ_MAX_CANDS*TQ_MVP_W-1:0] job_mv;

  // neighbor counts and tables
  input wire [3:0] nbr_avail;
  input wire [4*TQ_NZ_BITS-1:0] nbr_top_nz;
  input wire [4*TQ_NZ_BITS-1:0] nbr_left_nz;
  input wire [2*TQ_NZ_BITS-1:0] nbr_top_nz_cb;
  input wire [2*TQ_NZ_BITS-1:0] nbr_top_nz_cr;
  input wire [2*TQ_NZ_BITS-1:0] nbr_left_nz_cb;
  input wire [2*TQ_NZ_BITS-1:0] nbr_left_nz_cr;
  input wire [TQ_TOKEN_ENTRIES*8-1:0] ws_token;
  input wire [TQ_LAMBDA_BITS-1:0] ws_lambda;
  input wire [31:0] ws_modebits1;
  input wire [31:0] ws_modebits2;

  // job hand-back and frees
  output reg fin_ctx;
  output wire fin_release;
  output reg [POOL_BUFS-1:0] inter_lfree;
  output reg [POOL_BUFS-1:0] inter_cfree;

  // results
  output reg inter_done;
  output reg [TQ_COST_BITS-1:0] inter_c_cost;
  output reg [1:0] inter_c_mode;
  output reg [BUF_W-1:0] inter_c_buf;
  output reg [NZ_CHROMA_W-1:0] inter_c_nz;
  output reg [1:0] inter_c_cbp;
  output reg inter_p_valid;
  output reg [TQ_COST_BITS-1:0] inter_p_cost;
  output reg [TQ_MBTYPE_W-1:0] inter_p_type;
  output reg [1:0] inter_p_cidx;
  output reg [BUF_W-1:0] inter_p_lbuf;
  output reg [BUF_W-1:0] inter_p_cbuf;
  output reg [NZ_LUMA_W-1:0] inter_p_nz;
  output reg [NZ_CHROMA_W-1:0] inter_p_c_nz;
  output reg [5:0] inter_p_cbp;
  output reg [TQ_MAX_CANDS*TQ_MVP_W-1:0] inter_p_mv;
  output reg [TQ_MAX_CANDS*MVD_PAIR_W-1:0] inter_p_mvd;

  // ---------------------------------------------------------------------------
  // Token bits by context, mode bits, lambda-rate, J
  // ---------------------------------------------------------------------------
  reg [FIN_ST_W-1:0] fin_st;
  reg [TQ_RATE_BITS-1:0] fin_rate_p2;
  reg [RATE_ACC_W-1:0] fin_rate_acc;
  reg [TQ_LAMBDA_BITS-1:0] fin_lambda;
  reg [TQ_SSD_BITS-1:0] fin_ssd;

  assign fin_release = (fin_st == FIN_PICK);

  reg [STEPS-1:0] fin_step;
  reg fin_step_first;
  reg [LR_FULL_W-1:0] fin_lr_sum_p2;
  reg [LR_FULL_W-1:0] fin_lr_carry_p2;
  reg [TQ_COST_BITS-1:0] fin_j_p2;

  wire [32*TQ_NZ_BITS-1:0] counts_pad = {{((32 - ALL_BLKS) * TQ_NZ_BITS) {1'b0}}, job_tc};

  wire fin_inter = job_inter;
  wire [1:0] fin_idx = job_idx;
  wire [1:0] fin_shape = job_shape;

  // four blocks of the step: left and top counts, availability
  reg [TQ_NZ_BITS-1:0] step_tc[0:3];
  reg [1:0] step_ctx[0:3];
  reg [TQ_CAT_W-1:0] step_cat;
  integer b;
  integer st;

  // The one-hot step gates each block's own counts into an AND-OR, so no
  // index is decoded between the step register and the context class.
  always @(*) begin : step_ctx_comb
    reg [TQ_NZ_BITS-1:0] na;
    reg [TQ_NZ_BITS-1:0] nb;
    reg [TQ_NZ_BITS-1:0] tc;
    reg av_a;
    reg av_b;
    reg [TQ_NZ_BITS-1:0] step_na;
    reg [TQ_NZ_BITS-1:0] step_nb;
    reg step_av_a;
    reg step_av_b;
    reg [4:0] idx;
    reg [4:0] idx_a;
    reg [4:0] idx_b;
    reg cr;
    step_cat = (fin_step[STEP_CB] || fin_step[STEP_CR]) ? TQ_CAT_CHROMA_AC : TQ_CAT_LUMA_4X4;
    for (b = 0; b < 4; b = b + 1) begin
      na   = {TQ_NZ_BITS{1'b0}};
      nb   = {TQ_NZ_BITS{1'b0}};
      tc   = {TQ_NZ_BITS{1'b0}};
      av_a = 1'b0;
      av_b = 1'b0;
      for (st = 0; st < STEPS; st = st + 1) begin
        if (st < STEP_CB) begin
          // luma row st, column b
          idx   = {1'b0, st[1:0], b[1:0]};
          idx_a = idx - 5'd1;
          idx_b = idx - 5'd4;
          if (b != 0) begin
            step_av_a = 1'b1;
            step_na   = counts_pad[TQ_NZ_BITS*idx_a+:TQ_NZ_BITS];
          end else begin
            step_av_a = nbr_avail[TQ_AV_LEFT];
            step_na   = nbr_left_nz[TQ_NZ_BITS*st[1:0]+:TQ_NZ_BITS];
          end
          if (st != 0) begin
            step_av_b = 1'b1;
            step_nb   = counts_pad[TQ_NZ_BITS*idx_b+:TQ_NZ_BITS];
          end else begin
            step_av_b = nbr_avail[TQ_AV_TOP];
            step_nb   = nbr_top_nz[TQ_NZ_BITS*b+:TQ_NZ_BITS];
          end
        end else begin
          // chroma block b of component cr
          cr    = (st == STEP_CR);
          idx   = {2'b10, cr, b[1:0]};
          idx_a = idx - 5'd1;
          idx_b = idx - 5'd2;
          if (b[0]) begin
            step_av_a = 1'b1;
            step_na   = counts_pad[TQ_NZ_BITS*idx_a+:TQ_NZ_BITS];
          end else begin
            step_av_a = nbr_avail[TQ_AV_LEFT];
            step_na   = cr ? nbr_left_nz_cr[TQ_NZ_BITS*b[1]+:TQ_NZ_BITS] :
                nbr_left_nz_cb[TQ_NZ_BITS*b[1]+:TQ_NZ_BITS];
          end
          if (b[1]) begin
            step_av_b = 1'b1;
            step_nb   = counts_pad[TQ_NZ_BITS*idx_b+:TQ_NZ_BITS];
          end else begin
            step_av_b = nbr_avail[TQ_AV_TOP];
            step_nb   = cr ? nbr_top_nz_cr[TQ_NZ_BITS*b[0]+:TQ_NZ_BITS] :
                nbr_top_nz_cb[TQ_NZ_BITS*b[0]+:TQ_NZ_BITS];
          end
        end
        na   = na | ({TQ_NZ_BITS{fin_step[st]}} & step_na);
        nb   = nb | ({TQ_NZ_BITS{fin_step[st]}} & step_nb);
        tc   = tc | ({TQ_NZ_BITS{fin_step[st]}} & counts_pad[TQ_NZ_BITS*idx+:TQ_NZ_BITS]);
        av_a = av_a | (fin_step[st] & step_av_a);
        av_b = av_b | (fin_step[st] & step_av_b);
      end
      step_tc[b]  = tc;
      step_ctx[b] = ctx_class(av_a, na, av_b, nb);
    end
  end

  // context and count of the step
  reg [TQ_NZ_BITS-1:0] step_tc_p1[0:3];
  reg [1:0] step_ctx_p1[0:3];
  reg [TQ_CAT_W-1:0] step_cat_p1;
  reg token_valid_p1;

  always @(posedge clk) begin
    step_cat_p1 <= step_cat;
  end

  // four lookups
  wire [7:0] step_bits[0:3];
  reg [7:0] step_bits_p2[0:3];
  reg token_valid_p2;
  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_token
      tq_cost_token u_token (
          .in_cat    (step_cat_p1),
          .in_ctx    (step_ctx_p1[gi]),
          .in_tc     (step_tc_p1[gi]),
          .ws_token  (ws_token),
          .token_bits(step_bits[gi])
      );

      always @(posedge clk) begin
        step_tc_p1[gi]   <= step_tc[gi];
        step_ctx_p1[gi]  <= step_ctx[gi];
        step_bits_p2[gi] <= step_bits[gi];
      end
    end
  endgenerate

  // step sum
  wire [9:0] step_sum = ({2'b00, step_bits_p2[0]} + {2'b00, step_bits_p2[1]}) +
      ({2'b00, step_bits_p2[2]} + {2'b00, step_bits_p2[3]});

  // mode and MVD bits, added once while the token pipeline fills
  wire [7:0] mode_bits = fin_inter ? ws_modebits2[8*fin_shape+:8] : ws_modebits1[8*fin_idx+:8];
  wire [TQ_RATE_BITS-1:0] mvd_rate = fin_inter ?
      {{(TQ_RATE_BITS - MVD_BITS_W) {1'b0}}, job_mvd_bits} : {TQ_RATE_BITS{1'b0}};

  // Every addend is non-negative, so one clamp of the sum gives the same rate as
  // a clamp after every add, in any order. The addend is picked ahead of its flop,
  // so the rate adder starts at flops: the mode and MVD bits in the first TOKEN
  // cycle, the chroma DC bits in the second, then the step sums.
  reg [TQ_RATE_BITS-1:0] rate_addend_p3;

  // Load and add strobes of the rate registers, registered a cycle early so
  // the state decode stays off the clamp and the load mux.
  reg rate_init;
  reg rate_step;
  wire rate_init_next = (fin_st == FIN_IDLE) && job_ready;
  wire rate_step_next = token_valid_p2 || (fin_st == FIN_INIT) ||
      (fin_st == FIN_TOKEN && fin_step_first);

  // Lambda-rate product in carry-save form, one row per rate bit. Its carry
  // chain is the J adder of the next state.
  wire [TQ_RATE_BITS*LR_FULL_W-1:0] lr_rows;
  wire [LR_FULL_W-1:0] lr_sum;
  wire [LR_FULL_W-1:0] lr_carry;
  genvar r;

  generate
    for (r = 0; r < TQ_RATE_BITS; r = r + 1) begin : g_lr_row
      assign lr_rows[r*LR_FULL_W+:LR_FULL_W] =
          fin_rate_p2[r] ? ({{TQ_RATE_BITS{1'b0}}, fin_lambda} << r) : {LR_FULL_W{1'b0}};
    end
  endgenerate

  tq_csa_tree #(
      .ROWS  (TQ_RATE_BITS),
      .WIDTH (LR_FULL_W),
      .LEVELS(LR_LEVELS)
  ) u_lr_csa (
      .rows (lr_rows),
      .sum  (lr_sum),
      .carry(lr_carry)
  );

  // J = SSD + (product >> 4), formed as (16 SSD + sum + carry) >> 4. The SSD
  // stays below 2^26 and the product below 2^32, so the total fits J_W bits
  // and J never saturates.
  wire [3*J_W-1:0] j_rows = {
    {1'b0, fin_lr_carry_p2},
    {1'b0, fin_lr_sum_p2},
    {{(J_W - TQ_SSD_BITS - TQ_LR_SHIFT) {1'b0}}, fin_ssd, {TQ_LR_SHIFT{1'b0}}}
  };
  wire [J_W-1:0] j_sum;
  wire [J_W-1:0] j_carry;
  wire [J_W-1:0] j_total;

  tq_csa_tree #(
      .ROWS  (3),
      .WIDTH (J_W),
      .LEVELS(1)
  ) u_j_csa (
      .rows (j_rows),
      .sum  (j_sum),
      .carry(j_carry)
  );

  tq_add_prefix #(
      .WIDTH (J_W),
      .LEVELS(J_LEVELS)
  ) u_j_add (
      .a  (j_sum),
      .b  (j_carry),
      .sum(j_total)
  );

  // Compares of J with the held bests, from the same carry-save terms. With
  // T = 16 SSD + sum + carry, J is below best + tie exactly when
  // T - 16 (best + tie) is negative, and -16 (best + tie) is
  // 16 (~best) + 16 (1 - tie). An inter tie goes to the lower shape, chroma
  // keeps the first mode of equal cost.
  wire p_tie = ({1'b0, fin_shape} < inter_p_type);
  wire [CMP_W-1:0] t_ssd_row = {
    {(CMP_W - TQ_SSD_BITS - TQ_LR_SHIFT) {1'b0}}, fin_ssd, {TQ_LR_SHIFT{1'b0}}
  };
  wire [CMP_W-1:0] t_sum_row = {{(CMP_W - LR_FULL_W) {1'b0}}, fin_lr_sum_p2};
  wire [CMP_W-1:0] t_carry_row = {{(CMP_W - LR_FULL_W) {1'b0}}, fin_lr_carry_p2};
  wire [5*CMP_W-1:0] p_cmp_rows = {
    {{(CMP_W - TQ_LR_SHIFT - 1) {1'b0}}, !p_tie, {TQ_LR_SHIFT{1'b0}}},
    {~{{(CMP_W - TQ_COST_BITS - TQ_LR_SHIFT) {1'b0}}, inter_p_cost}, {TQ_LR_SHIFT{1'b0}}},
    t_carry_row,
    t_sum_row,
    t_ssd_row
  };
  wire [5*CMP_W-1:0] c_cmp_rows = {
    {{(CMP_W - TQ_LR_SHIFT - 1) {1'b0}}, 1'b1, {TQ_LR_SHIFT{1'b0}}},
    {~{{(CMP_W - TQ_COST_BITS - TQ_LR_SHIFT) {1'b0}}, inter_c_cost}, {TQ_LR_SHIFT{1'b0}}},
    t_carry_row,
    t_sum_row,
    t_ssd_row
  };
  wire [CMP_W-1:0] p_cmp_sum;
  wire [CMP_W-1:0] p_cmp_carry;
  wire [CMP_W-1:0] p_cmp_diff;
  wire [CMP_W-1:0] c_cmp_sum;
  wire [CMP_W-1:0] c_cmp_carry;
  wire [CMP_W-1:0] c_cmp_diff;
  reg p_below_p2;
  reg c_below_p2;

  tq_csa_tree #(
      .ROWS  (5),
      .WIDTH (CMP_W),
      .LEVELS(3)
  ) u_p_cmp_csa (
      .rows (p_cmp_rows),
      .sum  (p_cmp_sum),
      .carry(p_cmp_carry)
  );

  tq_add_prefix #(
      .WIDTH (CMP_W),
      .LEVELS(J_LEVELS)
  ) u_p_cmp_add (
      .a  (p_cmp_sum),
      .b  (p_cmp_carry),
      .sum(p_cmp_diff)
  );

  tq_csa_tree #(
      .ROWS  (5),
      .WIDTH (CMP_W),
      .LEVELS(3)
  ) u_c_cmp_csa (
      .rows (c_cmp_rows),
      .sum  (c_cmp_sum),
      .carry(c_cmp_carry)
  );

  tq_add_prefix #(
      .WIDTH (CMP_W),
      .LEVELS(J_LEVELS)
  ) u_c_cmp_add (
      .a  (c_cmp_sum),
      .b  (c_cmp_carry),
      .sum(c_cmp_diff)
  );

  // J bits below the shift and the index padding are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{
    j_total[TQ_LR_SHIFT-1:0],
    counts_pad[32*TQ_NZ_BITS-1:NZ_ALL_W],
    p_cmp_diff[CMP_W-2:0],
    c_cmp_diff[CMP_W-2:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // job results
  wire [NZ_CHROMA_W-1:0] fin_c_nz = job_tc[NZ_ALL_W-1:NZ_LUMA_W];
  wire fin_c_ac = |fin_c_nz;
  wire [1:0] fin_c_cbp = fin_c_ac ? 2'd2 : (|job_dcnz) ? 2'd1 : 2'd0;
  reg [3:0] fin_l_cbp;
  integer q;

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      fin_l_cbp[q] = (job_tc[TQ_NZ_BITS*(8*q[1]+2*q[0])+:TQ_NZ_BITS] != 5'd0) ||
          (job_tc[TQ_NZ_BITS*(8*q[1]+2*q[0]+1)+:TQ_NZ_BITS] != 5'd0) ||
          (job_tc[TQ_NZ_BITS*(8*q[1]+2*q[0]+4)+:TQ_NZ_BITS] != 5'd0) ||
          (job_tc[TQ_NZ_BITS*(8*q[1]+2*q[0]+5)+:TQ_NZ_BITS] != 5'd0);
    end
  end

  reg c_best_v;

  wire c_better = !c_best_v || c_below_p2;
  wire p_better = !inter_p_valid || p_below_p2;
  reg [POOL_BUFS-1:0] lfree_next;
  reg [POOL_BUFS-1:0] cfree_next;

  always @(*) begin
    lfree_next = {POOL_BUFS{1'b0}};
    cfree_next = {POOL_BUFS{1'b0}};
    if (fin_st == FIN_PICK) begin
      if (!fin_inter) begin
        if (c_better) begin
          if (c_best_v) cfree_next[inter_c_buf] = 1'b1;
        end else begin
          cfree_next[job_cbuf] = 1'b1;
        end
      end else if (p_better) begin
        if (inter_p_valid) begin
          lfree_next[inter_p_lbuf] = 1'b1;
          cfree_next[inter_p_cbuf] = 1'b1;
        end
      end else begin
        lfree_next[job_lbuf] = 1'b1;
        cfree_next[job_cbuf] = 1'b1;
      end
    end
    // winners of an MB dropped after its decision
    if (cost_mb_drop) begin
      if (!cost_mb_intra) begin
        lfree_next[inter_p_lbuf] = 1'b1;
        cfree_next[inter_p_cbuf] = 1'b1;
      end else if (c_best_v) begin
        cfree_next[inter_c_buf] = 1'b1;
      end
    end
    // losers at the MB decision
    if (cost_mb_pick) begin
      if (cost_mb_intra) begin
        if (inter_p_valid) begin
          lfree_next[inter_p_lbuf] = 1'b1;
          cfree_next[inter_p_cbuf] = 1'b1;
        end
      end else if (c_best_v) begin
        cfree_next[inter_c_buf] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_st         <= FIN_IDLE;
      fin_step       <= {STEPS{1'b0}};
      token_valid_p1 <= 1'b0;
      token_valid_p2 <= 1'b0;
      fin_step_first <= 1'b0;
      rate_init      <= 1'b0;
      rate_step      <= 1'b0;
      fin_ctx        <= 1'b0;
      inter_lfree    <= {POOL_BUFS{1'b0}};
      inter_cfree    <= {POOL_BUFS{1'b0}};
      inter_done     <= 1'b0;
      c_best_v       <= 1'b0;
      inter_p_valid  <= 1'b0;
    end else begin
      inter_lfree    <= lfree_next;
      inter_cfree    <= cfree_next;

      token_valid_p1 <= (fin_st == FIN_TOKEN);
      token_valid_p2 <= token_valid_p1;
      fin_step_first <= (fin_st == FIN_INIT);
      rate_init      <= rate_init_next;
      rate_step      <= rate_step_next;

      case (fin_st)
        FIN_IDLE: begin
          if (job_ready) begin
            fin_st <= FIN_INIT;
          end
        end
        FIN_INIT: begin
          fin_st   <= FIN_TOKEN;
          fin_step <= fin_inter ? STEP_ROW0_HOT : STEP_CB_HOT;
        end
        FIN_TOKEN: begin
          fin_step <= fin_step << 1;
          if (fin_step[STEP_CR]) begin
            fin_st <= FIN_LOOKUP;
          end
        end
        FIN_LOOKUP:    fin_st <= FIN_TOKEN_SUM;
        FIN_TOKEN_SUM: fin_st <= FIN_RATE;
        FIN_RATE:      fin_st <= FIN_MUL;
        FIN_MUL:       fin_st <= FIN_SUM;
        FIN_SUM:       fin_st <= FIN_PICK;
        default: begin
          fin_st  <= FIN_IDLE;
          fin_ctx <= ~fin_ctx;
          if (!fin_inter) begin
            if (c_better) c_best_v <= 1'b1;
          end else if (p_better) begin
            inter_p_valid <= 1'b1;
          end
        end
      endcase

      if (cost_mb_start) begin
        fin_ctx       <= 1'b0;
        c_best_v      <= 1'b0;
        inter_p_valid <= 1'b0;
      end

      // every job of the MB finished
      if (cost_mb_start || cost_mb_pick) begin
        inter_done <= 1'b0;
      end else if (jobs_idle && (fin_st == FIN_IDLE)) begin
        inter_done <= 1'b1;
      end
    end
  end

  // rate, lambda-rate and J
  wire [RATE_ACC_W-1:0] step_rate;
  wire step_rate_over = |step_rate[RATE_ACC_W-1:TQ_RATE_BITS];

  tq_add_prefix #(
      .WIDTH (RATE_ACC_W),
      .LEVELS(RATE_LEVELS)
  ) u_rate_add (
      .a  (fin_rate_acc),
      .b  ({{(RATE_ACC_W - TQ_RATE_BITS) {1'b0}}, rate_addend_p3}),
      .sum(step_rate)
  );

  always @(posedge clk) begin
    if (fin_st == FIN_RATE) fin_lambda <= ws_lambda;

    // The job's SSD is copied once, so the J stage does not start at the
    // context select. Only its own adder reads the unclamped rate, and the
    // multiplier operand takes the clamped sum beside it, which keeps the clamp
    // and the product's fan-out out of the loop.
    if (rate_init) begin
      fin_ssd      <= job_ssd;
      fin_rate_acc <= {{(RATE_ACC_W - TQ_RATE_BITS) {1'b0}}, job_rest};
      fin_rate_p2  <= job_rest;
    end else if (rate_step) begin
      fin_rate_acc <= step_rate;
      fin_rate_p2  <= step_rate_over ? {TQ_RATE_BITS{1'b1}} : step_rate[TQ_RATE_BITS-1:0];
    end
    if (token_valid_p2) begin
      rate_addend_p3 <= {{(TQ_RATE_BITS - 10) {1'b0}}, step_sum};
    end else if (fin_st == FIN_TOKEN && fin_step_first) begin
      rate_addend_p3 <= job_dcr;
    end else begin
      rate_addend_p3 <= mvd_rate + {{(TQ_RATE_BITS - 8) {1'b0}}, mode_bits};
    end
    fin_lr_sum_p2 <= lr_sum;
    fin_lr_carry_p2 <= lr_carry;
    fin_j_p2 <= {{(TQ_COST_BITS - J_W + TQ_LR_SHIFT) {1'b0}}, j_total[J_W-1:TQ_LR_SHIFT]};
    p_below_p2 <= p_cmp_diff[CMP_W-1];
    c_below_p2 <= c_cmp_diff[CMP_W-1];
  end

  // best chroma mode and best candidate
  always @(posedge clk) begin
    if (fin_st == FIN_PICK) begin
      if (!fin_inter && c_better) begin
        inter_c_cost <= fin_j_p2;
        inter_c_mode <= fin_idx;
        inter_c_buf  <= job_cbuf;
        inter_c_nz   <= fin_c_nz;
        inter_c_cbp  <= fin_c_cbp;
      end
      if (fin_inter && p_better) begin
        inter_p_cost <= fin_j_p2;
        inter_p_type <= {1'b0, fin_shape};
        inter_p_cidx <= fin_idx;
        inter_p_lbuf <= job_lbuf;
        inter_p_cbuf <= job_cbuf;
        inter_p_nz   <= job_tc[NZ_LUMA_W-1:0];
        inter_p_c_nz <= fin_c_nz;
        inter_p_cbp  <= {fin_c_cbp, fin_l_cbp};
        inter_p_mv   <= job_mv;
        inter_p_mvd  <= job_mvd;
      end
    end
  end

endmodule
