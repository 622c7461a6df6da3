// =============================================================================
// tq_tqr_inv.v : dequantizer, inverse transform and reconstruction
// =============================================================================

module tq_tqr_inv (
    clk,
    lev_p5,
    ls_p5,
    ls3_p5,
    ls_neg_p5,
    pred_p5,
    src_p5,
    qdiv_p5,
    inject_p6,
    dc_p6,
    rec_p10,
    diff_p10
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer QDIV_W = 4;
  localparam integer LS3_W = TQ_LS_BITS + 2;  // 3 LS
  localparam integer DIGITS = TQ_LEV_BITS / 2;
  localparam integer DMUL_ROWS = DIGITS + 1;  // digits and the sign row
  localparam integer DMUL_LEVELS = 4;  // 9 rows to 2
  localparam integer RND_W = 4;
  localparam integer DQP_W = 32;  // rounded level x LS, signed
  localparam integer COEF_W = 16;
  localparam integer ROW_W = 18;
  localparam integer COL_W = 20;
  localparam integer SUM_W = COL_W + 1;
  localparam integer DIFF_W = TQ_PIX_BITS + 1;  // rec - src, signed
  localparam [COEF_W-1:0] COEF_MAX = 16'h7FFF;
  localparam [COEF_W-1:0] COEF_MIN = 16'h8000;
  localparam integer ROW_ROWS = 3;  // one 3:2 row
  localparam integer ROW_LEVELS = 1;
  localparam integer ROW_ADD_LEVELS = 5;  // covers 18 bits
  // Flipping the sign bit of a word w of 16 bits gives w + 2^15, so the four
  // flipped terms of a row output take 4 x 2^15 off, modulo 2^18.
  localparam [COEF_W-1:0] COEF_SIGN = 16'h8000;
  localparam [ROW_W-1:0] ROW_FLIPS = 18'h20000;
  localparam [5:0] RES_ROUND = 6'd32;

  input wire clk;
  input wire [TQ_BLKLEV_W-1:0] lev_p5;
  input wire [TQ_BLKLEV_W-1:0] ls_p5;
  input wire [N*LS3_W-1:0] ls3_p5;
  input wire [TQ_BLKLEV_W-1:0] ls_neg_p5;
  input wire [TQ_BLK_W-1:0] pred_p5;
  input wire [TQ_BLK_W-1:0] src_p5;
  input wire [QDIV_W-1:0] qdiv_p5;
  input wire inject_p6;
  input wire [TQ_LEV_BITS-1:0] dc_p6;
  output wire [TQ_BLK_W-1:0] rec_p10;
  output wire [N*DIFF_W-1:0] diff_p10;

  genvar i;
  genvar j;

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  reg [TQ_BLK_W-1:0] src_p6;
  reg [TQ_BLK_W-1:0] src_p7;
  reg [TQ_BLK_W-1:0] src_p8;
  reg [TQ_BLK_W-1:0] src_p9;
  reg [TQ_BLK_W-1:0] pred_p6;
  reg [TQ_BLK_W-1:0] pred_p7;
  reg [TQ_BLK_W-1:0] pred_p8;
  reg [TQ_BLK_W-1:0] pred_p9;

  always @(posedge clk) begin
    src_p6    <= src_p5;
    src_p7    <= src_p6;
    src_p8    <= src_p7;
    src_p9    <= src_p8;
    pred_p6   <= pred_p5;
    pred_p7   <= pred_p6;
    pred_p8   <= pred_p7;
    pred_p9   <= pred_p8;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: dequantizer multiply to carry-save form
  // ---------------------------------------------------------------------------
  // The product leaves this stage as a sum and a carry word, and its carry
  // chain is the stage-7 adder. Below QP 24 the rounding constant 2^(3 - q/6)
  // joins the partial products, so that d = P' x 2^(q/6 - 4) at every QP,
  // where P' is the rounded product.
  //
  // The level is taken unsigned in digits of two bits, each picking 0, LS,
  // 2 LS or 3 LS, and the sign bit adds -LS x 2^16. The forward path
  // registers 3 LS and -LS beside LS, so that no row waits for a sum. The
  // rounding constant sits in the free low bits of row 2.
  reg [N*DQP_W-1:0] sum_p6;
  reg [N*DQP_W-1:0] carry_p6;
  reg [ QDIV_W-1:0] qdiv_p6;
  reg [  RND_W-1:0] rnd;

  always @(*) begin
    case (qdiv_p5)
      4'd0:    rnd = 4'd8;
      4'd1:    rnd = 4'd4;
      4'd2:    rnd = 4'd2;
      4'd3:    rnd = 4'd1;
      default: rnd = 4'd0;
    endcase
  end

  always @(posedge clk) begin
    qdiv_p6 <= qdiv_p5;
  end

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dmul
      localparam integer WIDTH = DQP_W;
      wire [TQ_LEV_BITS-1:0] level = lev_p5[i*TQ_LEV_BITS+:TQ_LEV_BITS];
      wire [LS3_W-1:0] once = {2'b00, ls_p5[i*TQ_LS_BITS+:TQ_LS_BITS]};
      wire [LS3_W-1:0] twice = {1'b0, ls_p5[i*TQ_LS_BITS+:TQ_LS_BITS], 1'b0};
      wire [LS3_W-1:0] thrice = ls3_p5[i*LS3_W+:LS3_W];
      wire [TQ_LS_BITS-1:0] minus = ls_neg_p5[i*TQ_LS_BITS+:TQ_LS_BITS];
      wire [DMUL_ROWS*WIDTH-1:0] tree;
      wire [WIDTH-1:0] csa_sum;
      wire [WIDTH-1:0] csa_carry;

      // partial products
      for (j = 0; j < DIGITS; j = j + 1) begin : g_partial
        wire [1:0] digit = level[2*j+:2];
        wire [LS3_W-1:0] pick = (digit == 2'd1) ? once : (digit == 2'd2) ? twice :
                                (digit == 2'd3) ? thrice : {LS3_W{1'b0}};
        wire [WIDTH-1:0] row = {{(WIDTH - LS3_W) {1'b0}}, pick} << (2 * j);

        if (j == 2) begin : g_round
          assign tree[j*WIDTH+:WIDTH] = row | {{(WIDTH - RND_W) {1'b0}}, rnd};
        end else begin : g_plain
          assign tree[j*WIDTH+:WIDTH] = row;
        end
      end

      // sign of the level
      assign tree[DIGITS*WIDTH+:WIDTH] = level[TQ_LEV_BITS-1] ?
          {minus, {(WIDTH - TQ_LS_BITS) {1'b0}}} : {WIDTH{1'b0}};

      // carry-save tree
      tq_csa_tree #(
          .ROWS  (DMUL_ROWS),
          .WIDTH (WIDTH),
          .LEVELS(DMUL_LEVELS)
      ) u_csa (
          .rows (tree),
          .sum  (csa_sum),
          .carry(csa_carry)
      );

      always @(posedge clk) begin
        sum_p6[i*DQP_W+:DQP_W]   <= csa_sum;
        carry_p6[i*DQP_W+:DQP_W] <= csa_carry;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 7: product sum and scale
  // ---------------------------------------------------------------------------
  // Only 16 bits of P' are shifted, and a P' that does not fit is caught from
  // its leading bits. The clip waits for stage 8, and its choice leaves
  // this stage as one flag of each outcome, so that the clip is an AND-OR.
  //
  // P' fits when its bits from FIT_LOW - qdiv up are all equal. That range is
  // checked on the carry-save pair in parallel with the add, for all zeros and
  // for all ones, given the carry into its lowest bit. The sum bit there
  // then picks one of the two checks, which keeps the range check off the
  // end of the carry chain.
  localparam integer FIT_LOW = 19;
  localparam integer FIT_CASES = 9;  // qdiv 0 to 8
  localparam integer FIT_FIRST = FIT_LOW - FIT_CASES + 1;
  localparam [QDIV_W-1:0] QDIV_LAST = 4'd8;

  reg [N*COEF_W-1:0] scaled_p7;
  reg [N-1:0] fits_p7;
  reg [N-1:0] max_p7;
  reg [N-1:0] min_p7;
  reg [FIT_CASES-1:0] fit_case_p6;

  always @(posedge clk) begin
    fit_case_p6 <= (qdiv_p5 >= QDIV_LAST) ? {1'b1, {(FIT_CASES - 1) {1'b0}}} :
                   ({{(FIT_CASES - 1) {1'b0}}, 1'b1} << qdiv_p5);
  end

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dscale
      localparam integer ADD_W = DQP_W;
      localparam integer ADD_LEVELS = 5;
      wire [ADD_W-1:0] add_a = sum_p6[i*DQP_W+:DQP_W];
      wire [ADD_W-1:0] add_b = carry_p6[i*DQP_W+:DQP_W];

      wire [ADD_W-1:0] add_sum;

      tq_add_prefix #(
          .WIDTH (ADD_W),
          .LEVELS(ADD_LEVELS)
      ) u_add (
          .a  (add_a),
          .b  (add_b),
          .sum(add_sum)
      );

      wire [DQP_W-1:0] prod = add_sum;

      // The sum is all zeros (ones) from bit k up when bit k is 0 (1) and
      // every bit above k has its zero_step (ones_step) term set.
      wire [DQP_W-1:FIT_FIRST+1] half = add_a[DQP_W-1:FIT_FIRST+1] ^ add_b[DQP_W-1:FIT_FIRST+1];
      wire [DQP_W-2:FIT_FIRST] both = add_a[DQP_W-2:FIT_FIRST] & add_b[DQP_W-2:FIT_FIRST];
      wire [DQP_W-2:FIT_FIRST] either = add_a[DQP_W-2:FIT_FIRST] | add_b[DQP_W-2:FIT_FIRST];
      wire [DQP_W-1:FIT_FIRST+1] zero_step = ~(half ^ either);
      wire [DQP_W-1:FIT_FIRST+1] ones_step = half ^ both;

      // range check of each qdiv
      wire [FIT_CASES-1:0] fit_case;

      for (j = 0; j < FIT_CASES; j = j + 1) begin : g_fit
        localparam integer LOW = FIT_LOW - j;
        wire all_zero = &zero_step[DQP_W-1:LOW+1];
        wire all_ones = &ones_step[DQP_W-1:LOW+1];
        assign fit_case[j] = prod[LOW] ? all_ones : all_zero;
      end

      wire fits = |(fit_case & fit_case_p6);
      reg [COEF_W-1:0] scaled;

      always @(*) begin
        case (qdiv_p6)
          4'd0:    scaled = prod[19:4];
          4'd1:    scaled = prod[18:3];
          4'd2:    scaled = prod[17:2];
          4'd3:    scaled = prod[16:1];
          4'd4:    scaled = prod[15:0];
          4'd5:    scaled = {prod[14:0], 1'b0};
          4'd6:    scaled = {prod[13:0], 2'b0};
          4'd7:    scaled = {prod[12:0], 3'b0};
          default: scaled = {prod[11:0], 4'b0};
        endcase
      end

      // the injected DC takes the place of lane 0 as a value that fits
      if (i == 0) begin : g_dc
        always @(posedge clk) begin
          scaled_p7[i*COEF_W+:COEF_W] <= inject_p6 ? dc_p6 : scaled;
          fits_p7[i]                  <= fits || inject_p6;
          max_p7[i]                   <= !(fits || inject_p6) && !prod[DQP_W-1];
          min_p7[i]                   <= !(fits || inject_p6) && prod[DQP_W-1];
        end
      end else begin : g_ac
        always @(posedge clk) begin
          scaled_p7[i*COEF_W+:COEF_W] <= scaled;
          fits_p7[i]                  <= fits;
          max_p7[i]                   <= !fits && !prod[DQP_W-1];
          min_p7[i]                   <= !fits && prod[DQP_W-1];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 8: clip and inverse row transform
  // ---------------------------------------------------------------------------
  // Each output adds its four terms, b or d halved where the transform takes
  // them so, in carry-save form and then in one prefix adder. The sign bit of
  // each term is flipped and a constant makes up for the flips, so that the
  // clipped coefficients drive no sign extension. Three terms go through one
  // 3:2 row and the fourth through a second, which holds the output to two
  // full-adder levels. The +1s of the two negated terms sit in bit 0 of each
  // carry word, which the 3:2 rows leave free.
  wire [N*COEF_W-1:0] coef;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_clip
      wire [COEF_W-1:0] fill = (COEF_MAX & {COEF_W{max_p7[i]}}) | (COEF_MIN & {COEF_W{min_p7[i]}});

      assign coef[i*COEF_W+:COEF_W] = (scaled_p7[i*COEF_W+:COEF_W] & {COEF_W{fits_p7[i]}}) | fill;
    end
  endgenerate

  reg [N*ROW_W-1:0] row_p8;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      localparam integer LINE = i / 4;
      localparam integer OUT = i % 4;
      // a, b, c and d of the line, negated or halved
      localparam [3:0] NEG = (OUT == 0) ? 4'b0000 : (OUT == 1) ? 4'b1100 :
          (OUT == 2) ? 4'b0110 : 4'b1010;
      localparam [3:0] HALF = (OUT == 1 || OUT == 2) ? 4'b0010 : 4'b1000;
      localparam [ROW_W-1:0] ONE = (OUT == 0) ? 18'd0 : 18'd1;
      wire [4*ROW_W-1:0] terms;
      wire [  ROW_W-1:0] first_sum;
      wire [  ROW_W-1:0] first_carry;
      wire [  ROW_W-1:0] row_sum;
      wire [  ROW_W-1:0] row_carry;
      wire [  ROW_W-1:0] row;

      for (j = 0; j < 4; j = j + 1) begin : g_term
        wire [COEF_W-1:0] x = coef[(4*LINE+j)*COEF_W+:COEF_W];
        wire [COEF_W-1:0] term = HALF[j] ? {x[COEF_W-1], x[COEF_W-1:1]} : x;
        wire [COEF_W-1:0] flipped = term ^ COEF_SIGN;

        assign terms[j*ROW_W+:ROW_W] = {{(ROW_W - COEF_W) {1'b0}}, NEG[j] ? ~flipped : flipped};
      end

      tq_csa_tree #(
          .ROWS  (ROW_ROWS),
          .WIDTH (ROW_W),
          .LEVELS(ROW_LEVELS)
      ) u_first_csa (
          .rows (terms[0+:3*ROW_W]),
          .sum  (first_sum),
          .carry(first_carry)
      );

      tq_csa_tree #(
          .ROWS  (ROW_ROWS),
          .WIDTH (ROW_W),
          .LEVELS(ROW_LEVELS)
      ) u_csa (
          .rows ({terms[3*ROW_W+:ROW_W] | ROW_FLIPS, first_carry | ONE, first_sum}),
          .sum  (row_sum),
          .carry(row_carry)
      );

      tq_add_prefix #(
          .WIDTH (ROW_W),
          .LEVELS(ROW_ADD_LEVELS)
      ) u_add (
          .a  (row_sum),
          .b  (row_carry | ONE),
          .sum(row)
      );

      always @(posedge clk) begin
        row_p8[i*ROW_W+:ROW_W] <= row;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 9: inverse column transform
  // ---------------------------------------------------------------------------
  reg  [N*COL_W-1:0] col_p9;
  wire [N*COL_W-1:0] col;

  tq_transform_pass #(
      .IN_W   (ROW_W),
      .OUT_W  (COL_W),
      .KIND   (TQ_XF_INVERSE),
      .COLUMNS(1)
  ) u_col (
      .x(row_p8),
      .y(col)
  );

  always @(posedge clk) begin
    col_p9 <= col;
  end

  // prediction less source, and the difference of a pixel clipped to 0
  reg [N*DIFF_W-1:0] offset_p9;
  reg [N*DIFF_W-1:0] zero_diff_p9;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_offset
      wire [DIFF_W-1:0] pred_pixel = {1'b0, pred_p8[i*TQ_PIX_BITS+:TQ_PIX_BITS]};
      wire [DIFF_W-1:0] src_pixel = {1'b0, src_p8[i*TQ_PIX_BITS+:TQ_PIX_BITS]};

      always @(posedge clk) begin
        offset_p9[i*DIFF_W+:DIFF_W]     <= pred_pixel - src_pixel;
        zero_diff_p9[i*DIFF_W+:DIFF_W] <= {DIFF_W{1'b0}} - src_pixel;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 10: residual rounding, prediction and clip
  // ---------------------------------------------------------------------------
  // (h + 32) >> 6 + pred is formed as (h + 64 pred + 32) >> 6 in one adder.
  // The difference to the source is formed beside it the same way, from
  // pred - src, and takes the clip's choice at the end. The SSD then starts
  // from a register. The choice is three exclusive flags, so that both
  // outputs are one AND-OR behind them.
  reg [TQ_BLK_W-1:0] rec_p10_q;
  reg [N*DIFF_W-1:0] diff_p10_q;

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

      wire signed [SUM_W-1:0] offset = $signed(
          {{(SUM_W - 6 - DIFF_W) {offset_p9[i*DIFF_W+DIFF_W-1]}}, offset_p9[i*DIFF_W+:DIFF_W], RES_ROUND}
      );
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] diff_total = $signed({h[COL_W-1], h}) + offset;
      /* verilator lint_on UNUSEDSIGNAL */
      wire under = pixel[SUM_W-7];
      wire in_range = ~|pixel[SUM_W-7:TQ_PIX_BITS];
      wire over = !under && !in_range;
      wire [TQ_PIX_BITS-1:0] src_pixel = src_p9[i*TQ_PIX_BITS+:TQ_PIX_BITS];

      always @(posedge clk) begin
        rec_p10_q[i*TQ_PIX_BITS+:TQ_PIX_BITS] <= (pixel[TQ_PIX_BITS-1:0] & {TQ_PIX_BITS{in_range}}) |
                                                 {TQ_PIX_BITS{over}};
        diff_p10_q[i*DIFF_W+:DIFF_W]          <= (diff_total[6+:DIFF_W] & {DIFF_W{in_range}}) |
                                                 ({1'b0, ~src_pixel} & {DIFF_W{over}}) |
                                                 (zero_diff_p9[i*DIFF_W+:DIFF_W] & {DIFF_W{under}});
      end
    end
  endgenerate

  assign rec_p10 = rec_p10_q;
  assign diff_p10 = diff_p10_q;

endmodule
