// =============================================================================
// tq_cost_satd.v : 16x16 SATD of the I16 modes
// =============================================================================

module tq_cost_satd (
    input wire clk,
    input wire rst_n,

    // Blocks
    input wire         satd_clear,
    input wire         satd_in_valid,
    input wire [  1:0] satd_in_mode,
    input wire [  3:0] satd_in_blk,
    input wire         satd_in_mode_last,
    input wire         satd_in_last,
    input wire [127:0] satd_in_pred,
    input wire [127:0] satd_in_src,

    // Result
    output wire        satd_done,
    output wire [ 1:0] satd_mode,
    output wire [79:0] satd_value
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer MODES = 4;
  localparam integer MODE_W = 2;
  localparam integer BLK_IDX_W = 4;
  localparam integer PIXELS = 16;
  localparam integer RES_W = TQ_PIX_BITS + 1;  // residual, 9 bits signed
  localparam integer ROW1_W = RES_W + 1;  // first butterfly of the rows
  localparam integer ROW2_W = RES_W + 2;
  localparam integer COL1_W = RES_W + 3;
  localparam integer COL2_W = RES_W + 4;  // T, 13 bits signed
  localparam integer MAG_W = COL2_W - 1;  // |T| <= 4080
  localparam integer DC_W = COL2_W - 2;  // T[0][0] >>> 2
  localparam integer AC8_W = MAG_W + 1;  // pair sums of the 16 magnitudes
  localparam integer AC4_W = MAG_W + 2;
  localparam integer AC2_W = MAG_W + 3;
  localparam integer AC_W = MAG_W + 4;  // one block, <= 61200
  localparam integer U_ROW1_W = DC_W + 1;
  localparam integer U_ROW2_W = DC_W + 2;
  localparam integer U_COL2_W = DC_W + 4;  // U, 15 bits signed
  localparam integer U_MAG_W = U_COL2_W - 1;  // |U| <= 16320
  localparam integer U8_W = U_MAG_W + 1;
  localparam integer U4_W = U_MAG_W + 2;
  localparam integer U2_W = U_MAG_W + 3;
  localparam integer SATD_W = 20;
  localparam integer SUM_LEVELS = 5;

  integer i;
  integer j;

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  reg valid_p1;
  reg [MODE_W-1:0] mode_p1;
  reg [BLK_IDX_W-1:0] blk_p1;
  reg mode_last_p1;
  reg last_p1;
  reg [TQ_BLK_W-1:0] pred_p1;
  reg [TQ_BLK_W-1:0] src_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= satd_in_valid;
    end
  end

  always @(posedge clk) begin
    if (satd_in_valid) begin
      mode_p1      <= satd_in_mode;
      blk_p1       <= satd_in_blk;
      mode_last_p1 <= satd_in_mode_last | satd_in_last;
      last_p1      <= satd_in_last;
      pred_p1      <= satd_in_pred;
      src_p1       <= satd_in_src;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: residual and first butterfly of each row
  // ---------------------------------------------------------------------------
  // Each stage holds at most two adds of 16 bits or less, which is about the
  // delay of one 32-bit add.
  reg signed [RES_W-1:0] residual[0:PIXELS-1];
  reg signed [ROW1_W-1:0] row1[0:PIXELS-1];
  reg signed [ROW1_W-1:0] row1_p2[0:PIXELS-1];
  reg valid_p2;
  reg [MODE_W-1:0] mode_p2;
  reg [BLK_IDX_W-1:0] blk_p2;
  reg mode_last_p2;
  reg last_p2;

  always @(*) begin
    for (i = 0; i < PIXELS; i = i + 1) begin
      residual[i] = $signed({1'b0, src_p1[TQ_PIX_BITS*i+:TQ_PIX_BITS]}) -
          $signed({1'b0, pred_p1[TQ_PIX_BITS*i+:TQ_PIX_BITS]});
    end
    // per row {r0 + r1, r0 - r1, r2 + r3, r2 - r3}
    for (i = 0; i < 4; i = i + 1) begin
      row1[4*i]   = residual[4*i] + residual[4*i+1];
      row1[4*i+1] = residual[4*i] - residual[4*i+1];
      row1[4*i+2] = residual[4*i+2] + residual[4*i+3];
      row1[4*i+3] = residual[4*i+2] - residual[4*i+3];
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        row1_p2[i] <= row1[i];
      end
      mode_p2      <= mode_p1;
      blk_p2       <= blk_p1;
      mode_last_p2 <= mode_last_p1;
      last_p2      <= last_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: second butterfly of the rows, first of the columns
  // ---------------------------------------------------------------------------
  reg signed [ROW2_W-1:0] row2[0:PIXELS-1];
  reg signed [COL1_W-1:0] col1[0:PIXELS-1];
  reg signed [COL1_W-1:0] col1_p3[0:PIXELS-1];
  reg valid_p3;
  reg [MODE_W-1:0] mode_p3;
  reg [BLK_IDX_W-1:0] blk_p3;
  reg mode_last_p3;
  reg last_p3;

  always @(*) begin
    // rows of H r, in the order of the rows of H
    for (i = 0; i < 4; i = i + 1) begin
      row2[4*i]   = row1_p2[4*i] + row1_p2[4*i+2];
      row2[4*i+1] = row1_p2[4*i] - row1_p2[4*i+2];
      row2[4*i+2] = row1_p2[4*i+1] - row1_p2[4*i+3];
      row2[4*i+3] = row1_p2[4*i+1] + row1_p2[4*i+3];
    end
    // per column {a0 + a1, a0 - a1, a2 + a3, a2 - a3}
    for (j = 0; j < 4; j = j + 1) begin
      col1[j]    = row2[j] + row2[4+j];
      col1[4+j]  = row2[j] - row2[4+j];
      col1[8+j]  = row2[8+j] + row2[12+j];
      col1[12+j] = row2[8+j] - row2[12+j];
    end
  end

  always @(posedge clk) begin
    if (valid_p2) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        col1_p3[i] <= col1[i];
      end
      mode_p3      <= mode_p2;
      blk_p3       <= blk_p2;
      mode_last_p3 <= mode_last_p2;
      last_p3      <= last_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: second butterfly of the columns
  // ---------------------------------------------------------------------------
  reg signed [COL2_W-1:0] coef[0:PIXELS-1];
  reg signed [COL2_W-1:0] coef_p4[0:PIXELS-1];
  reg valid_p4;
  reg [MODE_W-1:0] mode_p4;
  reg [BLK_IDX_W-1:0] blk_p4;
  reg mode_last_p4;
  reg last_p4;

  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      coef[j]    = col1_p3[j] + col1_p3[8+j];
      coef[4+j]  = col1_p3[j] - col1_p3[8+j];
      coef[8+j]  = col1_p3[4+j] - col1_p3[12+j];
      coef[12+j] = col1_p3[4+j] + col1_p3[12+j];
    end
  end

  always @(posedge clk) begin
    if (valid_p3) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        coef_p4[i] <= coef[i];
      end
      mode_p4      <= mode_p3;
      blk_p4       <= blk_p3;
      mode_last_p4 <= mode_last_p3;
      last_p4      <= last_p3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: AC magnitudes summed in pairs
  // ---------------------------------------------------------------------------
  reg [MAG_W-1:0] mag[0:PIXELS-1];
  reg [AC8_W-1:0] ac8[0:7];
  reg [AC8_W-1:0] ac8_p5[0:7];
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [COL2_W-1:0] coef_neg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg valid_p5;
  reg [MODE_W-1:0] mode_p5;

  always @(*) begin
    // |T| <= 4080 fits 12 bits, so the sign bit of the negation is dropped
    for (i = 0; i < PIXELS; i = i + 1) begin
      coef_neg = -coef_p4[i];
      mag[i]   = coef_p4[i][COL2_W-1] ? coef_neg[MAG_W-1:0] : coef_p4[i][MAG_W-1:0];
    end
    mag[0] = {MAG_W{1'b0}};
    for (i = 0; i < 8; i = i + 1) begin
      ac8[i] = {1'b0, mag[2*i]} + {1'b0, mag[2*i+1]};
    end
  end

  always @(posedge clk) begin
    if (valid_p4) begin
      for (i = 0; i < 8; i = i + 1) begin
        ac8_p5[i] <= ac8[i];
      end
      mode_p5 <= mode_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: rest of the AC adder tree
  // ---------------------------------------------------------------------------
  reg [AC4_W-1:0] ac4[0:3];
  reg [AC2_W-1:0] ac2[0:1];
  reg [AC2_W-1:0] ac2_p6[0:1];
  reg [AC_W-1:0] ac_p7;
  reg valid_p6;
  reg valid_p7;
  reg [MODE_W-1:0] mode_p6;
  reg [MODE_W-1:0] mode_p7;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      ac4[i] = {1'b0, ac8_p5[2*i]} + {1'b0, ac8_p5[2*i+1]};
    end
    for (i = 0; i < 2; i = i + 1) begin
      ac2[i] = {1'b0, ac4[2*i]} + {1'b0, ac4[2*i+1]};
    end
  end

  always @(posedge clk) begin
    if (valid_p5) begin
      ac2_p6[0] <= ac2[0];
      ac2_p6[1] <= ac2[1];
      mode_p6   <= mode_p5;
    end
    if (valid_p6) begin
      ac_p7   <= {1'b0, ac2_p6[0]} + {1'b0, ac2_p6[1]};
      mode_p7 <= mode_p6;
    end
  end

  // ---------------------------------------------------------------------------
  // DC array of the mode being received
  // ---------------------------------------------------------------------------
  // The mode's last DC goes straight into the copy for the second transform,
  // so the next mode can overwrite the array in the following cycle.
  reg signed [DC_W-1:0] dc_array_q[0:PIXELS-1];
  reg signed [DC_W-1:0] dc_p5[0:PIXELS-1];
  reg u_valid_p5;
  reg [MODE_W-1:0] u_mode_p5;
  reg u_last_p5;

  // the block DC scaled as the second transform takes it, which drops two
  // sign bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [COL2_W-1:0] dc_full = coef_p4[0] >>> 2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DC_W-1:0] dc_scaled = dc_full[DC_W-1:0];

  always @(posedge clk) begin
    if (valid_p4) begin
      dc_array_q[blk_p4] <= dc_scaled;
    end
    if (valid_p4 & mode_last_p4) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        dc_p5[i] <= (blk_p4 == i[BLK_IDX_W-1:0]) ? dc_scaled : dc_array_q[i];
      end
      u_mode_p5 <= mode_p4;
      u_last_p5 <= last_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: second transform over the DC array
  // ---------------------------------------------------------------------------
  reg signed [U_ROW1_W-1:0] u_row1[0:PIXELS-1];
  reg signed [U_ROW2_W-1:0] u_row2[0:PIXELS-1];
  reg signed [U_ROW2_W-1:0] u_row2_p6[0:PIXELS-1];
  wire [U_COL2_W-1:0] u_coef_sum[0:PIXELS-1];
  reg signed [U_COL2_W-1:0] u_coef[0:PIXELS-1];
  reg signed [U_COL2_W-1:0] u_coef_p7[0:PIXELS-1];
  reg u_valid_p6;
  reg u_valid_p7;
  reg [MODE_W-1:0] u_mode_p6;
  reg [MODE_W-1:0] u_mode_p7;
  reg u_last_p6;
  reg u_last_p7;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      u_row1[4*i]   = dc_p5[4*i] + dc_p5[4*i+1];
      u_row1[4*i+1] = dc_p5[4*i] - dc_p5[4*i+1];
      u_row1[4*i+2] = dc_p5[4*i+2] + dc_p5[4*i+3];
      u_row1[4*i+3] = dc_p5[4*i+2] - dc_p5[4*i+3];
      u_row2[4*i]   = u_row1[4*i] + u_row1[4*i+2];
      u_row2[4*i+1] = u_row1[4*i] - u_row1[4*i+2];
      u_row2[4*i+2] = u_row1[4*i+1] - u_row1[4*i+3];
      u_row2[4*i+3] = u_row1[4*i+1] + u_row1[4*i+3];
    end
    for (i = 0; i < PIXELS; i = i + 1) begin
      u_coef[i] = $signed(u_coef_sum[i]);
    end
  end

  // Columns: both butterflies of a column at once, each coefficient a
  // carry-save sum of the column's four terms. A negated term is
  // complemented, and its +1 goes into the free low bit of a carry row,
  // which saves the level that a constant row would take.
  localparam [3:0] U_NEG_1 = 4'b1100;  // term 1 negated, by output row
  localparam [3:0] U_NEG_2 = 4'b0110;
  localparam [3:0] U_NEG_3 = 4'b1010;
  localparam integer U_ADD_LEVELS = 4;
  localparam integer U_EXT_W = U_COL2_W - U_ROW2_W;
  genvar uc;
  genvar ur;

  generate
    for (uc = 0; uc < 4; uc = uc + 1) begin : g_u_col
      wire [U_COL2_W-1:0] term0 = {{U_EXT_W{u_row2_p6[uc][U_ROW2_W-1]}}, u_row2_p6[uc]};
      wire [U_COL2_W-1:0] term1 = {{U_EXT_W{u_row2_p6[4+uc][U_ROW2_W-1]}}, u_row2_p6[4+uc]};
      wire [U_COL2_W-1:0] term2 = {{U_EXT_W{u_row2_p6[8+uc][U_ROW2_W-1]}}, u_row2_p6[8+uc]};
      wire [U_COL2_W-1:0] term3 = {{U_EXT_W{u_row2_p6[12+uc][U_ROW2_W-1]}}, u_row2_p6[12+uc]};

      for (ur = 0; ur < 4; ur = ur + 1) begin : g_u_row
        // at most two terms of a row are negated
        localparam [1:0] ONES = {1'b0, U_NEG_1[ur]} + {1'b0, U_NEG_2[ur]} + {1'b0, U_NEG_3[ur]};
        localparam [U_COL2_W-1:0] ONE_FIRST = {{(U_COL2_W - 1) {1'b0}}, ONES != 2'd0};
        localparam [U_COL2_W-1:0] ONE_SECOND = {{(U_COL2_W - 1) {1'b0}}, ONES == 2'd2};
        wire [3*U_COL2_W-1:0] first_rows = {
          U_NEG_2[ur] ? ~term2 : term2, U_NEG_1[ur] ? ~term1 : term1, term0
        };
        wire [U_COL2_W-1:0] first_sum;
        wire [U_COL2_W-1:0] first_carry;
        wire [U_COL2_W-1:0] part_sum;
        wire [U_COL2_W-1:0] part_carry;

        tq_csa_tree #(
            .ROWS  (3),
            .WIDTH (U_COL2_W),
            .LEVELS(1)
        ) u_csa_first (
            .rows (first_rows),
            .sum  (first_sum),
            .carry(first_carry)
        );

        tq_csa_tree #(
            .ROWS  (3),
            .WIDTH (U_COL2_W),
            .LEVELS(1)
        ) u_csa_second (
            .rows ({U_NEG_3[ur] ? ~term3 : term3, first_carry | ONE_FIRST, first_sum}),
            .sum  (part_sum),
            .carry(part_carry)
        );

        tq_add_prefix #(
            .WIDTH (U_COL2_W),
            .LEVELS(U_ADD_LEVELS)
        ) u_add (
            .a  (part_sum),
            .b  (part_carry | ONE_SECOND),
            .sum(u_coef_sum[4*ur+uc])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (u_valid_p5) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        u_row2_p6[i] <= u_row2[i];
      end
      u_mode_p6 <= u_mode_p5;
      u_last_p6 <= u_last_p5;
    end
    if (u_valid_p6) begin
      for (i = 0; i < PIXELS; i = i + 1) begin
        u_coef_p7[i] <= u_coef[i];
      end
      u_mode_p7 <= u_mode_p6;
      u_last_p7 <= u_last_p6;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 8 and 9: DC magnitudes and their adder tree
  // ---------------------------------------------------------------------------
  // |U| from the low bits. A bit of the negation flips exactly when a lower bit
  // is set, which avoids the carry chain of -U on the way to the pair sums.
  function automatic [U_MAG_W-1:0] u_magnitude;
    input [U_COL2_W-1:0] value;
    reg [U_MAG_W-1:0] below;
    integer b;
    begin
      for (b = 0; b < U_MAG_W; b = b + 1) begin
        below = value[U_MAG_W-1:0] & ~({U_MAG_W{1'b1}} << b);
        u_magnitude[b] = value[b] ^ (value[U_COL2_W-1] & (|below));
      end
    end
  endfunction

  reg [U_MAG_W-1:0] u_mag[0:PIXELS-1];
  reg [U8_W-1:0] u8[0:7];
  reg [U8_W-1:0] u8_p8[0:7];
  reg [U4_W-1:0] u4[0:3];
  reg [U2_W-1:0] u2[0:1];
  reg [U2_W-1:0] u2_p9[0:1];
  reg u_valid_p8;
  reg u_valid_p9;
  reg [MODE_W-1:0] u_mode_p8;
  reg [MODE_W-1:0] u_mode_p9;
  reg u_last_p8;
  reg u_last_p9;

  always @(*) begin
    // |U| <= 16320 fits 14 bits
    for (i = 0; i < PIXELS; i = i + 1) begin
      u_mag[i] = u_magnitude(u_coef_p7[i]);
    end
    for (i = 0; i < 8; i = i + 1) begin
      u8[i] = {1'b0, u_mag[2*i]} + {1'b0, u_mag[2*i+1]};
    end
    for (i = 0; i < 4; i = i + 1) begin
      u4[i] = {1'b0, u8_p8[2*i]} + {1'b0, u8_p8[2*i+1]};
    end
    for (i = 0; i < 2; i = i + 1) begin
      u2[i] = {1'b0, u4[2*i]} + {1'b0, u4[2*i+1]};
    end
  end

  always @(posedge clk) begin
    if (u_valid_p7) begin
      for (i = 0; i < 8; i = i + 1) begin
        u8_p8[i] <= u8[i];
      end
      u_mode_p8 <= u_mode_p7;
      u_last_p8 <= u_last_p7;
    end
    if (u_valid_p8) begin
      u2_p9[0]  <= u2[0];
      u2_p9[1]  <= u2[1];
      u_mode_p9 <= u_mode_p8;
      u_last_p9 <= u_last_p8;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-mode AC sums
  // ---------------------------------------------------------------------------
  reg [SATD_W-1:0] ac_total_q[0:MODES-1];
  wire [SATD_W-1:0] ac_acc = ac_total_q[mode_p7];
  wire [SATD_W-1:0] ac_acc_next;

  tq_add_prefix #(
      .WIDTH (SATD_W),
      .LEVELS(SUM_LEVELS)
  ) u_ac_add (
      .a  (ac_acc),
      .b  ({{(SATD_W - AC_W) {1'b0}}, ac_p7}),
      .sum(ac_acc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MODES; i = i + 1) begin
        ac_total_q[i] <= {SATD_W{1'b0}};
      end
    end else if (satd_clear) begin
      for (i = 0; i < MODES; i = i + 1) begin
        ac_total_q[i] <= {SATD_W{1'b0}};
      end
    end else if (valid_p7) begin
      ac_total_q[mode_p7] <= ac_acc_next;
    end
  end

  // The mode's AC sum is taken at stage 9, to keep the mode select off the
  // total adder. Its last block is added at stage 7, a cycle before.
  reg [SATD_W-1:0] ac_total_p9;

  always @(posedge clk) begin
    if (u_valid_p8) begin
      ac_total_p9 <= ac_total_q[u_mode_p8];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: mode totals
  // ---------------------------------------------------------------------------
  // A 3:2 row folds the two DC partial sums into the AC sum, so one adder
  // finishes the total
  wire [SATD_W-1:0] total_a = ac_total_p9;
  wire [SATD_W-1:0] total_b = {{(SATD_W - U2_W) {1'b0}}, u2_p9[0]};
  wire [SATD_W-1:0] total_c = {{(SATD_W - U2_W) {1'b0}}, u2_p9[1]};
  wire [SATD_W-1:0] total_save = total_a ^ total_b ^ total_c;
  // the carry out of the top bit is dropped, because the total fits 20 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SATD_W-1:0] total_major = (total_a & total_b) | (total_a & total_c) | (total_b & total_c);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SATD_W-1:0] total_next;

  tq_add_prefix #(
      .WIDTH (SATD_W),
      .LEVELS(SUM_LEVELS)
  ) u_total_add (
      .a  (total_save),
      .b  ({total_major[SATD_W-2:0], 1'b0}),
      .sum(total_next)
  );

  reg [SATD_W-1:0] value_q[0:MODES-1];
  reg total_valid_p10;
  reg [MODE_W-1:0] total_mode_p10;
  reg total_last_p10;
  reg [SATD_W-1:0] total_p10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid_p10 <= 1'b0;
      total_mode_p10  <= {MODE_W{1'b0}};
      total_last_p10  <= 1'b0;
      total_p10       <= {SATD_W{1'b0}};
      for (i = 0; i < MODES; i = i + 1) begin
        value_q[i] <= {SATD_W{1'b0}};
      end
    end else begin
      total_valid_p10 <= u_valid_p9 & ~satd_clear;
      if (u_valid_p9) begin
        total_mode_p10 <= u_mode_p9;
        total_last_p10 <= u_last_p9;
        total_p10      <= total_next;
      end
      if (satd_clear) begin
        for (i = 0; i < MODES; i = i + 1) begin
          value_q[i] <= {SATD_W{1'b0}};
        end
      end else if (u_valid_p9) begin
        value_q[u_mode_p9] <= total_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: least SATD
  // ---------------------------------------------------------------------------
  reg best_valid_q;
  reg [MODE_W-1:0] best_mode_q;
  reg [SATD_W-1:0] best_value_q;
  reg done_q;

  // Modes may come in any order, so a tie compares the mode numbers too
  wire total_wins = ~best_valid_q | (total_p10 < best_value_q) |
      ((total_p10 == best_value_q) & (total_mode_p10 < best_mode_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_mode_q  <= {MODE_W{1'b0}};
      best_value_q <= {SATD_W{1'b0}};
      done_q       <= 1'b0;
    end else begin
      done_q <= total_valid_p10 & total_last_p10 & ~satd_clear;
      if (satd_clear) begin
        best_valid_q <= 1'b0;
        best_mode_q  <= {MODE_W{1'b0}};
        best_value_q <= {SATD_W{1'b0}};
      end else if (total_valid_p10 & total_wins) begin
        best_valid_q <= 1'b1;
        best_mode_q  <= total_mode_p10;
        best_value_q <= total_p10;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  // A clear drops every block already inside, while a block offered in the
  // cycle of the clear belongs to the new MB.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2   <= 1'b0;
      valid_p3   <= 1'b0;
      valid_p4   <= 1'b0;
      valid_p5   <= 1'b0;
      valid_p6   <= 1'b0;
      valid_p7   <= 1'b0;
      u_valid_p5 <= 1'b0;
      u_valid_p6 <= 1'b0;
      u_valid_p7 <= 1'b0;
      u_valid_p8 <= 1'b0;
      u_valid_p9 <= 1'b0;
    end else begin
      valid_p2   <= valid_p1 & ~satd_clear;
      valid_p3   <= valid_p2 & ~satd_clear;
      valid_p4   <= valid_p3 & ~satd_clear;
      valid_p5   <= valid_p4 & ~satd_clear;
      valid_p6   <= valid_p5 & ~satd_clear;
      valid_p7   <= valid_p6 & ~satd_clear;
      u_valid_p5 <= valid_p4 & mode_last_p4 & ~satd_clear;
      u_valid_p6 <= u_valid_p5 & ~satd_clear;
      u_valid_p7 <= u_valid_p6 & ~satd_clear;
      u_valid_p8 <= u_valid_p7 & ~satd_clear;
      u_valid_p9 <= u_valid_p8 & ~satd_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign satd_done  = done_q;
  assign satd_mode  = best_mode_q;
  assign satd_value = {value_q[3], value_q[2], value_q[1], value_q[0]};

endmodule
