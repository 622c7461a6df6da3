// =============================================================================
// tq_tqr_dc_inv.v : inverse DC transform, dequantizer and scaling
// =============================================================================

module tq_tqr_dc_inv (
    clk,
    rst_n,
    valid_p9,
    chroma_p9,
    slot_p9,
    comp_p9,
    tag_p9,
    qdiv_p9,
    ls0_p9,
    lev_p9,
    dc_wr_en,
    dc_wr_chroma,
    dc_wr_slot,
    dc_wr_comp,
    dc_wr_data,
    dc_valid,
    dc_slot,
    dc_comp,
    dc_tag,
    dc_lev
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer CSA_LEVELS = 6;  // 18 rows to 2
  localparam integer IR_W = 18;  // inverse, first pass
  localparam integer IC_W = 20;  // inverse, second pass
  localparam integer IR_ADD_LEVELS = 5;  // covers 18 bits
  localparam integer ICOL_ROWS = 5;  // four terms and the +1s of the negated ones
  localparam integer ICOL_LEVELS = 3;  // 5 rows to 2
  localparam integer ICOL_ADD_LEVELS = 5;  // covers 20 bits
  localparam integer PAIR_ROWS = 3;  // two terms and a +1
  localparam integer PAIR_LEVELS = 1;
  localparam integer G_W = 17;  // luma clipped, chroma |g| <= 65280
  localparam integer P_W = 33;  // rounded g x LS, signed
  localparam integer TOP_W = 21;  // P'[32:12], all equal when P' fits at exponent 9
  localparam integer LOW_W = 22;  // P'[21:0], the bits that scaling shifts
  localparam integer HIGH_W = P_W - LOW_W;
  localparam integer LOW_ADD_LEVELS = 5;  // covers 23 bits
  localparam integer HIGH_ADD_LEVELS = 4;  // covers 11 bits
  localparam integer DEXP_CASES = 10;  // scaling exponents 0 to 9
  localparam [3:0] DEXP_LAST = 4'd9;
  localparam integer DRND_W = 6;
  localparam integer TAG_W = 16;
  localparam integer QDIV_W = 4;
  localparam signed [IC_W-1:0] G_MAX = 32767;
  localparam signed [IC_W-1:0] G_MIN = -32768;
  localparam [TQ_LEV_BITS-1:0] DC_MAX = 16'h7FFF;
  localparam [TQ_LEV_BITS-1:0] DC_MIN = 16'h8000;

  // Flipping the sign bit of a word w of n bits gives w + 2^(n-1), so a sum
  // of flipped words takes 2^(n-1) off for each term, modulo the sum width.
  localparam [TQ_LEV_BITS-1:0] LEV_SIGN = 16'h8000;
  localparam [IR_W-1:0] IR_SIGN = 18'h20000;
  localparam [IR_W-1:0] IROW_FLIPS = 18'h20000;  // -4 x 2^15
  localparam [IR_W-1:0] IR_PAIR_FLIPS = 18'h30000;  // -2 x 2^15
  localparam [IC_W-1:0] ICOL_FLIPS = 20'h80000;  // -4 x 2^17
  localparam [IC_W-1:0] IC_PAIR_FLIPS = 20'hC0000;  // -2 x 2^17

  // control bundle fields
  localparam integer C_QDIV = 0;  // [3:0]
  localparam integer C_CHROMA = 4;
  localparam integer C_COMP = 5;
  localparam integer C_SLOT = 6;
  localparam integer C_TAG = 7;  // [22:7]
  localparam integer C_W = 23;

  input wire clk;
  input wire rst_n;
  input wire valid_p9;
  input wire chroma_p9;
  input wire slot_p9;
  input wire comp_p9;
  input wire [TAG_W-1:0] tag_p9;
  input wire [QDIV_W-1:0] qdiv_p9;
  input wire [TQ_LS_BITS-1:0] ls0_p9;
  input wire [TQ_BLKLEV_W-1:0] lev_p9;
  output wire dc_wr_en;
  output wire dc_wr_chroma;
  output wire dc_wr_slot;
  output wire dc_wr_comp;
  output wire [TQ_BLKLEV_W-1:0] dc_wr_data;
  output wire dc_valid;
  output wire dc_slot;
  output wire dc_comp;
  output wire [TAG_W-1:0] dc_tag;
  output wire [TQ_BLKLEV_W-1:0] dc_lev;

  genvar i;
  genvar j;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  reg valid_p10;
  reg valid_p11;
  reg valid_p12;
  reg valid_p13;
  reg valid_p14;
  reg valid_p15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p10 <= 1'b0;
      valid_p11 <= 1'b0;
      valid_p12 <= 1'b0;
      valid_p13 <= 1'b0;
      valid_p14 <= 1'b0;
      valid_p15 <= 1'b0;
    end else begin
      valid_p10 <= valid_p9;
      valid_p11 <= valid_p10;
      valid_p12 <= valid_p11;
      valid_p13 <= valid_p12;
      valid_p14 <= valid_p13;
      valid_p15 <= valid_p14;
    end
  end

  reg [C_W-1:0] ctl_p10;
  reg [C_W-1:0] ctl_p11;
  reg [C_W-1:0] ctl_p12;
  reg [C_W-1:0] ctl_p13;
  reg [C_W-1:0] ctl_p14;
  reg [C_W-1:0] ctl_p15;
  reg [TQ_LS_BITS-1:0] ls0_p10;
  reg [TQ_LS_BITS-1:0] ls0_p11;
  reg [TQ_LS_BITS-1:0] ls0_p12;

  wire chroma_p10 = ctl_p10[C_CHROMA];
  wire chroma_p11 = ctl_p11[C_CHROMA];
  wire [3:0] qdiv_p12 = ctl_p12[C_QDIV+:4];
  wire chroma_p12 = ctl_p12[C_CHROMA];
  wire [3:0] qdiv_p14 = ctl_p14[C_QDIV+:4];
  wire chroma_p14 = ctl_p14[C_CHROMA];

  always @(posedge clk) begin
    ctl_p10 <= {tag_p9, slot_p9, comp_p9, chroma_p9, qdiv_p9};
    ctl_p11 <= ctl_p10;
    ctl_p12 <= ctl_p11;
    ctl_p13 <= ctl_p12;
    ctl_p14 <= ctl_p13;
    ctl_p15 <= ctl_p14;
    ls0_p10 <= ls0_p9;
    ls0_p11 <= ls0_p10;
    ls0_p12 <= ls0_p11;
  end

  // ---------------------------------------------------------------------------
  // Stage 10: first inverse Hadamard pass
  // ---------------------------------------------------------------------------
  // The sign bits of the levels are flipped as in the forward passes. Three
  // terms go through one carry-save row and the fourth through a second, so
  // that a row output is two full-adder levels and one prefix adder. The +1s
  // of the two negated terms sit in bit 0 of each carry word, which the
  // carry-save rows leave free. Chroma uses lanes 0 to 3 for the 2x2 array.
  reg [N*IR_W-1:0] ir_p10;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_irow
      localparam integer LINE = i / 4;
      localparam integer OUT = i % 4;
      localparam [3:0] NEG = (OUT == 0) ? 4'b0000 : (OUT == 1) ? 4'b1100 :
          (OUT == 2) ? 4'b0110 : 4'b1010;
      localparam [IR_W-1:0] ONE = (OUT == 0) ? 18'd0 : 18'd1;
      wire [4*IR_W-1:0] terms;
      wire [  IR_W-1:0] first_sum;
      wire [  IR_W-1:0] first_carry;
      wire [  IR_W-1:0] row_sum;
      wire [  IR_W-1:0] row_carry;
      wire [  IR_W-1:0] luma_ir;

      for (j = 0; j < 4; j = j + 1) begin : g_term
        wire [TQ_LEV_BITS-1:0] flipped = lev_p9[(4*LINE+j)*TQ_LEV_BITS+:TQ_LEV_BITS] ^ LEV_SIGN;

        assign terms[j*IR_W+:IR_W] = {{(IR_W - TQ_LEV_BITS) {1'b0}}, NEG[j] ? ~flipped : flipped};
      end

      tq_csa_tree #(
          .ROWS  (PAIR_ROWS),
          .WIDTH (IR_W),
          .LEVELS(PAIR_LEVELS)
      ) u_first_csa (
          .rows (terms[0+:3*IR_W]),
          .sum  (first_sum),
          .carry(first_carry)
      );

      tq_csa_tree #(
          .ROWS  (PAIR_ROWS),
          .WIDTH (IR_W),
          .LEVELS(PAIR_LEVELS)
      ) u_csa (
          .rows ({terms[3*IR_W+:IR_W] | IROW_FLIPS, first_carry | ONE, first_sum}),
          .sum  (row_sum),
          .carry(row_carry)
      );

      tq_add_prefix #(
          .WIDTH (IR_W),
          .LEVELS(IR_ADD_LEVELS)
      ) u_add (
          .a  (row_sum),
          .b  (row_carry | ONE),
          .sum(luma_ir)
      );

      if (i < 4) begin : g_chroma
        localparam integer FIRST = 2 * (i / 2);
        localparam [0:0] DIFF = (i % 2) != 0;
        wire [TQ_LEV_BITS-1:0] first = lev_p9[FIRST*TQ_LEV_BITS+:TQ_LEV_BITS] ^ LEV_SIGN;
        wire [TQ_LEV_BITS-1:0] second = lev_p9[(FIRST+1)*TQ_LEV_BITS+:TQ_LEV_BITS] ^ LEV_SIGN;
        wire [PAIR_ROWS*IR_W-1:0] pair = {
          IR_PAIR_FLIPS | {{(IR_W - 1) {1'b0}}, DIFF},
          {{(IR_W - TQ_LEV_BITS) {1'b0}}, DIFF ? ~second : second},
          {{(IR_W - TQ_LEV_BITS) {1'b0}}, first}
        };
        wire [IR_W-1:0] pair_sum;
        wire [IR_W-1:0] pair_carry;
        wire [IR_W-1:0] chroma_ir;

        tq_csa_tree #(
            .ROWS  (PAIR_ROWS),
            .WIDTH (IR_W),
            .LEVELS(PAIR_LEVELS)
        ) u_pair_csa (
            .rows (pair),
            .sum  (pair_sum),
            .carry(pair_carry)
        );

        tq_add_prefix #(
            .WIDTH (IR_W),
            .LEVELS(IR_ADD_LEVELS)
        ) u_pair_add (
            .a  (pair_sum),
            .b  (pair_carry),
            .sum(chroma_ir)
        );

        always @(posedge clk) begin
          ir_p10[i*IR_W+:IR_W] <= chroma_p9 ? chroma_ir : luma_ir;
        end
      end else begin : g_luma
        always @(posedge clk) begin
          ir_p10[i*IR_W+:IR_W] <= luma_ir & {IR_W{!chroma_p9}};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 11: second inverse Hadamard pass
  // ---------------------------------------------------------------------------
  // The column pass adds four terms in carry-save form and then in one prefix
  // adder, with the sign bits flipped as in stage 5. The luma clip waits for
  // stage 12, which the schedule of the result store leaves room for.
  reg [N*IC_W-1:0] ic_p11;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_icol
      localparam integer COL = i % 4;
      localparam integer ROW = i / 4;
      localparam [3:0] NEG = (ROW == 0) ? 4'b0000 : (ROW == 1) ? 4'b1100 :
          (ROW == 2) ? 4'b0110 : 4'b1010;
      localparam [IC_W-1:0] ONES = (ROW == 0) ? 20'd0 : 20'd2;
      wire [ICOL_ROWS*IC_W-1:0] terms;
      wire [IC_W-1:0] col_sum;
      wire [IC_W-1:0] col_carry;
      wire [IC_W-1:0] luma_ic;

      for (j = 0; j < 4; j = j + 1) begin : g_term
        wire [IR_W-1:0] flipped = ir_p10[(COL+4*j)*IR_W+:IR_W] ^ IR_SIGN;

        assign terms[j*IC_W+:IC_W] = {{(IC_W - IR_W) {1'b0}}, NEG[j] ? ~flipped : flipped};
      end

      assign terms[4*IC_W+:IC_W] = ICOL_FLIPS | ONES;

      tq_csa_tree #(
          .ROWS  (ICOL_ROWS),
          .WIDTH (IC_W),
          .LEVELS(ICOL_LEVELS)
      ) u_csa (
          .rows (terms),
          .sum  (col_sum),
          .carry(col_carry)
      );

      tq_add_prefix #(
          .WIDTH (IC_W),
          .LEVELS(ICOL_ADD_LEVELS)
      ) u_add (
          .a  (col_sum),
          .b  (col_carry),
          .sum(luma_ic)
      );

      if (i < 4) begin : g_chroma
        localparam [0:0] DIFF = (i / 2) != 0;
        wire [IR_W-1:0] top = ir_p10[(i&1)*IR_W+:IR_W] ^ IR_SIGN;
        wire [IR_W-1:0] bottom = ir_p10[((i&1)+2)*IR_W+:IR_W] ^ IR_SIGN;
        wire [PAIR_ROWS*IC_W-1:0] pair = {
          IC_PAIR_FLIPS | {{(IC_W - 1) {1'b0}}, DIFF},
          {{(IC_W - IR_W) {1'b0}}, DIFF ? ~bottom : bottom},
          {{(IC_W - IR_W) {1'b0}}, top}
        };
        wire [IC_W-1:0] pair_sum;
        wire [IC_W-1:0] pair_carry;
        wire [IC_W-1:0] chroma_ic;

        tq_csa_tree #(
            .ROWS  (PAIR_ROWS),
            .WIDTH (IC_W),
            .LEVELS(PAIR_LEVELS)
        ) u_pair_csa (
            .rows (pair),
            .sum  (pair_sum),
            .carry(pair_carry)
        );

        tq_add_prefix #(
            .WIDTH (IC_W),
            .LEVELS(ICOL_ADD_LEVELS)
        ) u_pair_add (
            .a  (pair_sum),
            .b  (pair_carry),
            .sum(chroma_ic)
        );

        always @(posedge clk) begin
          ic_p11[i*IC_W+:IC_W] <= chroma_p10 ? chroma_ic : luma_ic;
        end
      end else begin : g_luma
        always @(posedge clk) begin
          ic_p11[i*IC_W+:IC_W] <= luma_ic;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 12: luma clip
  // ---------------------------------------------------------------------------
  reg [N*G_W-1:0] g_p12;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_gclip
      wire signed [IC_W-1:0] luma_g = $signed(ic_p11[i*IC_W+:IC_W]);
      wire signed [G_W-1:0] luma_clip = $signed(
          (luma_g > G_MAX) ? G_MAX[G_W-1:0] : (luma_g < G_MIN) ? G_MIN[G_W-1:0] : luma_g[G_W-1:0]
      );
      wire [G_W-1:0] g;

      // chroma |g| <= 65280 fits G_W
      if (i < 4) begin : g_chroma
        assign g = chroma_p11 ? ic_p11[i*IC_W+:G_W] : $unsigned(luma_clip);
      end else begin : g_luma
        assign g = $unsigned(luma_clip);
      end

      always @(posedge clk) begin
        g_p12[i*G_W+:G_W] <= g;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 13: dequantizer multiply to carry-save form
  // ---------------------------------------------------------------------------
  // Luma is ((P x 2^(q/6 - 5)) + (q/6 < 6)) >> 1 and chroma is
  // (P x 2^(qc/6 - 4)) >> 1. With the exponent e = q/6 for luma and qc/6 + 1
  // for chroma, both are P' x 2^(e - 6), where P' adds the luma rounding
  // constant 2^(5 - q/6) to the product. P' leaves this stage as a sum and a
  // carry word, and its carry chain is the stage-14 adder. The rows follow
  // the bits of g, so that LS, common to all lanes, drives no row select.
  reg [N*P_W-1:0] dsum_p13;
  reg [N*P_W-1:0] dcarry_p13;
  reg [DRND_W-1:0] drnd;
  wire [P_W-1:0] wide_ls = {{(P_W - TQ_LS_BITS) {1'b0}}, ls0_p12};

  always @(*) begin
    case (qdiv_p12)
      4'd0:    drnd = 6'd32;
      4'd1:    drnd = 6'd16;
      4'd2:    drnd = 6'd8;
      4'd3:    drnd = 6'd4;
      4'd4:    drnd = 6'd2;
      4'd5:    drnd = 6'd1;
      default: drnd = 6'd0;
    endcase
    if (chroma_p12) begin
      drnd = 6'd0;
    end
  end

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dmul
      localparam integer ROWS = G_W + 1;
      localparam integer WIDTH = P_W;
      wire [G_W-1:0] g = g_p12[i*G_W+:G_W];
      wire [ROWS*WIDTH-1:0] tree;
      wire [WIDTH-1:0] csa_sum;
      wire [WIDTH-1:0] csa_carry;

      // partial products, the +1 of the negated row in the free bit 0 of row 1
      assign tree[0+:WIDTH] = g[0] ? wide_ls : {WIDTH{1'b0}};
      assign tree[WIDTH+:WIDTH] = (g[1] ? (wide_ls << 1) : {WIDTH{1'b0}}) |
                                  {{(WIDTH - 1) {1'b0}}, g[G_W-1]};

      for (j = 2; j < G_W - 1; j = j + 1) begin : g_partial
        assign tree[j*WIDTH+:WIDTH] = g[j] ? (wide_ls << j) : {WIDTH{1'b0}};
      end

      assign tree[(G_W-1)*WIDTH+:WIDTH] = g[G_W-1] ? ~(wide_ls << (G_W - 1)) : {WIDTH{1'b0}};
      assign tree[G_W*WIDTH+:WIDTH] = {{(WIDTH - DRND_W) {1'b0}}, drnd};

      // carry-save tree
      tq_csa_tree #(
          .ROWS  (ROWS),
          .WIDTH (WIDTH),
          .LEVELS(CSA_LEVELS)
      ) u_csa (
          .rows (tree),
          .sum  (csa_sum),
          .carry(csa_carry)
      );

      always @(posedge clk) begin
        dsum_p13[i*P_W+:P_W]   <= csa_sum;
        dcarry_p13[i*P_W+:P_W] <= csa_carry;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 14: product sum, low bits
  // ---------------------------------------------------------------------------
  // The sum of the low LOW_W bits and its carry are registered with the high
  // bits of the carry-save pair, which stage 15 adds.
  reg [N*LOW_W-1:0] prod_low_p14;
  reg [N-1:0] prod_carry_p14;
  reg [N*HIGH_W-1:0] high_sum_p14;
  reg [N*HIGH_W-1:0] high_carry_p14;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dsum
      wire [LOW_W:0] add_a = {1'b0, dsum_p13[i*P_W+:LOW_W]};
      wire [LOW_W:0] add_b = {1'b0, dcarry_p13[i*P_W+:LOW_W]};
      wire [LOW_W:0] add_sum;

      tq_add_prefix #(
          .WIDTH (LOW_W + 1),
          .LEVELS(LOW_ADD_LEVELS)
      ) u_add (
          .a  (add_a),
          .b  (add_b),
          .sum(add_sum)
      );

      always @(posedge clk) begin
        prod_low_p14[i*LOW_W+:LOW_W]     <= add_sum[LOW_W-1:0];
        prod_carry_p14[i]                <= add_sum[LOW_W];
        high_sum_p14[i*HIGH_W+:HIGH_W]   <= dsum_p13[i*P_W+LOW_W+:HIGH_W];
        high_carry_p14[i*HIGH_W+:HIGH_W] <= dcarry_p13[i*P_W+LOW_W+:HIGH_W];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 15: product sum, high bits
  // ---------------------------------------------------------------------------
  reg [N*P_W-1:0] prod_p15;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dhigh
      wire [PAIR_ROWS*HIGH_W-1:0] high_rows = {
        {{(HIGH_W - 1) {1'b0}}, prod_carry_p14[i]},
        high_carry_p14[i*HIGH_W+:HIGH_W],
        high_sum_p14[i*HIGH_W+:HIGH_W]
      };
      wire [HIGH_W-1:0] high_row_sum;
      wire [HIGH_W-1:0] high_row_carry;
      wire [HIGH_W-1:0] high;

      tq_csa_tree #(
          .ROWS  (PAIR_ROWS),
          .WIDTH (HIGH_W),
          .LEVELS(PAIR_LEVELS)
      ) u_csa (
          .rows (high_rows),
          .sum  (high_row_sum),
          .carry(high_row_carry)
      );

      tq_add_prefix #(
          .WIDTH (HIGH_W),
          .LEVELS(HIGH_ADD_LEVELS)
      ) u_add (
          .a  (high_row_sum),
          .b  (high_row_carry),
          .sum(high)
      );

      always @(posedge clk) begin
        prod_p15[i*P_W+:P_W] <= {high, prod_low_p14[i*LOW_W+:LOW_W]};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DC scaling and clip into the result store
  // ---------------------------------------------------------------------------
  // This runs in the cycle after stage 15. The store holds the result in
  // flops for a cycle before the write, and pass 2 reads the store no earlier
  // than two cycles after it. Only 16 bits of P' are shifted, and a P' that
  // does not fit is caught from its leading bits.
  //
  // The exponent is decoded into one flag per shift a cycle early, so that
  // the range check and the shift are one AND-OR of flops each.
  wire [3:0] dexp_p14 = qdiv_p14 + {3'd0, chroma_p14};
  reg [DEXP_CASES-1:0] dexp_p15;
  wire [N*TQ_LEV_BITS-1:0] dcval;

  always @(posedge clk) begin
    dexp_p15 <= (dexp_p14 >= DEXP_LAST) ? {1'b1, {(DEXP_CASES - 1) {1'b0}}} :
                ({{(DEXP_CASES - 1) {1'b0}}, 1'b1} << dexp_p14);
  end

  generate
    for (i = 0; i < N; i = i + 1) begin : g_dscale
      wire [P_W-1:0] prod = prod_p15[i*P_W+:P_W];
      wire [TOP_W-1:0] top = prod[P_W-1:P_W-TOP_W];
      // P'[21:0] with three zeros below, for the shifts up to exponent 9
      wire [LOW_W+2:0] low = {prod[LOW_W-1:0], 3'b000};
      wire [DEXP_CASES-1:0] fit_case;
      wire [DEXP_CASES*TQ_LEV_BITS-1:0] shifted;

      for (j = 0; j < DEXP_CASES; j = j + 1) begin : g_case
        assign fit_case[j] = (~|top[TOP_W-1:DEXP_CASES-1-j]) | (&top[TOP_W-1:DEXP_CASES-1-j]);
        assign shifted[j*TQ_LEV_BITS+:TQ_LEV_BITS] = low[DEXP_CASES-1-j+:TQ_LEV_BITS] &
                                                     {TQ_LEV_BITS{dexp_p15[j]}};
      end

      wire fits = |(fit_case & dexp_p15);
      reg [TQ_LEV_BITS-1:0] scaled;
      integer k;

      always @(*) begin
        scaled = {TQ_LEV_BITS{1'b0}};
        for (k = 0; k < DEXP_CASES; k = k + 1) begin
          scaled = scaled | shifted[k*TQ_LEV_BITS+:TQ_LEV_BITS];
        end
      end

      assign dcval[i*TQ_LEV_BITS+:TQ_LEV_BITS] = fits ? scaled : prod[P_W-1] ? DC_MIN : DC_MAX;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  reg [N*TQ_LEV_BITS-1:0] lev_p10;
  reg [N*TQ_LEV_BITS-1:0] lev_p11;
  reg [N*TQ_LEV_BITS-1:0] lev_p12;

  always @(posedge clk) begin
    lev_p10 <= lev_p9;
    lev_p11 <= lev_p10;
    lev_p12 <= chroma_p11 ? {{(12 * TQ_LEV_BITS) {1'b0}}, lev_p11[0+:4*TQ_LEV_BITS]} : lev_p11;
  end

  assign dc_wr_en     = valid_p15;
  assign dc_wr_chroma = ctl_p15[C_CHROMA];
  assign dc_wr_slot   = ctl_p15[C_SLOT];
  assign dc_wr_comp   = ctl_p15[C_COMP];
  assign dc_wr_data   = dcval;
  assign dc_valid     = valid_p12;
  assign dc_slot      = ctl_p12[C_SLOT];
  assign dc_comp      = ctl_p12[C_COMP];
  assign dc_tag       = ctl_p12[C_TAG+:16];
  assign dc_lev       = lev_p12;

endmodule
