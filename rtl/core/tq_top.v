// =============================================================================
// tq_top.v : engine top level
// =============================================================================

module tq_top (
    clk,
    rst_n,
    instance_id,
    irq,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    s_src_tvalid,
    s_src_tready,
    s_src_tdata,
    s_src_tlast,
    s_cand_tvalid,
    s_cand_tready,
    s_cand_tdata,
    s_cand_tlast,
    m_rec_tvalid,
    m_rec_tready,
    m_rec_tdata,
    m_rec_tlast,
    m_pix_tvalid,
    m_pix_tready,
    m_pix_tdata,
    m_pix_tlast
);

  `include "tq_defs.vh"

  localparam integer BUF_W = 3;
  localparam integer POOL_BUFS = 8;
  localparam integer QID_W = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [TQ_ID_W-1:0] instance_id;
  output wire irq;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [TQ_PADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // source and candidate streams
  input wire s_src_tvalid;
  output wire s_src_tready;
  input wire [TQ_SRC_W-1:0] s_src_tdata;
  input wire s_src_tlast;
  input wire s_cand_tvalid;
  output wire s_cand_tready;
  input wire [TQ_CAND_W-1:0] s_cand_tdata;
  input wire s_cand_tlast;

  // record and pixel streams
  output wire m_rec_tvalid;
  input wire m_rec_tready;
  output wire [TQ_REC_W-1:0] m_rec_tdata;
  output wire m_rec_tlast;
  output wire m_pix_tvalid;
  input wire m_pix_tready;
  output wire [TQ_PIX_W-1:0] m_pix_tdata;
  output wire m_pix_tlast;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  tq_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Input buffers
  // ---------------------------------------------------------------------------
  // Both input streams pass through a register buffer whose TREADY is a flop held low in
  // reset, so no port accepts a transfer while the engine is in reset. The source buffer
  // passes a packet head on in the cycle after its port transfer, as the register file
  // pipelines its APB requests by one cycle too. The marker backlog therefore holds
  // descriptors at the port, where it is seen two cycles ahead, and not in tq_pre, which
  // must take every head the buffer passes on.
  wire out_mk_hold;
  wire src_tvalid;
  wire src_tready;
  wire [TQ_SRC_W-1:0] src_tdata;
  wire src_tlast;
  wire cand_tvalid;
  wire cand_tready;
  wire [TQ_CAND_W-1:0] cand_tdata;
  wire cand_tlast;

  tq_axis_skid #(
      .WIDTH    (TQ_SRC_W),
      .HEAD_GATE(1)
  ) u_src_skid (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .s_tvalid    (s_src_tvalid),
      .s_tready    (s_src_tready),
      .s_tdata     (s_src_tdata),
      .s_tlast     (s_src_tlast),
      .m_tvalid    (src_tvalid),
      .m_tready    (src_tready),
      .m_tdata     (src_tdata),
      .m_tlast     (src_tlast),
      .m_head_ready(src_tready && !out_mk_hold)
  );

  // Descriptor fields for the register file
  wire [TQ_STREAM_W-1:0] src_desc_stream = src_tdata[TQ_SD_STREAM_LSB+:TQ_STREAM_W];
  wire [TQ_TAG_W-1:0] src_desc_tag = src_tdata[TQ_SD_TAG_LSB+:TQ_TAG_W];
  wire [TQ_MBX_W-1:0] src_desc_mbx = src_tdata[TQ_SD_MBX_LSB+:TQ_MBX_W];
  wire [TQ_MBY_W-1:0] src_desc_mby = src_tdata[TQ_SD_MBY_LSB+:TQ_MBY_W];
  wire [TQ_QPD_W-1:0] src_desc_qpd = src_tdata[TQ_SD_QPD_LSB+:TQ_QPD_W];

  tq_axis_skid #(
      .WIDTH    (TQ_CAND_W),
      .HEAD_GATE(0)
  ) u_cand_skid (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .s_tvalid    (s_cand_tvalid),
      .s_tready    (s_cand_tready),
      .s_tdata     (s_cand_tdata),
      .s_tlast     (s_cand_tlast),
      .m_tvalid    (cand_tvalid),
      .m_tready    (cand_tready),
      .m_tdata     (cand_tdata),
      .m_tlast     (cand_tlast),
      .m_head_ready(1'b0)
  );

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  wire regs_dq_ready;
  wire regs_rsp_valid;
  wire regs_rsp_drop;
  wire [QID_W-1:0] regs_rsp_qid;
  wire [TQ_WIDTH_MB_W-1:0] regs_rsp_width;
  wire [TQ_HEIGHT_MB_W-1:0] regs_rsp_height;
  wire regs_rsp_ptype;
  wire [TQ_STREAMS * TQ_TAG_W-1:0] regs_last_tag;
  wire [TQ_STREAMS-1:0] regs_tag_valid;
  wire [1:0] regs_ws_done;
  wire [TQ_QP_W-1:0] ws_qp_y;
  wire [TQ_QP_W-1:0] ws_qp_cb;
  wire [TQ_QP_W-1:0] ws_qp_cr;
  wire [TQ_LISTS * TQ_BLKLEV_W-1:0] ws_mf;
  wire [TQ_LISTS * TQ_BLKLEV_W-1:0] ws_ls;
  wire [TQ_LAMBDA_BITS-1:0] ws_lambda;
  wire [TQ_TOKEN_ENTRIES * 8-1:0] ws_token;
  wire [TQ_LEVEL_ENTRIES * 8-1:0] ws_level;
  wire [TQ_LAST_ENTRIES * 8-1:0] ws_last;
  wire [7:0] ws_round_intra;
  wire [7:0] ws_round_inter;
  wire [31:0] ws_modebits0;
  wire [31:0] ws_modebits1;
  wire [31:0] ws_modebits2;
  wire [31:0] ws_thr0;
  wire [31:0] ws_thr1;
  wire [31:0] ws_thr2;
  wire ws_policy;
  wire ws_ptype;
  wire [TQ_WIDTH_MB_W-1:0] ws_width;
  wire [TQ_HEIGHT_MB_W-1:0] ws_height;
  wire [TQ_STREAM_W-1:0] ws_stream;
  wire [TQ_TAG_W-1:0] ws_tag;
  wire [TQ_MBX_W-1:0] ws_mbx;
  wire [TQ_MBY_W-1:0] ws_mby;
  wire ws_slice;
  wire [TQ_GEN_W-1:0] ws_gen;
  wire [QID_W-1:0] ws_qid;
  wire regs_abort_valid;
  wire [TQ_STREAM_W-1:0] regs_abort_stream;
  wire [TQ_TAG_W-1:0] regs_abort_tag;
  wire [TQ_GEN_W-1:0] regs_abort_gen;
  wire pre_desc_valid;
  wire pre_desc_slice;
  wire pre_dq_drop;
  wire [QID_W-1:0] pre_dq_qid;
  wire pre_s1_start;
  wire pre_s1_slot;
  wire [QID_W-1:0] pre_s1_qid;
  wire [TQ_MBX_W-1:0] pre_s1_mbx;
  wire [TQ_MBY_W-1:0] pre_s1_mby;
  wire pre_s1_slice;
  wire [TQ_WIDTH_MB_W-1:0] pre_s1_width;
  wire [TQ_HEIGHT_MB_W-1:0] pre_s1_height;
  wire pre_s2_valid;
  wire pre_s2_slot;
  wire pre_s2_slot_ws;
  wire [QID_W-1:0] pre_s2_qid;
  wire [2:0] pre_s2_ncand;
  wire [TQ_FLAG_W-1:0] pre_s2_flags;
  wire pre_s2_abort;
  wire pre_abort_valid;
  wire [TQ_STREAM_W-1:0] pre_abort_stream;
  wire [TQ_TAG_W-1:0] pre_abort_tag;
  wire regs_abort_ack;
  wire [TQ_MAX_CANDS * (2 + TQ_MAX_CANDS * TQ_MVP_W)-1:0] pre_s2_cand_hdr;
  wire [TQ_BLK_W-1:0] pre_src_l;
  wire [TQ_BLK_W-1:0] pre_src_x;
  wire [TQ_BLK_W-1:0] pre_cand_data;
  wire pre_ev_cand_ignored;
  wire pre_ev_cand_missing;
  wire pre_ev_cand_framing;
  wire pre_ev_src_malformed;
  wire [TQ_STREAM_W-1:0] pre_ev_stream;
  wire [1:0] nbr_fetch_done;
  wire [2:0] nbr_s1_avail;
  wire [3:0] nbr_avail;
  wire [TQ_BLK_W-1:0] nbr_top_y;
  wire [31:0] nbr_topright_y;
  wire [7:0] nbr_topleft_y;
  wire [TQ_BLK_W-1:0] nbr_left_y;
  wire [63:0] nbr_top_cb;
  wire [63:0] nbr_top_cr;
  wire [63:0] nbr_left_cb;
  wire [63:0] nbr_left_cr;
  wire [7:0] nbr_topleft_cb;
  wire [7:0] nbr_topleft_cr;
  wire [TQ_KIND_W-1:0] nbr_top_kind;
  wire [TQ_KIND_W-1:0] nbr_left_kind;
  wire [TQ_KIND_W-1:0] nbr_topright_kind;
  wire [TQ_KIND_W-1:0] nbr_topleft_kind;
  wire [4 * TQ_I4MODE_W-1:0] nbr_top_i4mode;
  wire [4 * TQ_I4MODE_W-1:0] nbr_left_i4mode;
  wire [4 * TQ_NZ_BITS-1:0] nbr_top_nz;
  wire [4 * TQ_NZ_BITS-1:0] nbr_left_nz;
  wire [2 * TQ_NZ_BITS-1:0] nbr_top_nz_cb;
  wire [2 * TQ_NZ_BITS-1:0] nbr_top_nz_cr;
  wire [2 * TQ_NZ_BITS-1:0] nbr_left_nz_cb;
  wire [2 * TQ_NZ_BITS-1:0] nbr_left_nz_cr;
  wire [4 * TQ_MVP_W-1:0] nbr_top_mv;
  wire [4 * TQ_MVP_W-1:0] nbr_left_mv;
  wire [TQ_MVP_W-1:0] nbr_topright_mv;
  wire [TQ_MVP_W-1:0] nbr_topleft_mv;
  wire nbr_wb_busy;
  wire ipred_ready;
  wire ipred_l_valid;
  wire [TQ_BLK_W-1:0] ipred_l_pred;
  wire ipred_c_valid;
  wire [TQ_BLK_W-1:0] ipred_c_pred;
  wire cost_s2_release;
  wire cost_s2_drop;
  wire [3:0] cost_src_blk;
  wire [3:0] cost_spp_blk;
  wire [3:0] pre_spp_m1;
  wire [3:0] pre_spp_m2;
  wire pre_spp_has2;
  wire [10:0] pre_spp_c1;
  wire [10:0] pre_spp_c2;
  wire cost_wb_valid;
  wire [16 * TQ_I4MODE_W-1:0] cost_wb_i4mode;
  wire [16 * TQ_NZ_BITS-1:0] cost_wb_nz;
  wire [4 * TQ_NZ_BITS-1:0] cost_wb_nz_cb;
  wire [4 * TQ_NZ_BITS-1:0] cost_wb_nz_cr;
  wire [16 * TQ_MVP_W-1:0] cost_wb_mv;
  wire [TQ_KIND_W-1:0] cost_wb_kind;
  wire cost_mb_start;
  wire cost_mb_start_next;
  wire cost_ipl_valid;
  wire cost_ipl_i16;
  wire [3:0] cost_ipl_mode;
  wire [3:0] cost_ipl_blk;
  wire cost_ip_commit;
  wire [3:0] cost_ip_commit_blk;
  wire [TQ_BLK_W-1:0] cost_ip_commit_rec;
  wire cost_mb_pick;
  wire cost_mb_intra;
  wire cost_mb_abort;
  wire cost_mb_drop;
  wire cost_la_take;
  wire [POOL_BUFS-1:0] cost_lfree;
  wire cost_pw_lev_en;
  wire [BUF_W-1:0] cost_pw_lev_buf;
  wire [3:0] cost_pw_lev_blk;
  wire [TQ_BLKLEV_W-1:0] cost_pw_lev;
  wire cost_pw_rec_en;
  wire [BUF_W-1:0] cost_pw_rec_buf;
  wire [3:0] cost_pw_rec_blk;
  wire [TQ_BLK_W-1:0] cost_pw_rec;
  wire cost_pw_dc_en;
  wire [BUF_W-1:0] cost_pw_dc_buf;
  wire [TQ_BLKLEV_W-1:0] cost_pw_dc;
  wire [BUF_W-1:0] cost_wb_lbuf;
  wire [BUF_W-1:0] cost_wb_cbuf;
  wire cost_h_valid;
  wire [QID_W-1:0] cost_h_qid;
  wire [TQ_REC_W-1:0] cost_h_hdr;
  wire [TQ_REC_W-1:0] cost_h_modes;
  wire [TQ_REC_W-1:0] cost_h_nz;
  wire [TQ_REC_W-1:0] cost_h_mv;
  wire [TQ_REC_W-1:0] cost_h_mvd;
  wire cost_h_i16;
  wire [BUF_W-1:0] cost_h_lbuf;
  wire [BUF_W-1:0] cost_h_cbuf;
  wire cost_perf_done;
  wire [15:0] cost_perf_cycles;
  wire [4:0] inter_src_blk;
  wire inter_cand_rd;
  wire [1:0] inter_cand_idx;
  wire [4:0] inter_cand_beat;
  wire inter_ipc_valid;
  wire [1:0] inter_ipc_mode;
  wire [2:0] inter_ipc_blk;
  wire inter_lb_take;
  wire inter_cb_take;
  wire [POOL_BUFS-1:0] inter_lfree;
  wire [POOL_BUFS-1:0] inter_cfree;
  wire inter_pw_lev_en;
  wire inter_pw_lev_chroma;
  wire [BUF_W-1:0] inter_pw_lev_buf;
  wire [3:0] inter_pw_lev_blk;
  wire [TQ_BLKLEV_W-1:0] inter_pw_lev;
  wire inter_pw_rec_en;
  wire inter_pw_rec_chroma;
  wire [BUF_W-1:0] inter_pw_rec_buf;
  wire [3:0] inter_pw_rec_blk;
  wire [TQ_BLK_W-1:0] inter_pw_rec;
  wire inter_pw_dc_en;
  wire inter_pw_dc_comp;
  wire [BUF_W-1:0] inter_pw_dc_buf;
  wire [4 * TQ_LEV_BITS-1:0] inter_pw_dc;
  wire inter_done;
  wire [TQ_COST_BITS-1:0] inter_c_cost;
  wire [1:0] inter_c_mode;
  wire [BUF_W-1:0] inter_c_buf;
  wire [8 * TQ_NZ_BITS-1:0] inter_c_nz;
  wire [1:0] inter_c_cbp;
  wire inter_p_valid;
  wire [TQ_COST_BITS-1:0] inter_p_cost;
  wire [2:0] inter_p_type;
  wire [1:0] inter_p_cidx;
  wire [BUF_W-1:0] inter_p_lbuf;
  wire [BUF_W-1:0] inter_p_cbuf;
  wire [16 * TQ_NZ_BITS-1:0] inter_p_nz;
  wire [8 * TQ_NZ_BITS-1:0] inter_p_c_nz;
  wire [5:0] inter_p_cbp;
  wire [4 * TQ_MVP_W-1:0] inter_p_mv;
  wire [TQ_MAX_CANDS * 2 * TQ_MVD_W-1:0] inter_p_mvd;
  wire pool_la_valid;
  wire [BUF_W-1:0] pool_la_id;
  wire pool_lb_valid;
  wire [BUF_W-1:0] pool_lb_id;
  wire pool_cb_valid;
  wire [BUF_W-1:0] pool_cb_id;
  wire [TQ_BLKLEV_W-1:0] pool_rd_llev;
  wire [TQ_BLKLEV_W-1:0] pool_rd_clev;
  wire [TQ_BLKLEV_W-1:0] pool_rd_ldc;
  wire [TQ_BLK_W-1:0] pool_rd_cdc;
  wire [TQ_BLK_W-1:0] pool_px_lrow;
  wire [TQ_BLK_W-1:0] pool_px_crow;
  wire [TQ_BLK_W-1:0] pool_wb_bottom_y;
  wire [TQ_BLK_W-1:0] pool_wb_right_y;
  wire [63:0] pool_wb_bottom_cb;
  wire [63:0] pool_wb_bottom_cr;
  wire [63:0] pool_wb_right_cb;
  wire [63:0] pool_wb_right_cr;
  wire out_h_ready;
  wire [BUF_W-1:0] out_rd_lbuf;
  wire [3:0] out_rd_lblk;
  wire [BUF_W-1:0] out_rd_cbuf;
  wire [2:0] out_rd_cblk;
  wire [BUF_W-1:0] out_px_lbuf;
  wire [3:0] out_px_row;
  wire [BUF_W-1:0] out_px_cbuf;
  wire [2:0] out_px_crow;
  wire [POOL_BUFS-1:0] out_lfree;
  wire [POOL_BUFS-1:0] out_cfree;
  wire out_dq_retire;
  wire [QID_W-1:0] out_dq_qid;

  // Unit outputs without a consumer. The predictor's valid flags, the picture size and
  // the queue entry are implied by the sequencers, and each unit has its own copy of the
  // stage-2 slot.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{
    ws_width,
    ws_height,
    ws_qid,
    pre_s1_height,
    pre_s2_slot,
    ipred_l_valid,
    ipred_c_valid
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  tq_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .irq                 (irq),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_dq_ready       (regs_dq_ready),
      .pre_desc_valid      (pre_desc_valid),
      .src_desc_stream     (src_desc_stream),
      .src_desc_tag        (src_desc_tag),
      .src_desc_mbx        (src_desc_mbx),
      .src_desc_mby        (src_desc_mby),
      .pre_desc_slice      (pre_desc_slice),
      .src_desc_qpd        (src_desc_qpd),
      .regs_rsp_valid      (regs_rsp_valid),
      .regs_rsp_drop       (regs_rsp_drop),
      .regs_rsp_qid        (regs_rsp_qid),
      .regs_rsp_width      (regs_rsp_width),
      .regs_rsp_height     (regs_rsp_height),
      .regs_rsp_ptype      (regs_rsp_ptype),
      .pre_dq_drop         (pre_dq_drop),
      .pre_dq_qid          (pre_dq_qid),
      .out_dq_retire       (out_dq_retire),
      .out_dq_qid          (out_dq_qid),
      .regs_last_tag       (regs_last_tag),
      .regs_tag_valid      (regs_tag_valid),
      .pre_s1_start        (pre_s1_start),
      .pre_s1_slot         (pre_s1_slot),
      .pre_s1_qid          (pre_s1_qid),
      .pre_s2_slot         (pre_s2_slot_ws),
      .regs_ws_done        (regs_ws_done),
      .ws_qp_y             (ws_qp_y),
      .ws_qp_cb            (ws_qp_cb),
      .ws_qp_cr            (ws_qp_cr),
      .ws_mf               (ws_mf),
      .ws_ls               (ws_ls),
      .ws_lambda           (ws_lambda),
      .ws_token            (ws_token),
      .ws_level            (ws_level),
      .ws_last             (ws_last),
      .ws_round_intra      (ws_round_intra),
      .ws_round_inter      (ws_round_inter),
      .ws_modebits0        (ws_modebits0),
      .ws_modebits1        (ws_modebits1),
      .ws_modebits2        (ws_modebits2),
      .ws_thr0             (ws_thr0),
      .ws_thr1             (ws_thr1),
      .ws_thr2             (ws_thr2),
      .ws_policy           (ws_policy),
      .ws_ptype            (ws_ptype),
      .ws_width            (ws_width),
      .ws_height           (ws_height),
      .ws_stream           (ws_stream),
      .ws_tag              (ws_tag),
      .ws_mbx              (ws_mbx),
      .ws_mby              (ws_mby),
      .ws_slice            (ws_slice),
      .ws_gen              (ws_gen),
      .ws_qid              (ws_qid),
      .pre_ev_cand_ignored (pre_ev_cand_ignored),
      .pre_ev_cand_missing (pre_ev_cand_missing),
      .pre_ev_cand_framing (pre_ev_cand_framing),
      .pre_ev_src_malformed(pre_ev_src_malformed),
      .pre_ev_stream       (pre_ev_stream),
      .cost_perf_done      (cost_perf_done),
      .cost_perf_cycles    (cost_perf_cycles),
      .pre_abort_valid     (pre_abort_valid),
      .pre_abort_stream    (pre_abort_stream),
      .pre_abort_tag       (pre_abort_tag),
      .regs_abort_ack      (regs_abort_ack),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .regs_abort_gen      (regs_abort_gen)
  );

  // ---------------------------------------------------------------------------
  // Stage-1 ingest
  // ---------------------------------------------------------------------------
  tq_pre u_pre (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_src_tvalid        (src_tvalid),
      .s_src_tready        (src_tready),
      .s_src_tdata         (src_tdata),
      .s_src_tlast         (src_tlast),
      .s_cand_tvalid       (cand_tvalid),
      .s_cand_tready       (cand_tready),
      .s_cand_tdata        (cand_tdata),
      .s_cand_tlast        (cand_tlast),
      .regs_dq_ready       (regs_dq_ready),
      .pre_desc_valid      (pre_desc_valid),
      .pre_desc_slice      (pre_desc_slice),
      .regs_rsp_valid      (regs_rsp_valid),
      .regs_rsp_drop       (regs_rsp_drop),
      .regs_rsp_qid        (regs_rsp_qid),
      .regs_rsp_width      (regs_rsp_width),
      .regs_rsp_height     (regs_rsp_height),
      .regs_rsp_ptype      (regs_rsp_ptype),
      .pre_dq_drop         (pre_dq_drop),
      .pre_dq_qid          (pre_dq_qid),
      .regs_last_tag       (regs_last_tag),
      .regs_tag_valid      (regs_tag_valid),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .pre_abort_valid     (pre_abort_valid),
      .pre_abort_stream    (pre_abort_stream),
      .pre_abort_tag       (pre_abort_tag),
      .regs_abort_ack      (regs_abort_ack),
      .out_mk_hold         (1'b0),
      .pre_s1_start        (pre_s1_start),
      .pre_s1_slot         (pre_s1_slot),
      .pre_s1_qid          (pre_s1_qid),
      .pre_s1_mbx          (pre_s1_mbx),
      .pre_s1_mby          (pre_s1_mby),
      .pre_s1_slice        (pre_s1_slice),
      .pre_s1_width        (pre_s1_width),
      .pre_s1_height       (pre_s1_height),
      .regs_ws_done        (regs_ws_done),
      .nbr_fetch_done      (nbr_fetch_done),
      .nbr_s1_avail        (nbr_s1_avail),
      .pre_s2_valid        (pre_s2_valid),
      .pre_s2_slot         (pre_s2_slot),
      .pre_s2_slot_ws      (pre_s2_slot_ws),
      .pre_s2_qid          (pre_s2_qid),
      .pre_s2_ncand        (pre_s2_ncand),
      .pre_s2_flags        (pre_s2_flags),
      .pre_s2_cand_hdr     (pre_s2_cand_hdr),
      .pre_s2_abort        (pre_s2_abort),
      .cost_s2_release     (cost_s2_release),
      .cost_s2_drop        (cost_s2_drop),
      .cost_src_blk        (cost_src_blk),
      .pre_src_l           (pre_src_l),
      .inter_src_blk       (inter_src_blk),
      .pre_src_x           (pre_src_x),
      .inter_cand_rd       (inter_cand_rd),
      .inter_cand_idx      (inter_cand_idx),
      .inter_cand_beat     (inter_cand_beat),
      .pre_cand_data       (pre_cand_data),
      .cost_spp_blk        (cost_spp_blk),
      .pre_spp_m1          (pre_spp_m1),
      .pre_spp_m2          (pre_spp_m2),
      .pre_spp_has2        (pre_spp_has2),
      .pre_spp_c1          (pre_spp_c1),
      .pre_spp_c2          (pre_spp_c2),
      .pre_ev_cand_ignored (pre_ev_cand_ignored),
      .pre_ev_cand_missing (pre_ev_cand_missing),
      .pre_ev_cand_framing (pre_ev_cand_framing),
      .pre_ev_src_malformed(pre_ev_src_malformed),
      .pre_ev_stream       (pre_ev_stream)
  );

  // ---------------------------------------------------------------------------
  // Neighbor context
  // ---------------------------------------------------------------------------
  tq_nbr u_nbr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .pre_s1_start      (pre_s1_start),
      .pre_s1_slot       (pre_s1_slot),
      .pre_s1_mbx        (pre_s1_mbx),
      .pre_s1_mby        (pre_s1_mby),
      .pre_s1_slice      (pre_s1_slice),
      .pre_s1_width      (pre_s1_width),
      .nbr_fetch_done    (nbr_fetch_done),
      .nbr_s1_avail      (nbr_s1_avail),
      .pre_s2_slot_ws    (pre_s2_slot_ws),
      .cost_mb_start_next(cost_mb_start_next),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_topright_y    (nbr_topright_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_top_cb        (nbr_top_cb),
      .nbr_top_cr        (nbr_top_cr),
      .nbr_left_cb       (nbr_left_cb),
      .nbr_left_cr       (nbr_left_cr),
      .nbr_topleft_cb    (nbr_topleft_cb),
      .nbr_topleft_cr    (nbr_topleft_cr),
      .nbr_top_kind      (nbr_top_kind),
      .nbr_left_kind     (nbr_left_kind),
      .nbr_topright_kind (nbr_topright_kind),
      .nbr_topleft_kind  (nbr_topleft_kind),
      .nbr_top_i4mode    (nbr_top_i4mode),
      .nbr_left_i4mode   (nbr_left_i4mode),
      .nbr_top_nz        (nbr_top_nz),
      .nbr_left_nz       (nbr_left_nz),
      .nbr_top_nz_cb     (nbr_top_nz_cb),
      .nbr_top_nz_cr     (nbr_top_nz_cr),
      .nbr_left_nz_cb    (nbr_left_nz_cb),
      .nbr_left_nz_cr    (nbr_left_nz_cr),
      .nbr_top_mv        (nbr_top_mv),
      .nbr_left_mv       (nbr_left_mv),
      .nbr_topright_mv   (nbr_topright_mv),
      .nbr_topleft_mv    (nbr_topleft_mv),
      .cost_wb_valid     (cost_wb_valid),
      .nbr_wb_busy       (nbr_wb_busy),
      .pool_wb_bottom_y  (pool_wb_bottom_y),
      .pool_wb_right_y   (pool_wb_right_y),
      .pool_wb_bottom_cb (pool_wb_bottom_cb),
      .pool_wb_bottom_cr (pool_wb_bottom_cr),
      .pool_wb_right_cb  (pool_wb_right_cb),
      .pool_wb_right_cr  (pool_wb_right_cr),
      .cost_wb_i4mode    (cost_wb_i4mode),
      .cost_wb_nz        (cost_wb_nz),
      .cost_wb_nz_cb     (cost_wb_nz_cb),
      .cost_wb_nz_cr     (cost_wb_nz_cr),
      .cost_wb_mv        (cost_wb_mv),
      .cost_wb_kind      (cost_wb_kind)
  );

  // ---------------------------------------------------------------------------
  // Intra predictor
  // ---------------------------------------------------------------------------
  tq_ipred u_ipred (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cost_mb_start     (cost_mb_start),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_topright_y    (nbr_topright_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_top_cb        (nbr_top_cb),
      .nbr_top_cr        (nbr_top_cr),
      .nbr_left_cb       (nbr_left_cb),
      .nbr_left_cr       (nbr_left_cr),
      .nbr_topleft_cb    (nbr_topleft_cb),
      .nbr_topleft_cr    (nbr_topleft_cr),
      .ipred_ready       (ipred_ready),
      .cost_ipl_valid    (cost_ipl_valid),
      .cost_ipl_i16      (cost_ipl_i16),
      .cost_ipl_mode     (cost_ipl_mode),
      .cost_ipl_blk      (cost_ipl_blk),
      .ipred_l_valid     (ipred_l_valid),
      .ipred_l_pred      (ipred_l_pred),
      .cost_ip_commit    (cost_ip_commit),
      .cost_ip_commit_blk(cost_ip_commit_blk),
      .cost_ip_commit_rec(cost_ip_commit_rec),
      .inter_ipc_valid   (inter_ipc_valid),
      .inter_ipc_mode    (inter_ipc_mode),
      .inter_ipc_blk     (inter_ipc_blk),
      .ipred_c_valid     (ipred_c_valid),
      .ipred_c_pred      (ipred_c_pred)
  );

  // ---------------------------------------------------------------------------
  // Cost and decision
  // ---------------------------------------------------------------------------
  tq_cost u_cost (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .instance_id       (instance_id),
      .pre_s2_valid      (pre_s2_valid),
      .pre_s2_qid        (pre_s2_qid),
      .pre_s2_ncand      (pre_s2_ncand),
      .pre_s2_flags      (pre_s2_flags),
      .pre_s2_abort      (pre_s2_abort),
      .cost_s2_release   (cost_s2_release),
      .cost_s2_drop      (cost_s2_drop),
      .cost_src_blk      (cost_src_blk),
      .pre_src_l         (pre_src_l),
      .ws_qp_y           (ws_qp_y),
      .ws_mf             (ws_mf),
      .ws_ls             (ws_ls),
      .ws_lambda         (ws_lambda),
      .ws_token          (ws_token),
      .ws_level          (ws_level),
      .ws_last           (ws_last),
      .ws_round_intra    (ws_round_intra),
      .ws_modebits0      (ws_modebits0),
      .ws_thr0           (ws_thr0),
      .ws_thr1           (ws_thr1),
      .ws_thr2           (ws_thr2),
      .ws_policy         (ws_policy),
      .ws_ptype          (ws_ptype),
      .ws_stream         (ws_stream),
      .ws_tag            (ws_tag),
      .ws_mbx            (ws_mbx),
      .ws_mby            (ws_mby),
      .ws_slice          (ws_slice),
      .ws_gen            (ws_gen),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_top_kind      (nbr_top_kind),
      .nbr_left_kind     (nbr_left_kind),
      .nbr_top_i4mode    (nbr_top_i4mode),
      .nbr_left_i4mode   (nbr_left_i4mode),
      .nbr_top_nz        (nbr_top_nz),
      .nbr_left_nz       (nbr_left_nz),
      .nbr_wb_busy       (nbr_wb_busy),
      .cost_spp_blk      (cost_spp_blk),
      .pre_spp_m1        (pre_spp_m1),
      .pre_spp_m2        (pre_spp_m2),
      .pre_spp_has2      (pre_spp_has2),
      .pre_spp_c1        (pre_spp_c1),
      .pre_spp_c2        (pre_spp_c2),
      .cost_wb_valid     (cost_wb_valid),
      .cost_wb_i4mode    (cost_wb_i4mode),
      .cost_wb_nz        (cost_wb_nz),
      .cost_wb_nz_cb     (cost_wb_nz_cb),
      .cost_wb_nz_cr     (cost_wb_nz_cr),
      .cost_wb_mv        (cost_wb_mv),
      .cost_wb_kind      (cost_wb_kind),
      .cost_mb_start     (cost_mb_start),
      .cost_mb_start_next(cost_mb_start_next),
      .ipred_ready       (ipred_ready),
      .cost_ipl_valid    (cost_ipl_valid),
      .cost_ipl_i16      (cost_ipl_i16),
      .cost_ipl_mode     (cost_ipl_mode),
      .cost_ipl_blk      (cost_ipl_blk),
      .ipred_l_pred      (ipred_l_pred),
      .cost_ip_commit    (cost_ip_commit),
      .cost_ip_commit_blk(cost_ip_commit_blk),
      .cost_ip_commit_rec(cost_ip_commit_rec),
      .inter_done        (inter_done),
      .inter_c_cost      (inter_c_cost),
      .inter_c_mode      (inter_c_mode),
      .inter_c_buf       (inter_c_buf),
      .inter_c_nz        (inter_c_nz),
      .inter_c_cbp       (inter_c_cbp),
      .inter_p_valid     (inter_p_valid),
      .inter_p_cost      (inter_p_cost),
      .inter_p_type      (inter_p_type),
      .inter_p_cidx      (inter_p_cidx),
      .inter_p_lbuf      (inter_p_lbuf),
      .inter_p_cbuf      (inter_p_cbuf),
      .inter_p_nz        (inter_p_nz),
      .inter_p_c_nz      (inter_p_c_nz),
      .inter_p_cbp       (inter_p_cbp),
      .inter_p_mv        (inter_p_mv),
      .inter_p_mvd       (inter_p_mvd),
      .cost_mb_pick      (cost_mb_pick),
      .cost_mb_intra     (cost_mb_intra),
      .cost_mb_abort     (cost_mb_abort),
      .cost_mb_drop      (cost_mb_drop),
      .pool_la_valid     (pool_la_valid),
      .pool_la_id        (pool_la_id),
      .cost_la_take      (cost_la_take),
      .cost_lfree        (cost_lfree),
      .cost_pw_lev_en    (cost_pw_lev_en),
      .cost_pw_lev_buf   (cost_pw_lev_buf),
      .cost_pw_lev_blk   (cost_pw_lev_blk),
      .cost_pw_lev       (cost_pw_lev),
      .cost_pw_rec_en    (cost_pw_rec_en),
      .cost_pw_rec_buf   (cost_pw_rec_buf),
      .cost_pw_rec_blk   (cost_pw_rec_blk),
      .cost_pw_rec       (cost_pw_rec),
      .cost_pw_dc_en     (cost_pw_dc_en),
      .cost_pw_dc_buf    (cost_pw_dc_buf),
      .cost_pw_dc        (cost_pw_dc),
      .cost_wb_lbuf      (cost_wb_lbuf),
      .cost_wb_cbuf      (cost_wb_cbuf),
      .cost_h_valid      (cost_h_valid),
      .out_h_ready       (out_h_ready),
      .cost_h_qid        (cost_h_qid),
      .cost_h_hdr        (cost_h_hdr),
      .cost_h_modes      (cost_h_modes),
      .cost_h_nz         (cost_h_nz),
      .cost_h_mv         (cost_h_mv),
      .cost_h_mvd        (cost_h_mvd),
      .cost_h_i16        (cost_h_i16),
      .cost_h_lbuf       (cost_h_lbuf),
      .cost_h_cbuf       (cost_h_cbuf),
      .cost_perf_done    (cost_perf_done),
      .cost_perf_cycles  (cost_perf_cycles)
  );

  // ---------------------------------------------------------------------------
  // Chroma and inter path
  // ---------------------------------------------------------------------------
  tq_inter u_inter (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cost_mb_start      (cost_mb_start),
      .cost_mb_abort      (cost_mb_abort),
      .cost_mb_drop       (cost_mb_drop),
      .cost_mb_pick       (cost_mb_pick),
      .cost_mb_intra      (cost_mb_intra),
      .ipred_ready        (ipred_ready),
      .pre_s2_ncand       (pre_s2_ncand),
      .pre_s2_cand_hdr    (pre_s2_cand_hdr),
      .inter_src_blk      (inter_src_blk),
      .pre_src_x          (pre_src_x),
      .inter_cand_rd      (inter_cand_rd),
      .inter_cand_idx     (inter_cand_idx),
      .inter_cand_beat    (inter_cand_beat),
      .pre_cand_data      (pre_cand_data),
      .ws_qp_y            (ws_qp_y),
      .ws_qp_cb           (ws_qp_cb),
      .ws_qp_cr           (ws_qp_cr),
      .ws_mf              (ws_mf),
      .ws_ls              (ws_ls),
      .ws_lambda          (ws_lambda),
      .ws_token           (ws_token),
      .ws_level           (ws_level),
      .ws_last            (ws_last),
      .ws_round_intra     (ws_round_intra),
      .ws_round_inter     (ws_round_inter),
      .ws_modebits1       (ws_modebits1),
      .ws_modebits2       (ws_modebits2),
      .nbr_avail          (nbr_avail),
      .nbr_top_kind       (nbr_top_kind),
      .nbr_left_kind      (nbr_left_kind),
      .nbr_topright_kind  (nbr_topright_kind),
      .nbr_topleft_kind   (nbr_topleft_kind),
      .nbr_top_nz         (nbr_top_nz),
      .nbr_left_nz        (nbr_left_nz),
      .nbr_top_nz_cb      (nbr_top_nz_cb),
      .nbr_top_nz_cr      (nbr_top_nz_cr),
      .nbr_left_nz_cb     (nbr_left_nz_cb),
      .nbr_left_nz_cr     (nbr_left_nz_cr),
      .nbr_top_mv         (nbr_top_mv),
      .nbr_left_mv        (nbr_left_mv),
      .nbr_topright_mv    (nbr_topright_mv),
      .nbr_topleft_mv     (nbr_topleft_mv),
      .inter_ipc_valid    (inter_ipc_valid),
      .inter_ipc_mode     (inter_ipc_mode),
      .inter_ipc_blk      (inter_ipc_blk),
      .ipred_c_pred       (ipred_c_pred),
      .pool_lb_valid      (pool_lb_valid),
      .pool_lb_id         (pool_lb_id),
      .inter_lb_take      (inter_lb_take),
      .pool_cb_valid      (pool_cb_valid),
      .pool_cb_id         (pool_cb_id),
      .inter_cb_take      (inter_cb_take),
      .inter_lfree        (inter_lfree),
      .inter_cfree        (inter_cfree),
      .inter_pw_lev_en    (inter_pw_lev_en),
      .inter_pw_lev_chroma(inter_pw_lev_chroma),
      .inter_pw_lev_buf   (inter_pw_lev_buf),
      .inter_pw_lev_blk   (inter_pw_lev_blk),
      .inter_pw_lev       (inter_pw_lev),
      .inter_pw_rec_en    (inter_pw_rec_en),
      .inter_pw_rec_chroma(inter_pw_rec_chroma),
      .inter_pw_rec_buf   (inter_pw_rec_buf),
      .inter_pw_rec_blk   (inter_pw_rec_blk),
      .inter_pw_rec       (inter_pw_rec),
      .inter_pw_dc_en     (inter_pw_dc_en),
      .inter_pw_dc_comp   (inter_pw_dc_comp),
      .inter_pw_dc_buf    (inter_pw_dc_buf),
      .inter_pw_dc        (inter_pw_dc),
      .inter_done         (inter_done),
      .inter_c_cost       (inter_c_cost),
      .inter_c_mode       (inter_c_mode),
      .inter_c_buf        (inter_c_buf),
      .inter_c_nz         (inter_c_nz),
      .inter_c_cbp        (inter_c_cbp),
      .inter_p_valid      (inter_p_valid),
      .inter_p_cost       (inter_p_cost),
      .inter_p_type       (inter_p_type),
      .inter_p_cidx       (inter_p_cidx),
      .inter_p_lbuf       (inter_p_lbuf),
      .inter_p_cbuf       (inter_p_cbuf),
      .inter_p_nz         (inter_p_nz),
      .inter_p_c_nz       (inter_p_c_nz),
      .inter_p_cbp        (inter_p_cbp),
      .inter_p_mv         (inter_p_mv),
      .inter_p_mvd        (inter_p_mvd)
  );

  // ---------------------------------------------------------------------------
  // Level and reconstruction pool
  // ---------------------------------------------------------------------------
  tq_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .pool_la_valid      (pool_la_valid),
      .pool_la_id         (pool_la_id),
      .cost_la_take       (cost_la_take),
      .pool_lb_valid      (pool_lb_valid),
      .pool_lb_id         (pool_lb_id),
      .inter_lb_take      (inter_lb_take),
      .pool_cb_valid      (pool_cb_valid),
      .pool_cb_id         (pool_cb_id),
      .inter_cb_take      (inter_cb_take),
      .cost_lfree         (cost_lfree),
      .inter_lfree        (inter_lfree),
      .inter_cfree        (inter_cfree),
      .out_lfree          (out_lfree),
      .out_cfree          (out_cfree),
      .cost_pw_lev_en     (cost_pw_lev_en),
      .cost_pw_lev_buf    (cost_pw_lev_buf),
      .cost_pw_lev_blk    (cost_pw_lev_blk),
      .cost_pw_lev        (cost_pw_lev),
      .cost_pw_rec_en     (cost_pw_rec_en),
      .cost_pw_rec_buf    (cost_pw_rec_buf),
      .cost_pw_rec_blk    (cost_pw_rec_blk),
      .cost_pw_rec        (cost_pw_rec),
      .cost_pw_dc_en      (cost_pw_dc_en),
      .cost_pw_dc_buf     (cost_pw_dc_buf),
      .cost_pw_dc         (cost_pw_dc),
      .inter_pw_lev_en    (inter_pw_lev_en),
      .inter_pw_lev_chroma(inter_pw_lev_chroma),
      .inter_pw_lev_buf   (inter_pw_lev_buf),
      .inter_pw_lev_blk   (inter_pw_lev_blk),
      .inter_pw_lev       (inter_pw_lev),
      .inter_pw_rec_en    (inter_pw_rec_en),
      .inter_pw_rec_chroma(inter_pw_rec_chroma),
      .inter_pw_rec_buf   (inter_pw_rec_buf),
      .inter_pw_rec_blk   (inter_pw_rec_blk),
      .inter_pw_rec       (inter_pw_rec),
      .inter_pw_dc_en     (inter_pw_dc_en),
      .inter_pw_dc_comp   (inter_pw_dc_comp),
      .inter_pw_dc_buf    (inter_pw_dc_buf),
      .inter_pw_dc        (inter_pw_dc),
      .out_rd_lbuf        (out_rd_lbuf),
      .out_rd_lblk        (out_rd_lblk),
      .pool_rd_llev       (pool_rd_llev),
      .out_rd_cbuf        (out_rd_cbuf),
      .out_rd_cblk        (out_rd_cblk),
      .pool_rd_clev       (pool_rd_clev),
      .pool_rd_ldc        (pool_rd_ldc),
      .pool_rd_cdc        (pool_rd_cdc),
      .out_px_lbuf        (out_px_lbuf),
      .out_px_row         (out_px_row),
      .pool_px_lrow       (pool_px_lrow),
      .out_px_cbuf        (out_px_cbuf),
      .out_px_crow        (out_px_crow),
      .pool_px_crow       (pool_px_crow),
      .cost_wb_lbuf       (cost_wb_lbuf),
      .cost_wb_cbuf       (cost_wb_cbuf),
      .pool_wb_bottom_y   (pool_wb_bottom_y),
      .pool_wb_right_y    (pool_wb_right_y),
      .pool_wb_bottom_cb  (pool_wb_bottom_cb),
      .pool_wb_bottom_cr  (pool_wb_bottom_cr),
      .pool_wb_right_cb   (pool_wb_right_cb),
      .pool_wb_right_cr   (pool_wb_right_cr)
  );

  // ---------------------------------------------------------------------------
  // Output formatter
  // ---------------------------------------------------------------------------
  tq_out u_out (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .instance_id      (instance_id),
      .cost_h_valid     (cost_h_valid),
      .out_h_ready      (out_h_ready),
      .cost_h_qid       (cost_h_qid),
      .cost_h_hdr       (cost_h_hdr),
      .cost_h_modes     (cost_h_modes),
      .cost_h_nz        (cost_h_nz),
      .cost_h_mv        (cost_h_mv),
      .cost_h_mvd       (cost_h_mvd),
      .cost_h_i16       (cost_h_i16),
      .cost_h_lbuf      (cost_h_lbuf),
      .cost_h_cbuf      (cost_h_cbuf),
      .out_rd_lbuf      (out_rd_lbuf),
      .out_rd_lblk      (out_rd_lblk),
      .pool_rd_llev     (pool_rd_llev),
      .out_rd_cbuf      (out_rd_cbuf),
      .out_rd_cblk      (out_rd_cblk),
      .pool_rd_clev     (pool_rd_clev),
      .pool_rd_ldc      (pool_rd_ldc),
      .pool_rd_cdc      (pool_rd_cdc),
      .out_px_lbuf      (out_px_lbuf),
      .out_px_row       (out_px_row),
      .pool_px_lrow     (pool_px_lrow),
      .out_px_cbuf      (out_px_cbuf),
      .out_px_crow      (out_px_crow),
      .pool_px_crow     (pool_px_crow),
      .out_lfree        (out_lfree),
      .out_cfree        (out_cfree),
      .out_dq_retire    (out_dq_retire),
      .out_dq_qid       (out_dq_qid),
      .regs_abort_valid (regs_abort_valid),
      .regs_abort_stream(regs_abort_stream),
      .regs_abort_tag   (regs_abort_tag),
      .regs_abort_gen   (regs_abort_gen),
      .out_mk_hold      (out_mk_hold),
      .m_rec_tvalid     (m_rec_tvalid),
      .m_rec_tready     (m_rec_tready),
      .m_rec_tdata      (m_rec_tdata),
      .m_rec_tlast      (m_rec_tlast),
      .m_pix_tvalid     (m_pix_tvalid),
      .m_pix_tready     (m_pix_tready),
      .m_pix_tdata      (m_pix_tdata),
      .m_pix_tlast      (m_pix_tlast)
  );

endmodule
