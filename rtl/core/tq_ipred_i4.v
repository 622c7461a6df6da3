// =============================================================================
// tq_ipred_i4.v : luma 4x4 neighbor store and predictor
// =============================================================================

module tq_ipred_i4 (
    clk,
    rst_n,
    mb_start,
    commit,
    commit_blk,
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

  // With neither edge, 2 x 512 + 4 gives the DC value 128
  localparam [DC4_W-1:0] MISSING4 = 11'd1028;
  localparam [DC4_W-1:0] ROUND4 = 11'd4;

  input wire clk;
  input wire rst_n;
  input wire mb_start;
  input wire commit;
  input wire [3:0] commit_blk;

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

  wire [1:0] commit_x = {commit_blk[2], commit_blk[0]};
  wire [1:0] commit_y = {commit_blk[3], commit_blk[1]};

  wire [31:0] rec_bottom = commit_rec[96+:32];
  wire [31:0] rec_right = {
    commit_rec[127:120], commit_rec[95:88], commit_rec[63:56], commit_rec[31:24]
  };

  genvar gr;
  genvar gc;
  generate
    for (gr = 0; gr < 3; gr = gr + 1) begin : g_store_line
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_store_block
        always @(posedge clk) begin
          if (commit && commit_y == gr && commit_x == gc) begin
            bottom_row[ROW_W*gr+32*gc+:32] <= rec_bottom;
          end
          if (commit && commit_x == gr && commit_y == gc) begin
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
  // the count to 15, so that block 0 is gathered like any following block,
  // and two cycles later loads its taps as a commit would.
  localparam [3:0] BEFORE_FIRST = 4'd15;

  reg [3:0] current_blk;
  wire [3:0] following_blk = current_blk + 4'd1;
  reg [1:0] start_delay;
  wire first_load = start_delay[1];

  // The winner just committed is the left neighbor of an odd block, and the
  // top-right neighbor of blocks 2, 6, 10 and 14. No other sample of the
  // following block comes from it.
  reg winner_left;
  reg winner_topright;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay     <= 2'b00;
      current_blk     <= BEFORE_FIRST;
      winner_left     <= 1'b0;
      winner_topright <= 1'b0;
    end else if (mb_start) begin
      start_delay     <= 2'b01;
      current_blk     <= BEFORE_FIRST;
      winner_left     <= 1'b0;
      winner_topright <= 1'b0;
    end else begin
      start_delay <= {start_delay[0], 1'b0};
      if (first_load | commit) begin
        current_blk     <= following_blk;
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
    case (block_y)
      2'd0: above_line = {topright_y, top_y, topleft_y};
      2'd1: above_line = {32'd0, bottom_row[0*ROW_W+:ROW_W], left_y[8*3+:8]};
      2'd2: above_line = {32'd0, bottom_row[1*ROW_W+:ROW_W], left_y[8*7+:8]};
      default: above_line = {32'd0, bottom_row[2*ROW_W+:ROW_W], left_y[8*11+:8]};
    endcase
  end

  always @* begin
    case (block_x)
      2'd0: left_line = left_y;
      2'd1: left_line = right_column[0*ROW_W+:ROW_W];
      2'd2: left_line = right_column[1*ROW_W+:ROW_W];
      default: left_line = right_column[2*ROW_W+:ROW_W];
    endcase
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

  wire [71:0] above_window = above_line[{1'b0, block_x, 5'd0}+:72];
  wire [31:0] left_window = left_line[{block_y, 5'd0}+:32];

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
  // Edge of the block that the taps take next
  // ---------------------------------------------------------------------------
  wire [7:0] corner = ahead_corner;
  wire [31:0] top_near = ahead_top_near;
  wire [31:0] top_far = winner_topright ? rec_bottom : ahead_top_far;
  wire [31:0] left_window_next = winner_left ? rec_right : ahead_left;

  wire taps_load = first_load | commit;

  // Edge e[0..12] = L3 L2 L1 L0 M T0..T7
  wire [8*EDGE_N-1:0] edge_line = {
    top_far,
    top_near,
    corner,
    left_window_next[7:0],
    left_window_next[15:8],
    left_window_next[23:16],
    left_window_next[31:24]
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

  genvar t;
  generate
    for (t = 0; t < EDGE_N; t = t + 1) begin : g_tap
      wire [7:0] lower = edge_at(edge_line, t - 1);
      wire [7:0] middle = edge_at(edge_line, t);
      wire [7:0] upper = edge_at(edge_line, t + 1);

      // The low bits of the rounded sums drop in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [9:0] filter3 = {2'b00, lower} + {1'b0, middle, 1'b0} + {2'b00, upper} + 10'd2;
      /* verilator lint_on UNUSEDSIGNAL */

      assign taps[8*(TAP_RAW+t)+:8] = middle;
      assign taps[8*(TAP_F3+t)+:8]  = filter3[9:2];

      if (t < MEAN_N) begin : g_mean
        /* verilator lint_off UNUSEDSIGNAL */
        wire [8:0] mean2 = {1'b0, middle} + {1'b0, upper} + 9'd1;
        /* verilator lint_on UNUSEDSIGNAL */
        assign taps[8*(TAP_F2+t)+:8] = mean2[8:1];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DC
  // ---------------------------------------------------------------------------
  // The sum is reduced in carry-save form before its one carry chain
  wire dc_missing = ~(ahead_both | ahead_top_only | ahead_left_only);

  function [DC4_W-1:0] weighted;
    input [7:0] sample;
    input single;
    input double;
    begin
      weighted = ({3'b000, sample} & {DC4_W{single}}) | ({2'b00, sample, 1'b0} & {DC4_W{double}});
    end
  endfunction

  wire [DC_ROWS*DC4_W-1:0] dc_rows = {
    dc_missing ? MISSING4 : ROUND4,
    weighted(top_near[31:24], ahead_both, ahead_top_only),
    weighted(top_near[23:16], ahead_both, ahead_top_only),
    weighted(top_near[15:8], ahead_both, ahead_top_only),
    weighted(top_near[7:0], ahead_both, ahead_top_only),
    weighted(left_window_next[31:24], ahead_both, ahead_left_only),
    weighted(left_window_next[23:16], ahead_both, ahead_left_only),
    weighted(left_window_next[15:8], ahead_both, ahead_left_only),
    weighted(left_window_next[7:0], ahead_both, ahead_left_only)
  };

  wire [DC4_W-1:0] dc_sum;
  wire [DC4_W-1:0] dc_carry;

  tq_csa_tree #(
      .ROWS  (DC_ROWS),
      .WIDTH (DC4_W),
      .LEVELS(DC_LEVELS)
  ) u_dc_rows (
      .rows (dc_rows),
      .sum  (dc_sum),
      .carry(dc_carry)
  );

  // The low bits of the rounded sum drop in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DC4_W-1:0] dc_total;
  /* verilator lint_on UNUSEDSIGNAL */

  tq_add_prefix #(
      .WIDTH (DC4_W),
      .LEVELS(DC_ADD_LEVELS)
  ) u_dc_total (
      .a  (dc_sum),
      .b  (dc_carry),
      .sum(dc_total)
  );

  reg [7:0] dc_value;

  always @(posedge clk) begin
    if (taps_load) begin
      taps_q   <= taps;
      dc_value <= dc_total[DC4_W-1:3];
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
