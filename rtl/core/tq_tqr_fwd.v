// =============================================================================
// tq_tqr_fwd.v : residual, forward transform and quantizer
// =============================================================================

module tq_tqr_fwd (
    clk,
    src,
    pred,
    stored_pred,
    replay,
    mf,
    ls,
    round,
    qdiv_p3,
    zero_dc_p4,
    pred_p1,
    w0_p3,
    mf0_p3,
    ls0_p3,
    round_p3,
    lev_p5,
    ls_p5,
    ls3_p5,
    ls_neg_p5,
    pred_p5,
    src_p5
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer QDIV_W = 4;
  localparam integer RES_W = 9;  // src - pred
  localparam integer ROW_W = 12;  // |row| <= 1530
  localparam integer COL_W = 15;  // |W| <= 9180
  localparam integer MAG_W = COL_W - 1;
  localparam integer DC_W = 13;  // |W[0]| <= 4080
  localparam integer CSA_LEVELS = 6;  // 16 rows to 2
  localparam integer SUM_W = 32;  // |W| x MF + f - 2^qbits, signed
  localparam integer ROUND_W = 25;  // (R - 256) << 15, signed
  localparam integer WIN_W = SUM_W + 8;  // sign-extended for the widest shift
  localparam [3:0] QSHIFT_MIN = 4'd7;  // qbits - 8 at QP 0
  localparam integer LS3_W = TQ_LS_BITS + 2;  // 3 LS

  input wire clk;
  input wire [TQ_BLK_W-1:0] src;
  input wire [TQ_BLK_W-1:0] pred;
  input wire [TQ_BLK_W-1:0] stored_pred;
  input wire replay;
  input wire [TQ_BLKLEV_W-1:0] mf;
  input wire [TQ_BLKLEV_W-1:0] ls;
  input wire [7:0] round;
  input wire [QDIV_W-1:0] qdiv_p3;
  input wire zero_dc_p4;
  output wire [TQ_BLK_W-1:0] pred_p1;
  output wire [DC_W-1:0] w0_p3;
  output wire [TQ_MF_BITS-1:0] mf0_p3;
  output wire [TQ_LS_BITS-1:0] ls0_p3;
  output wire [7:0] round_p3;
  output wire [TQ_BLKLEV_W-1:0] lev_p5;
  output wire [TQ_BLKLEV_W-1:0] ls_p5;
  output wire [N*LS3_W-1:0] ls3_p5;
  output wire [TQ_BLKLEV_W-1:0] ls_neg_p5;
  output wire [TQ_BLK_W-1:0] pred_p5;
  output wire [TQ_BLK_W-1:0] src_p5;

  genvar i;
  genvar j;

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  reg [TQ_BLK_W-1:0] src_p1;
  reg [TQ_BLK_W-1:0] src_p2;
  reg [TQ_BLK_W-1:0] src_p3;
  reg [TQ_BLK_W-1:0] src_p4;
  reg [TQ_BLK_W-1:0] src_p5_q;
  reg [TQ_BLK_W-1:0] pred_p1_q;
  reg [TQ_BLK_W-1:0] stored_p1;
  reg replay_p1;
  wire [TQ_BLK_W-1:0] pred_sel = replay_p1 ? stored_p1 : pred_p1_q;
  reg [TQ_BLK_W-1:0] pred_p2;
  reg [TQ_BLK_W-1:0] pred_p3;
  reg [TQ_BLK_W-1:0] pred_p4;
  reg [TQ_BLK_W-1:0] pred_p5_q;
  reg [TQ_BLKLEV_W-1:0] mf_p1;
  reg [TQ_BLKLEV_W-1:0] mf_p2;
  reg [TQ_BLKLEV_W-1:0] mf_p3;
  reg [TQ_BLKLEV_W-1:0] ls_p1;
  reg [TQ_BLKLEV_W-1:0] ls_p2;
  reg [TQ_BLKLEV_W-1:0] ls_p3;
  reg [TQ_BLKLEV_W-1:0] ls_p4;
  reg [TQ_BLKLEV_W-1:0] ls_p5_q;
  reg [7:0] round_p1;
  reg [7:0] round_p2;
  reg [7:0] round_p3_q;
  reg [QDIV_W-1:0] qdiv_p4;

  always @(posedge clk) begin
    src_p1     <= src;
    src_p2     <= src_p1;
    src_p3     <= src_p2;
    src_p4     <= src_p3;
    src_p5_q   <= src_p4;
    pred_p1_q  <= pred;
    stored_p1  <= stored_pred;
    replay_p1  <= replay;
    pred_p2    <= pred_sel;
    pred_p3    <= pred_p2;
    pred_p4    <= pred_p3;
    pred_p5_q  <= pred_p4;
    mf_p1      <= mf;
    mf_p2      <= mf_p1;
    mf_p3      <= mf_p2;
    ls_p1      <= ls;
    ls_p2      <= ls_p1;
    ls_p3      <= ls_p2;
    ls_p4      <= ls_p3;
    ls_p5_q    <= ls_p4;
    round_p1   <= round;
    round_p2   <= round_p1;
    round_p3_q <= round_p2;
    qdiv_p4    <= qdiv_p3;
  end

  // 3 LS and -LS for the dequantizer rows
  reg [N*LS3_W-1:0] ls3_p5_q;
  reg [TQ_BLKLEV_W-1:0] ls_neg_p5_q;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_ls
      wire [LS3_W-1:0] scale = {2'b00, ls_p4[i*TQ_LS_BITS+:TQ_LS_BITS]};

      always @(posedge clk) begin
        ls3_p5_q[i*LS3_W+:LS3_W] <= scale + {scale[LS3_W-2:0], 1'b0};
        ls_neg_p5_q[i*TQ_LS_BITS+:TQ_LS_BITS] <= ~ls_p4[i*TQ_LS_BITS+:TQ_LS_BITS] + 1'b1;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: residual and forward row transform
  // ---------------------------------------------------------------------------
  // The replay select and the residual are formed from the stage-1 flops,
  // so that the input ports reach no logic but the store's read mux.
  wire [N*RES_W-1:0] res;
  reg  [N*ROW_W-1:0] row_p2;
  wire [N*ROW_W-1:0] row;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_res
      wire [RES_W-1:0] pixel = {1'b0, src_p1[i*TQ_PIX_BITS+:TQ_PIX_BITS]};

      assign res[i*RES_W+:RES_W] = pixel - {1'b0, pred_sel[i*TQ_PIX_BITS+:TQ_PIX_BITS]};
    end
  endgenerate

  tq_transform_pass #(
      .IN_W   (RES_W),
      .OUT_W  (ROW_W),
      .KIND   (TQ_XF_FORWARD),
      .COLUMNS(0)
  ) u_row (
      .x(res),
      .y(row)
  );

  always @(posedge clk) begin
    row_p2 <= row;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: forward column transform and ones' complement
  // ---------------------------------------------------------------------------
  // A negative W leaves |W| - 1 here. The missing MF of the product is added
  // back in the stage-5 sum, to keep a third carry chain out of this stage.
  reg  [N*MAG_W-1:0] ones_p3;
  reg  [      N-1:0] neg_p3;
  reg  [   DC_W-1:0] w0_p3_q;
  wire [N*COL_W-1:0] coef;

  tq_transform_pass #(
      .IN_W   (ROW_W),
      .OUT_W  (COL_W),
      .KIND   (TQ_XF_FORWARD),
      .COLUMNS(1)
  ) u_col (
      .x(row_p2),
      .y(coef)
  );

  generate
    for (i = 0; i < N; i = i + 1) begin : g_ones
      wire [COL_W-1:0] w = coef[i*COL_W+:COL_W];
      wire [MAG_W-1:0] flipped = w[MAG_W-1:0] ^ {MAG_W{w[COL_W-1]}};

      always @(posedge clk) begin
        ones_p3[i*MAG_W+:MAG_W] <= flipped;
        neg_p3[i]               <= w[COL_W-1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    w0_p3_q <= coef[DC_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: quantizer multiply to carry-save form
  // ---------------------------------------------------------------------------
  // The product leaves this stage as a sum and a carry word, and its carry
  // chain is the stage-5 adder. Two more rows join the partial products: the
  // missing MF of a negative W, and the rounding term, R << (qbits - 8) for a
  // positive level and (R - 256) << (qbits - 8) for a negative one. The second
  // subtracts 2^qbits, so inverting the stage-5 sum gives -|Z| after the shift.
  reg [N*SUM_W-1:0] sum_p4;
  reg [N*SUM_W-1:0] carry_p4;
  reg [N-1:0] neg_p4;
  wire [3:0] qshift_p3 = QSHIFT_MIN + qdiv_p3;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qmul
      localparam integer ROWS = MAG_W + 2;
      localparam integer WIDTH = SUM_W;
      wire [MAG_W-1:0] ones = ones_p3[i*MAG_W+:MAG_W];
      wire [WIDTH-1:0] lane_mf = {{(WIDTH - TQ_MF_BITS) {1'b0}}, mf_p3[i*TQ_MF_BITS+:TQ_MF_BITS]};
      wire [ROUND_W-1:0] offset = {{(ROUND_W - 8) {neg_p3[i]}}, round_p3_q};
      wire [ROUND_W-1:0] term = offset << qshift_p3;
      wire [ROWS*WIDTH-1:0] tree;
      wire [WIDTH-1:0] csa_sum;
      wire [WIDTH-1:0] csa_carry;

      // partial products
      for (j = 0; j < MAG_W; j = j + 1) begin : g_partial
        assign tree[j*WIDTH+:WIDTH] = ones[j] ? (lane_mf << j) : {WIDTH{1'b0}};
      end

      assign tree[MAG_W*WIDTH+:WIDTH] = neg_p3[i] ? lane_mf : {WIDTH{1'b0}};
      assign tree[(MAG_W+1)*WIDTH+:WIDTH] = {{(WIDTH - ROUND_W) {term[ROUND_W-1]}}, term};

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
        sum_p4[i*SUM_W+:SUM_W]   <= csa_sum;
        carry_p4[i*SUM_W+:SUM_W] <= csa_carry;
        neg_p4[i]                <= neg_p3[i];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 5: product sum, shift by qbits and sign
  // ---------------------------------------------------------------------------
  reg [N*TQ_LEV_BITS-1:0] lev_p5_q;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_qrnd
      localparam integer ADD_W = SUM_W;
      localparam integer ADD_LEVELS = 5;
      wire [ADD_W-1:0] add_a = sum_p4[i*SUM_W+:SUM_W];
      wire [ADD_W-1:0] add_b = carry_p4[i*SUM_W+:SUM_W];

      wire [ADD_W-1:0] add_sum;

      tq_add_prefix #(
          .WIDTH (ADD_W),
          .LEVELS(ADD_LEVELS)
      ) u_add (
          .a  (add_a),
          .b  (add_b),
          .sum(add_sum)
      );

      wire [SUM_W-1:0] total = add_sum;
      wire [SUM_W-1:0] signed_sum = total ^ {SUM_W{neg_p4[i]}};
      // only the window of the shift is read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIN_W-1:0] window = {{(WIN_W - SUM_W) {signed_sum[SUM_W-1]}}, signed_sum};
      /* verilator lint_on UNUSEDSIGNAL */
      reg [TQ_LEV_BITS-1:0] level;

      always @(*) begin
        case (qdiv_p4)
          4'd0:    level = window[15+:TQ_LEV_BITS];
          4'd1:    level = window[16+:TQ_LEV_BITS];
          4'd2:    level = window[17+:TQ_LEV_BITS];
          4'd3:    level = window[18+:TQ_LEV_BITS];
          4'd4:    level = window[19+:TQ_LEV_BITS];
          4'd5:    level = window[20+:TQ_LEV_BITS];
          4'd6:    level = window[21+:TQ_LEV_BITS];
          4'd7:    level = window[22+:TQ_LEV_BITS];
          default: level = window[23+:TQ_LEV_BITS];
        endcase
      end

      if (i == 0) begin : g_dc
        always @(posedge clk) begin
          lev_p5_q[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= zero_dc_p4 ? {TQ_LEV_BITS{1'b0}} : level;
        end
      end else begin : g_ac
        always @(posedge clk) begin
          lev_p5_q[i*TQ_LEV_BITS+:TQ_LEV_BITS] <= level;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pred_p1  = pred_p1_q;
  assign w0_p3    = w0_p3_q;
  assign mf0_p3   = mf_p3[TQ_MF_BITS-1:0];
  assign ls0_p3   = ls_p3[TQ_LS_BITS-1:0];
  assign round_p3 = round_p3_q;
  assign lev_p5   = lev_p5_q;
  assign ls_p5    = ls_p5_q;
  assign ls3_p5   = ls3_p5_q;
  assign ls_neg_p5 = ls_neg_p5_q;
  assign pred_p5  = pred_p5_q;
  assign src_p5   = src_p5_q;

endmodule
