// =============================================================================
// tq_cabac.v : CABAC coder top level
// =============================================================================

module tq_cabac (
    input  wire         clk,
    input  wire         rst_n,
    output wire         irq,
    // APB4 slave
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [  8:0] paddr,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // record stream
    input  wire         s_rec_tvalid,
    output wire         s_rec_tready,
    input  wire [127:0] s_rec_tdata,
    input  wire         s_rec_tlast,
    // byte stream
    output wire         m_nal_tvalid,
    input  wire         m_nal_tready,
    output wire [ 31:0] m_nal_tdata,
    output wire [  3:0] m_nal_tkeep,
    output wire         m_nal_tlast,
    output wire [  8:0] m_nal_tuser
);

  `include "tq_cabac_defs.vh"

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire core_rst_n;

  tq_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Record input to sequencer and neighbors
  // ---------------------------------------------------------------------------
  wire                      in_mb_valid;
  wire [    TQC_SLOT_W-1:0] in_mb_slot;
  wire                      in_mb_cut;
  wire [  TQC_STREAM_W-1:0] in_mb_stream;
  wire [     TQC_TAG_W-1:0] in_mb_tag;
  wire [     TQC_MBX_W-1:0] in_mb_x;
  wire [     TQC_MBY_W-1:0] in_mb_y;
  wire [               2:0] in_mb_type;
  wire [      TQC_QP_W-1:0] in_mb_qp;
  wire [               5:0] in_mb_cbp;
  wire [               1:0] in_mb_chroma_mode;
  wire [               1:0] in_mb_i16_mode;
  wire [              15:0] in_mb_mpm;
  wire [              47:0] in_mb_rem;
  wire [             111:0] in_mb_mv;
  wire [             119:0] in_mb_mvd;
  wire                      in_mb_slice_first;
  wire                      in_mb_pic_first;
  wire                      in_mb_pic_last;
  wire                      in_mb_eos;
  wire [   TQC_ENTRY_W-1:0] in_mb_entry;
  wire [TQC_HDR_BITS_W-1:0] in_mb_hdr_bits;
  wire                      in_mb_slice_type;
  wire [      TQC_QP_W-1:0] in_mb_slice_qp;
  wire [               1:0] in_mb_init_idc;
  wire [   TQC_WIDTH_W-1:0] in_mb_width;
  wire [  TQC_HEIGHT_W-1:0] in_mb_height;
  wire [     TQC_MBX_W-1:0] in_mb_first_x;
  wire [     TQC_MBY_W-1:0] in_mb_first_y;
  wire [ 16*TQC_BLOCKS-1:0] in_mb_sig;
  wire [  4*TQC_BLOCKS-1:0] in_mb_lastpos;
  wire [    TQC_BLOCKS-1:0] in_mb_cbf;
  wire [     TQC_REC_W-1:0] in_rd_data;
  wire                      in_top_rd_valid;
  wire [    TQC_SLOT_W-1:0] in_top_rd_slot;
  wire [     TQC_MBX_W-1:0] in_top_rd_column;

  wire                      se_mb_done;
  wire                      se_mb_start;
  wire                      se_rd_valid;
  wire [    TQC_SLOT_W-1:0] se_rd_slot;
  wire [    TQC_BEAT_W-1:0] se_rd_beat;

  // ---------------------------------------------------------------------------
  // Binding, closing and aborts
  // ---------------------------------------------------------------------------
  wire                      in_bind_valid;
  wire [  TQC_STREAM_W-1:0] in_bind_stream;
  wire [     TQC_TAG_W-1:0] in_bind_tag;
  wire [     TQC_MBX_W-1:0] in_bind_x;
  wire [     TQC_MBY_W-1:0] in_bind_y;
  wire                      in_bind_first;
  wire                      regs_bind_done;
  wire [               1:0] regs_bind_result;
  wire [   TQC_ENTRY_W-1:0] regs_bind_entry;
  wire [TQC_HDR_BITS_W-1:0] regs_bind_hdr_bits;
  wire                      regs_bind_slice_type;
  wire [      TQC_QP_W-1:0] regs_bind_qp;
  wire [               1:0] regs_bind_init_idc;
  wire [   TQC_WIDTH_W-1:0] regs_bind_width;
  wire [  TQC_HEIGHT_W-1:0] regs_bind_height;
  wire                      regs_bind_last;
  wire                      in_close_valid;
  wire [  TQC_STREAM_W-1:0] in_close_stream;
  wire [     TQC_TAG_W-1:0] in_close_tag;
  wire                      regs_abort_valid;
  wire [  TQC_STREAM_W-1:0] regs_abort_stream;
  wire [     TQC_TAG_W-1:0] regs_abort_tag;
  wire [     TQC_ERR_W-1:0] in_err;
  wire                      in_open_valid;
  wire [  TQC_STREAM_W-1:0] in_open_stream;
  wire [     TQC_TAG_W-1:0] in_open_tag;
  wire                      in_busy;

  // ---------------------------------------------------------------------------
  // Neighbor context
  // ---------------------------------------------------------------------------
  wire                      nbr_ctx_valid;
  wire                      nbr_skip;
  wire [               1:0] nbr_skip_ctx;
  wire [               1:0] nbr_mbtype_ctx;
  wire [               1:0] nbr_chroma_ctx;
  wire [               1:0] nbr_cbp_a;
  wire [               1:0] nbr_cbp_b;
  wire [               1:0] nbr_cbpc_a;
  wire [               1:0] nbr_cbpc_b;
  wire [    TQC_NCBF_W-1:0] nbr_cbf_a;
  wire [    TQC_NCBF_W-1:0] nbr_cbf_b;
  wire [    TQC_NMVD_W-1:0] nbr_mvd_a;
  wire [    TQC_NMVD_W-1:0] nbr_mvd_b;
  wire                      nbr_qpd_prev;

  // ---------------------------------------------------------------------------
  // Tokens
  // ---------------------------------------------------------------------------
  wire                      se_tok_valid;
  wire [TQC_TOK_KIND_W-1:0] se_tok_kind;
  wire [     TQC_TOK_W-1:0] se_tok_data;
  wire                      ae_se_ready;
  wire                      ae_tok_valid;
  wire [TQC_TOK_KIND_W-1:0] ae_tok_kind;
  wire [     TQC_TOK_W-1:0] ae_tok_data;
  wire                      nal_ae_ready;

  // ---------------------------------------------------------------------------
  // Packer to register file
  // ---------------------------------------------------------------------------
  wire                      nal_hdr_rd_valid;
  wire [   TQC_QRAM_AW-1:0] nal_hdr_rd_addr;
  wire [    TQC_QRAM_W-1:0] regs_hdr_rdata;
  wire                      nal_rel_valid;
  wire [   TQC_ENTRY_W-1:0] nal_rel_entry;
  wire                      nal_pic_valid;
  wire [  TQC_STREAM_W-1:0] nal_pic_stream;
  wire [     TQC_TAG_W-1:0] nal_pic_tag;
  wire                      nal_pic_discard;
  wire [    TQC_BINS_W-1:0] nal_pic_bins;
  wire [              31:0] nal_pic_bytes;
  wire [              15:0] nal_pic_zero_words;
  wire                      nal_busy;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  tq_cabac_regs u_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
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
      .in_bind_valid       (in_bind_valid),
      .in_bind_stream      (in_bind_stream),
      .in_bind_tag         (in_bind_tag),
      .in_bind_x           (in_bind_x),
      .in_bind_y           (in_bind_y),
      .in_bind_first       (in_bind_first),
      .regs_bind_done      (regs_bind_done),
      .regs_bind_result    (regs_bind_result),
      .regs_bind_entry     (regs_bind_entry),
      .regs_bind_hdr_bits  (regs_bind_hdr_bits),
      .regs_bind_slice_type(regs_bind_slice_type),
      .regs_bind_qp        (regs_bind_qp),
      .regs_bind_init_idc  (regs_bind_init_idc),
      .regs_bind_width     (regs_bind_width),
      .regs_bind_height    (regs_bind_height),
      .regs_bind_last      (regs_bind_last),
      .in_close_valid      (in_close_valid),
      .in_close_stream     (in_close_stream),
      .in_close_tag        (in_close_tag),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .in_err              (in_err),
      .in_open_valid       (in_open_valid),
      .in_open_stream      (in_open_stream),
      .in_open_tag         (in_open_tag),
      .in_busy             (in_busy),
      .nal_rel_valid       (nal_rel_valid),
      .nal_rel_entry       (nal_rel_entry),
      .nal_hdr_rd_valid    (nal_hdr_rd_valid),
      .nal_hdr_rd_addr     (nal_hdr_rd_addr),
      .regs_hdr_rdata      (regs_hdr_rdata),
      .nal_pic_valid       (nal_pic_valid),
      .nal_pic_stream      (nal_pic_stream),
      .nal_pic_tag         (nal_pic_tag),
      .nal_pic_discard     (nal_pic_discard),
      .nal_pic_bins        (nal_pic_bins),
      .nal_pic_bytes       (nal_pic_bytes),
      .nal_pic_zero_words  (nal_pic_zero_words),
      .nal_busy            (nal_busy)
  );

  tq_cabac_in u_in (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_rec_tvalid        (s_rec_tvalid),
      .s_rec_tready        (s_rec_tready),
      .s_rec_tdata         (s_rec_tdata),
      .s_rec_tlast         (s_rec_tlast),
      .in_mb_valid         (in_mb_valid),
      .in_mb_slot          (in_mb_slot),
      .in_mb_cut           (in_mb_cut),
      .in_mb_stream        (in_mb_stream),
      .in_mb_tag           (in_mb_tag),
      .in_mb_x             (in_mb_x),
      .in_mb_y             (in_mb_y),
      .in_mb_type          (in_mb_type),
      .in_mb_qp            (in_mb_qp),
      .in_mb_cbp           (in_mb_cbp),
      .in_mb_chroma_mode   (in_mb_chroma_mode),
      .in_mb_i16_mode      (in_mb_i16_mode),
      .in_mb_mpm           (in_mb_mpm),
      .in_mb_rem           (in_mb_rem),
      .in_mb_mv            (in_mb_mv),
      .in_mb_mvd           (in_mb_mvd),
      .in_mb_slice_first   (in_mb_slice_first),
      .in_mb_pic_first     (in_mb_pic_first),
      .in_mb_pic_last      (in_mb_pic_last),
      .in_mb_eos           (in_mb_eos),
      .in_mb_entry         (in_mb_entry),
      .in_mb_hdr_bits      (in_mb_hdr_bits),
      .in_mb_slice_type    (in_mb_slice_type),
      .in_mb_slice_qp      (in_mb_slice_qp),
      .in_mb_init_idc      (in_mb_init_idc),
      .in_mb_width         (in_mb_width),
      .in_mb_height        (in_mb_height),
      .in_mb_first_x       (in_mb_first_x),
      .in_mb_first_y       (in_mb_first_y),
      .in_mb_sig           (in_mb_sig),
      .in_mb_lastpos       (in_mb_lastpos),
      .in_mb_cbf           (in_mb_cbf),
      .se_mb_done          (se_mb_done),
      .se_rd_valid         (se_rd_valid),
      .se_rd_slot          (se_rd_slot),
      .se_rd_beat          (se_rd_beat),
      .in_rd_data          (in_rd_data),
      .in_top_rd_valid     (in_top_rd_valid),
      .in_top_rd_slot      (in_top_rd_slot),
      .in_top_rd_column    (in_top_rd_column),
      .in_bind_valid       (in_bind_valid),
      .in_bind_stream      (in_bind_stream),
      .in_bind_tag         (in_bind_tag),
      .in_bind_x           (in_bind_x),
      .in_bind_y           (in_bind_y),
      .in_bind_first       (in_bind_first),
      .regs_bind_done      (regs_bind_done),
      .regs_bind_result    (regs_bind_result),
      .regs_bind_entry     (regs_bind_entry),
      .regs_bind_hdr_bits  (regs_bind_hdr_bits),
      .regs_bind_slice_type(regs_bind_slice_type),
      .regs_bind_qp        (regs_bind_qp),
      .regs_bind_init_idc  (regs_bind_init_idc),
      .regs_bind_width     (regs_bind_width),
      .regs_bind_height    (regs_bind_height),
      .regs_bind_last      (regs_bind_last),
      .in_close_valid      (in_close_valid),
      .in_close_stream     (in_close_stream),
      .in_close_tag        (in_close_tag),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .in_err              (in_err),
      .in_open_valid       (in_open_valid),
      .in_open_stream      (in_open_stream),
      .in_open_tag         (in_open_tag),
      .in_busy             (in_busy)
  );

  tq_cabac_nbr u_nbr (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .in_top_rd_valid  (in_top_rd_valid),
      .in_top_rd_slot   (in_top_rd_slot),
      .in_top_rd_column (in_top_rd_column),
      .se_mb_start      (se_mb_start),
      .in_mb_slot       (in_mb_slot),
      .in_mb_x          (in_mb_x),
      .in_mb_y          (in_mb_y),
      .in_mb_type       (in_mb_type),
      .in_mb_cbp        (in_mb_cbp),
      .in_mb_chroma_mode(in_mb_chroma_mode),
      .in_mb_mv         (in_mb_mv),
      .in_mb_mvd        (in_mb_mvd),
      .in_mb_cbf        (in_mb_cbf),
      .in_mb_slice_first(in_mb_slice_first),
      .in_mb_slice_type (in_mb_slice_type),
      .in_mb_first_x    (in_mb_first_x),
      .in_mb_first_y    (in_mb_first_y),
      .nbr_ctx_valid    (nbr_ctx_valid),
      .nbr_skip         (nbr_skip),
      .nbr_skip_ctx     (nbr_skip_ctx),
      .nbr_mbtype_ctx   (nbr_mbtype_ctx),
      .nbr_chroma_ctx   (nbr_chroma_ctx),
      .nbr_cbp_a        (nbr_cbp_a),
      .nbr_cbp_b        (nbr_cbp_b),
      .nbr_cbpc_a       (nbr_cbpc_a),
      .nbr_cbpc_b       (nbr_cbpc_b),
      .nbr_cbf_a        (nbr_cbf_a),
      .nbr_cbf_b        (nbr_cbf_b),
      .nbr_mvd_a        (nbr_mvd_a),
      .nbr_mvd_b        (nbr_mvd_b),
      .nbr_qpd_prev     (nbr_qpd_prev)
  );

  tq_cabac_se u_se (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .in_mb_valid      (in_mb_valid),
      .in_mb_slot       (in_mb_slot),
      .in_mb_cut        (in_mb_cut),
      .in_mb_stream     (in_mb_stream),
      .in_mb_tag        (in_mb_tag),
      .in_mb_type       (in_mb_type),
      .in_mb_qp         (in_mb_qp),
      .in_mb_cbp        (in_mb_cbp),
      .in_mb_chroma_mode(in_mb_chroma_mode),
      .in_mb_i16_mode   (in_mb_i16_mode),
      .in_mb_mpm        (in_mb_mpm),
      .in_mb_rem        (in_mb_rem),
      .in_mb_mvd        (in_mb_mvd),
      .in_mb_slice_first(in_mb_slice_first),
      .in_mb_pic_first  (in_mb_pic_first),
      .in_mb_pic_last   (in_mb_pic_last),
      .in_mb_eos        (in_mb_eos),
      .in_mb_entry      (in_mb_entry),
      .in_mb_hdr_bits   (in_mb_hdr_bits),
      .in_mb_slice_type (in_mb_slice_type),
      .in_mb_slice_qp   (in_mb_slice_qp),
      .in_mb_init_idc   (in_mb_init_idc),
      .in_mb_width      (in_mb_width),
      .in_mb_height     (in_mb_height),
      .in_mb_sig        (in_mb_sig),
      .in_mb_lastpos    (in_mb_lastpos),
      .in_mb_cbf        (in_mb_cbf),
      .se_mb_done       (se_mb_done),
      .se_mb_start      (se_mb_start),
      .se_rd_valid      (se_rd_valid),
      .se_rd_slot       (se_rd_slot),
      .se_rd_beat       (se_rd_beat),
      .in_rd_data       (in_rd_data),
      .nbr_ctx_valid    (nbr_ctx_valid),
      .nbr_skip         (nbr_skip),
      .nbr_skip_ctx     (nbr_skip_ctx),
      .nbr_mbtype_ctx   (nbr_mbtype_ctx),
      .nbr_chroma_ctx   (nbr_chroma_ctx),
      .nbr_cbp_a        (nbr_cbp_a),
      .nbr_cbp_b        (nbr_cbp_b),
      .nbr_cbpc_a       (nbr_cbpc_a),
      .nbr_cbpc_b       (nbr_cbpc_b),
      .nbr_cbf_a        (nbr_cbf_a),
      .nbr_cbf_b        (nbr_cbf_b),
      .nbr_mvd_a        (nbr_mvd_a),
      .nbr_mvd_b        (nbr_mvd_b),
      .nbr_qpd_prev     (nbr_qpd_prev),
      .se_tok_valid     (se_tok_valid),
      .se_tok_kind      (se_tok_kind),
      .se_tok_data      (se_tok_data),
      .ae_se_ready      (ae_se_ready)
  );

  tq_cabac_ae u_ae (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .se_tok_valid(se_tok_valid),
      .se_tok_kind (se_tok_kind),
      .se_tok_data (se_tok_data),
      .ae_se_ready (ae_se_ready),
      .ae_tok_valid(ae_tok_valid),
      .ae_tok_kind (ae_tok_kind),
      .ae_tok_data (ae_tok_data),
      .nal_ae_ready(nal_ae_ready)
  );

  tq_cabac_nal u_nal (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ae_tok_valid      (ae_tok_valid),
      .nal_ae_ready      (nal_ae_ready),
      .ae_tok_kind       (ae_tok_kind),
      .ae_tok_data       (ae_tok_data),
      .nal_hdr_rd_valid  (nal_hdr_rd_valid),
      .nal_hdr_rd_addr   (nal_hdr_rd_addr),
      .regs_hdr_rdata    (regs_hdr_rdata),
      .nal_rel_valid     (nal_rel_valid),
      .nal_rel_entry     (nal_rel_entry),
      .nal_pic_valid     (nal_pic_valid),
      .nal_pic_stream    (nal_pic_stream),
      .nal_pic_tag       (nal_pic_tag),
      .nal_pic_discard   (nal_pic_discard),
      .nal_pic_bins      (nal_pic_bins),
      .nal_pic_bytes     (nal_pic_bytes),
      .nal_pic_zero_words(nal_pic_zero_words),
      .nal_busy          (nal_busy),
      .m_nal_tvalid      (m_nal_tvalid),
      .m_nal_tready      (m_nal_tready),
      .m_nal_tdata       (m_nal_tdata),
      .m_nal_tkeep       (m_nal_tkeep),
      .m_nal_tlast       (m_nal_tlast),
      .m_nal_tuser       (m_nal_tuser)
  );

endmodule
