// =============================================================================
// tq_tqr_dc.v : luma and chroma DC transform and quantizer
// =============================================================================

module tq_tqr_dc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         go,
    input  wire         go_chroma,
    input  wire         go_slot,
    input  wire         go_comp,
    input  wire [ 15:0] go_tag,
    input  wire [  3:0] go_qdiv,
    input  wire [  7:0] go_round,
    input  wire [ 15:0] go_mf0,
    input  wire [ 15:0] go_ls0,
    input  wire [207:0] go_lanes,
    output wire         dw_en,
    output wire         dw_chroma,
    output wire         dw_slot,
    output wire         dw_comp,
    output wire [255:0] dw_val,
    output wire         dc_valid,
    output wire         dc_slot,
    output wire         dc_comp,
    output wire [ 15:0] dc_tag,
    output wire [255:0] dc_lev
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer IN_W = 13;  // collected W[0]
  localparam integer HR_W = 15;  // after the first Hadamard pass
  localparam integer HC_W = 17;  // after the second, before >>> 1
  localparam integer T_W = 16;  // |t| <= 32640
  localparam integer QP_W = 32;  // |t| x MF
  localparam integer QS_W = QP_W - 7;  // after the minimum shift of 7
  localparam integer MAG_W = 15;  // |Z| <= 32640
  localparam integer IR_W = 18;  // inverse, first pass
  localparam integer IC_W = 20;  // inverse, second pass
  localparam integer G_W = 17;  // luma clipped, chroma |g| <= 65280
  localparam integer P_W = 33;  // g x LS
  localparam integer Y_W = P_W + 4;  // after a left shift of up to 4
  localparam [3:0] QSHIFT_MIN = 4'd7;
  localparam [3:0] QDIV_DC_ROUND = 4'd6;
  localparam signed [IC_W-1:0] G_MAX = 32767;
  localparam signed [IC_W-1:0] G_MIN = -32768;
  localparam signed [Y_W-1:0] DC_MAX = 32767;
  localparam signed [Y_W-1:0] DC_MIN = -32768;

  // control bundle fields
  localparam integer C_QDIV = 0;  // [3:0]
  localparam integer C_CHROMA = 4;
  localparam integer C_COMP = 5;
  localparam integer C_SLOT = 6;
  localparam integer C_TAG = 7;  // [22:7]
  localparam integer C_W = 23;

  genvar i;
  genvar k;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  reg valid_p4;
  reg valid_p5;
  reg valid_p6;
  reg valid_p7;
  reg valid_p8;
  reg valid_p9;
  reg valid_p10;
  reg valid_p11;
  reg valid_p12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4  <= 1'b0;
      valid_p5  <= 1'b0;
      valid_p6  <= 1'b0;
      valid_p7  <= 1'b0;
      valid_p8  <= 1'b0;
      valid_p9  <= 1'b0;
      valid_p10 <= 1'b0;
      valid_p11 <= 1'b0;
      valid_p12 <= 1'b0;
    end else begin
      valid_p4  <= go;
      valid_p5  <= valid_p4;
      valid_p6  <= valid_p5;
      valid_p7  <= valid_p6;
      valid_p8  <= valid_p7;
      valid_p9  <= valid_p8;
      valid_p10 <= valid_p9;
      valid_p11 <= valid_p10;
      valid_p12 <= valid_p11;
    end
  end

  reg [C_W-1:0] ctl_p4;
  reg [C_W-1:0] ctl_p5;
  reg [C_W-1:0] ctl_p6;
  reg [C_W-1:0] ctl_p7;
  reg [C_W-1:0] ctl_p8;
  reg [C_W-1:0] ctl_p9;
  reg [C_W-1:0] ctl_p10;
  reg [C_W-1:0] ctl_p11;
  reg [C_W-1:0] ctl_p12;
  reg [TQ_MF_BITS-1:0] mf0_p4;
  reg [TQ_MF_BITS-1:0] mf0_p5;
  reg [TQ_LS_BITS-1:0] ls0_p4;
  reg [TQ_LS_BITS-1:0] ls0_p5;
  reg [TQ_LS_BITS-1:0] ls0_p6;
  reg [TQ_LS_BITS-1:0] ls0_p7;
  reg [TQ_LS_BITS-1:0] ls0_p8;
  reg [TQ_LS_BITS-1:0] ls0_p9;
  reg [TQ_LS_BITS-1:0] ls0_p10;
  reg [7:0] round_p4;
  reg [7:0] round_p5;
  reg [7:0] round_p6;

  always @(posedge clk) begin
    ctl_p4   <= {go_tag, go_slot, go_comp, go_chroma, go_qdiv};
    ctl_p5   <= ctl_p4;
    ctl_p6   <= ctl_p5;
    ctl_p7   <= ctl_p6;
    ctl_p8   <= ctl_p7;
    ctl_p9   <= ctl_p8;
    ctl_p10  <= ctl_p9;
    ctl_p11  <= ctl_p10;
    ctl_p12  <= ctl_p11;
    mf0_p4   <= go_mf0;
    mf0_p5   <= mf0_p4;
    ls0_p4   <= go_ls0;
    ls0_p5   <= ls0_p4;
    ls0_p6   <= ls0_p5;
    ls0_p7   <= ls0_p6;
    ls0_p8   <= ls0_p7;
    ls0_p9   <= ls0_p8;
    ls0_p10  <= ls0_p9;
    round_p4 <= go_round;
    round_p5 <= round_p4;
    round_p6 <= round_p5;
  end

  wire chroma_p4 = ctl_p4[C_CHROMA];
  wire chroma_p8 = ctl_p8[C_CHROMA];
  wire chroma_p9 = ctl_p9[C_CHROMA];
  wire [3:0] qdiv_p6 = ctl_p6[C_QDIV+:4];
  wire [3:0] qdiv_p11 = ctl_p11[C_QDIV+:4];
  wire chroma_p11 = ctl_p11[C_CHROMA];

  // ---------------------------------------------------------------------------
  // Stage 4: first Hadamard pass
  // ---------------------------------------------------------------------------
  // Luma lanes are the 16 blocks by position. Chroma uses lanes 0 to 3 for
  // the 2x2 array of the component and leaves the rest at zero.
  reg [N*HR_W-1:0] hr_p4;
  wire [4*IN_W-1:0] cb_lanes = go_comp ? go_lanes[4*IN_W+:4*IN_W] : go_lanes[0+:4*IN_W];

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_hrow
      wire signed [IN_W-1:0] a = $signed(go_lanes[(4*k+0)*IN_W+:IN_W]);
      wire signed [IN_W-1:0] b = $signed(go_lanes[(4*k+1)*IN_W+:IN_W]);
      wire signed [IN_W-1:0] c = $signed(go_lanes[(4*k+2)*IN_W+:IN_W]);
      wire signed [IN_W-1:0] d = $signed(go_lanes[(4*k+3)*IN_W+:IN_W]);
      wire signed [HR_W-1:0] s01 = $signed({{2{a[IN_W-1]}}, a} + {{2{b[IN_W-1]}}, b});
      wire signed [HR_W-1:0] s23 = $signed({{2{c[IN_W-1]}}, c} + {{2{d[IN_W-1]}}, d});
      wire signed [HR_W-1:0] d01 = $signed({{2{a[IN_W-1]}}, a} - {{2{b[IN_W-1]}}, b});
      wire signed [HR_W-1:0] d23 = $signed({{2{c[IN_W-1]}}, c} - {{2{d[IN_W-1]}}, d});
      wire [4*HR_W-1:0] luma_row = {d01 + d23, d01 - d23, s01 - s23, s01 + s23};
      wire [4*HR_W-1:0] chroma_row;

      if (k == 0) begin : g_chroma
        wire signed [IN_W-1:0] c0 = $signed(cb_lanes[0*IN_W+:IN_W]);
        wire signed [IN_W-1:0] c1 = $signed(cb_lanes[1*IN_W+:IN_W]);
        wire signed [IN_W-1:0] c2 = $signed(cb_lanes[2*IN_W+:IN_W]);
        wire signed [IN_W-1:0] c3 = $signed(cb_lanes[3*IN_W+:IN_W]);
        wire signed [HR_W-1:0] x0 = $signed({{2{c0[IN_W-1]}}, c0});
        wire signed [HR_W-1:0] x1 = $signed({{2{c1[IN_W-1]}}, c1});
        wire signed [HR_W-1:0] x2 = $signed({{2{c2[IN_W-1]}}, c2});
        wire signed [HR_W-1:0] x3 = $signed({{2{c3[IN_W-1]}}, c3});

        assign chroma_row = {x2 - x3, x2 + x3, x0 - x1, x0 + x1};
      end else begin : g_none
        assign chroma_row = {4 * HR_W{1'b0}};
      end

      always @(posedge clk) begin
        hr_p4[4*k*HR_W+:4*HR_W] <= go_chroma ? chroma_row : luma_row;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 5: second Hadamard pass, luma >>> 1, magnitude
  // ---------------------------------------------------------------------------
  reg  [ N*T_W-1:0] tmag_p5;
  reg  [     N-1:0] tneg_p5;
  wire [N*HC_W-1:0] hc;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_hcol
      wire signed [HR_W-1:0] a = $signed(hr_p4[(k+0)*HR_W+:HR_W]);
      wire signed [HR_W-1:0] b = $signed(hr_p4[(k+4)*HR_W+:HR_W]);
      wire signed [HR_W-1:0] c = $signed(hr_p4[(k+8)*HR_W+:HR_W]);
      wire signed [HR_W-1:0] d = $signed(hr_p4[(k+12)*HR_W+:HR_W]);
      wire signed [HC_W-1:0] s01 = $signed({{2{a[HR_W-1]}}, a} + {{2{b[HR_W-1]}}, b});
      wire signed [HC_W-1:0] s23 = $signed({{2{c[HR_W-1]}}, c} + {{2{d[HR_W-1]}}, d});
      wire signed [HC_W-1:0] d01 = $signed({{2{a[HR_W-1]}}, a} - {{2{b[HR_W-1]}}, b});
      wire signed [HC_W-1:0] d23 = $signed({{2{c[HR_W-1]}}, c} - {{2{d[HR_W-1]}}, d});

      assign hc[(k+0)*HC_W+:HC_W]  = $unsigned(s01 + s23);
      assign hc[(k+4)*HC_W+:HC_W]  = $unsigned(s01 - s23);
      assign hc[(k+8)*HC_W+:HC_W]  = $unsigned(d01 - d23);
      assign hc[(k+12)*HC_W+:HC_W] = $unsigned(d01 + d23);
    end

    for (i = 0; i < N; i = i + 1) begin : g_tmag
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [HC_W-1:0] luma_t = $signed(hc[i*HC_W+:HC_W]);  // bit 0 falls to >>> 1
      /* verilator lint_on UNUSEDSIGNAL */
      wire [T_W-1:0] t;

      if (i < 4) begin : g_chroma
        wire signed [HR_W-1:0] top = $signed(hr_p4[(i&1)*HR_W+:HR_W]);
        wire signed [HR_W-1:0] bottom = $signed(hr_p4[((i&1)+2)*HR_W+:HR_W]);
        wire [T_W-1:0] chroma_t = (i < 2) ? ({top[HR_W-1], top} + {bottom[HR_W-1], bottom}) :
                                            ({top[HR_W-1], top} - {bottom[HR_W-1], bottom});

        assign t = chroma_p4 ? chroma_t : luma_t[HC_W-1:1];
      end else begin : g_luma
        assign t = luma_t[HC_W-1:1];
      end

      always @(posedge clk) begin
        tmag_p5[i*T_W+:T_W] <= t[T_W-1] ? (~t + 1'b1) : t;
        tneg_p5[i]          <= t[T_W-1];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 6: quantizer multiply
  // ---------------------------------------------------------------------------
  reg [N*QP_W-1:0] qprod_p6;
  reg [     N-1:0] tneg_p6;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qmul
      always @(posedge clk) begin
        qprod_p6[i*QP_W+:QP_W] <= {{TQ_MF_BITS{1'b0}}, tmag_p5[i*T_W+:T_W]} * {{T_W{1'b0}}, mf0_p5};
        tneg_p6[i] <= tneg_p5[i];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 7: (|t| x MF + 2f) >> (qbits + 1)
  // ---------------------------------------------------------------------------
  reg  [N*MAG_W-1:0] mag_p7;
  reg  [      N-1:0] tneg_p7;
  wire [        3:0] qshift = QSHIFT_MIN + qdiv_p6;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qrnd
      // The top bits of scaled are zero after the shift, and |Z| <= 32640
      // leaves the top bit of total at zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QP_W-1:0] scaled = qprod_p6[i*QP_W+:QP_W] >> qshift;
      wire [QS_W-1:0] total = scaled[QS_W-1:0] + {{(QS_W - 9) {1'b0}}, round_p6, 1'b0};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        mag_p7[i*MAG_W+:MAG_W] <= total[9+:MAG_W];
        tneg_p7[i]             <= tneg_p6[i];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 8: signed DC levels
  // ---------------------------------------------------------------------------
  reg [N*TQ_LEV_BITS-1:0] lev_p8;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_lev
      wire [TQ_LEV_BITS-1:0] mag = {1'b0, mag_p7[i*MAG_W+:MAG_W]};

      always @(posedge clk) begin
        lev_p8[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= tneg_p7[i] ? (~mag + 1'b1) : mag;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 9: first inverse Hadamard pass
  // ---------------------------------------------------------------------------
  reg [N*IR_W-1:0] ir_p9;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_irow
      wire signed [TQ_LEV_BITS-1:0] a = $signed(lev_p8[(4*k+0)*TQ_LEV_BITS+:TQ_LEV_BITS]);
      wire signed [TQ_LEV_BITS-1:0] b = $signed(lev_p8[(4*k+1)*TQ_LEV_BITS+:TQ_LEV_BITS]);
      wire signed [TQ_LEV_BITS-1:0] c = $signed(lev_p8[(4*k+2)*TQ_LEV_BITS+:TQ_LEV_BITS]);
      wire signed [TQ_LEV_BITS-1:0] d = $signed(lev_p8[(4*k+3)*TQ_LEV_BITS+:TQ_LEV_BITS]);
      wire signed [IR_W-1:0] xa = $signed({{2{a[TQ_LEV_BITS-1]}}, a});
      wire signed [IR_W-1:0] xb = $signed({{2{b[TQ_LEV_BITS-1]}}, b});
      wire signed [IR_W-1:0] xc = $signed({{2{c[TQ_LEV_BITS-1]}}, c});
      wire signed [IR_W-1:0] xd = $signed({{2{d[TQ_LEV_BITS-1]}}, d});
      wire signed [IR_W-1:0] s01 = xa + xb;
      wire signed [IR_W-1:0] s23 = xc + xd;
      wire signed [IR_W-1:0] d01 = xa - xb;
      wire signed [IR_W-1:0] d23 = xc - xd;
      wire [4*IR_W-1:0] luma_row = {d01 + d23, d01 - d23, s01 - s23, s01 + s23};
      wire [4*IR_W-1:0] chroma_row;

      if (k == 0) begin : g_chroma
        assign chroma_row = {d23, s23, d01, s01};
      end else begin : g_none
        assign chroma_row = {4 * IR_W{1'b0}};
      end

      always @(posedge clk) begin
        ir_p9[4*k*IR_W+:4*IR_W] <= chroma_p8 ? chroma_row : luma_row;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 10: second inverse Hadamard pass, luma clip
  // ---------------------------------------------------------------------------
  reg  [ N*G_W-1:0] g_p10;
  wire [N*IC_W-1:0] ic;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_icol
      wire signed [IR_W-1:0] a = $signed(ir_p9[(k+0)*IR_W+:IR_W]);
      wire signed [IR_W-1:0] b = $signed(ir_p9[(k+4)*IR_W+:IR_W]);
      wire signed [IR_W-1:0] c = $signed(ir_p9[(k+8)*IR_W+:IR_W]);
      wire signed [IR_W-1:0] d = $signed(ir_p9[(k+12)*IR_W+:IR_W]);
      wire signed [IC_W-1:0] s01 = $signed({{2{a[IR_W-1]}}, a} + {{2{b[IR_W-1]}}, b});
      wire signed [IC_W-1:0] s23 = $signed({{2{c[IR_W-1]}}, c} + {{2{d[IR_W-1]}}, d});
      wire signed [IC_W-1:0] d01 = $signed({{2{a[IR_W-1]}}, a} - {{2{b[IR_W-1]}}, b});
      wire signed [IC_W-1:0] d23 = $signed({{2{c[IR_W-1]}}, c} - {{2{d[IR_W-1]}}, d});

      assign ic[(k+0)*IC_W+:IC_W]  = $unsigned(s01 + s23);
      assign ic[(k+4)*IC_W+:IC_W]  = $unsigned(s01 - s23);
      assign ic[(k+8)*IC_W+:IC_W]  = $unsigned(d01 - d23);
      assign ic[(k+12)*IC_W+:IC_W] = $unsigned(d01 + d23);
    end

    for (i = 0; i < N; i = i + 1) begin : g_gclip
      wire signed [IC_W-1:0] luma_g = $signed(ic[i*IC_W+:IC_W]);
      wire signed [G_W-1:0] luma_clip = $signed(
          (luma_g > G_MAX) ? G_MAX[G_W-1:0] : (luma_g < G_MIN) ? G_MIN[G_W-1:0] : luma_g[G_W-1:0]
      );
      wire [G_W-1:0] g;

      if (i < 4) begin : g_chroma
        wire signed [IR_W-1:0] top = $signed(ir_p9[(i&1)*IR_W+:IR_W]);
        wire signed [IR_W-1:0] bottom = $signed(ir_p9[((i&1)+2)*IR_W+:IR_W]);
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [IR_W-1:0] chroma_g = (i < 2) ? (top + bottom) : (top - bottom);  // fits G_W
        /* verilator lint_on UNUSEDSIGNAL */

        assign g = chroma_p9 ? chroma_g[G_W-1:0] : $unsigned(luma_clip);
      end else begin : g_luma
        assign g = $unsigned(luma_clip);
      end

      always @(posedge clk) begin
        g_p10[i*G_W+:G_W] <= g;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 11: dequantizer multiply
  // ---------------------------------------------------------------------------
  reg [N*P_W-1:0] prod_p11;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dmul
      wire [G_W-1:0] g = g_p10[i*G_W+:G_W];
      wire signed [P_W-1:0] gx = $signed({{(P_W - G_W) {g[G_W-1]}}, g});
      wire signed [P_W-1:0] scale = $signed({{(P_W - TQ_LS_BITS) {1'b0}}, ls0_p10});

      always @(posedge clk) begin
        prod_p11[i*P_W+:P_W] <= $unsigned(gx * scale);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 12: DC scaling and clip
  // ---------------------------------------------------------------------------
  // Luma is ((P x 2^(q/6 - 5)) + (q/6 < 6)) >> 1 and chroma is
  // (P x 2^(qc/6 - 4)) >> 1, so one shifter serves both.
  wire [3:0] dexp = qdiv_p11 + {3'd0, chroma_p11};
  wire round_up = !chroma_p11 && (qdiv_p11 < QDIV_DC_ROUND);
  wire [N*TQ_LEV_BITS-1:0] dcval;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dscale
      wire signed [P_W-1:0] prod = $signed(prod_p11[i*P_W+:P_W]);
      wire signed [Y_W-1:0] ext = $signed({{(Y_W - P_W) {prod[P_W-1]}}, prod});
      reg signed  [Y_W-1:0] scaled;
      wire signed [Y_W-1:0] bumped = scaled + $signed({{(Y_W - 1) {1'b0}}, round_up});
      wire signed [Y_W-1:0] rounded = bumped >>> 1;

      always @(*) begin
        case (dexp)
          4'd0:    scaled = ext >>> 5;
          4'd1:    scaled = ext >>> 4;
          4'd2:    scaled = ext >>> 3;
          4'd3:    scaled = ext >>> 2;
          4'd4:    scaled = ext >>> 1;
          4'd5:    scaled = ext;
          4'd6:    scaled = ext <<< 1;
          4'd7:    scaled = ext <<< 2;
          4'd8:    scaled = ext <<< 3;
          default: scaled = ext <<< 4;
        endcase
      end

      assign dcval[i*TQ_LEV_BITS+:TQ_LEV_BITS] = (rounded > DC_MAX) ? DC_MAX[TQ_LEV_BITS-1:0] :
                                                 (rounded < DC_MIN) ? DC_MIN[TQ_LEV_BITS-1:0] :
                                                 rounded[TQ_LEV_BITS-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  reg [N*TQ_LEV_BITS-1:0] lev_p9;
  reg [N*TQ_LEV_BITS-1:0] lev_p10;
  reg [N*TQ_LEV_BITS-1:0] lev_p11;
  reg [N*TQ_LEV_BITS-1:0] lev_p12;

  always @(posedge clk) begin
    lev_p9  <= lev_p8;
    lev_p10 <= lev_p9;
    lev_p11 <= lev_p10;
    lev_p12 <= chroma_p11 ? {{(12 * TQ_LEV_BITS) {1'b0}}, lev_p11[0+:4*TQ_LEV_BITS]} : lev_p11;
  end

  assign dw_en     = valid_p11;
  assign dw_chroma = chroma_p11;
  assign dw_slot   = ctl_p11[C_SLOT];
  assign dw_comp   = ctl_p11[C_COMP];
  assign dw_val    = dcval;
  assign dc_valid  = valid_p12;
  assign dc_slot   = ctl_p12[C_SLOT];
  assign dc_comp   = ctl_p12[C_COMP];
  assign dc_tag    = ctl_p12[C_TAG+:16];
  assign dc_lev    = lev_p12;

endmodule
