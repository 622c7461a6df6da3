// =============================================================================
// tq_cost_prune.v : pruned-policy I4 candidate list and reference checks
// =============================================================================

module tq_cost_prune (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         mb_setup,
    input  wire         mb_nbr_exit,
    input  wire [ 31:0] ws_thr0,
    input  wire [ 31:0] ws_thr1,
    // neighbor context
    input  wire         avail_a,
    input  wire         avail_b,
    input  wire         avail_d,
    input  wire [127:0] nbr_top_y,
    input  wire [127:0] nbr_left_y,
    input  wire [  7:0] nbr_topleft_y,
    input  wire [  1:0] nbr_top_kind,
    input  wire [  1:0] nbr_left_kind,
    input  wire [ 15:0] nbr_top_i4mode,
    input  wire [ 15:0] nbr_left_i4mode,
    // SPP ranking of the block being prepared
    output wire [  3:0] cost_spp_blk,
    input  wire [  3:0] pre_spp_m1,
    input  wire [  3:0] pre_spp_m2,
    input  wire         pre_spp_has2,
    input  wire [ 10:0] pre_spp_c1,
    input  wire [ 10:0] pre_spp_c2,
    // chain
    input  wire [  3:0] list_blk,
    input  wire         list_req,
    input  wire         commit,
    input  wire [  3:0] commit_raster,
    input  wire [ 15:0] commit_blk_hot,
    input  wire [  3:0] commit_mode,
    input  wire [127:0] commit_rec,
    input  wire         cand_valid,
    input  wire [  3:0] cand_mode,
    input  wire [127:0] cand_rec,
    input  wire         winner_take,
    input  wire [  3:0] winner_mode,
    input  wire [ 63:0] chain_modes,
    output reg          list_valid,
    output reg  [  8:0] list_mask
);

  `include "tq_defs.vh"
  `include "tq_func.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer PIX_W = TQ_PIX_BITS;
  localparam integer ROW_W = 4 * PIX_W;
  localparam integer THR_W = 16;
  localparam integer SPP_W = 11;
  localparam integer DIFF_W = PIX_W;  // |a - b| of two samples
  localparam integer SIDE_W = PIX_W + 2;  // three differences
  localparam integer SUM_W = PIX_W + 3;  // S, at most 2040
  localparam integer LIMIT_W = THR_W + 3;  // T x 8
  localparam integer I4_MODES = 9;

  // ===========================================================================
  // Functions
  // ===========================================================================
  function automatic [DIFF_W-1:0] abs_diff;
    input [PIX_W-1:0] a;
    input [PIX_W-1:0] b;
    begin
      abs_diff = (a > b) ? a - b : b - a;
    end
  endfunction

  // |s0-s1| + |s1-s2| + |s2-s3| along a row or column of four samples
  function automatic [SIDE_W-1:0] side_sum;
    input [ROW_W-1:0] samples;
    begin
      side_sum = {2'd0, abs_diff(samples[0+:PIX_W], samples[PIX_W+:PIX_W])} +
          {2'd0, abs_diff(samples[PIX_W+:PIX_W], samples[2*PIX_W+:PIX_W])} +
          {2'd0, abs_diff(samples[2*PIX_W+:PIX_W], samples[3*PIX_W+:PIX_W])};
    end
  endfunction

  // Position in the circular direction order 8, 1, 6, 4, 5, 0, 7, 3 (DC has none)
  function automatic [3:0] direction;
    input [3:0] mode;
    begin
      case (mode)
        TQ_I4_HU:  direction = 4'd0;
        TQ_I4_H:   direction = 4'd1;
        TQ_I4_HD:  direction = 4'd2;
        TQ_I4_DDR: direction = 4'd3;
        TQ_I4_VR:  direction = 4'd4;
        TQ_I4_V:   direction = 4'd5;
        TQ_I4_VL:  direction = 4'd6;
        TQ_I4_DDL: direction = 4'd7;
        default:   direction = 4'd15;
      endcase
    end
  endfunction

  function automatic adjacent;
    input [3:0] mode_a;
    input [3:0] mode_b;
    reg [3:0] pos_a;
    reg [3:0] pos_b;
    begin
      pos_a = direction(mode_a);
      pos_b = direction(mode_b);
      adjacent = (pos_a != 4'd15) && (pos_b != 4'd15) &&
          ((pos_a[2:0] == pos_b[2:0] + 3'd1) || (pos_b[2:0] == pos_a[2:0] + 3'd1));
    end
  endfunction

  function automatic mode_ok;
    input [3:0] mode;
    input have_left;
    input have_top;
    input have_corner;
    begin
      case (mode)
        TQ_I4_V, TQ_I4_DDL, TQ_I4_VL:  mode_ok = have_top;
        TQ_I4_H, TQ_I4_HU:             mode_ok = have_left;
        TQ_I4_DC:                      mode_ok = 1'b1;
        TQ_I4_DDR, TQ_I4_VR, TQ_I4_HD: mode_ok = have_top && have_left && have_corner;
        default:                       mode_ok = 1'b0;
      endcase
    end
  endfunction

  function automatic [I4_MODES-1:0] one_hot;
    input [3:0] mode;
    begin
      one_hot = {{(I4_MODES - 1) {1'b0}}, 1'b1} << mode;
    end
  endfunction

  // ===========================================================================
  // Thresholds times counts, once per MB
  // ===========================================================================
  reg  [LIMIT_W-1:0] mad_limit3;
  reg  [LIMIT_W-1:0] mad_limit6;
  reg  [LIMIT_W-1:0] mad_limit8;
  reg  [LIMIT_W-1:0] madh_limit;
  reg  [LIMIT_W-1:0] madv_limit;
  reg  [  THR_W-1:0] close_limit;

  wire [  THR_W-1:0] t_mad = ws_thr0[0+:THR_W];
  wire [  THR_W-1:0] t_madh = ws_thr0[THR_W+:THR_W];
  wire [  THR_W-1:0] t_madv = ws_thr1[0+:THR_W];
  wire [  THR_W-1:0] t_close = ws_thr1[THR_W+:THR_W];

  always @(posedge clk) begin
    if (mb_setup) begin
      mad_limit3  <= {3'd0, t_mad} + {2'd0, t_mad, 1'b0};
      mad_limit6  <= {2'd0, t_mad, 1'b0} + {1'd0, t_mad, 2'b0};
      mad_limit8  <= {t_mad, 3'b0};
      madh_limit  <= {3'd0, t_madh} + {2'd0, t_madh, 1'b0};
      madv_limit  <= {3'd0, t_madv} + {2'd0, t_madv, 1'b0};
      close_limit <= t_close;
    end
  end

  // ===========================================================================
  // Winner samples of the chain
  // ===========================================================================
  // Bottom row per block column, right column per block row and the
  // bottom-right sample per block. A later block of the same column or row
  // overwrites an entry only after its last reader has been prepared.
  reg [ROW_W-1:0] bottom_row[0:3];
  reg [ROW_W-1:0] right_col[0:3];
  reg [PIX_W-1:0] corner_px[0:15];

  wire [ROW_W-1:0] commit_bottom = commit_rec[12*PIX_W+:ROW_W];
  wire [ROW_W-1:0] commit_right = {
    commit_rec[15*PIX_W+:PIX_W],
    commit_rec[11*PIX_W+:PIX_W],
    commit_rec[7*PIX_W+:PIX_W],
    commit_rec[3*PIX_W+:PIX_W]
  };

  // Only the bottom row and the right column of a reconstruction are referenced
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{commit_rec, cand_rec};
  /* verilator lint_on UNUSEDSIGNAL */

  // Corner entries are enabled from the one-hot block flops, to keep a
  // 16-way write decode of the block number off the commit
  integer k;

  always @(posedge clk) begin
    if (commit) begin
      bottom_row[commit_raster[1:0]] <= commit_bottom;
      right_col[commit_raster[3:2]]  <= commit_right;
    end
    for (k = 0; k < 16; k = k + 1) begin
      if (commit && commit_blk_hot[k]) begin
        corner_px[blk_raster(k[3:0])] <= commit_rec[15*PIX_W+:PIX_W];
      end
    end
  end

  // ===========================================================================
  // Stage P1: samples, modes and ranking of the next block
  // ===========================================================================
  wire [3:0] raster = blk_raster(list_blk);
  wire [1:0] blk_x = raster[1:0];
  wire [1:0] blk_y = raster[3:2];
  wire in_left = (blk_x != 2'd0);
  wire in_top = (blk_y != 2'd0);

  assign cost_spp_blk = raster;

  wire [3:0] corner_index = raster - 4'd5;
  wire [3:0] left_index = raster - 4'd1;
  wire [3:0] top_index = raster - 4'd4;
  wire [3:0] left_tail = {blk_y, 2'b00} - 4'd1;
  wire [3:0] top_tail = {blk_x, 2'b00} - 4'd1;

  reg p1_left;
  reg p1_top;
  reg p1_corner;
  reg p1_all;
  reg p1_bypass;
  reg [ROW_W-1:0] p1_top_row;
  reg [ROW_W-1:0] p1_left_col;
  reg [PIX_W-1:0] p1_corner_px;
  reg p1_ma_valid;
  reg [3:0] p1_ma;
  reg p1_mb_valid;
  reg [3:0] p1_mb;
  reg [3:0] p1_m1;
  reg [3:0] p1_m2;
  reg p1_has2;
  reg [SPP_W-1:0] p1_c1;
  reg [SPP_W-1:0] p1_c2;

  always @(posedge clk) begin
    p1_left <= in_left || avail_a;
    p1_top <= in_top || avail_b;
    p1_corner <= (in_left && in_top) || (!in_left && in_top && avail_a) ||
        (in_left && !in_top && avail_b) || (!in_left && !in_top && avail_d);

    // The three-way AND has a flop of its own, because it masks both sums of P3
    p1_all <= (in_left || avail_a) && (in_top || avail_b) &&
        ((in_left && in_top) || (!in_left && in_top && avail_a) ||
         (in_left && !in_top && avail_b) || (!in_left && !in_top && avail_d));

    // Odd blocks take their left column from the block decided just before
    p1_bypass <= list_blk[0];

    p1_top_row <= in_top ? bottom_row[blk_x] : nbr_top_y[ROW_W*blk_x+:ROW_W];
    p1_left_col <= in_left ? right_col[blk_y] : nbr_left_y[ROW_W*blk_y+:ROW_W];
    if (in_left && in_top) p1_corner_px <= corner_px[corner_index];
    else if (in_top) p1_corner_px <= nbr_left_y[PIX_W*left_tail+:PIX_W];
    else if (in_left) p1_corner_px <= nbr_top_y[PIX_W*top_tail+:PIX_W];
    else p1_corner_px <= nbr_topleft_y;

    // Neighbor modes before the DC substitution
    p1_ma_valid <= in_left || (avail_a && nbr_left_kind == TQ_NK_I4);
    p1_ma <= in_left ? chain_modes[4*left_index+:4] :
        (nbr_left_kind == TQ_NK_I4) ? nbr_left_i4mode[4*blk_y+:4] : TQ_I4_DC;
    p1_mb_valid <= in_top || (avail_b && nbr_top_kind == TQ_NK_I4);
    p1_mb <= in_top ? chain_modes[4*top_index+:4] :
        (nbr_top_kind == TQ_NK_I4) ? nbr_top_i4mode[4*blk_x+:4] : TQ_I4_DC;

    p1_m1 <= pre_spp_m1;
    p1_m2 <= pre_spp_m2;
    p1_has2 <= pre_spp_has2;
    p1_c1 <= pre_spp_c1;
    p1_c2 <= pre_spp_c2;
  end

  // ===========================================================================
  // Stage P2: sums over samples known before the decision
  // ===========================================================================
  reg [SIDE_W-1:0] p2_sh;
  reg [SIDE_W-1:0] p2_sv;
  reg [DIFF_W-1:0] p2_corner_top;
  reg [DIFF_W-1:0] p2_corner_left;
  reg [SPP_W-1:0] p2_spread;
  reg p2_adjacent;
  reg p2_m1_vertical;
  reg p2_m1_horizontal;

  always @(posedge clk) begin
    p2_sh <= side_sum(p1_top_row);
    p2_sv <= side_sum(p1_left_col);
    p2_corner_top <= abs_diff(p1_corner_px, p1_top_row[0+:PIX_W]);
    p2_corner_left <= abs_diff(p1_corner_px, p1_left_col[0+:PIX_W]);
    p2_spread <= p1_c2 - p1_c1;
    p2_adjacent <= p1_has2 && adjacent(p1_m1, p1_m2);
    p2_m1_vertical <= (p1_m1 == TQ_I4_V) || (p1_m1 == TQ_I4_DDL) || (p1_m1 == TQ_I4_VL);
    p2_m1_horizontal <= (p1_m1 == TQ_I4_H) || (p1_m1 == TQ_I4_HU);
  end

  // ===========================================================================
  // Stage P3: the terms of S with and without the left column
  // ===========================================================================
  wire have_all = p1_all;

  reg [SUM_W-1:0] p3_base;
  reg [SUM_W-1:0] p3_left;
  reg p3_all;

  always @(posedge clk) begin
    p3_base <= (p1_top ? {1'b0, p2_sh} : {SUM_W{1'b0}}) +
        (have_all ? {3'd0, p2_corner_top} : {SUM_W{1'b0}});
    p3_left <= (p1_left ? {1'b0, p2_sv} : {SUM_W{1'b0}}) +
        (have_all ? {3'd0, p2_corner_left} : {SUM_W{1'b0}});
    p3_all <= have_all;
  end

  // ===========================================================================
  // Stage F1: winner terms, in the cycle of the decision
  // ===========================================================================
  // The left-column terms of every I4 candidate are formed as its
  // reconstruction arrives, and those of each mode that becomes the best of
  // its block are kept, a cycle or more before the commit. p1_corner_px holds
  // the next block's corner by then, because list_blk moved to that block at
  // the first issue of this one.
  wire [ROW_W-1:0] cand_right = {
    cand_rec[15*PIX_W+:PIX_W],
    cand_rec[11*PIX_W+:PIX_W],
    cand_rec[7*PIX_W+:PIX_W],
    cand_rec[3*PIX_W+:PIX_W]
  };

  // The differences and their sum take a stage each, since the best mode
  // is taken three cycles after its reconstruction.
  reg cand_valid_q;
  reg [3:0] cand_mode_q;
  reg [3*DIFF_W-1:0] cand_diffs_q;
  reg [DIFF_W-1:0] cand_corner_q;
  reg [SIDE_W-1:0] mode_sv[0:I4_MODES-1];
  reg [DIFF_W-1:0] mode_corner[0:I4_MODES-1];
  reg [SIDE_W-1:0] pick_sv;
  reg [DIFF_W-1:0] pick_corner;
  reg [SIDE_W-1:0] winner_sv;
  reg [DIFF_W-1:0] winner_corner;
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= cand_valid;
    end
  end

  always @(posedge clk) begin
    cand_mode_q <= cand_mode;
    cand_diffs_q <= {
      abs_diff(cand_right[2*PIX_W+:PIX_W], cand_right[3*PIX_W+:PIX_W]),
      abs_diff(cand_right[PIX_W+:PIX_W], cand_right[2*PIX_W+:PIX_W]),
      abs_diff(cand_right[0+:PIX_W], cand_right[PIX_W+:PIX_W])
    };
    cand_corner_q <= abs_diff(p1_corner_px, cand_right[0+:PIX_W]);
    for (m = 0; m < I4_MODES; m = m + 1) begin
      if (cand_valid_q && cand_mode_q == m[3:0]) begin
        mode_sv[m] <= {2'd0, cand_diffs_q[0+:DIFF_W]} + {2'd0, cand_diffs_q[DIFF_W+:DIFF_W]} +
            {2'd0, cand_diffs_q[2*DIFF_W+:DIFF_W]};
        mode_corner[m] <= cand_corner_q;
      end
    end
  end

  always @(*) begin
    pick_sv     = {SIDE_W{1'b0}};
    pick_corner = {DIFF_W{1'b0}};
    for (m = 0; m < I4_MODES; m = m + 1) begin
      pick_sv     = pick_sv | ({SIDE_W{winner_mode == m[3:0]}} & mode_sv[m]);
      pick_corner = pick_corner | ({DIFF_W{winner_mode == m[3:0]}} & mode_corner[m]);
    end
  end

  always @(posedge clk) begin
    if (winner_take) begin
      winner_sv     <= pick_sv;
      winner_corner <= pick_corner;
    end
  end

  // An odd block has its left neighbor inside the MB, so only the winner's
  // corner term is gated by availability. Its list is requested only by the
  // commit of the block before it, so the bypass alone selects the winner and
  // the commit's fan-out stays off S.
  wire use_winner = p1_bypass;
  wire [SIDE_W-1:0] sv_now = use_winner ? winner_sv : p2_sv;

  localparam integer S_ADD_LEVELS = 4;

  wire [3*SUM_W-1:0] s_rows = {
    p3_base,
    use_winner ? {1'b0, winner_sv} : p3_left,
    (use_winner && p3_all) ? {3'd0, winner_corner} : {SUM_W{1'b0}}
  };
  wire [SUM_W-1:0] s_part_sum;
  wire [SUM_W-1:0] s_part_carry;
  wire [SUM_W-1:0] s_total;

  tq_csa_tree #(
      .ROWS  (3),
      .WIDTH (SUM_W),
      .LEVELS(1)
  ) u_s_csa (
      .rows (s_rows),
      .sum  (s_part_sum),
      .carry(s_part_carry)
  );

  tq_add_prefix #(
      .WIDTH (SUM_W),
      .LEVELS(S_ADD_LEVELS)
  ) u_s_add (
      .a  (s_part_sum),
      .b  (s_part_carry),
      .sum(s_total)
  );

  // Most probable mode, with DC standing in for an unavailable one
  // (p1_ma and p1_mb already read DC for a neighbor MB that is not I_NxN)
  wire [3:0] ma_now = use_winner ? commit_mode : p1_ma;
  wire ma_valid_now = use_winner || p1_ma_valid;
  wire [3:0] mpm = !(p1_left && p1_top) ? TQ_I4_DC : (ma_now < p1_mb) ? ma_now : p1_mb;
  wire mpm_ok = mode_ok(mpm, p1_left, p1_top, p1_corner);

  reg f1_valid;
  reg [SUM_W-1:0] f1_s;
  reg [SIDE_W-1:0] f1_sv;
  reg [LIMIT_W-1:0] f1_mad_limit;
  reg f1_mad_any;
  reg f1_only_dc;
  reg f1_madh_pass;
  reg f1_madv_want;
  reg f1_neighbor;
  reg f1_close;
  reg [3:0] f1_m1;
  reg [3:0] f1_m2;
  reg f1_has2;
  reg [3:0] f1_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= list_req;
    end
  end

  always @(posedge clk) begin
    f1_s <= s_total;
    f1_sv <= sv_now;
    f1_mad_any <= p1_left || p1_top;
    f1_mad_limit <= have_all ? mad_limit8 : (p1_left && p1_top) ? mad_limit6 : mad_limit3;
    f1_only_dc <= !p1_left && !p1_top;
    f1_madh_pass <= p1_top && p2_m1_vertical && ({{(LIMIT_W - SIDE_W) {1'b0}}, p2_sh} < madh_limit);
    f1_madv_want <= p1_left && p2_m1_horizontal;
    f1_neighbor <= mb_nbr_exit &&
        ((ma_valid_now && ma_now == p1_m1) || (p1_mb_valid && p1_mb == p1_m1));
    f1_close <= p2_adjacent && ({{(THR_W - SPP_W) {1'b0}}, p2_spread} < close_limit);
    f1_m1 <= p1_m1;
    f1_m2 <= p1_m2;
    f1_has2 <= p1_has2;
    f1_p <= mpm_ok ? mpm : TQ_I4_DC;
  end

  // ===========================================================================
  // Stage F2: threshold compares and the list
  // ===========================================================================
  wire mad_pass = f1_mad_any && ({{(LIMIT_W - SUM_W) {1'b0}}, f1_s} < f1_mad_limit);
  wire madv_pass = f1_madv_want && ({{(LIMIT_W - SIDE_W) {1'b0}}, f1_sv} < madv_limit);
  wire single = mad_pass || f1_madh_pass || madv_pass || f1_neighbor || f1_close;

  wire [I4_MODES-1:0] m1_bit = one_hot(f1_m1);
  wire [I4_MODES-1:0] m2_bit = f1_has2 ? one_hot(f1_m2) : {I4_MODES{1'b0}};
  wire [I4_MODES-1:0] p_bit = one_hot(f1_p);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else begin
      list_valid <= f1_valid;
    end
  end

  always @(posedge clk) begin
    if (f1_only_dc) list_mask <= one_hot(TQ_I4_DC);
    else if (single) list_mask <= m1_bit;
    else list_mask <= m1_bit | m2_bit | p_bit;
  end

endmodule
