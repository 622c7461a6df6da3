// =============================================================================
// tq_cabac_nbr.v : neighbor context, availability and skip decision
// =============================================================================

module tq_cabac_nbr (
    input  wire         clk,
    input  wire         rst_n,
    // top entry reads at ingest
    input  wire         in_top_rd_valid,
    input  wire [  1:0] in_top_rd_slot,
    input  wire [  7:0] in_top_rd_column,
    // head slot
    input  wire         se_mb_start,
    input  wire [  1:0] in_mb_slot,
    input  wire [  7:0] in_mb_x,
    input  wire [  7:0] in_mb_y,
    input  wire [  2:0] in_mb_type,
    input  wire [  5:0] in_mb_cbp,
    input  wire [  1:0] in_mb_chroma_mode,
    input  wire [111:0] in_mb_mv,
    input  wire [119:0] in_mb_mvd,
    input  wire         in_mb_slice_first,
    input  wire         in_mb_slice_type,
    input  wire [  7:0] in_mb_first_x,
    input  wire [  7:0] in_mb_first_y,
    input  wire [ 26:0] in_mb_cbf,
    // context of the MB
    output reg          nbr_ctx_valid,
    output reg          nbr_skip,
    output reg  [  1:0] nbr_skip_ctx,
    output reg  [  1:0] nbr_mbtype_ctx,
    output reg  [  1:0] nbr_chroma_ctx,
    output reg  [  1:0] nbr_cbp_a,
    output reg  [  1:0] nbr_cbp_b,
    output reg  [  1:0] nbr_cbpc_a,
    output reg  [  1:0] nbr_cbpc_b,
    output reg  [ 10:0] nbr_cbf_a,
    output reg  [ 10:0] nbr_cbf_b,
    output reg  [ 23:0] nbr_mvd_a,
    output reg  [ 23:0] nbr_mvd_b,
    output reg          nbr_qpd_prev
);

  `include "tq_cabac_defs.vh"

  // ---------------------------------------------------------------------------
  // Context entry of one MB edge
  // ---------------------------------------------------------------------------
  localparam integer E_KIND_LSB = 0;  // [1:0]
  localparam integer E_CMODE_BIT = 2;  // intra chroma mode not zero
  localparam integer E_CBP_LSB = 3;  // [8:3]
  localparam integer E_CBF_LSB = 9;  // [19:9]
  localparam integer E_AMVD_LSB = 20;  // [43:20]
  localparam integer E_ZMV_BIT = 44;  // inter with MV (0, 0) at the edge block
  localparam integer E_W = 45;

  localparam [1:0] KIND_SKIP = 2'd0;
  localparam [1:0] KIND_INTER = 2'd1;
  localparam [1:0] KIND_INXN = 2'd2;
  localparam [1:0] KIND_I16 = 2'd3;

  localparam integer MV_PART_W = 2 * TQC_MV_W;
  localparam integer MVD_PART_W = 2 * TQC_MVD_W;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function [TQC_AMVD_W-1:0] abs_sat;
    input [TQC_MVD_W-1:0] value;
    reg [TQC_MVD_W-1:0] magnitude;
    begin
      magnitude = value[TQC_MVD_W-1] ? -value : value;
      abs_sat = (|magnitude[TQC_MVD_W-1:TQC_AMVD_W]) ? {TQC_AMVD_W{1'b1}} :
          magnitude[TQC_AMVD_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Own MB features, taken at se_mb_start
  // ---------------------------------------------------------------------------
  reg [1:0] part_bl;  // bottom-left 4x4 block
  reg [1:0] part_tr;  // top-right 4x4 block
  reg [1:0] part_r0;  // right column, rows 0..7
  reg [1:0] part_r1;  // right column, rows 8..15
  reg [1:0] part_b0;  // bottom row, columns 0..7
  reg [1:0] part_b1;  // bottom row, columns 8..15

  always @(*) begin
    case (in_mb_type)
      TQC_MB_P16X8: begin
        part_bl = 2'd1;
        part_tr = 2'd0;
        part_r0 = 2'd0;
        part_r1 = 2'd1;
        part_b0 = 2'd1;
        part_b1 = 2'd1;
      end
      TQC_MB_P8X16: begin
        part_bl = 2'd0;
        part_tr = 2'd1;
        part_r0 = 2'd1;
        part_r1 = 2'd1;
        part_b0 = 2'd0;
        part_b1 = 2'd1;
      end
      TQC_MB_P8X8: begin
        part_bl = 2'd2;
        part_tr = 2'd1;
        part_r0 = 2'd1;
        part_r1 = 2'd3;
        part_b0 = 2'd2;
        part_b1 = 2'd3;
      end
      default: begin
        part_bl = 2'd0;
        part_tr = 2'd0;
        part_r0 = 2'd0;
        part_r1 = 2'd0;
        part_b0 = 2'd0;
        part_b1 = 2'd0;
      end
    endcase
  end

  wire [MV_PART_W-1:0] mv_bl = in_mb_mv[MV_PART_W*part_bl+:MV_PART_W];
  wire [MV_PART_W-1:0] mv_tr = in_mb_mv[MV_PART_W*part_tr+:MV_PART_W];
  wire [MV_PART_W-1:0] mv_p0 = in_mb_mv[MV_PART_W-1:0];
  wire [MVD_PART_W-1:0] mvd_p0 = in_mb_mvd[MVD_PART_W-1:0];
  wire [MVD_PART_W-1:0] mvd_r0 = in_mb_mvd[MVD_PART_W*part_r0+:MVD_PART_W];
  wire [MVD_PART_W-1:0] mvd_r1 = in_mb_mvd[MVD_PART_W*part_r1+:MVD_PART_W];
  wire [MVD_PART_W-1:0] mvd_b0 = in_mb_mvd[MVD_PART_W*part_b0+:MVD_PART_W];
  wire [MVD_PART_W-1:0] mvd_b1 = in_mb_mvd[MVD_PART_W*part_b1+:MVD_PART_W];

  wire own_intra = in_mb_type[2];
  wire [1:0] own_kind = !own_intra ? KIND_INTER :
      (in_mb_type == TQC_MB_I16X16) ? KIND_I16 : KIND_INXN;

  // absMvdComp of the edge halves, {y1, x1, y0, x0}; zero for intra
  wire [TQC_AMVD_W-1:0] amvd_r0x = abs_sat(mvd_r0[TQC_MVD_W-1:0]);
  wire [TQC_AMVD_W-1:0] amvd_r0y = abs_sat(mvd_r0[MVD_PART_W-1:TQC_MVD_W]);
  wire [TQC_AMVD_W-1:0] amvd_r1x = abs_sat(mvd_r1[TQC_MVD_W-1:0]);
  wire [TQC_AMVD_W-1:0] amvd_r1y = abs_sat(mvd_r1[MVD_PART_W-1:TQC_MVD_W]);
  wire [TQC_AMVD_W-1:0] amvd_b0x = abs_sat(mvd_b0[TQC_MVD_W-1:0]);
  wire [TQC_AMVD_W-1:0] amvd_b0y = abs_sat(mvd_b0[MVD_PART_W-1:TQC_MVD_W]);
  wire [TQC_AMVD_W-1:0] amvd_b1x = abs_sat(mvd_b1[TQC_MVD_W-1:0]);
  wire [TQC_AMVD_W-1:0] amvd_b1y = abs_sat(mvd_b1[MVD_PART_W-1:TQC_MVD_W]);
  wire [TQC_NMVD_W-1:0] amvd_right = own_intra ? {TQC_NMVD_W{1'b0}} :
      {amvd_r1y, amvd_r1x, amvd_r0y, amvd_r0x};
  wire [TQC_NMVD_W-1:0] amvd_bottom = own_intra ? {TQC_NMVD_W{1'b0}} :
      {amvd_b1y, amvd_b1x, amvd_b0y, amvd_b0x};

  // coded_block_flag of the edge blocks, in TQC_NCBF_* order
  wire [TQC_NCBF_W-1:0] cbf_right = {
    in_mb_cbf[TQC_BLK_CR_AC+3],
    in_mb_cbf[TQC_BLK_CR_AC+1],
    in_mb_cbf[TQC_BLK_CB_AC+3],
    in_mb_cbf[TQC_BLK_CB_AC+1],
    in_mb_cbf[TQC_BLK_CR_DC],
    in_mb_cbf[TQC_BLK_CB_DC],
    in_mb_cbf[TQC_BLK_LUMA+15],
    in_mb_cbf[TQC_BLK_LUMA+13],
    in_mb_cbf[TQC_BLK_LUMA+7],
    in_mb_cbf[TQC_BLK_LUMA+5],
    in_mb_cbf[TQC_BLK_LUMA_DC]
  };
  wire [TQC_NCBF_W-1:0] cbf_bottom = {
    in_mb_cbf[TQC_BLK_CR_AC+3],
    in_mb_cbf[TQC_BLK_CR_AC+2],
    in_mb_cbf[TQC_BLK_CB_AC+3],
    in_mb_cbf[TQC_BLK_CB_AC+2],
    in_mb_cbf[TQC_BLK_CR_DC],
    in_mb_cbf[TQC_BLK_CB_DC],
    in_mb_cbf[TQC_BLK_LUMA+15],
    in_mb_cbf[TQC_BLK_LUMA+14],
    in_mb_cbf[TQC_BLK_LUMA+11],
    in_mb_cbf[TQC_BLK_LUMA+10],
    in_mb_cbf[TQC_BLK_LUMA_DC]
  };

  // availability: the neighbor's address is not below the slice start
  wire [7:0] x_left = in_mb_x - 1'b1;
  wire [7:0] y_up = in_mb_y - 1'b1;
  wire avail_a = (in_mb_x != 8'd0) && ((in_mb_y > in_mb_first_y) ||
      ((in_mb_y == in_mb_first_y) && (x_left >= in_mb_first_x)));
  wire avail_b = (in_mb_y != 8'd0) && ((y_up > in_mb_first_y) ||
      ((y_up == in_mb_first_y) && (in_mb_x >= in_mb_first_x)));

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  reg [E_W-1:0] top_slot_q[0:TQC_SLOTS-1];
  reg [E_W-1:0] left_q;

  reg valid_p1;
  reg avail_a_p1;
  reg avail_b_p1;
  reg [E_W-1:0] top_p1;
  reg [E_W-1:0] left_p1;
  reg [1:0] kind_p1;
  reg intra_p1;
  reg cmode_p1;
  reg [5:0] cbp_p1;
  reg [TQC_NCBF_W-1:0] cbf_right_p1;
  reg [TQC_NCBF_W-1:0] cbf_bottom_p1;
  reg [TQC_NMVD_W-1:0] amvd_right_p1;
  reg [TQC_NMVD_W-1:0] amvd_bottom_p1;
  reg zmv_bl_p1;
  reg zmv_tr_p1;
  reg skip_cand_p1;
  reg mv_zero_p1;
  reg mvd_zero_p1;
  reg slice_first_p1;
  reg [TQC_MBX_W-1:0] x_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= se_mb_start;
    end
  end

  always @(posedge clk) begin
    if (se_mb_start) begin
      avail_a_p1     <= avail_a;
      avail_b_p1     <= avail_b;
      top_p1         <= top_slot_q[in_mb_slot];
      left_p1        <= left_q;
      kind_p1        <= own_kind;
      intra_p1       <= own_intra;
      cmode_p1       <= own_intra && (in_mb_chroma_mode != 2'd0);
      cbp_p1         <= in_mb_cbp;
      cbf_right_p1   <= cbf_right;
      cbf_bottom_p1  <= cbf_bottom;
      amvd_right_p1  <= amvd_right;
      amvd_bottom_p1 <= amvd_bottom;
      zmv_bl_p1      <= !own_intra && (mv_bl == {MV_PART_W{1'b0}});
      zmv_tr_p1      <= !own_intra && (mv_tr == {MV_PART_W{1'b0}});
      skip_cand_p1   <= in_mb_slice_type && (in_mb_type == TQC_MB_P16X16) && (in_mb_cbp == 6'd0);
      mv_zero_p1     <= (mv_p0 == {MV_PART_W{1'b0}});
      mvd_zero_p1    <= (mvd_p0 == {MVD_PART_W{1'b0}});
      slice_first_p1 <= in_mb_slice_first;
      x_p1           <= in_mb_x;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: skip decision and condition terms
  // ---------------------------------------------------------------------------
  wire [1:0] kind_a = left_p1[E_KIND_LSB+:2];
  wire [1:0] kind_b = top_p1[E_KIND_LSB+:2];
  wire a_luma1 = left_p1[E_CBP_LSB+1];
  wire a_luma3 = left_p1[E_CBP_LSB+3];
  wire b_luma2 = top_p1[E_CBP_LSB+2];
  wire b_luma3 = top_p1[E_CBP_LSB+3];
  wire [1:0] a_chroma = left_p1[E_CBP_LSB+4+:2];
  wire [1:0] b_chroma = top_p1[E_CBP_LSB+4+:2];

  // The skip predictor is (0, 0) at a missing neighbor or a still one, where
  // the record's MV must be zero; elsewhere it is the median, so the MVD must be.
  wire zero_pred = !avail_a_p1 || !avail_b_p1 || left_p1[E_ZMV_BIT] || top_p1[E_ZMV_BIT];
  wire skip = skip_cand_p1 && (zero_pred ? mv_zero_p1 : mvd_zero_p1);

  wire a_not_skip = avail_a_p1 && (kind_a != KIND_SKIP);
  wire b_not_skip = avail_b_p1 && (kind_b != KIND_SKIP);
  wire a_not_inxn = avail_a_p1 && (kind_a != KIND_INXN);
  wire b_not_inxn = avail_b_p1 && (kind_b != KIND_INXN);
  wire a_cmode = avail_a_p1 && left_p1[E_CMODE_BIT];
  wire b_cmode = avail_b_p1 && top_p1[E_CMODE_BIT];

  wire [1:0] own_kind_p2 = skip ? KIND_SKIP : kind_p1;
  wire [TQC_NMVD_W-1:0] own_amvd_right = skip ? {TQC_NMVD_W{1'b0}} : amvd_right_p1;
  wire [TQC_NMVD_W-1:0] own_amvd_bottom = skip ? {TQC_NMVD_W{1'b0}} : amvd_bottom_p1;
  wire [E_W-1:0] entry_left = {
    zmv_tr_p1, own_amvd_right, cbf_right_p1, cbp_p1, cmode_p1, own_kind_p2
  };
  wire [E_W-1:0] entry_top = {
    zmv_bl_p1, own_amvd_bottom, cbf_bottom_p1, cbp_p1, cmode_p1, own_kind_p2
  };

  reg prev_qpd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nbr_ctx_valid <= 1'b0;
      prev_qpd_q    <= 1'b0;
    end else begin
      nbr_ctx_valid <= valid_p1;
      if (valid_p1) begin
        prev_qpd_q <= !skip && ((kind_p1 == KIND_I16) || (cbp_p1 != 6'd0));
      end
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      nbr_skip       <= skip;
      nbr_skip_ctx   <= {1'b0, a_not_skip} + {1'b0, b_not_skip};
      nbr_mbtype_ctx <= {1'b0, a_not_inxn} + {1'b0, b_not_inxn};
      nbr_chroma_ctx <= {1'b0, a_cmode} + {1'b0, b_cmode};
      nbr_cbp_a      <= {avail_a_p1 && !a_luma3, avail_a_p1 && !a_luma1};
      nbr_cbp_b      <= {avail_b_p1 && !b_luma3, avail_b_p1 && !b_luma2};
      nbr_cbpc_a     <= {avail_a_p1 && (a_chroma == 2'd2), avail_a_p1 && (a_chroma != 2'd0)};
      nbr_cbpc_b     <= {avail_b_p1 && (b_chroma == 2'd2), avail_b_p1 && (b_chroma != 2'd0)};
      nbr_cbf_a      <= avail_a_p1 ? left_p1[E_CBF_LSB+:TQC_NCBF_W] : {TQC_NCBF_W{intra_p1}};
      nbr_cbf_b      <= avail_b_p1 ? top_p1[E_CBF_LSB+:TQC_NCBF_W] : {TQC_NCBF_W{intra_p1}};
      nbr_mvd_a      <= avail_a_p1 ? left_p1[E_AMVD_LSB+:TQC_NMVD_W] : {TQC_NMVD_W{1'b0}};
      nbr_mvd_b      <= avail_b_p1 ? top_p1[E_AMVD_LSB+:TQC_NMVD_W] : {TQC_NMVD_W{1'b0}};
      nbr_qpd_prev   <= !slice_first_p1 && prev_qpd_q;
      left_q         <= entry_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Top store
  // ---------------------------------------------------------------------------
  // One port: the MB's own write goes first, and a read waits at most a cycle.
  // The 45-bit entry maps to the 256 x 64 macro.
  reg                   wr_pend_q;
  reg  [TQC_TOP_AW-1:0] wr_column_q;
  reg  [       E_W-1:0] wr_entry_q;
  reg                   rd_pend_q;
  reg  [TQC_SLOT_W-1:0] rd_slot_q;
  reg  [TQC_TOP_AW-1:0] rd_column_q;
  reg                   rd_back_q;
  reg  [TQC_SLOT_W-1:0] rd_back_slot_q;

  wire                  top_write = wr_pend_q;
  wire                  top_read = rd_pend_q && !wr_pend_q;
  wire [TQC_TOP_AW-1:0] top_addr = top_write ? wr_column_q : rd_column_q;
  wire [       E_W-1:0] top_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= 1'b0;
      rd_pend_q <= 1'b0;
      rd_back_q <= 1'b0;
    end else begin
      wr_pend_q <= valid_p1;
      rd_pend_q <= in_top_rd_valid || (rd_pend_q && !top_read);
      rd_back_q <= top_read;
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      wr_column_q <= x_p1;
      wr_entry_q  <= entry_top;
    end
    if (in_top_rd_valid) begin
      rd_slot_q   <= in_top_rd_slot;
      rd_column_q <= in_top_rd_column;
    end
    if (top_read) begin
      rd_back_slot_q <= rd_slot_q;
    end
    if (rd_back_q) begin
      top_slot_q[rd_back_slot_q] <= top_rdata;
    end
  end

  tq_ram_sp #(
      .DEPTH (TQC_TOP_DEPTH),
      .WIDTH (E_W),
      .ADDR_W(TQC_TOP_AW)
  ) u_top (
      .clk  (clk),
      .en   (top_write || top_read),
      .we   (top_write),
      .addr (top_addr),
      .wdata(wr_entry_q),
      .rdata(top_rdata)
  );

endmodule
