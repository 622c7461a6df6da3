// =============================================================================
// tq_cost_mb.v : MB decision, record fields and write-back fields
// =============================================================================

module tq_cost_mb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  2:0] instance_id,
    input  wire         st_add,
    input  wire         st_intra,
    input  wire         st_choose,
    input  wire         st_pick,
    input  wire         st_drop,
    // luma results
    input  wire [ 31:0] i4_cost,
    input  wire [  2:0] i4_buf,
    input  wire         i4_cut,
    input  wire [ 79:0] i4_counts,
    input  wire [ 63:0] i4_modes_r,
    input  wire [ 15:0] i4_mpm_flags,
    input  wire [ 47:0] i4_rems,
    input  wire [ 31:0] best16_cost,
    input  wire [  1:0] best16_mode,
    input  wire [  2:0] best16_buf,
    input  wire [ 79:0] best16_counts,
    // slot and working set
    input  wire [  1:0] pre_s2_qid,
    input  wire [  2:0] pre_s2_ncand,
    input  wire [  6:0] pre_s2_flags,
    input  wire [  5:0] ws_qp_y,
    input  wire         ws_ptype,
    input  wire [  2:0] ws_stream,
    input  wire [  3:0] ws_tag,
    input  wire [  7:0] ws_mbx,
    input  wire [  7:0] ws_mby,
    input  wire         ws_slice,
    input  wire [  7:0] ws_gen,
    // chroma and inter results
    input  wire [ 31:0] inter_c_cost,
    input  wire [  1:0] inter_c_mode,
    input  wire [  2:0] inter_c_buf,
    input  wire [ 39:0] inter_c_nz,
    input  wire [  1:0] inter_c_cbp,
    input  wire         inter_p_valid,
    input  wire [ 31:0] inter_p_cost,
    input  wire [  2:0] inter_p_type,
    input  wire [  1:0] inter_p_cidx,
    input  wire [  2:0] inter_p_lbuf,
    input  wire [  2:0] inter_p_cbuf,
    input  wire [ 79:0] inter_p_nz,
    input  wire [ 39:0] inter_p_c_nz,
    input  wire [  5:0] inter_p_cbp,
    input  wire [111:0] inter_p_mv,
    input  wire [119:0] inter_p_mvd,
    // decision
    output reg          cost_mb_intra,
    output reg  [  7:0] mb_free,
    output reg  [ 31:0] mb_cost_i4,
    output reg  [ 31:0] mb_cost_i16,
    output reg  [ 31:0] win_cost,
    output reg  [  2:0] win_type,
    // write-back fields
    output reg  [  2:0] cost_wb_lbuf,
    output reg  [  2:0] cost_wb_cbuf,
    output reg  [ 63:0] cost_wb_i4mode,
    output reg  [ 79:0] cost_wb_nz,
    output reg  [ 19:0] cost_wb_nz_cb,
    output reg  [ 19:0] cost_wb_nz_cr,
    output reg  [447:0] cost_wb_mv,
    output reg  [  1:0] cost_wb_kind,
    // handoff fields
    output reg  [  1:0] cost_h_qid,
    output reg  [127:0] cost_h_hdr,
    output reg  [127:0] cost_h_modes,
    output reg  [127:0] cost_h_nz,
    output reg  [127:0] cost_h_mv,
    output reg  [127:0] cost_h_mvd,
    output reg          cost_h_i16,
    output reg  [  2:0] cost_h_lbuf,
    output reg  [  2:0] cost_h_cbuf
);

  `include "tq_defs.vh"
  `include "tq_stage2.vh"
  `include "tq_func.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BLOCKS = 16;
  localparam integer NZ_W = TQ_NZ_BITS;
  localparam integer COST_W = TQ_COST_BITS;
  localparam [COST_W-1:0] COST_MAX = {COST_W{1'b1}};

  // saturating adds as prefix adders one bit wider
  localparam integer SAT_W = COST_W + 1;
  localparam integer SAT_LEVELS = 6;

  // ===========================================================================
  // MB decision
  // ===========================================================================
  reg  [COST_W-1:0] intra_cost;
  reg  [       2:0] intra_type;
  reg               choose_inter;
  reg               choose_i4;

  wire              i4_wins = !i4_cut && (mb_cost_i4 <= mb_cost_i16);

  // Inter types sit below both intra types, so an inter tie wins
  wire              inter_wins = inter_p_valid && (inter_p_cost <= intra_cost);

  // Luma plus chroma
  wire [ SAT_W-1:0] i4_total;
  wire [ SAT_W-1:0] i16_total;

  tq_add_prefix #(
      .WIDTH (SAT_W),
      .LEVELS(SAT_LEVELS)
  ) u_i4_add (
      .a  ({1'b0, i4_cost}),
      .b  ({1'b0, inter_c_cost}),
      .sum(i4_total)
  );

  tq_add_prefix #(
      .WIDTH (SAT_W),
      .LEVELS(SAT_LEVELS)
  ) u_i16_add (
      .a  ({1'b0, best16_cost}),
      .b  ({1'b0, inter_c_cost}),
      .sum(i16_total)
  );

  // The I16 sum is registered every cycle and saturated at st_add. Both of its
  // operands hold for at least one cycle before st_add, because i16_done and
  // inter_done rise a cycle after their last cost write, which the checker
  // asserts. The I4 sum stays in the add cycle, since i4_cost settles later.
  reg [SAT_W-1:0] i16_total_p1;

  always @(posedge clk) begin
    i16_total_p1 <= i16_total;
    if (st_add) begin
      mb_cost_i4  <= i4_total[COST_W] ? COST_MAX : i4_total[COST_W-1:0];
      mb_cost_i16 <= i16_total_p1[COST_W] ? COST_MAX : i16_total_p1[COST_W-1:0];
    end
    // I_NxN sits below I_16x16 in the tie order. A chain cut by early
    // termination leaves I_16x16 as the intra choice.
    if (st_intra) begin
      intra_cost <= i4_wins ? mb_cost_i4 : mb_cost_i16;
      intra_type <= i4_wins ? TQ_MB_I4 : TQ_MB_I16;
    end
    if (st_choose) begin
      win_cost <= inter_wins ? inter_p_cost : intra_cost;
      win_type <= inter_wins ? inter_p_type : intra_type;
    end
  end

  // Intra and inter choices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choose_i4    <= 1'b0;
      choose_inter <= 1'b0;
    end else begin
      if (st_intra) choose_i4 <= i4_wins;
      if (st_choose) choose_inter <= inter_wins;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_mb_intra <= 1'b0;
      mb_free       <= 8'd0;
    end else begin
      mb_free <= 8'd0;
      // a dropped intra MB returns its luma winner, tq_inter returns the rest
      if (st_drop && !choose_inter) begin
        mb_free <= 8'd1 << (choose_i4 ? i4_buf : best16_buf);
      end
      if (st_choose) begin
        cost_mb_intra <= !inter_wins;
        if (inter_wins) begin
          mb_free <= (8'd1 << best16_buf) | (8'd1 << i4_buf);
        end else if (choose_i4) begin
          mb_free <= 8'd1 << best16_buf;
        end else begin
          mb_free <= 8'd1 << i4_buf;
        end
      end
    end
  end

  // ===========================================================================
  // Record, write-back and handoff fields
  // ===========================================================================
  wire          win_i4 = !choose_inter && choose_i4;
  wire          win_i16 = !choose_inter && !choose_i4;

  reg     [3:0] luma_cbp;
  reg           ac_any;
  integer       k;

  always @(*) begin
    luma_cbp = 4'd0;
    ac_any   = 1'b0;
    for (k = 0; k < BLOCKS; k = k + 1) begin
      // raster block k lies in 8x8 quadrant {k[3], k[1]}
      if (i4_counts[NZ_W*k+:NZ_W] != {NZ_W{1'b0}}) luma_cbp[{k[3], k[1]}] = 1'b1;
      if (best16_counts[NZ_W*k+:NZ_W] != {NZ_W{1'b0}}) ac_any = 1'b1;
    end
  end

  wire [5:0] intra_cbp = {inter_c_cbp, win_i4 ? luma_cbp : {4{ac_any}}};
  wire [5:0] win_cbp = choose_inter ? inter_p_cbp : intra_cbp;

  wire [1:0] mv_shape = inter_p_type[1:0];

  always @(posedge clk) begin
    if (st_pick) begin
      cost_h_qid <= pre_s2_qid;
      cost_h_i16 <= win_i16;
      cost_h_lbuf <= choose_inter ? inter_p_lbuf : win_i4 ? i4_buf : best16_buf;
      cost_h_cbuf <= choose_inter ? inter_p_cbuf : inter_c_buf;
      cost_wb_lbuf <= choose_inter ? inter_p_lbuf : win_i4 ? i4_buf : best16_buf;
      cost_wb_cbuf <= choose_inter ? inter_p_cbuf : inter_c_buf;

      cost_h_hdr <= 128'd0;
      cost_h_hdr[TQ_OH_KIND_LSB+:TQ_OH_KIND_W] <= TQ_KIND_MB;
      cost_h_hdr[TQ_OH_STREAM_LSB+:TQ_STREAM_W] <= ws_stream;
      cost_h_hdr[TQ_OH_TAG_LSB+:TQ_TAG_W] <= ws_tag;
      cost_h_hdr[TQ_OH_MBX_LSB+:TQ_MBX_W] <= ws_mbx;
      cost_h_hdr[TQ_OH_MBY_LSB+:TQ_MBY_W] <= ws_mby;
      cost_h_hdr[TQ_OH_ID_LSB+:TQ_ID_W] <= instance_id;
      cost_h_hdr[TQ_OH_GEN_LSB+:TQ_GEN_W] <= ws_gen;
      cost_h_hdr[TQ_RH_MBTYPE_LSB+:TQ_MBTYPE_W] <= win_type;
      cost_h_hdr[TQ_RH_QP_LSB+:TQ_QP_W] <= ws_qp_y;
      cost_h_hdr[TQ_RH_SLICE_BIT] <= ws_slice;
      cost_h_hdr[TQ_RH_PTYPE_BIT] <= ws_ptype;
      cost_h_hdr[TQ_RH_CBP_LSB+:TQ_RH_CBP_W] <= win_cbp;
      cost_h_hdr[TQ_RH_CMODE_LSB+:TQ_RH_CMODE_W] <= choose_inter ? 2'd0 : inter_c_mode;
      cost_h_hdr[TQ_RH_I16M_LSB+:TQ_RH_I16M_W] <= win_i16 ? best16_mode : 2'd0;
      cost_h_hdr[TQ_RH_FLAGS_LSB+:TQ_FLAG_W] <= pre_s2_flags;
      cost_h_hdr[TQ_RH_CIDX_LSB+:TQ_RH_CIDX_W] <= choose_inter ? inter_p_cidx : 2'd0;
      cost_h_hdr[TQ_RH_NCAND_LSB+:TQ_RH_NCAND_W] <= pre_s2_ncand;
      cost_h_hdr[TQ_RH_COST_LSB+:TQ_COST_BITS] <= win_cost;

      cost_h_modes <= 128'd0;
      cost_h_nz <= 128'd0;
      cost_h_mv <= 128'd0;
      cost_h_mvd <= 128'd0;
      for (k = 0; k < BLOCKS; k = k + 1) begin
        if (win_i4) begin
          cost_h_modes[TQ_RB_I4MODE_LSB+TQ_I4MODE_W*k+:TQ_I4MODE_W] <=
              i4_modes_r[TQ_I4MODE_W*blk_raster(
              k[3:0]
          )+:TQ_I4MODE_W];
          cost_h_modes[TQ_RB_MPM_LSB+k] <= i4_mpm_flags[blk_raster(k[3:0])];
          cost_h_modes[TQ_RB_REM_LSB+TQ_RB_REM_W*k+:TQ_RB_REM_W] <= i4_rems[TQ_RB_REM_W*blk_raster(
              k[3:0]
          )+:TQ_RB_REM_W];
        end
        cost_h_nz[TQ_RB_LUMA_NZ_LSB+NZ_W*k+:NZ_W] <= choose_inter ? inter_p_nz[NZ_W*blk_raster(
            k[3:0]
        )+:NZ_W] : win_i4 ? i4_counts[NZ_W*blk_raster(
            k[3:0]
        )+:NZ_W] : best16_counts[NZ_W*blk_raster(
            k[3:0]
        )+:NZ_W];
      end
      cost_h_nz[TQ_RB_CHROMA_NZ_LSB+:TQ_RB_CHROMA_NZ_W] <= choose_inter ? inter_p_c_nz : inter_c_nz;
      if (choose_inter) begin
        cost_h_mv[TQ_RB_MV_W-1:0]   <= inter_p_mv;
        cost_h_mvd[TQ_RB_MVD_W-1:0] <= inter_p_mvd;
      end

      for (k = 0; k < BLOCKS; k = k + 1) begin
        cost_wb_i4mode[4*k+:4] <= win_i4 ? i4_modes_r[4*k+:4] : TQ_I4_DC;
        cost_wb_nz[NZ_W*k+:NZ_W] <= choose_inter ? inter_p_nz[NZ_W*k+:NZ_W] :
            win_i4 ? i4_counts[NZ_W*k+:NZ_W] : best16_counts[NZ_W*k+:NZ_W];
        if (!choose_inter) begin
          cost_wb_mv[TQ_MVP_W*k+:TQ_MVP_W] <= {TQ_MVP_W{1'b0}};
        end else begin
          case (mv_shape)
            TQ_SHAPE_16X16: cost_wb_mv[TQ_MVP_W*k+:TQ_MVP_W] <= inter_p_mv[0+:TQ_MVP_W];
            TQ_SHAPE_16X8: cost_wb_mv[TQ_MVP_W*k+:TQ_MVP_W] <= inter_p_mv[TQ_MVP_W*k[3]+:TQ_MVP_W];
            TQ_SHAPE_8X16: cost_wb_mv[TQ_MVP_W*k+:TQ_MVP_W] <= inter_p_mv[TQ_MVP_W*k[1]+:TQ_MVP_W];
            default:
            cost_wb_mv[TQ_MVP_W*k+:TQ_MVP_W] <= inter_p_mv[TQ_MVP_W*{k[3], k[1]}+:TQ_MVP_W];
          endcase
        end
      end
      cost_wb_nz_cb <= choose_inter ? inter_p_c_nz[0+:TQ_RB_CB_NZ_W] : inter_c_nz[0+:TQ_RB_CB_NZ_W];
      cost_wb_nz_cr <= choose_inter ? inter_p_c_nz[TQ_RB_CB_NZ_W+:TQ_RB_CB_NZ_W] :
          inter_c_nz[TQ_RB_CB_NZ_W+:TQ_RB_CB_NZ_W];
      cost_wb_kind <= choose_inter ? TQ_NK_INTER : win_i4 ? TQ_NK_I4 : TQ_NK_I16;
    end
  end

endmodule
