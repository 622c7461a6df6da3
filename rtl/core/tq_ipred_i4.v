// =============================================================================
// tq_ipred_i4.v : luma 4x4 neighbor store and predictor
// =============================================================================

module tq_ipred_i4 (
    clk,
    commit,
    commit_blk,
    commit_rec,
    avail,
    top_y,
    topright_y,
    topleft_y,
    left_y,
    top_sum_y,
    left_sum_y,
    mode,
    blk,
    pred
);

  // The shared definitions are included whole, so most of them go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and tap numbering
  // ---------------------------------------------------------------------------
  localparam integer SUM4_W = 10;
  localparam integer DC4_W = 11;
  localparam integer ROW_W = 128;
  localparam integer EDGE_N = 13;
  localparam integer TAP_RAW = 0;
  localparam integer TAP_F2 = TAP_RAW + EDGE_N;
  localparam integer MEAN_N = 10;
  localparam integer TAP_F3 = TAP_F2 + MEAN_N;
  localparam integer TAP_N = TAP_F3 + EDGE_N;

  localparam [DC4_W-1:0] MISSING4 = 11'd512;
  localparam [DC4_W-1:0] ROUND4 = 11'd4;

  input wire clk;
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
  input wire [4*SUM4_W-1:0] top_sum_y;
  input wire [4*SUM4_W-1:0] left_sum_y;
  input wire [TQ_I4MODE_W-1:0] mode;
  input wire [3:0] blk;
  output wire [TQ_BLK_W-1:0] pred;

  // ---------------------------------------------------------------------------
  // Committed edges of the current MB
  // ---------------------------------------------------------------------------
  // bottom rows of block rows 0-2 and right columns of block columns 0-2,
  // each 16 samples, with the sum of every 4-sample group
  reg [3*ROW_W-1:0] bottom_row;
  reg [3*ROW_W-1:0] right_column;
  reg [12*SUM4_W-1:0] bottom_sum;
  reg [12*SUM4_W-1:0] right_sum;

  wire [1:0] commit_x = {commit_blk[2], commit_blk[0]};
  wire [1:0] commit_y = {commit_blk[3], commit_blk[1]};

  wire [31:0] rec_bottom = commit_rec[96+:32];
  wire [31:0] rec_right = {
    commit_rec[127:120], commit_rec[95:88], commit_rec[63:56], commit_rec[31:24]
  };

  function [SUM4_W-1:0] sum4;
    input [31:0] samples;
    begin
      sum4 = {2'b00, samples[7:0]} + {2'b00, samples[15:8]} +
             {2'b00, samples[23:16]} + {2'b00, samples[31:24]};
    end
  endfunction

  genvar gr;
  genvar gc;
  generate
    for (gr = 0; gr < 3; gr = gr + 1) begin : g_store_line
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_store_block
        always @(posedge clk) begin
          if (commit && commit_y == gr && commit_x == gc) begin
            bottom_row[ROW_W*gr+32*gc+:32]       <= rec_bottom;
            bottom_sum[SUM4_W*(4*gr+gc)+:SUM4_W] <= sum4(rec_bottom);
          end
          if (commit && commit_x == gr && commit_y == gc) begin
            right_column[ROW_W*gr+32*gc+:32]    <= rec_right;
            right_sum[SUM4_W*(4*gr+gc)+:SUM4_W] <= sum4(rec_right);
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Neighbor gathering
  // ---------------------------------------------------------------------------
  wire [  1:0] block_x = {blk[2], blk[0]};
  wire [  1:0] block_y = {blk[3], blk[1]};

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

  reg [4*SUM4_W-1:0] above_sums;
  reg [4*SUM4_W-1:0] left_sums;

  function [SUM4_W-1:0] pick_sum;
    input [4*SUM4_W-1:0] sums;
    input [1:0] index;
    begin
      case (index)
        2'd0: pick_sum = sums[0*SUM4_W+:SUM4_W];
        2'd1: pick_sum = sums[1*SUM4_W+:SUM4_W];
        2'd2: pick_sum = sums[2*SUM4_W+:SUM4_W];
        default: pick_sum = sums[3*SUM4_W+:SUM4_W];
      endcase
    end
  endfunction

  always @* begin
    case (block_y)
      2'd0: above_sums = top_sum_y;
      2'd1: above_sums = bottom_sum[0*4*SUM4_W+:4*SUM4_W];
      2'd2: above_sums = bottom_sum[1*4*SUM4_W+:4*SUM4_W];
      default: above_sums = bottom_sum[2*4*SUM4_W+:4*SUM4_W];
    endcase
  end

  always @* begin
    case (block_x)
      2'd0: left_sums = left_sum_y;
      2'd1: left_sums = right_sum[0*4*SUM4_W+:4*SUM4_W];
      2'd2: left_sums = right_sum[1*4*SUM4_W+:4*SUM4_W];
      default: left_sums = right_sum[2*4*SUM4_W+:4*SUM4_W];
    endcase
  end

  wire [SUM4_W-1:0] top_group_sum = pick_sum(above_sums, block_x);
  wire [SUM4_W-1:0] left_group_sum = pick_sum(left_sums, block_y);

  // Top-right samples by luma4x4BlkIdx: from MB B, from MB C, from an
  // earlier block of this MB, or missing
  reg topright_ok;

  always @* begin
    case (blk)
      4'd0, 4'd1, 4'd4: topright_ok = avail[TQ_AV_TOP];
      4'd5: topright_ok = avail[TQ_AV_TOPRIGHT];
      4'd3, 4'd7, 4'd11, 4'd13, 4'd15: topright_ok = 1'b0;
      default: topright_ok = 1'b1;
    endcase
  end

  wire [71:0] above_window = above_line[{1'b0, block_x, 5'd0}+:72];
  wire [31:0] left_window = left_line[{block_y, 5'd0}+:32];
  wire [7:0] corner = above_window[7:0];
  wire [31:0] top_near = above_window[39:8];
  wire [31:0] top_far = topright_ok ? above_window[71:40] : {4{above_window[39:32]}};

  // Edge e[0..12] = L3 L2 L1 L0 M T0..T7
  wire [8*EDGE_N-1:0] edge_line = {
    top_far,
    top_near,
    corner,
    left_window[7:0],
    left_window[15:8],
    left_window[23:16],
    left_window[31:24]
  };

  // ---------------------------------------------------------------------------
  // Filter taps: raw samples, 2-tap means and 3-tap filters
  // ---------------------------------------------------------------------------
  // The 3-tap filter repeats the end sample past either end of the edge,
  // which gives the (G + 3H) and (K + 3L) cases of the standard. The raw
  // corner and raw top-right taps feed no mode and are trimmed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8*TAP_N-1:0] taps;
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
  wire has_top = (block_y != 2'd0) || avail[TQ_AV_TOP];
  wire has_left = (block_x != 2'd0) || avail[TQ_AV_LEFT];

  wire [DC4_W-1:0] dc_first = has_top ? {1'b0, top_group_sum} :
                              has_left ? {1'b0, left_group_sum} : MISSING4;
  wire [DC4_W-1:0] dc_second = has_left ? {1'b0, left_group_sum} :
                               has_top ? {1'b0, top_group_sum} : MISSING4;
  // The low bits of the rounded sums drop in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DC4_W-1:0] dc_total = dc_first + dc_second + ROUND4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] dc_value = dc_total[DC4_W-1:3];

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
            TQ_I4_V:   value = taps[8*TV+:8];
            TQ_I4_H:   value = taps[8*TH+:8];
            TQ_I4_DDL: value = taps[8*TDDL+:8];
            TQ_I4_DDR: value = taps[8*TDDR+:8];
            TQ_I4_VR:  value = taps[8*TVR+:8];
            TQ_I4_HD:  value = taps[8*THD+:8];
            TQ_I4_VL:  value = taps[8*TVL+:8];
            TQ_I4_HU:  value = taps[8*THU+:8];
            // DC and unused codes
            default:   value = dc_value;
          endcase
        end

        assign pred[8*(4*py+px)+:8] = value;
      end
    end
  endgenerate

endmodule
