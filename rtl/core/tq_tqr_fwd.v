// =============================================================================
// tq_tqr_fwd.v : residual, forward transform and quantizer
// =============================================================================

module tq_tqr_fwd (
    input  wire         clk,
    input  wire [127:0] src,
    input  wire [127:0] pred,
    input  wire [255:0] mf,
    input  wire [255:0] ls,
    input  wire [  7:0] round,
    input  wire [  3:0] qdiv_p4,
    input  wire         zero_dc_p4,
    output wire [ 12:0] w0_p3,
    output wire [ 15:0] mf0_p3,
    output wire [ 15:0] ls0_p3,
    output wire [  7:0] round_p3,
    output wire [255:0] lev_p5,
    output wire [255:0] ls_p5,
    output wire [127:0] pred_p5,
    output wire [127:0] src_p5
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer RES_W = 9;  // src - pred
  localparam integer ROW_W = 12;  // |row| <= 1530
  localparam integer COL_W = 15;  // |W| <= 9180
  localparam integer DC_W = 13;  // |W[0]| <= 4080
  localparam integer PROD_W = COL_W + TQ_MF_BITS;
  localparam integer QSUM_W = PROD_W - 6;  // after the minimum shift of 7, plus a sign bit
  localparam [3:0] QSHIFT_MIN = 4'd7;  // qbits - 8 at QP 0
  localparam [8:0] ROUND_ONE = 9'd256;

  genvar i;
  genvar k;

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  reg [127:0] src_p1;
  reg [127:0] src_p2;
  reg [127:0] src_p3;
  reg [127:0] src_p4;
  reg [127:0] src_p5_q;
  reg [127:0] pred_p1;
  reg [127:0] pred_p2;
  reg [127:0] pred_p3;
  reg [127:0] pred_p4;
  reg [127:0] pred_p5_q;
  reg [255:0] mf_p1;
  reg [255:0] mf_p2;
  reg [255:0] mf_p3;
  reg [255:0] ls_p1;
  reg [255:0] ls_p2;
  reg [255:0] ls_p3;
  reg [255:0] ls_p4;
  reg [255:0] ls_p5_q;
  reg [  7:0] round_p1;
  reg [  7:0] round_p2;
  reg [  7:0] round_p3_q;
  reg [  7:0] round_p4;
  reg [  8:0] round_neg_p4;

  always @(posedge clk) begin
    src_p1       <= src;
    src_p2       <= src_p1;
    src_p3       <= src_p2;
    src_p4       <= src_p3;
    src_p5_q     <= src_p4;
    pred_p1      <= pred;
    pred_p2      <= pred_p1;
    pred_p3      <= pred_p2;
    pred_p4      <= pred_p3;
    pred_p5_q    <= pred_p4;
    mf_p1        <= mf;
    mf_p2        <= mf_p1;
    mf_p3        <= mf_p2;
    ls_p1        <= ls;
    ls_p2        <= ls_p1;
    ls_p3        <= ls_p2;
    ls_p4        <= ls_p3;
    ls_p5_q      <= ls_p4;
    round_p1     <= round;
    round_p2     <= round_p1;
    round_p3_q   <= round_p2;
    round_p4     <= round_p3_q;
    round_neg_p4 <= ROUND_ONE - {1'b0, round_p3_q};
  end

  // ---------------------------------------------------------------------------
  // Stage 1: residual
  // ---------------------------------------------------------------------------
  reg [N*RES_W-1:0] res_p1;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_res
      always @(posedge clk) begin
        res_p1[i*RES_W+:RES_W] <= {1'b0, src[i*TQ_PIX_BITS+:TQ_PIX_BITS]} -
                                  {1'b0, pred[i*TQ_PIX_BITS+:TQ_PIX_BITS]};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: forward row transform
  // ---------------------------------------------------------------------------
  reg [N*ROW_W-1:0] row_p2;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_row
      wire signed [RES_W-1:0] a = $signed(res_p1[(4*k+0)*RES_W+:RES_W]);
      wire signed [RES_W-1:0] b = $signed(res_p1[(4*k+1)*RES_W+:RES_W]);
      wire signed [RES_W-1:0] c = $signed(res_p1[(4*k+2)*RES_W+:RES_W]);
      wire signed [RES_W-1:0] d = $signed(res_p1[(4*k+3)*RES_W+:RES_W]);
      wire signed [ROW_W-1:0] sum03 = $signed({{3{a[RES_W-1]}}, a} + {{3{d[RES_W-1]}}, d});
      wire signed [ROW_W-1:0] sum12 = $signed({{3{b[RES_W-1]}}, b} + {{3{c[RES_W-1]}}, c});
      wire signed [ROW_W-1:0] dif03 = $signed({{3{a[RES_W-1]}}, a} - {{3{d[RES_W-1]}}, d});
      wire signed [ROW_W-1:0] dif12 = $signed({{3{b[RES_W-1]}}, b} - {{3{c[RES_W-1]}}, c});

      always @(posedge clk) begin
        row_p2[(4*k+0)*ROW_W+:ROW_W] <= $unsigned(sum03 + sum12);
        row_p2[(4*k+1)*ROW_W+:ROW_W] <= $unsigned((dif03 <<< 1) + dif12);
        row_p2[(4*k+2)*ROW_W+:ROW_W] <= $unsigned(sum03 - sum12);
        row_p2[(4*k+3)*ROW_W+:ROW_W] <= $unsigned(dif03 - (dif12 <<< 1));
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 3: forward column transform and magnitude
  // ---------------------------------------------------------------------------
  reg  [N*COL_W-1:0] mag_p3;
  reg  [      N-1:0] neg_p3;
  reg  [   DC_W-1:0] w0_p3_q;
  wire [N*COL_W-1:0] coef;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_col
      wire signed [ROW_W-1:0] a = $signed(row_p2[(k+0)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] b = $signed(row_p2[(k+4)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] c = $signed(row_p2[(k+8)*ROW_W+:ROW_W]);
      wire signed [ROW_W-1:0] d = $signed(row_p2[(k+12)*ROW_W+:ROW_W]);
      wire signed [COL_W-1:0] sum03 = $signed({{3{a[ROW_W-1]}}, a} + {{3{d[ROW_W-1]}}, d});
      wire signed [COL_W-1:0] sum12 = $signed({{3{b[ROW_W-1]}}, b} + {{3{c[ROW_W-1]}}, c});
      wire signed [COL_W-1:0] dif03 = $signed({{3{a[ROW_W-1]}}, a} - {{3{d[ROW_W-1]}}, d});
      wire signed [COL_W-1:0] dif12 = $signed({{3{b[ROW_W-1]}}, b} - {{3{c[ROW_W-1]}}, c});

      assign coef[(k+0)*COL_W+:COL_W]  = $unsigned(sum03 + sum12);
      assign coef[(k+4)*COL_W+:COL_W]  = $unsigned((dif03 <<< 1) + dif12);
      assign coef[(k+8)*COL_W+:COL_W]  = $unsigned(sum03 - sum12);
      assign coef[(k+12)*COL_W+:COL_W] = $unsigned(dif03 - (dif12 <<< 1));
    end

    for (i = 0; i < N; i = i + 1) begin : g_mag
      wire [COL_W-1:0] w = coef[i*COL_W+:COL_W];

      always @(posedge clk) begin
        mag_p3[i*COL_W+:COL_W] <= w[COL_W-1] ? (~w + 1'b1) : w;
        neg_p3[i]              <= w[COL_W-1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    w0_p3_q <= coef[DC_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: quantizer multiply
  // ---------------------------------------------------------------------------
  reg [N*PROD_W-1:0] prod_p4;
  reg [       N-1:0] neg_p4;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qmul
      always @(posedge clk) begin
        prod_p4[i*PROD_W+:PROD_W] <= {{TQ_MF_BITS{1'b0}}, mag_p3[i*COL_W+:COL_W]} *
                                     {{COL_W{1'b0}}, mf_p3[i*TQ_MF_BITS+:TQ_MF_BITS]};
        neg_p4[i] <= neg_p3[i];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 5: rounding, shift by qbits and sign
  // ---------------------------------------------------------------------------
  // (|W| x MF + f) >> qbits is taken as ((|W| x MF) >> (qbits - 8) + R) >> 8,
  // which is exact because f has no bits below qbits - 8. A negative level
  // adds 256 - R to the inverted sum, which gives -|Z| without a second adder.
  reg  [N*TQ_LEV_BITS-1:0] lev_p5_q;
  wire [              3:0] qshift = QSHIFT_MIN + qdiv_p4;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qrnd
      // The top bits of scaled are zero after the shift, the top bit of total
      // is the wrap of a negative level and its low byte is rounded off.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_W-1:0] scaled = prod_p4[i*PROD_W+:PROD_W] >> qshift;
      wire [QSUM_W-1:0] part = {1'b0, scaled[QSUM_W-2:0]};
      wire [QSUM_W-1:0] addend = neg_p4[i] ? {{(QSUM_W - 9) {1'b0}}, round_neg_p4} :
                                             {{(QSUM_W - 8) {1'b0}}, round_p4};
      wire [QSUM_W-1:0] total = (neg_p4[i] ? ~part : part) + addend;
      /* verilator lint_on UNUSEDSIGNAL */

      if (i == 0) begin : g_dc
        always @(posedge clk) begin
          lev_p5_q[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= zero_dc_p4 ? {TQ_LEV_BITS{1'b0}} :
                                                   total[8+:TQ_LEV_BITS];
        end
      end else begin : g_ac
        always @(posedge clk) begin
          lev_p5_q[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= total[8+:TQ_LEV_BITS];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign w0_p3    = w0_p3_q;
  assign mf0_p3   = mf_p3[TQ_MF_BITS-1:0];
  assign ls0_p3   = ls_p3[TQ_LS_BITS-1:0];
  assign round_p3 = round_p3_q;
  assign lev_p5   = lev_p5_q;
  assign ls_p5    = ls_p5_q;
  assign pred_p5  = pred_p5_q;
  assign src_p5   = src_p5_q;

endmodule
