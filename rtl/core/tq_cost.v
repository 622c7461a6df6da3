// =============================================================================
// tq_cost.v : stage-2 luma sequencer, decisions and handoff
// =============================================================================

module tq_cost (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   2:0] instance_id,
    // slot ring
    input  wire          pre_s2_valid,
    input  wire [   1:0] pre_s2_qid,
    input  wire [   2:0] pre_s2_ncand,
    input  wire [   6:0] pre_s2_flags,
    input  wire          pre_s2_abort,
    output wire          cost_s2_release,
    output wire          cost_s2_drop,
    output wire [   3:0] cost_src_blk,
    input  wire [ 127:0] pre_src_l,
    // working set
    input  wire [   5:0] ws_qp_y,
    input  wire [1535:0] ws_mf,
    input  wire [1535:0] ws_ls,
    input  wire [  15:0] ws_lambda,
    input  wire [2719:0] ws_token,
    input  wire [ 639:0] ws_level,
    input  wire [ 639:0] ws_last,
    input  wire [   7:0] ws_round_intra,
    input  wire [  31:0] ws_modebits0,
    input  wire [  31:0] ws_thr0,
    input  wire [  31:0] ws_thr1,
    input  wire [  31:0] ws_thr2,
    input  wire          ws_policy,
    input  wire          ws_ptype,
    input  wire [   2:0] ws_stream,
    input  wire [   3:0] ws_tag,
    input  wire [   7:0] ws_mbx,
    input  wire [   7:0] ws_mby,
    input  wire          ws_slice,
    input  wire [   7:0] ws_gen,
    // neighbor context
    input  wire [   3:0] nbr_avail,
    input  wire [ 127:0] nbr_top_y,
    input  wire [ 127:0] nbr_left_y,
    input  wire [   7:0] nbr_topleft_y,
    input  wire [   1:0] nbr_top_kind,
    input  wire [   1:0] nbr_left_kind,
    input  wire [  15:0] nbr_top_i4mode,
    input  wire [  15:0] nbr_left_i4mode,
    input  wire [  19:0] nbr_top_nz,
    input  wire [  19:0] nbr_left_nz,
    input  wire          nbr_wb_busy,
    // SPP ranking
    output wire [   3:0] cost_spp_blk,
    input  wire [   3:0] pre_spp_m1,
    input  wire [   3:0] pre_spp_m2,
    input  wire          pre_spp_has2,
    input  wire [  10:0] pre_spp_c1,
    input  wire [  10:0] pre_spp_c2,
    // write-back
    output wire          cost_wb_valid,
    output wire [  63:0] cost_wb_i4mode,
    output wire [  79:0] cost_wb_nz,
    output wire [  19:0] cost_wb_nz_cb,
    output wire [  19:0] cost_wb_nz_cr,
    output wire [ 447:0] cost_wb_mv,
    output wire [   1:0] cost_wb_kind,
    // predictor
    output wire          cost_mb_start,
    output wire          cost_mb_start_next,
    input  wire          ipred_ready,
    output wire          cost_ipl_valid,
    output wire          cost_ipl_i16,
    output wire [   3:0] cost_ipl_mode,
    output wire [   3:0] cost_ipl_blk,
    input  wire [ 127:0] ipred_l_pred,
    output wire          cost_ip_commit,
    output wire [   3:0] cost_ip_commit_blk,
    output wire [ 127:0] cost_ip_commit_rec,
    // chroma and inter results
    input  wire          inter_done,
    input  wire [  31:0] inter_c_cost,
    input  wire [   1:0] inter_c_mode,
    input  wire [   2:0] inter_c_buf,
    input  wire [  39:0] inter_c_nz,
    input  wire [   1:0] inter_c_cbp,
    input  wire          inter_p_valid,
    input  wire [  31:0] inter_p_cost,
    input  wire [   2:0] inter_p_type,
    input  wire [   1:0] inter_p_cidx,
    input  wire [   2:0] inter_p_lbuf,
    input  wire [   2:0] inter_p_cbuf,
    input  wire [  79:0] inter_p_nz,
    input  wire [  39:0] inter_p_c_nz,
    input  wire [   5:0] inter_p_cbp,
    input  wire [ 111:0] inter_p_mv,
    input  wire [ 119:0] inter_p_mvd,
    output wire          cost_mb_pick,
    output wire          cost_mb_intra,
    output wire          cost_mb_abort,
    output wire          cost_mb_drop,
    // pool
    input  wire          pool_la_valid,
    input  wire [   2:0] pool_la_id,
    output wire          cost_la_take,
    output wire [   7:0] cost_lfree,
    output wire          cost_pw_lev_en,
    output wire [   2:0] cost_pw_lev_buf,
    output wire [   3:0] cost_pw_lev_blk,
    output wire [ 255:0] cost_pw_lev,
    output wire          cost_pw_rec_en,
    output wire [   2:0] cost_pw_rec_buf,
    output wire [   3:0] cost_pw_rec_blk,
    output wire [ 127:0] cost_pw_rec,
    output wire          cost_pw_dc_en,
    output wire [   2:0] cost_pw_dc_buf,
    output wire [ 255:0] cost_pw_dc,
    output wire [   2:0] cost_wb_lbuf,
    output wire [   2:0] cost_wb_cbuf,
    // handoff
    output wire          cost_h_valid,
    input  wire          out_h_ready,
    output wire [   1:0] cost_h_qid,
    output wire [ 127:0] cost_h_hdr,
    output wire [ 127:0] cost_h_modes,
    output wire [ 127:0] cost_h_nz,
    output wire [ 127:0] cost_h_mv,
    output wire [ 127:0] cost_h_mvd,
    output wire          cost_h_i16,
    output wire [   2:0] cost_h_lbuf,
    output wire [   2:0] cost_h_cbuf,
    // performance
    output wire          cost_perf_done,
    output wire [  15:0] cost_perf_cycles
);

  `include "tq_defs.vh"
  `include "tq_stage2.vh"
  `include "tq_func.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer NZ_W = TQ_NZ_BITS;
  localparam integer RATE_W = TQ_RATE_BITS;
  localparam integer COST_W = TQ_COST_BITS;
  localparam integer SSD_W = TQ_SSD_BITS;

  // TQR job encodings
  localparam [1:0] DCMODE_NONE = 2'd0;
  localparam [1:0] DCMODE_LUMA = 2'd1;

  // ===========================================================================
  // MB control
  // ===========================================================================
  wire i16_done;
  wire i4_done;
  wire luma_go;
  wire abort_now;
  wire mb_setup;
  wire st_add;
  wire st_intra;
  wire st_choose;
  wire st_pick;
  wire [7:0] i16_list;
  wire [2:0] i16_count;
  wire [COST_W-1:0] lr_mb_i4;
  wire [RATE_W-1:0] mb_i16_bits;
  wire mb_pruned;
  wire mb_early;
  wire mb_nbr_exit;

  // State and abort views for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] mb_state;
  wire mb_abort;
  wire drop_now;
  /* verilator lint_on UNUSEDSIGNAL */

  tq_cost_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .pre_s2_valid      (pre_s2_valid),
      .pre_s2_abort      (pre_s2_abort),
      .nbr_wb_busy       (nbr_wb_busy),
      .ipred_ready       (ipred_ready),
      .i16_done          (i16_done),
      .i4_done           (i4_done),
      .inter_done        (inter_done),
      .out_h_ready       (out_h_ready),
      .nbr_avail         (nbr_avail),
      .ws_lambda         (ws_lambda),
      .ws_modebits0      (ws_modebits0),
      .ws_policy         (ws_policy),
      .ws_thr2           (ws_thr2),
      .mb_state          (mb_state),
      .mb_setup          (mb_setup),
      .st_add            (st_add),
      .st_intra          (st_intra),
      .st_choose         (st_choose),
      .st_pick           (st_pick),
      .luma_go           (luma_go),
      .mb_abort          (mb_abort),
      .abort_now         (abort_now),
      .drop_now          (drop_now),
      .cost_mb_start     (cost_mb_start),
      .cost_mb_start_next(cost_mb_start_next),
      .cost_mb_pick      (cost_mb_pick),
      .cost_mb_drop      (cost_mb_drop),
      .cost_wb_valid     (cost_wb_valid),
      .cost_h_valid      (cost_h_valid),
      .cost_s2_release   (cost_s2_release),
      .cost_s2_drop      (cost_s2_drop),
      .cost_perf_done    (cost_perf_done),
      .cost_perf_cycles  (cost_perf_cycles),
      .i16_list          (i16_list),
      .i16_count         (i16_count),
      .lr_mb_i4          (lr_mb_i4),
      .mb_i16_bits       (mb_i16_bits),
      .mb_pruned         (mb_pruned),
      .mb_early          (mb_early),
      .mb_nbr_exit       (mb_nbr_exit)
  );

  assign cost_mb_abort = abort_now;

  // ===========================================================================
  // Per-MB setup
  // ===========================================================================
  wire       avail_a = nbr_avail[TQ_AV_LEFT];
  wire       avail_b = nbr_avail[TQ_AV_TOP];
  wire       avail_d = nbr_avail[TQ_AV_TOPLEFT];
  wire [1:0] dc_ctx;

  // ===========================================================================
  // Issue stage (predictor request) and TQR input stage
  // ===========================================================================
  reg        issue_valid_p1;
  reg        issue_satd_p1;
  reg        issue_i16_p1;
  reg        issue_pass2_p1;
  reg        issue_slot_p1;
  reg        issue_last_p1;
  reg  [3:0] issue_mode_p1;
  reg  [3:0] issue_raster_p1;

  reg        ipl_valid_p1;
  reg        ipl_i16_p1;
  reg  [3:0] ipl_mode_p1;
  reg  [3:0] ipl_blk_p1;

  reg        issue_valid_p2;
  reg        issue_satd_p2;
  reg        issue_i16_p2;
  reg        issue_pass2_p2;
  reg        issue_slot_p2;
  reg        issue_last_p2;
  reg  [3:0] issue_mode_p2;
  reg  [3:0] issue_raster_p2;

  assign cost_ipl_valid = ipl_valid_p1;
  assign cost_ipl_i16   = ipl_i16_p1;
  assign cost_ipl_mode  = ipl_mode_p1;
  assign cost_ipl_blk   = ipl_blk_p1;
  assign cost_src_blk   = issue_raster_p1;

  reg [TQ_ITAG_W-1:0] issue_tag_p2;

  always @(*) begin
    issue_tag_p2 = {TQ_ITAG_W{1'b0}};
    issue_tag_p2[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W] = issue_mode_p2;
    issue_tag_p2[TQ_ITAG_BLK_LSB+:TQ_ITAG_BLK_W] = issue_raster_p2;
    issue_tag_p2[TQ_ITAG_I16] = issue_i16_p2;
    issue_tag_p2[TQ_ITAG_SLOT] = issue_slot_p2;
    issue_tag_p2[TQ_ITAG_LAST] = issue_last_p2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_p2 <= 1'b0;
    end else begin
      issue_valid_p2 <= issue_valid_p1;
    end
  end

  // The source block is read a cycle ahead and registered, to keep the
  // buffer's read mux out of the TQR and SATD input stages. The stage-2
  // slot of the buffer changes only between MBs, so the early read sees the
  // same MB.
  reg [TQ_BLK_W-1:0] src_p2;

  always @(posedge clk) begin
    src_p2          <= pre_src_l;
    issue_satd_p2   <= issue_satd_p1;
    issue_i16_p2    <= issue_i16_p1;
    issue_pass2_p2  <= issue_pass2_p1;
    issue_slot_p2   <= issue_slot_p1;
    issue_last_p2   <= issue_last_p1;
    issue_mode_p2   <= issue_mode_p1;
    issue_raster_p2 <= issue_raster_p1;
  end

  // ===========================================================================
  // Intra TQR, rate and SSD units
  // ===========================================================================
  wire                 lev_valid;
  wire [TQ_ITAG_W-1:0] lev_tag;
  wire                 lev_pass2;
  wire [        255:0] lev;
  wire                 rec_valid;
  wire [TQ_ITAG_W-1:0] rec_tag;
  wire [        127:0] rec;
  wire [        143:0] rec_diff;
  wire                 dc_valid;
  wire                 dc_slot;
  wire                 dc_comp;
  wire [TQ_ITAG_W-1:0] dc_tag;
  wire [        255:0] dc_lev;

  tq_tqr u_tqr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid_p2 && !issue_satd_p2),
      .in_tag   (issue_tag_p2),
      .in_pass2 (issue_pass2_p2),
      .in_dcmode(issue_i16_p2 ? DCMODE_LUMA : DCMODE_NONE),
      .in_slot  (issue_slot_p2),
      .in_blk   (issue_raster_p2),
      .in_pred  (ipred_l_pred),
      .in_src   (src_p2),
      .in_mf    (ws_mf[255:0]),
      .in_ls    (ws_ls[255:0]),
      .in_qp    (ws_qp_y),
      .in_round (ws_round_intra),
      .lev_valid(lev_valid),
      .lev_tag  (lev_tag),
      .lev_pass2(lev_pass2),
      .lev      (lev),
      .rec_valid(rec_valid),
      .rec_tag  (rec_tag),
      .rec      (rec),
      .rec_diff (rec_diff),
      .dc_valid (dc_valid),
      .dc_slot  (dc_slot),
      .dc_comp  (dc_comp),
      .dc_tag   (dc_tag),
      .dc_lev   (dc_lev)
  );

  // Levels into the rate unit: I16 pass 1 and I4 blocks first, then a held
  // luma DC block when the level stream leaves a gap
  wire lev_i16 = lev_valid && lev_tag[TQ_ITAG_I16];
  wire lev_i16_p1 = lev_i16 && !lev_pass2;
  wire lev_i4 = lev_valid && !lev_tag[TQ_ITAG_I16];

  reg [1:0] dc_pending;
  reg [255:0] dc_hold[0:1];
  wire [1:0] blk_ctx;

  wire dc_feed = !lev_i16_p1 && !lev_i4 && (|dc_pending);
  wire dc_feed_slot = !dc_pending[0];

  wire rate_in_valid = lev_i16_p1 || lev_i4 || dc_feed;
  reg [TQ_ITAG_W-1:0] dc_feed_tag;
  wire [TQ_ITAG_W-1:0] rate_in_tag = dc_feed ? dc_feed_tag : lev_tag;

  always @(*) begin
    dc_feed_tag = {TQ_ITAG_W{1'b0}};
    dc_feed_tag[TQ_ITAG_I16] = 1'b1;
    dc_feed_tag[TQ_ITAG_SLOT] = dc_feed_slot;
    dc_feed_tag[TQ_ITAG_DC] = 1'b1;
  end
  wire [2:0] rate_in_cat = dc_feed ? TQ_CAT_LUMA_DC : lev_i4 ? TQ_CAT_LUMA_4X4 : TQ_CAT_LUMA_AC;
  wire [255:0] rate_in_lev = dc_feed ? dc_hold[dc_feed_slot] : lev;

  wire rate_valid;
  wire [TQ_ITAG_W-1:0] rate_tag;
  wire [NZ_W-1:0] rate_tc;
  wire [3:0] rate_last;
  wire [RATE_W-1:0] rate_rest;
  wire [RATE_W-1:0] rate_bits;

  tq_cost_rate u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (rate_in_valid),
      .in_tag      (rate_in_tag),
      .in_cat      (rate_in_cat),
      .in_lev      (rate_in_lev),
      .in_ctx_valid(dc_feed || lev_i4),
      .in_ctx      (dc_feed ? dc_ctx : blk_ctx),
      .ws_token    (ws_token),
      .ws_level    (ws_level),
      .ws_last     (ws_last),
      .rate_valid  (rate_valid),
      .rate_tag    (rate_tag),
      .rate_tc     (rate_tc),
      .rate_last   (rate_last),
      .rate_rest   (rate_rest),
      .rate_bits   (rate_bits)
  );

  wire                 ssd_valid;
  wire [TQ_ITAG_W-1:0] ssd_tag;
  wire [    SSD_W-1:0] ssd_sum;

  tq_cost_ssd #(
      .SUM_BITS(SSD_W)
  ) u_ssd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid),
      .in_tag   (rec_tag),
      .in_diff  (rec_diff),
      .ssd_valid(ssd_valid),
      .ssd_tag  (ssd_tag),
      .ssd_sum  (ssd_sum)
  );

  // The I16 slot of an SSD is decoded as the reconstruction enters the two SSD
  // stages and follows them, so the tag never steers the slot accumulators
  reg  [1:0] rec_slot_hot;
  reg  [1:0] ssd_slot_hot;
  wire       rec_i16 = rec_valid && rec_tag[TQ_ITAG_I16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_slot_hot <= 2'b00;
      ssd_slot_hot <= 2'b00;
    end else begin
      rec_slot_hot <= {rec_i16 && rec_tag[TQ_ITAG_SLOT], rec_i16 && !rec_tag[TQ_ITAG_SLOT]};
      ssd_slot_hot <= rec_slot_hot;
    end
  end

  // Held DC blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pending <= 2'b00;
    end else begin
      if (dc_feed) dc_pending[dc_feed_slot] <= 1'b0;
      if (dc_valid) dc_pending[dc_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (dc_valid) dc_hold[dc_slot] <= dc_lev;
  end

  // ===========================================================================
  // I16 SATD (pruned policy)
  // ===========================================================================
  // Every available mode's blocks go to the predictor and then to the SATD unit
  // instead of the TQR loop. The least-SATD mode alone then runs the I16
  // sequencer.
  reg        satd_run;
  reg  [1:0] satd_index;
  reg  [3:0] satd_blk;
  reg        satd_go;
  reg  [1:0] satd_best;

  wire       satd_issue = satd_run;
  wire [2:0] satd_index_last = i16_count - 3'd1;
  wire       satd_final = (satd_blk == 4'd15) && (satd_index == satd_index_last[1:0]);
  wire [1:0] satd_issue_mode = i16_list[2*satd_index+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      satd_run   <= 1'b0;
      satd_index <= 2'd0;
      satd_blk   <= 4'd0;
    end else if (mb_setup) begin
      satd_run   <= 1'b0;
      satd_index <= 2'd0;
      satd_blk   <= 4'd0;
    end else if (luma_go && mb_pruned) begin
      satd_run <= 1'b1;
    end else if (satd_run) begin
      satd_blk <= satd_blk + 4'd1;
      if (satd_blk == 4'd15) satd_index <= satd_index + 2'd1;
      if (satd_final) satd_run <= 1'b0;
    end
  end

  wire        satd_done;
  wire [ 1:0] satd_mode;
  wire [79:0] satd_value;

  tq_cost_satd u_satd (
      .clk              (clk),
      .rst_n            (rst_n),
      .satd_clear       (mb_setup),
      .satd_in_valid    (issue_valid_p2 && issue_satd_p2),
      .satd_in_mode     (issue_mode_p2[1:0]),
      .satd_in_blk      (issue_raster_p2),
      .satd_in_mode_last(issue_raster_p2 == 4'd15),
      .satd_in_last     (issue_last_p2),
      .satd_in_pred     (ipred_l_pred),
      .satd_in_src      (src_p2),
      .satd_done        (satd_done),
      .satd_mode        (satd_mode),
      .satd_value       (satd_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      satd_go <= 1'b0;
    end else begin
      satd_go <= satd_done && mb_pruned;
    end
  end

  always @(posedge clk) begin
    if (satd_done) satd_best <= satd_mode;
  end

  wire              i16_go = mb_pruned ? satd_go : luma_go;
  wire [       7:0] i16_run_list = mb_pruned ? {4{satd_best}} : i16_list;
  wire [       2:0] i16_run_count = mb_pruned ? 3'd1 : i16_count;

  // ===========================================================================
  // I16 modes
  // ===========================================================================
  wire              i16_issue;
  wire              i16_take;
  wire              i16_iss_pass2;
  wire              i16_iss_slot;
  wire [       1:0] i16_iss_mode;
  wire [       3:0] i16_iss_blk;
  wire              i16_run;
  wire              i16_issue_done;
  wire [       5:0] i16_lev_bufs;
  wire [       5:0] i16_rec_bufs;
  wire [       7:0] i16_free;
  wire [COST_W-1:0] best16_cost;
  wire [       1:0] best16_mode;
  wire [       2:0] best16_buf;
  wire [      79:0] best16_counts;
  wire              f4_valid;
  wire              f4_slot;
  wire [COST_W-1:0] f4_cost;
  wire [       3:0] fin_mode;
  wire [       1:0] i16_dc_done;

  tq_cost_i16 u_i16 (
      .clk           (clk),
      .rst_n         (rst_n),
      .mb_setup      (mb_setup),
      .luma_go       (i16_go),
      .i16_stop      (abort_now),
      .i16_list      (i16_run_list),
      .i16_count     (i16_run_count),
      .mb_i16_bits   (mb_i16_bits),
      .avail_a       (avail_a),
      .avail_b       (avail_b),
      .nbr_top_nz    (nbr_top_nz),
      .nbr_left_nz   (nbr_left_nz),
      .ws_lambda     (ws_lambda),
      .ws_token      (ws_token),
      .pool_la_valid (pool_la_valid),
      .pool_la_id    (pool_la_id),
      .dc_valid      (dc_valid),
      .dc_slot       (dc_slot),
      .rate_valid    (rate_valid),
      .rate_tag      (rate_tag),
      .rate_tc       (rate_tc),
      .rate_rest     (rate_rest),
      .rate_bits     (rate_bits),
      .ssd_slot_hot  (ssd_slot_hot),
      .ssd_sum       (ssd_sum),
      .i16_issue     (i16_issue),
      .i16_take      (i16_take),
      .i16_iss_pass2 (i16_iss_pass2),
      .i16_iss_slot  (i16_iss_slot),
      .i16_iss_mode  (i16_iss_mode),
      .i16_iss_blk   (i16_iss_blk),
      .i16_run       (i16_run),
      .i16_issue_done(i16_issue_done),
      .i16_done      (i16_done),
      .i16_lev_bufs  (i16_lev_bufs),
      .i16_rec_bufs  (i16_rec_bufs),
      .i16_free      (i16_free),
      .best16_cost   (best16_cost),
      .best16_mode   (best16_mode),
      .best16_buf    (best16_buf),
      .best16_counts (best16_counts),
      .final_valid_p4(f4_valid),
      .final_slot_p4 (f4_slot),
      .final_cost_p4 (f4_cost),
      .fin_mode      (fin_mode),
      .i16_dc_done   (i16_dc_done),
      .dc_ctx        (dc_ctx)
  );

  // ===========================================================================
  // I4 chain
  // ===========================================================================
  wire              i4_start;
  wire              i4_issue;
  wire [       3:0] i4_iss_mode;
  wire              i4_iss_last;
  wire [       3:0] i4_iss_raster;
  wire              commit_pending;
  wire [       3:0] i4_blk;
  wire [       3:0] i4_raster;
  wire [      15:0] i4_blk_hot;
  wire [     255:0] best4_lev;
  wire [     127:0] best4_rec;
  wire              best4_take;
  wire [       2:0] i4_buf;
  wire              i4_finished;
  wire              i4_cut;
  wire              list_req;
  wire [       3:0] list_blk;
  wire              list_valid;
  wire [       8:0] list_mask;
  wire [COST_W-1:0] i4_cost;
  wire [      79:0] i4_counts;
  wire [      63:0] i4_modes_r;
  wire [      15:0] i4_mpm_flags;
  wire [      47:0] i4_rems;
  wire              j_valid;
  wire [       3:0] j_mode;
  wire [COST_W-1:0] j_cost;
  wire [       3:0] best4_mode;
  wire [COST_W-1:0] best4_cost;
  wire              mb_valid;
  wire [       3:0] mb_mode;

  tq_cost_i4 u_i4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .mb_setup       (mb_setup),
      .i4_stop        (abort_now),
      .i16_issued     (i16_issue_done && !i16_run),
      .i16_done       (i16_done),
      .best16_cost    (best16_cost),
      .lr_mb_i4       (lr_mb_i4),
      .mb_pruned      (mb_pruned),
      .mb_early       (mb_early),
      .avail_a        (avail_a),
      .avail_b        (avail_b),
      .avail_d        (avail_d),
      .nbr_top_kind   (nbr_top_kind),
      .nbr_left_kind  (nbr_left_kind),
      .nbr_top_i4mode (nbr_top_i4mode),
      .nbr_left_i4mode(nbr_left_i4mode),
      .nbr_top_nz     (nbr_top_nz),
      .nbr_left_nz    (nbr_left_nz),
      .ws_lambda      (ws_lambda),
      .ws_modebits0   (ws_modebits0),
      .pool_la_valid  (pool_la_valid),
      .pool_la_id     (pool_la_id),
      .lev_valid      (lev_valid),
      .lev_tag        (lev_tag),
      .lev            (lev),
      .rec_valid      (rec_valid),
      .rec_tag        (rec_tag),
      .rec            (rec),
      .rate_valid     (rate_valid),
      .rate_tag       (rate_tag),
      .rate_tc        (rate_tc),
      .rate_bits      (rate_bits),
      .ssd_valid      (ssd_valid),
      .ssd_tag        (ssd_tag),
      .ssd_sum        (ssd_sum),
      .i4_start       (i4_start),
      .i4_issue       (i4_issue),
      .i4_iss_mode    (i4_iss_mode),
      .i4_iss_last    (i4_iss_last),
      .i4_iss_raster  (i4_iss_raster),
      .blk_ctx        (blk_ctx),
      .list_req       (list_req),
      .list_blk       (list_blk),
      .list_valid     (list_valid),
      .list_mask      (list_mask),
      .commit_pending (commit_pending),
      .i4_blk         (i4_blk),
      .i4_blk_hot     (i4_blk_hot),
      .i4_raster      (i4_raster),
      .best4_lev      (best4_lev),
      .best4_rec      (best4_rec),
      .best4_take     (best4_take),
      .i4_buf         (i4_buf),
      .i4_finished    (i4_finished),
      .i4_cut         (i4_cut),
      .i4_cost        (i4_cost),
      .i4_counts      (i4_counts),
      .i4_modes_r     (i4_modes_r),
      .i4_mpm_flags   (i4_mpm_flags),
      .i4_rems        (i4_rems),
      .j_valid        (j_valid),
      .j_mode         (j_mode),
      .j_cost         (j_cost),
      .best4_mode     (best4_mode),
      .best4_cost     (best4_cost),
      .mb_valid       (mb_valid),
      .mb_mode        (mb_mode)
  );

  // ===========================================================================
  // Pruned-policy I4 lists
  // ===========================================================================
  tq_cost_prune u_prune (
      .clk            (clk),
      .rst_n          (rst_n),
      .mb_setup       (mb_setup),
      .mb_nbr_exit    (mb_nbr_exit),
      .ws_thr0        (ws_thr0),
      .ws_thr1        (ws_thr1),
      .avail_a        (avail_a),
      .avail_b        (avail_b),
      .avail_d        (avail_d),
      .nbr_top_y      (nbr_top_y),
      .nbr_left_y     (nbr_left_y),
      .nbr_topleft_y  (nbr_topleft_y),
      .nbr_top_kind   (nbr_top_kind),
      .nbr_left_kind  (nbr_left_kind),
      .nbr_top_i4mode (nbr_top_i4mode),
      .nbr_left_i4mode(nbr_left_i4mode),
      .cost_spp_blk   (cost_spp_blk),
      .pre_spp_m1     (pre_spp_m1),
      .pre_spp_m2     (pre_spp_m2),
      .pre_spp_has2   (pre_spp_has2),
      .pre_spp_c1     (pre_spp_c1),
      .pre_spp_c2     (pre_spp_c2),
      .list_blk       (list_blk),
      .list_req       (list_req),
      .commit         (commit_pending),
      .commit_raster  (i4_raster),
      .commit_blk_hot (i4_blk_hot),
      .commit_mode    (best4_mode),
      .commit_rec     (best4_rec),
      .cand_valid     (rec_valid && !rec_tag[TQ_ITAG_I16]),
      .cand_mode      (rec_tag[TQ_ITAG_MODE_LSB+:TQ_ITAG_MODE_W]),
      .cand_rec       (rec),
      .winner_take    (best4_take),
      .winner_mode    (j_mode),
      .chain_modes    (i4_modes_r),
      .list_valid     (list_valid),
      .list_mask      (list_mask)
  );

  assign i4_done            = i4_finished;
  assign cost_la_take       = i16_take || i4_start;
  assign cost_ip_commit     = commit_pending;
  assign cost_ip_commit_blk = i4_blk;
  assign cost_ip_commit_rec = best4_rec;

  // Issue registers for both sequencers
  reg        issue_i16;
  reg        issue_pass2;
  reg        issue_slot;
  reg        issue_last;
  reg  [3:0] issue_mode;
  reg  [3:0] issue_raster;

  wire       issue_any = satd_issue || i16_issue || i4_issue;
  wire       issue_request = issue_any && !issue_pass2;

  always @(*) begin
    if (satd_issue) begin
      issue_i16    = 1'b1;
      issue_pass2  = 1'b0;
      issue_slot   = 1'b0;
      issue_last   = satd_final;
      issue_mode   = {2'd0, satd_issue_mode};
      issue_raster = satd_blk;
    end else if (i16_issue) begin
      issue_i16    = 1'b1;
      issue_pass2  = i16_iss_pass2;
      issue_slot   = i16_iss_slot;
      issue_last   = 1'b0;
      issue_mode   = {2'd0, i16_iss_mode};
      issue_raster = i16_iss_blk;
    end else begin
      issue_i16    = 1'b0;
      issue_pass2  = 1'b0;
      issue_slot   = 1'b0;
      issue_last   = i4_iss_last;
      issue_mode   = i4_iss_mode;
      issue_raster = i4_iss_raster;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_p1 <= 1'b0;
      ipl_valid_p1   <= 1'b0;
    end else begin
      issue_valid_p1 <= issue_any;
      ipl_valid_p1   <= issue_request;
    end
  end

  always @(posedge clk) begin
    issue_satd_p1   <= satd_issue;
    issue_i16_p1    <= issue_i16;
    issue_pass2_p1  <= issue_pass2;
    issue_slot_p1   <= issue_slot;
    issue_last_p1   <= issue_last;
    issue_mode_p1   <= issue_mode;
    issue_raster_p1 <= issue_raster;
  end

  // The predictor request has flops of its own, loaded only by a request, so
  // that the predictor sees a registered position and the issue flops keep
  // their fan-out to the source buffer and the TQR input stage.
  always @(posedge clk) begin
    if (issue_request) begin
      ipl_i16_p1  <= issue_i16;
      ipl_mode_p1 <= issue_mode;
      ipl_blk_p1  <= raster_blk(issue_raster);
    end
  end

  // ===========================================================================
  // Pool writes
  // ===========================================================================
  assign cost_pw_lev_en  = lev_i16_p1 || commit_pending;
  assign cost_pw_lev_buf = commit_pending ? i4_buf : i16_lev_bufs[3*lev_tag[TQ_ITAG_SLOT]+:3];
  assign cost_pw_lev_blk = commit_pending ? i4_raster : lev_tag[TQ_ITAG_BLK_LSB+:TQ_ITAG_BLK_W];
  assign cost_pw_lev     = commit_pending ? best4_lev : lev;

  assign cost_pw_rec_en  = (rec_valid && rec_tag[TQ_ITAG_I16]) || commit_pending;
  assign cost_pw_rec_buf = commit_pending ? i4_buf : i16_rec_bufs[3*rec_tag[TQ_ITAG_SLOT]+:3];
  assign cost_pw_rec_blk = commit_pending ? i4_raster : rec_tag[TQ_ITAG_BLK_LSB+:TQ_ITAG_BLK_W];
  assign cost_pw_rec     = commit_pending ? best4_rec : rec;

  assign cost_pw_dc_en   = dc_valid;
  assign cost_pw_dc_buf  = i16_lev_bufs[3*dc_slot+:3];
  assign cost_pw_dc      = dc_lev;

  // ===========================================================================
  // MB decision and record
  // ===========================================================================
  wire [       7:0] mb_free;
  wire [COST_W-1:0] mb_cost_i4;
  wire [COST_W-1:0] mb_cost_i16;
  wire [COST_W-1:0] win_cost;
  wire [       2:0] win_type;

  tq_cost_mb u_mb (
      .clk           (clk),
      .rst_n         (rst_n),
      .instance_id   (instance_id),
      .st_add        (st_add),
      .st_intra      (st_intra),
      .st_choose     (st_choose),
      .st_pick       (st_pick),
      .st_drop       (cost_mb_drop),
      .i4_cost       (i4_cost),
      .i4_buf        (i4_buf),
      .i4_cut        (i4_cut),
      .i4_counts     (i4_counts),
      .i4_modes_r    (i4_modes_r),
      .i4_mpm_flags  (i4_mpm_flags),
      .i4_rems       (i4_rems),
      .best16_cost   (best16_cost),
      .best16_mode   (best16_mode),
      .best16_buf    (best16_buf),
      .best16_counts (best16_counts),
      .pre_s2_qid    (pre_s2_qid),
      .pre_s2_ncand  (pre_s2_ncand),
      .pre_s2_flags  (pre_s2_flags),
      .ws_qp_y       (ws_qp_y),
      .ws_ptype      (ws_ptype),
      .ws_stream     (ws_stream),
      .ws_tag        (ws_tag),
      .ws_mbx        (ws_mbx),
      .ws_mby        (ws_mby),
      .ws_slice      (ws_slice),
      .ws_gen        (ws_gen),
      .inter_c_cost  (inter_c_cost),
      .inter_c_mode  (inter_c_mode),
      .inter_c_buf   (inter_c_buf),
      .inter_c_nz    (inter_c_nz),
      .inter_c_cbp   (inter_c_cbp),
      .inter_p_valid (inter_p_valid),
      .inter_p_cost  (inter_p_cost),
      .inter_p_type  (inter_p_type),
      .inter_p_cidx  (inter_p_cidx),
      .inter_p_lbuf  (inter_p_lbuf),
      .inter_p_cbuf  (inter_p_cbuf),
      .inter_p_nz    (inter_p_nz),
      .inter_p_c_nz  (inter_p_c_nz),
      .inter_p_cbp   (inter_p_cbp),
      .inter_p_mv    (inter_p_mv),
      .inter_p_mvd   (inter_p_mvd),
      .cost_mb_intra (cost_mb_intra),
      .mb_free       (mb_free),
      .mb_cost_i4    (mb_cost_i4),
      .mb_cost_i16   (mb_cost_i16),
      .win_cost      (win_cost),
      .win_type      (win_type),
      .cost_wb_lbuf  (cost_wb_lbuf),
      .cost_wb_cbuf  (cost_wb_cbuf),
      .cost_wb_i4mode(cost_wb_i4mode),
      .cost_wb_nz    (cost_wb_nz),
      .cost_wb_nz_cb (cost_wb_nz_cb),
      .cost_wb_nz_cr (cost_wb_nz_cr),
      .cost_wb_mv    (cost_wb_mv),
      .cost_wb_kind  (cost_wb_kind),
      .cost_h_qid    (cost_h_qid),
      .cost_h_hdr    (cost_h_hdr),
      .cost_h_modes  (cost_h_modes),
      .cost_h_nz     (cost_h_nz),
      .cost_h_mv     (cost_h_mv),
      .cost_h_mvd    (cost_h_mvd),
      .cost_h_i16    (cost_h_i16),
      .cost_h_lbuf   (cost_h_lbuf),
      .cost_h_cbuf   (cost_h_cbuf)
  );

  assign cost_lfree = i16_free | mb_free;

  // Lists 1 to 5 serve the chroma and inter paths; the DC component and tag,
  // and the last scan position, are not needed here. DC is always available, so
  // the last SATD mode index fits two bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{
    ws_mf[1535:256], ws_ls[1535:256], dc_comp, dc_tag, rate_last, satd_index_last[2]
  };

  // Decision views read only by the bound checker
  wire unused_views = ^{
    f4_valid,
    f4_slot,
    f4_cost,
    fin_mode,
    i16_dc_done,
    j_valid,
    j_mode,
    j_cost,
    best4_mode,
    best4_cost,
    mb_valid,
    mb_mode,
    mb_cost_i4,
    mb_cost_i16,
    win_cost,
    win_type,
    satd_value
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
