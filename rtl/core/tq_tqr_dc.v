// =============================================================================
// tq_tqr_dc.v : luma and chroma DC transform and quantizer
// =============================================================================

module tq_tqr_dc (
    clk,
    rst_n,
    go,
    go_chroma,
    go_slot,
    go_comp,
    go_tag,
    go_qdiv,
    go_round,
    go_mf0,
    go_ls0,
    go_lanes,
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
  localparam integer IN_W = 13;  // collected W[0]
  localparam integer HR_W = 15;  // after the first Hadamard pass
  localparam integer HC_W = 17;  // after the second, before >>> 1
  localparam integer T_W = 16;  // |t| <= 32640
  localparam integer MAG_W = 15;  // |t| and |Z| <= 32640
  localparam integer CSA_LEVELS = 6;  // 17 rows to 2
  localparam integer QSUM_W = 32;  // product, MF and rounding term
  localparam integer QWIN_W = QSUM_W + 8;  // room for the widest shift
  localparam integer ROUND_W = 24;  // 2R << 15
  localparam integer HROW_ROWS = 5;  // four terms and the +1s of the negated ones
  localparam integer HROW_LEVELS = 3;  // 5 rows to 2
  localparam integer HR_ADD_LEVELS = 4;  // covers 15 bits
  localparam integer HCOL_ROWS = 5;
  localparam integer HCOL_LEVELS = 3;
  localparam integer HC_ADD_LEVELS = 5;  // covers 17 bits
  localparam integer T_ADD_LEVELS = 4;  // covers 16 bits
  localparam integer PAIR_ROWS = 3;  // two terms and a +1
  localparam integer PAIR_LEVELS = 1;
  localparam integer TAG_W = 16;
  localparam integer QDIV_W = 4;
  localparam [3:0] QSHIFT_MIN = 4'd7;

  // Flipping the sign bit of a word w of n bits gives w + 2^(n-1), so a sum
  // of flipped words takes 2^(n-1) off for each term, modulo the sum width.
  localparam [IN_W-1:0] IN_SIGN = 13'h1000;
  localparam [HR_W-1:0] HR_SIGN = 15'h4000;
  localparam [HR_W-1:0] HROW_FLIPS = 15'h4000;  // -4 x 2^12
  localparam [HR_W-1:0] HR_PAIR_FLIPS = 15'h6000;  // -2 x 2^12
  localparam [HC_W-1:0] HCOL_FLIPS = 17'h10000;  // -4 x 2^14
  localparam [T_W-1:0] T_PAIR_FLIPS = 16'h8000;  // -2 x 2^14

  // control bundle fields
  localparam integer C_QDIV = 0;  // [3:0]
  localparam integer C_CHROMA = 4;
  localparam integer C_COMP = 5;
  localparam integer C_SLOT = 6;
  localparam integer C_TAG = 7;  // [22:7]
  localparam integer C_W = 23;

  input wire clk;
  input wire rst_n;
  input wire go;
  input wire go_chroma;
  input wire go_slot;
  input wire go_comp;
  input wire [TAG_W-1:0] go_tag;
  input wire [QDIV_W-1:0] go_qdiv;
  input wire [7:0] go_round;
  input wire [TQ_MF_BITS-1:0] go_mf0;
  input wire [TQ_LS_BITS-1:0] go_ls0;
  input wire [N*IN_W-1:0] go_lanes;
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
  reg valid_p4;
  reg valid_p5;
  reg valid_p6;
  reg valid_p7;
  reg valid_p8;
  reg valid_p9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      valid_p6 <= 1'b0;
      valid_p7 <= 1'b0;
      valid_p8 <= 1'b0;
      valid_p9 <= 1'b0;
    end else begin
      valid_p4 <= go;
      valid_p5 <= valid_p4;
      valid_p6 <= valid_p5;
      valid_p7 <= valid_p6;
      valid_p8 <= valid_p7;
      valid_p9 <= valid_p8;
    end
  end

  reg [C_W-1:0] ctl_p4;
  reg [C_W-1:0] ctl_p5;
  reg [C_W-1:0] ctl_p6;
  reg [C_W-1:0] ctl_p7;
  reg [C_W-1:0] ctl_p8;
  reg [C_W-1:0] ctl_p9;
  reg [TQ_MF_BITS-1:0] mf0_p4;
  reg [TQ_MF_BITS-1:0] mf0_p5;
  reg [TQ_MF_BITS-1:0] mf0_p6;
  reg [TQ_LS_BITS-1:0] ls0_p4;
  reg [TQ_LS_BITS-1:0] ls0_p5;
  reg [TQ_LS_BITS-1:0] ls0_p6;
  reg [TQ_LS_BITS-1:0] ls0_p7;
  reg [TQ_LS_BITS-1:0] ls0_p8;
  reg [TQ_LS_BITS-1:0] ls0_p9;
  reg [7:0] round_p4;
  reg [7:0] round_p5;
  reg [ROUND_W-1:0] round_term_p6;

  wire chroma_p4 = ctl_p4[C_CHROMA];
  wire chroma_p5 = ctl_p5[C_CHROMA];
  wire [3:0] qdiv_p5 = ctl_p5[C_QDIV+:4];
  wire [3:0] qdiv_p7 = ctl_p7[C_QDIV+:4];

  always @(posedge clk) begin
    ctl_p4 <= {go_tag, go_slot, go_comp, go_chroma, go_qdiv};
    ctl_p5 <= ctl_p4;
    ctl_p6 <= ctl_p5;
    ctl_p7 <= ctl_p6;
    ctl_p8 <= ctl_p7;
    ctl_p9 <= ctl_p8;
    mf0_p4 <= go_mf0;
    mf0_p5 <= mf0_p4;
    mf0_p6 <= mf0_p5;
    ls0_p4 <= go_ls0;
    ls0_p5 <= ls0_p4;
    ls0_p6 <= ls0_p5;
    ls0_p7 <= ls0_p6;
    ls0_p8 <= ls0_p7;
    ls0_p9 <= ls0_p8;
    round_p4 <= go_round;
    round_p5 <= round_p4;
    round_term_p6 <= {{(ROUND_W - 9) {1'b0}}, round_p5, 1'b0} << (QSHIFT_MIN + qdiv_p5);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: collected lanes
  // ---------------------------------------------------------------------------
  // The lanes are registered before the first pass, because the completing
  // block's own W[0] reaches them late through the collector bypass. The
  // levels keep TQR_DC_LAT with one delay stage fewer, and the result store
  // is written a cycle later, which its schedule allows.
  reg [N*IN_W-1:0] lanes_p4;
  reg [4*IN_W-1:0] cb_lanes_p4;

  always @(posedge clk) begin
    lanes_p4    <= go_lanes;
    cb_lanes_p4 <= go_comp ? go_lanes[4*IN_W+:4*IN_W] : go_lanes[0+:4*IN_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first Hadamard pass
  // ---------------------------------------------------------------------------
  // Each output adds four terms in carry-save form and then in one prefix
  // adder. The sign bit of each term is flipped, and the flips are made up
  // by a constant. Chroma uses lanes 0 to 3 for the 2x2 array of the
  // component. Lanes 4 to 15 are left as the luma pass makes them, because no
  // chroma result reads them.
  reg [N*HR_W-1:0] hr_p5;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_hrow
      localparam integer LINE = i / 4;
      localparam integer OUT = i % 4;
      localparam [3:0] NEG = (OUT == 0) ? 4'b0000 : (OUT == 1) ? 4'b1100 :
          (OUT == 2) ? 4'b0110 : 4'b1010;
      localparam [HR_W-1:0] ONES = (OUT == 0) ? 15'd0 : 15'd2;
      wire [HROW_ROWS*HR_W-1:0] terms;
      wire [HR_W-1:0] row_sum;
      wire [HR_W-1:0] row_carry;
      wire [HR_W-1:0] luma_hr;

      for (j = 0; j < 4; j = j + 1) begin : g_term
        wire [IN_W-1:0] flipped = lanes_p4[(4*LINE+j)*IN_W+:IN_W] ^ IN_SIGN;

        assign terms[j*HR_W+:HR_W] = {{(HR_W - IN_W) {1'b0}}, NEG[j] ? ~flipped : flipped};
      end

      assign terms[4*HR_W+:HR_W] = HROW_FLIPS | ONES;

      tq_csa_tree #(
          .ROWS  (HROW_ROWS),
          .WIDTH (HR_W),
          .LEVELS(HROW_LEVELS)
      ) u_csa (
          .rows (terms),
          .sum  (row_sum),
          .carry(row_carry)
      );

      tq_add_prefix #(
          .WIDTH (HR_W),
          .LEVELS(HR_ADD_LEVELS)
      ) u_add (
          .a  (row_sum),
          .b  (row_carry),
          .sum(luma_hr)
      );

      if (i < 4) begin : g_chroma
        localparam integer FIRST = 2 * (i / 2);
        localparam [0:0] DIFF = (i % 2) != 0;
        wire [IN_W-1:0] first = cb_lanes_p4[FIRST*IN_W+:IN_W] ^ IN_SIGN;
        wire [IN_W-1:0] second = cb_lanes_p4[(FIRST+1)*IN_W+:IN_W] ^ IN_SIGN;
        wire [PAIR_ROWS*HR_W-1:0] pair = {
          HR_PAIR_FLIPS | {{(HR_W - 1) {1'b0}}, DIFF},
          {{(HR_W - IN_W) {1'b0}}, DIFF ? ~second : second},
          {{(HR_W - IN_W) {1'b0}}, first}
        };
        wire [HR_W-1:0] pair_sum;
        wire [HR_W-1:0] pair_carry;
        wire [HR_W-1:0] chroma_hr;

        tq_csa_tree #(
            .ROWS  (PAIR_ROWS),
            .WIDTH (HR_W),
            .LEVELS(PAIR_LEVELS)
        ) u_pair_csa (
            .rows (pair),
            .sum  (pair_sum),
            .carry(pair_carry)
        );

        tq_add_prefix #(
            .WIDTH (HR_W),
            .LEVELS(HR_ADD_LEVELS)
        ) u_pair_add (
            .a  (pair_sum),
            .b  (pair_carry),
            .sum(chroma_hr)
        );

        always @(posedge clk) begin
          hr_p5[i*HR_W+:HR_W] <= chroma_p4 ? chroma_hr : luma_hr;
        end
      end else begin : g_luma
        always @(posedge clk) begin
          hr_p5[i*HR_W+:HR_W] <= luma_hr;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 6: second Hadamard pass, luma >>> 1
  // ---------------------------------------------------------------------------
  reg [N*T_W-1:0] t_p6;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_tmag
      localparam integer COL = i % 4;
      localparam integer ROW = i / 4;
      localparam [3:0] NEG = (ROW == 0) ? 4'b0000 : (ROW == 1) ? 4'b1100 :
          (ROW == 2) ? 4'b0110 : 4'b1010;
      localparam [HC_W-1:0] ONES = (ROW == 0) ? 17'd0 : 17'd2;
      wire [HCOL_ROWS*HC_W-1:0] terms;
      wire [HC_W-1:0] col_sum;
      wire [HC_W-1:0] col_carry;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HC_W-1:0] luma_t;  // bit 0 falls to >>> 1
      /* verilator lint_on UNUSEDSIGNAL */
      wire [T_W-1:0] t;

      for (j = 0; j < 4; j = j + 1) begin : g_term
        wire [HR_W-1:0] flipped = hr_p5[(COL+4*j)*HR_W+:HR_W] ^ HR_SIGN;

        assign terms[j*HC_W+:HC_W] = {{(HC_W - HR_W) {1'b0}}, NEG[j] ? ~flipped : flipped};
      end

      assign terms[4*HC_W+:HC_W] = HCOL_FLIPS | ONES;

      tq_csa_tree #(
          .ROWS  (HCOL_ROWS),
          .WIDTH (HC_W),
          .LEVELS(HCOL_LEVELS)
      ) u_csa (
          .rows (terms),
          .sum  (col_sum),
          .carry(col_carry)
      );

      tq_add_prefix #(
          .WIDTH (HC_W),
          .LEVELS(HC_ADD_LEVELS)
      ) u_add (
          .a  (col_sum),
          .b  (col_carry),
          .sum(luma_t)
      );

      if (i < 4) begin : g_chroma
        localparam [0:0] DIFF = (i / 2) != 0;
        wire [HR_W-1:0] top = hr_p5[(i&1)*HR_W+:HR_W] ^ HR_SIGN;
        wire [HR_W-1:0] bottom = hr_p5[((i&1)+2)*HR_W+:HR_W] ^ HR_SIGN;
        wire [PAIR_ROWS*T_W-1:0] pair = {
          T_PAIR_FLIPS | {{(T_W - 1) {1'b0}}, DIFF},
          {{(T_W - HR_W) {1'b0}}, DIFF ? ~bottom : bottom},
          {{(T_W - HR_W) {1'b0}}, top}
        };
        wire [T_W-1:0] pair_sum;
        wire [T_W-1:0] pair_carry;
        wire [T_W-1:0] chroma_t;

        tq_csa_tree #(
            .ROWS  (PAIR_ROWS),
            .WIDTH (T_W),
            .LEVELS(PAIR_LEVELS)
        ) u_pair_csa (
            .rows (pair),
            .sum  (pair_sum),
            .carry(pair_carry)
        );

        tq_add_prefix #(
            .WIDTH (T_W),
            .LEVELS(T_ADD_LEVELS)
        ) u_pair_add (
            .a  (pair_sum),
            .b  (pair_carry),
            .sum(chroma_t)
        );

        assign t = chroma_p5 ? chroma_t : luma_t[HC_W-1:1];
      end else begin : g_luma
        assign t = luma_t[HC_W-1:1];
      end

      always @(posedge clk) begin
        t_p6[i*T_W+:T_W] <= t;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 7: ones' complement, quantizer multiply to carry-save form
  // ---------------------------------------------------------------------------
  // A negative t gives |t| - 1 to the multiplier, and the missing MF joins
  // the partial products with the rounding term 2f. The product leaves this
  // stage as a sum and a carry word, and its carry chain is the stage-8 adder.
  reg [N*QSUM_W-1:0] qsum_p7;
  reg [N*QSUM_W-1:0] qcarry_p7;
  reg [N-1:0] tneg_p7;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qmul
      localparam integer ROWS = MAG_W + 2;
      localparam integer WIDTH = QSUM_W;
      wire [T_W-1:0] t = t_p6[i*T_W+:T_W];
      wire tneg = t[T_W-1];
      wire [MAG_W-1:0] tmag = t[MAG_W-1:0] ^ {MAG_W{tneg}};
      wire [WIDTH-1:0] wide_mf = {{(WIDTH - TQ_MF_BITS) {1'b0}}, mf0_p6};
      wire [ROWS*WIDTH-1:0] tree;
      wire [WIDTH-1:0] csa_sum;
      wire [WIDTH-1:0] csa_carry;

      // partial products
      for (j = 0; j < MAG_W; j = j + 1) begin : g_partial
        assign tree[j*WIDTH+:WIDTH] = tmag[j] ? (wide_mf << j) : {WIDTH{1'b0}};
      end

      assign tree[MAG_W*WIDTH+:WIDTH] = tneg ? wide_mf : {WIDTH{1'b0}};
      assign tree[(MAG_W+1)*WIDTH+:WIDTH] = {{(WIDTH - ROUND_W) {1'b0}}, round_term_p6};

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
        qsum_p7[i*QSUM_W+:QSUM_W]   <= csa_sum;
        qcarry_p7[i*QSUM_W+:QSUM_W] <= csa_carry;
        tneg_p7[i]                  <= tneg;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 8: (|t| x MF + 2f) >> (qbits + 1)
  // ---------------------------------------------------------------------------
  reg [N*MAG_W-1:0] mag_p8;
  reg [      N-1:0] tneg_p8;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qrnd
      localparam integer ADD_W = QSUM_W;
      localparam integer ADD_LEVELS = 5;
      wire [ADD_W-1:0] add_a = qsum_p7[i*QSUM_W+:QSUM_W];
      wire [ADD_W-1:0] add_b = qcarry_p7[i*QSUM_W+:QSUM_W];

      wire [ADD_W-1:0] add_sum;

      tq_add_prefix #(
          .WIDTH (ADD_W),
          .LEVELS(ADD_LEVELS)
      ) u_add (
          .a  (add_a),
          .b  (add_b),
          .sum(add_sum)
      );

      wire [QSUM_W-1:0] total = add_sum;
      // |Z| <= 32640, so the bits above the window are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QWIN_W-1:0] window = {{(QWIN_W - QSUM_W) {1'b0}}, total};
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [ MAG_W-1:0] mag;

      always @(*) begin
        case (qdiv_p7)
          4'd0:    mag = window[16+:MAG_W];
          4'd1:    mag = window[17+:MAG_W];
          4'd2:    mag = window[18+:MAG_W];
          4'd3:    mag = window[19+:MAG_W];
          4'd4:    mag = window[20+:MAG_W];
          4'd5:    mag = window[21+:MAG_W];
          4'd6:    mag = window[22+:MAG_W];
          4'd7:    mag = window[23+:MAG_W];
          default: mag = window[24+:MAG_W];
        endcase
      end

      always @(posedge clk) begin
        mag_p8[i*MAG_W+:MAG_W] <= mag;
        tneg_p8[i]             <= tneg_p7[i];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 9: signed DC levels
  // ---------------------------------------------------------------------------
  reg [N*TQ_LEV_BITS-1:0] lev_p9;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_lev
      wire [TQ_LEV_BITS-1:0] mag = {1'b0, mag_p8[i*MAG_W+:MAG_W]};

      always @(posedge clk) begin
        lev_p9[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= tneg_p8[i] ? (~mag + 1'b1) : mag;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Inverse transform, dequantizer and scaling
  // ---------------------------------------------------------------------------
  tq_tqr_dc_inv u_inverse (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_p9    (valid_p9),
      .chroma_p9   (ctl_p9[C_CHROMA]),
      .slot_p9     (ctl_p9[C_SLOT]),
      .comp_p9     (ctl_p9[C_COMP]),
      .tag_p9      (ctl_p9[C_TAG+:TAG_W]),
      .qdiv_p9     (ctl_p9[C_QDIV+:QDIV_W]),
      .ls0_p9      (ls0_p9),
      .lev_p9      (lev_p9),
      .dc_wr_en    (dc_wr_en),
      .dc_wr_chroma(dc_wr_chroma),
      .dc_wr_slot  (dc_wr_slot),
      .dc_wr_comp  (dc_wr_comp),
      .dc_wr_data  (dc_wr_data),
      .dc_valid    (dc_valid),
      .dc_slot     (dc_slot),
      .dc_comp     (dc_comp),
      .dc_tag      (dc_tag),
      .dc_lev      (dc_lev)
  );

endmodule
