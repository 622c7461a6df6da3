// =============================================================================
// tq_ipred_i4.v : luma 4x4 neighbor store and predictor
// =============================================================================

module tq_ipred_i4 (
    clk,
    rst_n,
    mb_start,
    commit,
    commit_rec,
    avail,
    top_y,
    topright_y,
    topleft_y,
    left_y,
    mode,
    pred
);

  // The shared definitions are included whole, so most of them go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and tap numbering
  // ---------------------------------------------------------------------------
  localparam integer DC4_W = 11;
  localparam integer DC_ROWS = 9;
  localparam integer DC_LEVELS = 4;
  localparam integer DC_ADD_LEVELS = 4;
  localparam integer ROW_W = 128;
  localparam integer EDGE_N = 13;
  localparam integer TAP_RAW = 0;
  localparam integer TAP_F2 = TAP_RAW + EDGE_N;
  localparam integer MEAN_N = 10;
  localparam integer TAP_F3 = TAP_F2 + MEAN_N;
  localparam integer TAP_N = TAP_F3 + EDGE_N;

  localparam [7:0] DC_MISSING = 8'd128;
  localparam [DC4_W-1:0] ROUND4 = 11'd4;

  input wire clk;
  input wire rst_n;
  input wire mb_start;
  input wire commit;

  // Only the right column and the bottom row of a committed block are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TQ_BLK_W-1:0] commit_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] avail;
  input wire [TQ_BLK_W-1:0] top_y;
  input wire [4*TQ_PIX_BITS-1:0] topright_y;
  input wire [TQ_PIX_BITS-1:0] topleft_y;
  input wire [TQ_BLK_W-1:0] left_y;
  input wire [TQ_I4MODE_W-1:0] mode;
  output wire [TQ_BLK_W-1:0] pred;

  // ---------------------------------------------------------------------------
  // Committed edges of the current MB
  // ---------------------------------------------------------------------------
  // bottom rows of block rows 0-2 and right columns of block columns 0-2,
  // each 16 samples
  reg [3*ROW_W-1:0] bottom_row;
  reg [3*ROW_W-1:0] right_column;

  wire [31:0] rec_bottom = commit_rec[96+:32];
  wire [31:0] rec_right = {
    commit_rec[127:120], commit_rec[95:88], commit_rec[63:56], commit_rec[31:24]
  };

  // A commit always names the open block, the one before following_blk
  // below, so the store enables come from a one-hot copy of it rather than
  // from the commit index
  reg [15:0] open_hot;

  genvar gr;
  genvar gc;
  generate
    for (gr = 0; gr < 3; gr = gr + 1) begin : g_store_line
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_store_block
        localparam integer BOTTOM_BLK = 8 * (gr / 2) + 4 * (gc / 2) + 2 * (gr % 2) + (gc % 2);
        localparam integer RIGHT_BLK = 8 * (gc / 2) + 4 * (gr / 2) + 2 * (gc % 2) + (gr % 2);

        always @(posedge clk) begin
          if (commit && open_hot[BOTTOM_BLK]) begin
            bottom_row[ROW_W*gr+32*gc+:32] <= rec_bottom;
          end
          if (commit && open_hot[RIGHT_BLK]) begin
            right_column[ROW_W*gr+32*gc+:32] <= rec_right;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------
  // The taps are formed for the block that the next I4 request names: block 0
  // after the MB start, then the block after each commit. The stored samples
  // of the following block are gathered a cycle ahead, so that the commit
  // cycle only merges the winner's samples and filters. The MB start sets
  // the following block to 0, so that block 0 is gathered like any other,
  // and two cycles later loads its taps as a commit would. The count is kept
  // as the following block, one ahead of the open block, to keep the
  // increment off the gather selects.
  reg [3:0] following_blk;
  wire [3:0] after_following = following_blk + 4'd1;
  reg [1:0] start_delay;

  // One-hot column and row of the following block drive the wide gather
  // selects, so that no decode of the count sits in front of them
  reg [3:0] column_hot;
  reg [3:0] row_hot;
  wire first_load = start_delay[1];

  // The winner just committed is the left neighbor of an odd block, and the
  // top-right neighbor of blocks 2, 6, 10 and 14. No other sample of the
  // following block comes from it.
  reg winner_left;
  reg winner_topright;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay     <= 2'b00;
      following_blk   <= 4'd0;
      column_hot      <= 4'b0001;
      row_hot         <= 4'b0001;
      open_hot        <= 16'h8000;
      winner_left     <= 1'b0;
      winner_topright <= 1'b0;
    end else if (mb_start) begin
      start_delay     <= 2'b01;
      following_blk   <= 4'd0;
      column_hot      <= 4'b0001;
      row_hot         <= 4'b0001;
      open_hot        <= 16'h8000;
      winner_left     <= 1'b0;
      winner_topright <= 1'b0;
    end else begin
      start_delay <= {start_delay[0], 1'b0};
      if (first_load | commit) begin
        following_blk   <= after_following;
        column_hot      <= 4'b0001 << {after_following[2], after_following[0]};
        row_hot         <= 4'b0001 << {after_following[3], after_following[1]};
        open_hot        <= {open_hot[14:0], open_hot[15]};
        winner_left     <= ~following_blk[0];
        winner_topright <= (following_blk[1:0] == 2'b01);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbor gathering for the following block
  // ---------------------------------------------------------------------------
  wire [  1:0] block_x = {following_blk[2], following_blk[0]};
  wire [  1:0] block_y = {following_blk[3], following_blk[1]};

  // Line above each block row, samples x = -1 to 19 from the low byte up.
  // Rows 1 to 3 have nothing past x = 15, which only blocks 7, 13 and 15
  // would read, and they take the copy of sample D instead.
  reg  [167:0] above_line;
  reg  [127:0] left_line;

  always @* begin
    above_line = ({168{row_hot[0]}} & {topright_y, top_y, topleft_y}) |
        ({168{row_hot[1]}} & {32'd0, bottom_row[0*ROW_W+:ROW_W], left_y[8*3+:8]}) |
        ({168{row_hot[2]}} & {32'd0, bottom_row[1*ROW_W+:ROW_W], left_y[8*7+:8]}) |
        ({168{row_hot[3]}} & {32'd0, bottom_row[2*ROW_W+:ROW_W], left_y[8*11+:8]});
  end

  always @* begin
    left_line = ({128{column_hot[0]}} & left_y) |
        ({128{column_hot[1]}} & right_column[0*ROW_W+:ROW_W]) |
        ({128{column_hot[2]}} & right_column[1*ROW_W+:ROW_W]) |
        ({128{column_hot[3]}} & right_column[2*ROW_W+:ROW_W]);
  end

  // Top-right samples by luma4x4BlkIdx: from MB B, from MB C, from an
  // earlier block of this MB, or missing
  reg topright_ok;

  always @* begin
    case (following_blk)
      4'd0, 4'd1, 4'd4: topright_ok = avail[TQ_AV_TOP];
      4'd5: topright_ok = avail[TQ_AV_TOPRIGHT];
      4'd3, 4'd7, 4'd11, 4'd13, 4'd15: topright_ok = 1'b0;
      default: topright_ok = 1'b1;
    endcase
  end

  wire [71:0] above_window = ({72{column_hot[0]}} & above_line[0+:72]) |
      ({72{column_hot[1]}} & above_line[32+:72]) |
      ({72{column_hot[2]}} & above_line[64+:72]) |
      ({72{column_hot[3]}} & above_line[96+:72]);
  wire [31:0] left_window = ({32{row_hot[0]}} & left_line[0+:32]) |
      ({32{row_hot[1]}} & left_line[32+:32]) |
      ({32{row_hot[2]}} & left_line[64+:32]) |
      ({32{row_hot[3]}} & left_line[96+:32]);

  // Weights of the DC sum: a sample counts once with both edges, twice with one.
  // They are kept as one flag per weight, so that no decode drives the sum.
  wire ahead_has_top = (block_y != 2'd0) || avail[TQ_AV_TOP];
  wire ahead_has_left = (block_x != 2'd0) || avail[TQ_AV_LEFT];

  reg [7:0] ahead_corner;
  reg [31:0] ahead_top_near;
  reg [31:0] ahead_top_far;
  reg [31:0] ahead_left;
  reg ahead_both;
  reg ahead_top_only;
  reg ahead_left_only;

  always @(posedge clk) begin
    ahead_corner    <= above_window[7:0];
    ahead_top_near  <= above_window[39:8];
    ahead_top_far   <= topright_ok ? above_window[71:40] : {4{above_window[39:32]}};
    ahead_left      <= left_window;
    ahead_both      <= ahead_has_top & ahead_has_left;
    ahead_top_only  <= ahead_has_top & ~ahead_has_left;
    ahead_left_only <= ahead_has_left & ~ahead_has_top;
  end

  // ---------------------------------------------------------------------------
  // Edges of the block that the taps take next
  // ---------------------------------------------------------------------------
  // Taps and DC are formed both from the gathered samples and with the
  // winner's samples in place, and winner_left or winner_topright picks one
  // last. This keeps the fan-out of those flags off the filters and the sums.
  wire taps_load = first_load | commit;

  // Edge e[0..12] = L3 L2 L1 L0 M T0..T7
  wire [8*EDGE_N-1:0] edge_gathered = {
    ahead_top_far,
    ahead_top_near,
    ahead_corner,
    ahead_left[7:0],
    ahead_left[15:8],
    ahead_left[23:16],
    ahead_left[31:24]
  };

  wire [8*EDGE_N-1:0] edge_winner = {
    rec_bottom,
    ahead_top_near,
    ahead_corner,
    rec_right[7:0],
    rec_right[15:8],
    rec_right[23:16],
    rec_right[31:24]
  };

  // ---------------------------------------------------------------------------
  // Filter taps: raw samples, 2-tap means and 3-tap filters
  // ---------------------------------------------------------------------------
  // The 3-tap filter repeats the end sample past either end of the edge,
  // which gives the (G + 3H) and (K + 3L) cases of the standard. The raw
  // corner and raw top-right taps feed no mode and are trimmed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8*TAP_N-1:0] taps;
  reg [8*TAP_N-1:0] taps_q;
  /* verilator lint_on UNUSEDSIGNAL */

  function [7:0] edge_at;
    input [8*EDGE_N-1:0] line;
    input integer index;
    begin
      if (index < 0) begin
        edge_at = line[7:0];
      end else if (index >= EDGE_N) begin
        edge_at = line[8*(EDGE_N-1)+:8];
      end else begin
        edge_at = line[8*index+:8];
      end
    end
  endfunction

  // Each filter has its own adder, built from the shared carry-save and prefix
  // cells, so that synthesis does not share one filter behind the winner select
  localparam integer FILTER_W = 10;
  localparam integer MEAN_W = 9;
  localparam integer FILTER_LEVELS = 4;

  wire [2*8*EDGE_N-1:0] edges = {edge_winner, edge_gathered};

  // Only the taps near either end are used from the winner's edge
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2*8*TAP_N-1:0] edge_taps;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar v;
  genvar e;
  generate
    for (v = 0; v < 2; v = v + 1) begin : g_edge
      wire [8*EDGE_N-1:0] line = edges[8*EDGE_N*v+:8*EDGE_N];

      for (e = 0; e < EDGE_N; e = e + 1) begin : g_position
        wire [7:0] lower = edge_at(line, e - 1);
        wire [7:0] middle = edge_at(line, e);
        wire [7:0] upper = edge_at(line, e + 1);
        wire [FILTER_W-1:0] filter_sum;
        wire [FILTER_W-1:0] filter_carry;

        // The low bits of the rounded sums drop in the shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire [FILTER_W-1:0] filter3;
        /* verilator lint_on UNUSEDSIGNAL */

        tq_csa_tree #(
            .ROWS  (4),
            .WIDTH (FILTER_W),
            .LEVELS(2)
        ) u_filter_rows (
            .rows ({10'd2, 2'b00, lower, 1'b0, middle, 1'b0, 2'b00, upper}),
            .sum  (filter_sum),
            .carry(filter_carry)
        );

        tq_add_prefix #(
            .WIDTH (FILTER_W),
            .LEVELS(FILTER_LEVELS)
        ) u_filter (
            .a  (filter_sum),
            .b  (filter_carry),
            .sum(filter3)
        );

        assign edge_taps[8*(TAP_N*v+TAP_RAW+e)+:8] = middle;
        assign edge_taps[8*(TAP_N*v+TAP_F3+e)+:8]  = filter3[9:2];

        if (e < MEAN_N) begin : g_mean
          wire [MEAN_W-1:0] mean_sum;
          wire [MEAN_W-1:0] mean_carry;

          /* verilator lint_off UNUSEDSIGNAL */
          wire [MEAN_W-1:0] mean2;
          /* verilator lint_on UNUSEDSIGNAL */

          tq_csa_tree #(
              .ROWS  (3),
              .WIDTH (MEAN_W),
              .LEVELS(1)
          ) u_mean_rows (
              .rows ({9'd1, 1'b0, middle, 1'b0, upper}),
              .sum  (mean_sum),
              .carry(mean_carry)
          );

          tq_add_prefix #(
              .WIDTH (MEAN_W),
              .LEVELS(FILTER_LEVELS)
          ) u_mean (
              .a  (mean_sum),
              .b  (mean_carry),
              .sum(mean2)
          );

          assign edge_taps[8*(TAP_N*v+TAP_F2+e)+:8] = mean2[8:1];
        end
      end
    end
  endgenerate

  // A tap reads the winner's left column if it spans e[0..3], and its bottom
  // row if it spans e[9..12]. No tap spans both.
  genvar t;
  generate
    for (t = 0; t < TAP_N; t = t + 1) begin : g_tap
      localparam integer POSITION = (t < TAP_F2) ? t - TAP_RAW : (t < TAP_F3) ? t - TAP_F2 :
          t - TAP_F3;
      localparam integer FIRST = (t < TAP_F3) ? POSITION : POSITION - 1;
      localparam integer LAST = (t < TAP_F2) ? POSITION : POSITION + 1;

      if (FIRST <= 3) begin : g_left
        assign taps[8*t+:8] = winner_left ? edge_taps[8*(TAP_N+t)+:8] : edge_taps[8*t+:8];
      end else if (LAST >= 9) begin : g_topright
        assign taps[8*t+:8] = winner_topright ? edge_taps[8*(TAP_N+t)+:8] : edge_taps[8*t+:8];
      end else begin : g_gathered
        assign taps[8*t+:8] = edge_taps[8*t+:8];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DC
  // ---------------------------------------------------------------------------
  // Each form of the sum is reduced in carry-save form before its one carry
  // chain. With both edges (T + L + 4) >> 3, with one (T + 2) >> 2.
  localparam integer DC_BOTH_N = 2;
  localparam integer DC_ONE_N = 3;
  localparam integer DC_ONE_ROWS = 5;
  localparam integer DC_ONE_LEVELS = 3;
  localparam [DC4_W-1:0] ROUND2 = 11'd2;

  wire [DC_BOTH_N*8-1:0] dc_both;
  wire [ DC_ONE_N*8-1:0] dc_one;

  genvar d;
  generate
    for (d = 0; d < DC_BOTH_N; d = d + 1) begin : g_dc_both
      wire [31:0] left = (d == 0) ? ahead_left : rec_right;
      wire [DC_ROWS*DC4_W-1:0] rows = {
        ROUND4,
        {3'b000, ahead_top_near[31:24]},
        {3'b000, ahead_top_near[23:16]},
        {3'b000, ahead_top_near[15:8]},
        {3'b000, ahead_top_near[7:0]},
        {3'b000, left[31:24]},
        {3'b000, left[23:16]},
        {3'b000, left[15:8]},
        {3'b000, left[7:0]}
      };
      wire [DC4_W-1:0] sum;
      wire [DC4_W-1:0] carry;

      // The low bits of the rounded sum drop in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DC4_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */

      tq_csa_tree #(
          .ROWS  (DC_ROWS),
          .WIDTH (DC4_W),
          .LEVELS(DC_LEVELS)
      ) u_rows (
          .rows (rows),
          .sum  (sum),
          .carry(carry)
      );

      tq_add_prefix #(
          .WIDTH (DC4_W),
          .LEVELS(DC_ADD_LEVELS)
      ) u_total (
          .a  (sum),
          .b  (carry),
          .sum(total)
      );

      assign dc_both[8*d+:8] = total[DC4_W-1:3];
    end

    // Forms: top only, gathered left only, winner left only
    for (d = 0; d < DC_ONE_N; d = d + 1) begin : g_dc_one
      wire [31:0] samples = (d == 0) ? ahead_top_near : (d == 1) ? ahead_left : rec_right;
      wire [DC_ONE_ROWS*DC4_W-1:0] rows = {
        ROUND2,
        {3'b000, samples[31:24]},
        {3'b000, samples[23:16]},
        {3'b000, samples[15:8]},
        {3'b000, samples[7:0]}
      };
      wire [DC4_W-1:0] sum;
      wire [DC4_W-1:0] carry;

      // The low bits of the rounded sum drop in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DC4_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */

      tq_csa_tree #(
          .ROWS  (DC_ONE_ROWS),
          .WIDTH (DC4_W),
          .LEVELS(DC_ONE_LEVELS)
      ) u_rows (
          .rows (rows),
          .sum  (sum),
          .carry(carry)
      );

      tq_add_prefix #(
          .WIDTH (DC4_W),
          .LEVELS(DC_ADD_LEVELS)
      ) u_total (
          .a  (sum),
          .b  (carry),
          .sum(total)
      );

      assign dc_one[8*d+:8] = total[9:2];
    end
  endgenerate

  // A winner on the left means the block has its left edge
  reg [7:0] dc_next;

  always @* begin
    if (ahead_both) begin
      dc_next = winner_left ? dc_both[8+:8] : dc_both[0+:8];
    end else if (ahead_top_only) begin
      dc_next = dc_one[0+:8];
    end else if (ahead_left_only) begin
      dc_next = winner_left ? dc_one[16+:8] : dc_one[8+:8];
    end else begin
      dc_next = DC_MISSING;
    end
  end

  reg [7:0] dc_value;

  always @(posedge clk) begin
    if (taps_load) begin
      taps_q   <= taps;
      dc_value <= dc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap of each mode and pixel (clause 8.3.1.2)
  // ---------------------------------------------------------------------------
  function integer mode_tap;
    input [3:0] tap_mode;
    input integer x;
    input integer y;
    integer z;
    begin
      mode_tap = TAP_RAW;
      case (tap_mode)
        TQ_I4_V:   mode_tap = TAP_RAW + 5 + x;
        TQ_I4_H:   mode_tap = TAP_RAW + 3 - y;
        TQ_I4_DDL: mode_tap = TAP_F3 + 6 + x + y;
        TQ_I4_DDR: mode_tap = TAP_F3 + 4 + x - y;
        TQ_I4_VR: begin
          z = 2 * x - y;
          if (z >= 0 && z % 2 == 0) mode_tap = TAP_F2 + 4 + x - y / 2;
          else if (z > 0) mode_tap = TAP_F3 + 4 + x - y / 2;
          else if (z == -1) mode_tap = TAP_F3 + 4;
          else mode_tap = TAP_F3 + 5 - y;
        end
        TQ_I4_HD: begin
          z = 2 * y - x;
          if (z >= 0 && z % 2 == 0) mode_tap = TAP_F2 + 3 - y + x / 2;
          else if (z > 0) mode_tap = TAP_F3 + 4 - y + x / 2;
          else if (z == -1) mode_tap = TAP_F3 + 4;
          else mode_tap = TAP_F3 + 3 + x;
        end
        TQ_I4_VL: begin
          if (y % 2 == 0) mode_tap = TAP_F2 + 5 + x + y / 2;
          else mode_tap = TAP_F3 + 6 + x + y / 2;
        end
        TQ_I4_HU: begin
          z = x + 2 * y;
          if (z > 5) mode_tap = TAP_RAW;
          else if (z == 5) mode_tap = TAP_F3;
          else if (z % 2 == 0) mode_tap = TAP_F2 + 2 - y - x / 2;
          else mode_tap = TAP_F3 + 2 - y - x / 2;
        end
        default:   mode_tap = TAP_RAW;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mode selection per pixel
  // ---------------------------------------------------------------------------
  genvar px;
  genvar py;
  generate
    for (py = 0; py < 4; py = py + 1) begin : g_row
      for (px = 0; px < 4; px = px + 1) begin : g_col
        localparam integer TV = mode_tap(TQ_I4_V, px, py);
        localparam integer TH = mode_tap(TQ_I4_H, px, py);
        localparam integer TDDL = mode_tap(TQ_I4_DDL, px, py);
        localparam integer TDDR = mode_tap(TQ_I4_DDR, px, py);
        localparam integer TVR = mode_tap(TQ_I4_VR, px, py);
        localparam integer THD = mode_tap(TQ_I4_HD, px, py);
        localparam integer TVL = mode_tap(TQ_I4_VL, px, py);
        localparam integer THU = mode_tap(TQ_I4_HU, px, py);

        reg [7:0] value;

        always @* begin
          case (mode)
            TQ_I4_V:   value = taps_q[8*TV+:8];
            TQ_I4_H:   value = taps_q[8*TH+:8];
            TQ_I4_DDL: value = taps_q[8*TDDL+:8];
            TQ_I4_DDR: value = taps_q[8*TDDR+:8];
            TQ_I4_VR:  value = taps_q[8*TVR+:8];
            TQ_I4_HD:  value = taps_q[8*THD+:8];
            TQ_I4_VL:  value = taps_q[8*TVL+:8];
            TQ_I4_HU:  value = taps_q[8*THU+:8];
            // DC and unused codes
            default:   value = dc_value;
          endcase
        end

        assign pred[8*(4*py+px)+:8] = value;
      end
    end
  endgenerate

endmodule
