// =============================================================================
// tq_tqr_inv.v : dequantizer, inverse transform and reconstruction
// =============================================================================

module tq_tqr_inv (
    input  wire         clk,
    input  wire [255:0] lev_p5,
    input  wire [255:0] ls_p5,
    input  wire [127:0] pred_p5,
    input  wire [127:0] src_p5,
    input  wire [  3:0] qdiv_p6,
    input  wire         inject_p6,
    input  wire [ 15:0] dc_p6,
    output wire [127:0] rec_p10,
    output wire [127:0] src_p10
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer DQP_W = 32;  // level x LS, signed
  localparam integer EXT_W = DQP_W + 5;  // after a left shift of up to 5
  localparam integer COEF_W = 16;
  localparam integer ROW_W = 18;
  localparam integer COL_W = 20;
  localparam integer SUM_W = COL_W + 1;
  localparam signed [EXT_W-1:0] COEF_MAX = 32767;
  localparam signed [EXT_W-1:0] COEF_MIN = -32768;
  localparam [5:0] RES_ROUND = 6'd32;
  localparam signed [SUM_W-7:0] PIX_MAX = 255;

  genvar i;
  genvar k;

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  reg [127:0] src_p6;
  reg [127:0] src_p7;
  reg [127:0] src_p8;
  reg [127:0] src_p9;
  reg [127:0] src_p10_q;
  reg [127:0] pred_p6;
  reg [127:0] pred_p7;
  reg [127:0] pred_p8;
  reg [127:0] pred_p9;

  always @(posedge clk) begin
    src_p6    <= src_p5;
    src_p7    <= src_p6;
    src_p8    <= src_p7;
    src_p9    <= src_p8;
    src_p10_q <= src_p9;
    pred_p6   <= pred_p5;
    pred_p7   <= pred_p6;
    pred_p8   <= pred_p7;
    pred_p9   <= pred_p8;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: dequantizer multiply
  // ---------------------------------------------------------------------------
  reg [N*DQP_W-1:0] dqp_p6;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dmul
      wire [TQ_LEV_BITS-1:0] z = lev_p5[i*TQ_LEV_BITS+:TQ_LEV_BITS];
      wire signed [DQP_W-1:0] level = $signed({{(DQP_W - TQ_LEV_BITS) {z[TQ_LEV_BITS-1]}}, z});
      wire signed [DQP_W-1:0] scale = $signed(
          {{(DQP_W - TQ_LS_BITS) {1'b0}}, ls_p5[i*TQ_LS_BITS+:TQ_LS_BITS]}
      );

      always @(posedge clk) begin
        dqp_p6[i*DQP_W+:DQP_W] <= $unsigned(level * scale);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 7: scale, round, clip and DC injection
  // ---------------------------------------------------------------------------
  // d = (P + 2^(3 - q/6)) >> (4 - q/6) below QP 24 and P << (q/6 - 4) above
  // are both ((P x 2^(q/6 - 3)) + (q/6 < 4)) >> 1, with one shifter.
  reg [N*COEF_W-1:0] coef_p7;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dscale
      wire signed [DQP_W-1:0] prod = $signed(dqp_p6[i*DQP_W+:DQP_W]);
      wire signed [EXT_W-1:0] ext = $signed({{(EXT_W - DQP_W) {prod[DQP_W-1]}}, prod});
      reg signed [EXT_W-1:0] scaled;
      wire signed [EXT_W-1:0] bumped = scaled + $signed({{(EXT_W - 1) {1'b0}}, qdiv_p6 < 4'd4});
      wire signed [EXT_W-1:0] rounded = bumped >>> 1;
      wire        [COEF_W-1:0] clipped = (rounded > COEF_MAX) ? COEF_MAX[COEF_W-1:0] :
                                         (rounded < COEF_MIN) ? COEF_MIN[COEF_W-1:0] :
                                         rounded[COEF_W-1:0];

      always @(*) begin
        case (qdiv_p6)
          4'd0:    scaled = ext >>> 3;
          4'd1:    scaled = ext >>> 2;
          4'd2:    scaled = ext >>> 1;
          4'd3:    scaled = ext;
          4'd4:    scaled = ext <<< 1;
          4'd5:    scaled = ext <<< 2;
          4'd6:    scaled = ext <<< 3;
          4'd7:    scaled = ext <<< 4;
          default: scaled = ext <<< 5;
        endcase
      end

      if (i == 0) begin : g_dc
        always @(posedge clk) begin
          coef_p7[i*COEF_W+:COEF_W] <= inject_p6 ? dc_p6 : clipped;
        end
      end else begin : g_ac
        always @(posedge clk) begin
          coef_p7[i*COEF_W+:COEF_W] <= clipped;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 8: inverse row transform
  // ---------------------------------------------------------------------------
  reg [N*ROW_W-1:0] row_p8;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_row
      wire signed [COEF_W-1:0] d0 = $signed(coef_p7[(4*k+0)*COEF_W+:COEF_W]);
      wire signed [COEF_W-1:0] d1 = $signed(coef_p7[(4*k+1)*COEF_W+:COEF_W]);
      wire signed [COEF_W-1:0] d2 = $signed(coef_p7[(4*k+2)*COEF_W+:COEF_W]);
      wire signed [COEF_W-1:0] d3 = $signed(coef_p7[(4*k+3)*COEF_W+:COEF_W]);
      wire signed [ ROW_W-1:0] x0 = $signed({{2{d0[COEF_W-1]}}, d0});
      wire signed [ ROW_W-1:0] x1 = $signed({{2{d1[COEF_W-1]}}, d1});
      wire signed [ ROW_W-1:0] x2 = $signed({{2{d2[COEF_W-1]}}, d2});
      wire signed [ ROW_W-1:0] x3 = $signed({{2{d3[COEF_W-1]}}, d3});
      wire signed [ ROW_W-1:0] e = x0 + x2;
      wire signed [ ROW_W-1:0] f = x0 - x2;
      wire signed [ ROW_W-1:0] g = (x1 >>> 1) - x3;
      wire signed [ ROW_W-1:0] h = x1 + (x3 >>> 1);

      always @(posedge clk) begin
        row_p8[(4*k+0)*ROW_W+:ROW_W] <= $unsigned(e + h);
        row_p8[(4*k+1)*ROW_W+:ROW_W] <= $unsigned(f + g);
        row_p8[(4*k+2)*ROW_W+:ROW_W] <= $unsigned(f - g);
        row_p8[(4*k+3)*ROW_W+:ROW_W] <= $unsigned(e - h);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 9: inverse column transform
  // ---------------------------------------------------------------------------
  reg [N*COL_W-1:0] col_p9;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_col
      wire signed [ROW_W-1:0] d0 = $signed(row_p8[(k+0)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] d1 = $signed(row_p8[(k+4)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] d2 = $signed(row_p8[(k+8)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] d3 = $signed(row_p8[(k+12)*ROW_W+:ROW_W]);
      wire signed [COL_W-1:0] x0 = $signed({{2{d0[ROW_W-1]}}, d0});
      wire signed [COL_W-1:0] x1 = $signed({{2{d1[ROW_W-1]}}, d1});
      wire signed [COL_W-1:0] x2 = $signed({{2{d2[ROW_W-1]}}, d2});
      wire signed [COL_W-1:0] x3 = $signed({{2{d3[ROW_W-1]}}, d3});
      wire signed [COL_W-1:0] e = x0 + x2;
      wire signed [COL_W-1:0] f = x0 - x2;
      wire signed [COL_W-1:0] g = (x1 >>> 1) - x3;
      wire signed [COL_W-1:0] h = x1 + (x3 >>> 1);

      always @(posedge clk) begin
        col_p9[(k+0)*COL_W+:COL_W]  <= $unsigned(e + h);
        col_p9[(k+4)*COL_W+:COL_W]  <= $unsigned(f + g);
        col_p9[(k+8)*COL_W+:COL_W]  <= $unsigned(f - g);
        col_p9[(k+12)*COL_W+:COL_W] <= $unsigned(e - h);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 10: residual rounding, prediction and clip
  // ---------------------------------------------------------------------------
  // (h + 32) >> 6 + pred is formed as (h + 64 pred + 32) >> 6 in one adder.
  reg [127:0] rec_p10_q;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_rec
      wire signed [COL_W-1:0] h = $signed(col_p9[i*COL_W+:COL_W]);
      wire signed [SUM_W-1:0] base = $signed(
          {{(SUM_W - 14) {1'b0}}, pred_p9[i*TQ_PIX_BITS+:TQ_PIX_BITS], RES_ROUND}
      );
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] total = $signed({h[COL_W-1], h}) + base;  // low six bits rounded off
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [SUM_W-7:0] pixel = $signed(total[SUM_W-1:6]);

      always @(posedge clk) begin
        rec_p10_q[i*TQ_PIX_BITS+:TQ_PIX_BITS] <= pixel[SUM_W-7] ? {TQ_PIX_BITS{1'b0}} :
                                                 (pixel > PIX_MAX) ? {TQ_PIX_BITS{1'b1}} :
                                                 pixel[TQ_PIX_BITS-1:0];
      end
    end
  endgenerate

  assign rec_p10 = rec_p10_q;
  assign src_p10 = src_p10_q;

endmodule
