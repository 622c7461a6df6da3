// =============================================================================
// tq_tqr.v : transform, quantizer and reconstruction loop
// =============================================================================

module tq_tqr (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_pass2,
    in_dcmode,
    in_slot,
    in_blk,
    in_pred,
    in_src,
    in_mf,
    in_ls,
    in_qp,
    in_round,
    lev_valid,
    lev_tag,
    lev_pass2,
    lev,
    rec_valid,
    rec_tag,
    rec,
    rec_diff,
    dc_valid,
    dc_slot,
    dc_comp,
    dc_tag,
    dc_lev
);

  `include "tq_defs.vh"

  // Latencies are read by the bound checker and the sequencers.
  /* verilator lint_off UNUSEDPARAM */
  localparam integer TQR_LEV_LAT = 5;
  localparam integer TQR_REC_LAT = 10;
  localparam integer TQR_DC_LAT = 12;  // last pass-1 block in to dc_valid
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] TQR_DC_LUMA = 2'd1;
  localparam [1:0] TQR_DC_CHROMA = 2'd2;

  // control bundle fields
  localparam integer C_QDIV = 0;  // [3:0]
  localparam integer C_BLK = 4;  // [7:4]
  localparam integer C_SLOT = 8;
  localparam integer C_CHROMA = 9;
  localparam integer C_LUMA = 10;
  localparam integer C_PASS2 = 11;
  localparam integer C_TAG = 12;  // [27:12]
  localparam integer C_W = 28;
  localparam integer TAG_W = 16;
  localparam integer QDIV_W = 4;
  localparam integer DC_W = 13;
  localparam integer DIFF_W = TQ_PIX_BITS + 1;
  localparam integer LS3_W = TQ_LS_BITS + 2;

  // block input
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire in_pass2;
  input wire [1:0] in_dcmode;
  input wire in_slot;
  input wire [3:0] in_blk;
  input wire [TQ_BLK_W-1:0] in_pred;
  input wire [TQ_BLK_W-1:0] in_src;
  input wire [TQ_BLKLEV_W-1:0] in_mf;
  input wire [TQ_BLKLEV_W-1:0] in_ls;
  input wire [TQ_QP_W-1:0] in_qp;
  input wire [7:0] in_round;

  // levels
  output wire lev_valid;
  output wire [TAG_W-1:0] lev_tag;
  output wire lev_pass2;
  output wire [TQ_BLKLEV_W-1:0] lev;

  // reconstruction
  output wire rec_valid;
  output wire [TAG_W-1:0] rec_tag;
  output wire [TQ_BLK_W-1:0] rec;
  output wire [16*DIFF_W-1:0] rec_diff;

  // DC path
  output wire dc_valid;
  output wire dc_slot;
  output wire dc_comp;
  output wire [TAG_W-1:0] dc_tag;
  output wire [TQ_BLKLEV_W-1:0] dc_lev;

  // ---------------------------------------------------------------------------
  // QP / 6
  // ---------------------------------------------------------------------------
  // The QP is registered as it arrives and divided in stage 2, because the
  // quotient is first read in stage 3.
  reg [TQ_QP_W-1:0] qp_p1;
  reg [ QDIV_W-1:0] qdiv;

  always @(*) begin
    case (qp_p1)
      6'd0, 6'd1, 6'd2, 6'd3, 6'd4, 6'd5:       qdiv = 4'd0;
      6'd6, 6'd7, 6'd8, 6'd9, 6'd10, 6'd11:     qdiv = 4'd1;
      6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17: qdiv = 4'd2;
      6'd18, 6'd19, 6'd20, 6'd21, 6'd22, 6'd23: qdiv = 4'd3;
      6'd24, 6'd25, 6'd26, 6'd27, 6'd28, 6'd29: qdiv = 4'd4;
      6'd30, 6'd31, 6'd32, 6'd33, 6'd34, 6'd35: qdiv = 4'd5;
      6'd36, 6'd37, 6'd38, 6'd39, 6'd40, 6'd41: qdiv = 4'd6;
      6'd42, 6'd43, 6'd44, 6'd45, 6'd46, 6'd47: qdiv = 4'd7;
      // 48 to 51, and an out-of-range QP above 51 taken as 51
      default:                                  qdiv = 4'd8;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  wire in_luma = (in_dcmode == TQR_DC_LUMA);
  wire in_chroma = (in_dcmode == TQR_DC_CHROMA);
  wire in_replay = in_pass2 && (in_luma || in_chroma);

  reg valid_p1;
  reg valid_p2;
  reg valid_p3;
  reg valid_p4;
  reg valid_p5;
  reg valid_p6;
  reg recv_p7;
  reg recv_p8;
  reg recv_p9;
  reg recv_p10;
  reg [C_W-1:C_BLK] ctl_p1;
  reg [C_W-1:0] ctl_p2;
  reg [C_W-1:0] ctl_p3;
  reg [C_W-1:0] ctl_p4;
  reg [C_W-1:0] ctl_p5;
  reg [C_W-1:0] ctl_p6;
  reg [TAG_W-1:0] tag_p7;
  reg [TAG_W-1:0] tag_p8;
  reg [TAG_W-1:0] tag_p9;
  reg [TAG_W-1:0] tag_p10;
  reg comp_p3;

  wire pass2_p1 = ctl_p1[C_PASS2];
  wire two_pass_p1 = ctl_p1[C_LUMA] || ctl_p1[C_CHROMA];
  wire pass2_p6 = ctl_p6[C_PASS2];
  wire two_pass_p2 = ctl_p2[C_LUMA] || ctl_p2[C_CHROMA];
  wire two_pass_p3 = ctl_p3[C_LUMA] || ctl_p3[C_CHROMA];
  wire two_pass_p6 = ctl_p6[C_LUMA] || ctl_p6[C_CHROMA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      valid_p6 <= 1'b0;
      recv_p7  <= 1'b0;
      recv_p8  <= 1'b0;
      recv_p9  <= 1'b0;
      recv_p10 <= 1'b0;
    end else begin
      valid_p1 <= in_valid;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
      valid_p6 <= valid_p5;
      recv_p7  <= valid_p6 && (pass2_p6 || !two_pass_p6);
      recv_p8  <= recv_p7;
      recv_p9  <= recv_p8;
      recv_p10 <= recv_p9;
    end
  end

  always @(posedge clk) begin
    ctl_p1  <= {in_tag, in_pass2, in_luma, in_chroma, in_slot, in_blk};
    qp_p1   <= in_qp;
    ctl_p2  <= {ctl_p1, qdiv};
    ctl_p3  <= ctl_p2;
    comp_p3 <= ctl_p2[C_CHROMA] && ctl_p2[C_BLK+2];
    ctl_p4  <= ctl_p3;
    ctl_p5  <= ctl_p4;
    ctl_p6  <= ctl_p5;
    tag_p7  <= ctl_p6[C_TAG+:TAG_W];
    tag_p8  <= tag_p7;
    tag_p9  <= tag_p8;
    tag_p10 <= tag_p9;
  end

  // ---------------------------------------------------------------------------
  // Prediction store, collectors and DC results
  // ---------------------------------------------------------------------------
  // Pass-1 predictions are written from the stage-1 copy, which keeps the
  // store's write fan-out off the input port. Pass 2 reads them no earlier
  // than TQR_DC_LAT cycles later.
  wire [TQ_BLK_W-1:0] stored_pred;
  wire [TQ_BLK_W-1:0] pred_p1;
  wire [DC_W-1:0] w0_p3;
  wire col_full;
  wire [16*DC_W-1:0] col_lanes;
  wire dc_wr_en;
  wire dc_wr_chroma;
  wire dc_wr_slot;
  wire dc_wr_comp;
  wire [TQ_BLKLEV_W-1:0] dc_wr_data;
  wire [TQ_LEV_BITS-1:0] dc_p6;

  tq_tqr_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .pred_wr_en   (valid_p1 && !pass2_p1 && two_pass_p1),
      .pred_wr_slot (ctl_p1[C_SLOT]),
      .pred_wr_blk  (ctl_p1[C_BLK+:4]),
      .pred_wr_data (pred_p1),
      .pred_rd_slot (in_slot),
      .pred_rd_blk  (in_blk),
      .pred_rd_data (stored_pred),
      .col_next_slot(ctl_p2[C_SLOT]),
      .col_next_en  (valid_p2 && !ctl_p2[C_PASS2] && two_pass_p2),
      .col_next_blk (ctl_p2[C_BLK+:4]),
      .col_lead_slot(ctl_p1[C_SLOT]),
      .col_en       (valid_p3 && !ctl_p3[C_PASS2] && two_pass_p3),
      .col_chroma   (ctl_p3[C_CHROMA]),
      .col_slot     (ctl_p3[C_SLOT]),
      .col_blk      (ctl_p3[C_BLK+:4]),
      .col_w0       (w0_p3),
      .col_full     (col_full),
      .col_lanes    (col_lanes),
      .dc_wr_en     (dc_wr_en),
      .dc_wr_chroma (dc_wr_chroma),
      .dc_wr_slot   (dc_wr_slot),
      .dc_wr_comp   (dc_wr_comp),
      .dc_wr_data   (dc_wr_data),
      .dc_rd_slot   (ctl_p6[C_SLOT]),
      .dc_rd_blk    (ctl_p6[C_BLK+:4]),
      .dc_rd_data   (dc_p6)
  );

  // ---------------------------------------------------------------------------
  // Forward path
  // ---------------------------------------------------------------------------
  wire [TQ_MF_BITS-1:0] mf0_p3;
  wire [TQ_LS_BITS-1:0] ls0_p3;
  wire [7:0] round_p3;
  wire [TQ_BLKLEV_W-1:0] lev_p5;
  wire [TQ_BLKLEV_W-1:0] ls_p5;
  wire [16*LS3_W-1:0] ls3_p5;
  wire [TQ_BLKLEV_W-1:0] ls_neg_p5;
  wire [TQ_BLK_W-1:0] pred_p5;
  wire [TQ_BLK_W-1:0] src_p5;

  tq_tqr_fwd u_fwd (
      .clk        (clk),
      .src        (in_src),
      .pred       (in_pred),
      .stored_pred(stored_pred),
      .replay     (in_replay),
      .mf         (in_mf),
      .ls         (in_ls),
      .round      (in_round),
      .qdiv_p3    (ctl_p3[C_QDIV+:QDIV_W]),
      .zero_dc_p4 (ctl_p4[C_LUMA] || ctl_p4[C_CHROMA]),
      .pred_p1    (pred_p1),
      .w0_p3      (w0_p3),
      .mf0_p3     (mf0_p3),
      .ls0_p3     (ls0_p3),
      .round_p3   (round_p3),
      .lev_p5     (lev_p5),
      .ls_p5      (ls_p5),
      .ls3_p5     (ls3_p5),
      .ls_neg_p5  (ls_neg_p5),
      .pred_p5    (pred_p5),
      .src_p5     (src_p5)
  );

  // ---------------------------------------------------------------------------
  // DC path
  // ---------------------------------------------------------------------------
  tq_tqr_dc u_dc (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (col_full),
      .go_chroma   (ctl_p3[C_CHROMA]),
      .go_slot     (ctl_p3[C_SLOT]),
      .go_comp     (comp_p3),
      .go_tag      (ctl_p3[C_TAG+:TAG_W]),
      .go_qdiv     (ctl_p3[C_QDIV+:QDIV_W]),
      .go_round    (round_p3),
      .go_mf0      (mf0_p3),
      .go_ls0      (ls0_p3),
      .go_lanes    (col_lanes),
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

  // ---------------------------------------------------------------------------
  // Inverse path
  // ---------------------------------------------------------------------------
  tq_tqr_inv u_inv (
      .clk      (clk),
      .lev_p5   (lev_p5),
      .ls_p5    (ls_p5),
      .ls3_p5   (ls3_p5),
      .ls_neg_p5(ls_neg_p5),
      .pred_p5  (pred_p5),
      .src_p5   (src_p5),
      .qdiv_p5  (ctl_p5[C_QDIV+:QDIV_W]),
      .inject_p6(pass2_p6 && two_pass_p6),
      .dc_p6    (dc_p6),
      .rec_p10  (rec),
      .diff_p10 (rec_diff)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign lev_valid = valid_p5;
  assign lev_tag   = ctl_p5[C_TAG+:TAG_W];
  assign lev_pass2 = ctl_p5[C_PASS2];
  assign lev       = lev_p5;
  assign rec_valid = recv_p10;
  assign rec_tag   = tag_p10;

endmodule
