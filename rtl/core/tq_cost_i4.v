// =============================================================================
// tq_cost_i4.v : intra 4x4 chain and per-block decisions
// =============================================================================

module tq_cost_i4 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         mb_setup,
    input  wire         i4_stop,
    input  wire         i16_issued,
    input  wire         i16_done,
    input  wire [ 31:0] best16_cost,
    input  wire [ 31:0] lr_mb_i4,
    input  wire         mb_pruned,
    input  wire         mb_early,
    input  wire         avail_a,
    input  wire         avail_b,
    input  wire         avail_d,
    input  wire [  1:0] nbr_top_kind,
    input  wire [  1:0] nbr_left_kind,
    input  wire [ 15:0] nbr_top_i4mode,
    input  wire [ 15:0] nbr_left_i4mode,
    input  wire [ 19:0] nbr_top_nz,
    input  wire [ 19:0] nbr_left_nz,
    input  wire [ 15:0] ws_lambda,
    input  wire [ 31:0] ws_modebits0,
    input  wire         pool_la_valid,
    input  wire [  2:0] pool_la_id,
    // unit results
    input  wire         lev_valid,
    input  wire [ 15:0] lev_tag,
    input  wire [255:0] lev,
    input  wire         rec_valid,
    input  wire [ 15:0] rec_tag,
    input  wire [127:0] rec,
    input  wire         rate_valid,
    input  wire [ 15:0] rate_tag,
    input  wire [  4:0] rate_tc,
    input  wire [ 15:0] rate_bits,
    input  wire         ssd_valid,
    input  wire [ 15:0] ssd_tag,
    input  wire [ 25:0] ssd_sum,
    // issue
    output wire         i4_start,
    output wire         i4_issue,
    output wire [  3:0] i4_iss_mode,
    output wire         i4_iss_last,
    output wire [  3:0] i4_iss_raster,
    output reg  [  1:0] blk_ctx,
    // pruned-policy list
    output wire         list_req,
    output wire [  3:0] list_blk,
    input  wire         list_valid,
    input  wire [  8:0] list_mask,
    // commit
    output reg          commit_pending,
    output reg  [  3:0] i4_blk,
    output reg  [ 15:0] i4_blk_hot,
    output wire [  3:0] i4_raster,
    output reg  [255:0] best4_lev,
    output reg  [127:0] best4_rec,
    output wire         best4_take,
    output reg  [  2:0] i4_buf,
    output reg          i4_finished,
    output reg          i4_cut,
    output reg  [ 31:0] i4_cost,
    output wire [ 79:0] i4_counts,
    output wire [ 63:0] i4_modes_r,
    output wire [ 15:0] i4_mpm_flags,
    output wire [ 47:0] i4_rems,
    // decision view
    output reg          j_valid,
    output reg  [  3:0] j_mode,
    output reg  [ 31:0] j_cost,
    output reg  [  3:0] best4_mode,
    output reg  [ 31:0] best4_cost,
    output reg          mb_valid,
    output reg  [  3:0] mb_mode
);

  `include "tq_defs.vh"
  `include "tq_stage2.vh"
  `include "tq_func.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BLOCKS = 16;
  localparam integer NZ_W = TQ_NZ_BITS;
  localparam integer RATE_W = TQ_RATE_BITS;
  localparam integer COST_W = TQ_COST_BITS;
  localparam integer SSD_W = TQ_SSD_BITS;
  localparam integer LAMBDA_W = TQ_LAMBDA_BITS;
  localparam integer LR_LEVELS = 6;
  localparam integer LR_ADD_LEVELS = 5;
  localparam integer LR_FULL_W = TQ_LAMBDA_BITS + TQ_RATE_BITS;
  localparam [COST_W-1:0] COST_MAX = {COST_W{1'b1}};

  // modes and mode-bit fields
  localparam integer I4_MODES = 9;
  localparam integer REM_LSB = 8;
  localparam integer MPM_LSB = 0;

  // ===========================================================================
  // I4 chain
  // ===========================================================================
  reg        i4_run;
  reg        i4_issuing;
  reg  [8:0] i4_left;
  reg        i4_first;
  reg        i4_have_buf;

  wire       i4_commit_now;

  // block being committed, its position and neighbors
  assign i4_raster = blk_raster(i4_blk);
  wire [1:0] i4_x = i4_raster[1:0];
  wire [1:0] i4_y = i4_raster[3:2];
  wire i4_have_left = (i4_x != 2'd0) || avail_a;
  wire i4_have_top = (i4_y != 2'd0) || avail_b;

  // The next block issues in the cycle of the commit, so its modes come
  // from the block after i4_blk in that cycle.
  wire [3:0] sel_blk = i4_commit_now ? i4_blk + 4'd1 : i4_blk;
  wire [3:0] sel_raster = blk_raster(sel_blk);
  wire [1:0] sel_x = sel_raster[1:0];
  wire [1:0] sel_y = sel_raster[3:2];
  wire sel_left = (sel_x != 2'd0) || avail_a;
  wire sel_top = (sel_y != 2'd0) || avail_b;
  wire             sel_corner = (sel_x != 2'd0 && sel_y != 2'd0) ||
                                (sel_x == 2'd0 && sel_y != 2'd0 && avail_a) ||
                                (sel_x != 2'd0 && sel_y == 2'd0 && avail_b) ||
                                (sel_x == 2'd0 && sel_y == 2'd0 && avail_d);
  wire sel_all = sel_left && sel_top && sel_corner;
  wire [8:0] sel_mask = {
    sel_left, sel_top, sel_all, sel_all, sel_all, sel_top, 1'b1, sel_left, sel_top
  };
  wire [8:0] full_modes = (i4_first || i4_commit_now) ? sel_mask : i4_left;
  wire [8:0] i4_modes = mb_pruned ? (list_valid ? list_mask : i4_left) : full_modes;

  reg [3:0] i4_next_mode;
  integer q;

  always @(*) begin
    i4_next_mode = 4'd0;
    for (q = I4_MODES - 1; q >= 0; q = q - 1) begin
      if (i4_modes[q]) i4_next_mode = q[3:0];
    end
  end

  wire [8:0] i4_rest_modes = i4_modes & ~(9'd1 << i4_next_mode);
  // Early termination compares against the finished I16 cost, so that chain waits for it
  wire i4_may_start = (mb_pruned && mb_early) ? i16_done : i16_issued;
  assign i4_start = i4_may_start && !i4_run && !i4_finished && pool_la_valid && !i4_have_buf;

  // Pruned policy: a block's list arrives two cycles after the previous commit,
  // or after the chain start for block 0. The chain ends there after block 15, a
  // stop or an early termination.
  reg  prune_wait;
  reg  prune_end;
  reg  early_over;
  wire prune_cut = prune_wait && early_over;
  wire prune_go = mb_pruned && i4_run && list_valid && !(prune_wait && prune_end) && !prune_cut;
  wire prune_finish = mb_pruned && i4_run && list_valid && prune_wait && (prune_end || prune_cut);

  // A stop ends the chain at the next block commit, after which no block is issued
  wire full_go = !mb_pruned && i4_commit_now && i4_blk != 4'd15 && !i4_stop;
  assign i4_issue = i4_run && (i4_issuing || full_go || prune_go);
  assign list_req = mb_pruned && (i4_start || i4_commit_now);
  reg ctx_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i4_run      <= 1'b0;
      i4_issuing  <= 1'b0;
      i4_blk      <= 4'd0;
      i4_left     <= 9'd0;
      i4_first    <= 1'b1;
      i4_finished <= 1'b0;
      i4_have_buf <= 1'b0;
      i4_buf      <= 3'd0;
      i4_cut      <= 1'b0;
      prune_wait  <= 1'b0;
      prune_end   <= 1'b0;
    end else if (mb_setup) begin
      i4_run      <= 1'b0;
      i4_issuing  <= 1'b0;
      i4_blk      <= 4'd0;
      i4_first    <= 1'b1;
      i4_finished <= 1'b0;
      i4_have_buf <= 1'b0;
      i4_cut      <= 1'b0;
      prune_wait  <= 1'b0;
      prune_end   <= 1'b0;
    end else begin
      if (i4_start) begin
        i4_run      <= 1'b1;
        i4_issuing  <= !mb_pruned;
        i4_first    <= 1'b1;
        i4_have_buf <= 1'b1;
        i4_buf      <= pool_la_id;
      end
      if (i4_commit_now) begin
        i4_blk <= i4_blk + 4'd1;
        if (mb_pruned) begin
          prune_wait <= 1'b1;
          prune_end  <= (i4_blk == 4'd15) || i4_stop;
        end else if (i4_blk == 4'd15 || i4_stop) begin
          i4_run      <= 1'b0;
          i4_finished <= 1'b1;
        end
      end
      if (mb_pruned && list_valid) prune_wait <= 1'b0;
      if (prune_finish) begin
        i4_run      <= 1'b0;
        i4_finished <= 1'b1;
        i4_cut      <= prune_cut;
      end
      if (i4_issue) begin
        i4_first   <= 1'b0;
        i4_left    <= i4_rest_modes;
        i4_issuing <= (i4_rest_modes != 9'd0);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_load <= 1'b0;
    end else begin
      ctx_load <= i4_issue && (mb_pruned ? list_valid : (i4_first || i4_commit_now));
    end
  end

  // List block from its own flop, formed from the next i4_blk and i4_first, to
  // keep the increment and select off the source-statistics read
  reg  [3:0] list_blk_q;
  wire [3:0] blk_next = i4_commit_now ? i4_blk + 4'd1 : i4_blk;
  wire       first_next = i4_issue ? 1'b0 : (i4_start || i4_first);

  assign list_blk = list_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_blk_q <= 4'd0;
    end else if (mb_setup) begin
      list_blk_q <= 4'd0;
    end else begin
      list_blk_q <= first_next ? blk_next : blk_next + 4'd1;
    end
  end

  // One-hot copy of i4_blk, for the 16-entry writes at the commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i4_blk_hot <= 16'd1;
    end else if (mb_setup) begin
      i4_blk_hot <= 16'd1;
    end else if (i4_commit_now) begin
      i4_blk_hot <= {i4_blk_hot[14:0], i4_blk_hot[15]};
    end
  end

  // ---------------------------------------------------------------------------
  // Block context and most probable mode
  // ---------------------------------------------------------------------------
  reg [NZ_W-1:0] i4_tc[0:BLOCKS-1];  // raster
  reg [3:0] i4_mode[0:BLOCKS-1];  // raster
  reg [3:0] blk_mpm;

  wire [NZ_W-1:0] i4_count_a = (i4_x != 2'd0) ? i4_tc[i4_raster-4'd1] :
      nbr_left_nz[NZ_W*i4_y+:NZ_W];
  wire [NZ_W-1:0] i4_count_b = (i4_y != 2'd0) ? i4_tc[i4_raster-4'd4] : nbr_top_nz[NZ_W*i4_x+:NZ_W];
  wire [     3:0] i4_mode_a = (i4_x != 2'd0) ? i4_mode[i4_raster-4'd1] :
      (nbr_left_kind == TQ_NK_I4) ? nbr_left_i4mode[4*i4_y+:4] : TQ_I4_DC;
  wire [     3:0] i4_mode_b = (i4_y != 2'd0) ? i4_mode[i4_raster-4'd4] :
      (nbr_top_kind == TQ_NK_I4) ? nbr_top_i4mode[4*i4_x+:4] : TQ_I4_DC;
  wire [     3:0] i4_mpm = !(i4_have_left && i4_have_top) ? TQ_I4_DC :
      (i4_mode_a < i4_mode_b) ? i4_mode_a : i4_mode_b;

  // One cycle after a block's first issue, i4_blk names it and the arrays
  // hold the previous commit
  always @(posedge clk) begin
    if (ctx_load) begin
      blk_ctx <= ctx_class(i4_have_left, i4_count_a, i4_have_top, i4_count_b);
      blk_mpm <= i4_mpm;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-mode results
  // ---------------------------------------------------------------------------
  reg [255:0] mode_lev[0:I4_MODES-1];
  reg [127:0] mode_rec[0:I4_MODES-1];
  reg [NZ_W-1:0] mode_tc[0:I4_MODES-1];
  reg [COST_W-1:0] mode_lr[0:I4_MODES-1];

  wire [3:0] lev_mode = lev_tag[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W];
  wire [3:0] rec_mode = rec_tag[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W];
  wire [3:0] rate_mode = rate_tag[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W];
  wire [3:0] ssd_mode = ssd_tag[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W];

  // Rate plus mode bits, then the lambda-rate product in carry-save form in a
  // stage of its own, then its carry chain and the store by mode. mb_valid
  // and mb_mode mark the store.
  reg lr_valid;
  reg [3:0] lr_mode;
  reg [RATE_W-1:0] lr_rate;
  reg [LAMBDA_W-1:0] lr_lambda;
  reg [LR_FULL_W-1:0] mb_lr_sum;
  reg [LR_FULL_W-1:0] mb_lr_carry;

  wire [7:0] mode_bits = (rate_mode == blk_mpm) ? ws_modebits0[MPM_LSB+:8] :
      ws_modebits0[REM_LSB+:8];

  wire [RATE_W*LR_FULL_W-1:0] lr_rows;
  wire [LR_FULL_W-1:0] lr_sum;
  wire [LR_FULL_W-1:0] lr_carry;
  wire [LR_FULL_W-1:0] mb_lr_full;
  genvar r;

  generate
    for (r = 0; r < RATE_W; r = r + 1) begin : g_lr_row
      assign lr_rows[r*LR_FULL_W+:LR_FULL_W] =
          lr_rate[r] ? ({{RATE_W{1'b0}}, lr_lambda} << r) : {LR_FULL_W{1'b0}};
    end
  endgenerate

  tq_csa_tree #(
      .ROWS  (RATE_W),
      .WIDTH (LR_FULL_W),
      .LEVELS(LR_LEVELS)
  ) u_lr_csa (
      .rows (lr_rows),
      .sum  (lr_sum),
      .carry(lr_carry)
  );

  tq_add_prefix #(
      .WIDTH (LR_FULL_W),
      .LEVELS(LR_ADD_LEVELS)
  ) u_lr_add (
      .a  (mb_lr_sum),
      .b  (mb_lr_carry),
      .sum(mb_lr_full)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_valid <= 1'b0;
      mb_valid <= 1'b0;
    end else begin
      lr_valid <= rate_valid && !rate_tag[TQ_ITAG_I16];
      mb_valid <= lr_valid;
    end
  end

  always @(posedge clk) begin
    if (lev_valid && !lev_tag[TQ_ITAG_I16]) mode_lev[lev_mode] <= lev;
    if (rec_valid && !rec_tag[TQ_ITAG_I16]) mode_rec[rec_mode] <= rec;
    if (rate_valid && !rate_tag[TQ_ITAG_I16]) begin
      mode_tc[rate_mode] <= rate_tc;
      lr_mode            <= rate_mode;
      lr_rate            <= rate_add(rate_bits, {8'd0, mode_bits});
      lr_lambda          <= ws_lambda;
    end
    mb_mode     <= lr_mode;
    mb_lr_sum   <= lr_sum;
    mb_lr_carry <= lr_carry;
    if (mb_valid) begin
      mode_lr[mb_mode] <= {
        {(COST_W - LR_FULL_W + TQ_LR_SHIFT) {1'b0}}, mb_lr_full[LR_FULL_W-1:TQ_LR_SHIFT]
      };
    end
  end

  // J of each mode as its SSD arrives
  reg j_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_valid <= 1'b0;
    end else begin
      j_valid <= ssd_valid && !ssd_tag[TQ_ITAG_I16];
    end
  end

  // The SSD's mode is decoded as the reconstruction enters the two SSD stages
  // and follows them, to keep the decode off the J adder
  reg [I4_MODES-1:0] rec_mode_hot;
  reg [I4_MODES-1:0] ssd_mode_hot;

  always @(posedge clk) begin
    rec_mode_hot <= {{(I4_MODES - 1) {1'b0}}, 1'b1} << rec_mode;
    ssd_mode_hot <= rec_mode_hot;
  end

  // Array reads by mode. A 4-bit mode can name entries past the ninth, so each read
  // is a select over the nine entries that gives zero past them.
  reg     [COST_W-1:0] ssd_mode_lr;
  reg     [     255:0] j_mode_lev;
  reg     [     127:0] j_mode_rec;
  reg     [  NZ_W-1:0] j_mode_tc;
  integer              m;

  always @(*) begin
    ssd_mode_lr = {COST_W{1'b0}};
    j_mode_lev  = 256'd0;
    j_mode_rec  = 128'd0;
    j_mode_tc   = {NZ_W{1'b0}};
    for (m = 0; m < I4_MODES; m = m + 1) begin
      ssd_mode_lr = ssd_mode_lr | ({COST_W{ssd_mode_hot[m]}} & mode_lr[m]);
      if (j_mode == m[3:0]) begin
        j_mode_lev = mode_lev[m];
        j_mode_rec = mode_rec[m];
        j_mode_tc  = mode_tc[m];
      end
    end
  end

  // Saturating cost adds are written out as prefix adders one bit wider, whose
  // top bit is the overflow
  localparam integer SAT_W = COST_W + 1;
  localparam integer SAT_LEVELS = 6;

  // The SSD stays below 2^26 and the stored product below 2^28, so J never
  // saturates
  wire [SAT_W-1:0] j_total;

  tq_add_prefix #(
      .WIDTH (SAT_W),
      .LEVELS(SAT_LEVELS)
  ) u_j_add (
      .a  ({{(SAT_W - SSD_W) {1'b0}}, ssd_sum}),
      .b  ({1'b0, ssd_mode_lr}),
      .sum(j_total)
  );

  always @(posedge clk) begin
    j_last <= ssd_tag[TQ_ITAG_LAST];
    j_mode <= ssd_mode;
    j_cost <= j_total[COST_W-1:0];
  end

  // Modes arrive in ascending order, so only a strictly lower cost replaces the best and
  // the lowest mode wins a tie
  reg               best4_have;
  reg  [  NZ_W-1:0] best4_tc;
  reg  [COST_W-1:0] i4_sum;

  wire              j_better = !best4_have || (j_cost < best4_cost);

  assign best4_take = j_valid && j_better;

  assign i4_commit_now = commit_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best4_have     <= 1'b0;
      commit_pending <= 1'b0;
    end else begin
      commit_pending <= j_valid && j_last;
      if (j_valid) best4_have <= 1'b1;
      if (commit_pending) best4_have <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (best4_take) begin
      best4_cost <= j_cost;
      best4_mode <= j_mode;
      best4_lev  <= j_mode_lev;
      best4_rec  <= j_mode_rec;
      best4_tc   <= j_mode_tc;
    end
  end

  // Commit: predictor, pool and the MB arrays
  reg [15:0] i4_mpm_flag;  // raster
  reg [2:0] i4_rem[0:BLOCKS-1];  // raster

  wire commit_is_mpm = (best4_mode == blk_mpm);
  wire [3:0] commit_rem = (best4_mode > blk_mpm) ? best4_mode - 4'd1 : best4_mode;

  wire [SAT_W-1:0] sum_total;

  tq_add_prefix #(
      .WIDTH (SAT_W),
      .LEVELS(SAT_LEVELS)
  ) u_sum_add (
      .a  ({1'b0, i4_sum}),
      .b  ({1'b0, j_cost}),
      .sum(sum_total)
  );

  // The running sum with each new best J is formed as that J is taken, so the
  // commit only copies it. i4_sum holds still from a block's first J to its
  // commit.
  reg [COST_W-1:0] i4_sum_next;

  always @(posedge clk) begin
    if (best4_take) i4_sum_next <= sum_total[COST_W] ? COST_MAX : sum_total[COST_W-1:0];
  end

  // Carry-select halves of LR(mb_i4) + sum of J
  localparam integer HALF_W = COST_W / 2;
  localparam integer HALF_LEVELS = 5;

  wire [  HALF_W:0] cost_low;
  wire [  HALF_W:0] cost_high;
  wire [HALF_W+1:0] cost_high_inc;
  reg  [  HALF_W:0] i4_cost_low;
  reg  [  HALF_W:0] i4_cost_high;
  reg  [  HALF_W:0] i4_cost_high_inc;

  tq_add_prefix #(
      .WIDTH (HALF_W + 1),
      .LEVELS(HALF_LEVELS)
  ) u_cost_low_add (
      .a  ({1'b0, i4_sum[HALF_W-1:0]}),
      .b  ({1'b0, lr_mb_i4[HALF_W-1:0]}),
      .sum(cost_low)
  );

  tq_add_prefix #(
      .WIDTH (HALF_W + 1),
      .LEVELS(HALF_LEVELS)
  ) u_cost_high_add (
      .a  ({1'b0, i4_sum[COST_W-1:HALF_W]}),
      .b  ({1'b0, lr_mb_i4[COST_W-1:HALF_W]}),
      .sum(cost_high)
  );

  // the carry-in is an extra low bit that is one in both operands
  tq_add_prefix #(
      .WIDTH (HALF_W + 2),
      .LEVELS(HALF_LEVELS)
  ) u_cost_high_inc_add (
      .a  ({1'b0, i4_sum[COST_W-1:HALF_W], 1'b1}),
      .b  ({1'b0, lr_mb_i4[COST_W-1:HALF_W], 1'b1}),
      .sum(cost_high_inc)
  );

  wire [ HALF_W:0] cost_high_sel = i4_cost_low[HALF_W] ? i4_cost_high_inc : i4_cost_high;
  wire [SAT_W-1:0] cost_total = {cost_high_sel, i4_cost_low[HALF_W-1:0]};

  always @(posedge clk) begin
    if (mb_setup) begin
      i4_sum <= {COST_W{1'b0}};
    end else if (commit_pending) begin
      i4_tc[i4_raster]       <= best4_tc;
      i4_mode[i4_raster]     <= best4_mode;
      i4_mpm_flag[i4_raster] <= commit_is_mpm;
      i4_rem[i4_raster]      <= commit_is_mpm ? 3'd0 : commit_rem[2:0];
      i4_sum                 <= i4_sum_next;
    end
    // The MB decision reads the cost two cycles or more after the chain
    // finishes, so the half sums take one cycle and the carry select with the
    // saturation the next, to keep a 33-bit carry chain out of both
    if (i4_finished) begin
      i4_cost_low      <= cost_low;
      i4_cost_high     <= cost_high;
      i4_cost_high_inc <= cost_high_inc[HALF_W+1:1];
      i4_cost          <= cost_total[COST_W] ? COST_MAX : cost_total[COST_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Early termination
  // ---------------------------------------------------------------------------
  // The saturated LR(mb_i4) + sum of J exceeds the I16 cost exactly when the sum
  // exceeds their difference, unless the I16 cost is below LR(mb_i4) (always
  // over) or saturated (never over). The sum of a commit is compared in the
  // next cycle, so the result is ready with the list.
  reg  [COST_W-1:0] early_limit;
  reg               early_always;
  reg               early_never;
  wire [ SAT_W-1:0] early_diff;

  // The difference is the sum with the complement, its carry-in taken by an
  // extra low bit that is one in both operands
  localparam integer DIFF_W = SAT_W + 1;
  wire [DIFF_W-1:0] early_total;

  tq_add_prefix #(
      .WIDTH (DIFF_W),
      .LEVELS(SAT_LEVELS)
  ) u_early_sub (
      .a  ({1'b0, best16_cost, 1'b1}),
      .b  ({1'b1, ~lr_mb_i4, 1'b1}),
      .sum(early_total)
  );

  assign early_diff = early_total[DIFF_W-1:1];

  always @(posedge clk) begin
    early_limit  <= early_diff[COST_W-1:0];
    early_always <= early_diff[COST_W];
    early_never  <= (best16_cost == COST_MAX);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_over <= 1'b0;
    end else begin
      early_over <= mb_pruned && mb_early && (early_always || (!early_never && i4_sum > early_limit));
    end
  end


  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign i4_iss_mode   = i4_next_mode;
  assign i4_iss_last   = (i4_rest_modes == 9'd0);
  assign i4_iss_raster = sel_raster;

  genvar g;
  generate
    for (g = 0; g < BLOCKS; g = g + 1) begin : g_arrays
      assign i4_counts[NZ_W*g+:NZ_W] = i4_tc[g];
      assign i4_modes_r[4*g+:4]      = i4_mode[g];
      assign i4_rems[3*g+:3]         = i4_rem[g];
    end
  endgenerate
  assign i4_mpm_flags = i4_mpm_flag;

  // Only the I4 mode-bit fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{
    mb_lr_full[TQ_LR_SHIFT-1:0], commit_rem[3], sel_blk[3], ws_modebits0[31:16], early_total[0], j_total[COST_W],
    cost_high_inc[0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
