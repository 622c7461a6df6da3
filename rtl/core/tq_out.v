// =============================================================================
// tq_out.v : record and pixel packet formatter
// =============================================================================

module tq_out (
    clk,
    rst_n,
    instance_id,
    cost_h_valid,
    out_h_ready,
    cost_h_qid,
    cost_h_hdr,
    cost_h_modes,
    cost_h_nz,
    cost_h_mv,
    cost_h_mvd,
    cost_h_i16,
    cost_h_lbuf,
    cost_h_cbuf,
    out_rd_lbuf,
    out_rd_lblk,
    pool_rd_llev,
    out_rd_cbuf,
    out_rd_cblk,
    pool_rd_clev,
    pool_rd_ldc,
    pool_rd_cdc,
    out_px_lbuf,
    out_px_row,
    pool_px_lrow,
    out_px_cbuf,
    out_px_crow,
    pool_px_crow,
    out_lfree,
    out_cfree,
    out_dq_retire,
    out_dq_qid,
    regs_abort_valid,
    regs_abort_stream,
    regs_abort_tag,
    regs_abort_gen,
    out_mk_hold,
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
  `include "tq_func.vh"

  localparam integer BUF_W = 3;
  localparam integer POOL_BUFS = 8;
  localparam integer QID_W = 2;
  localparam integer BEAT_W = 6;
  localparam integer HDR_ID_W = 36;  // kind to generation
  localparam integer MK_W = TQ_GEN_W + TQ_TAG_W + TQ_STREAM_W;
  localparam integer MK_DEPTH = 32;
  localparam integer MK_AW = 5;
  localparam [MK_AW:0] MK_HOLD = 6'd8;
  localparam integer SKID_COUNT_W = 2;
  localparam [SKID_COUNT_W-1:0] SKID_DEPTH = 2'd2;

  // record beats
  localparam [BEAT_W-1:0] RB_HDR = 6'd0;
  localparam [BEAT_W-1:0] RB_MODES = 6'd1;
  localparam [BEAT_W-1:0] RB_NZ = 6'd2;
  localparam [BEAT_W-1:0] RB_MV = 6'd3;
  localparam [BEAT_W-1:0] RB_MVD = 6'd4;
  localparam [BEAT_W-1:0] RB_LDC0 = 6'd5;
  localparam [BEAT_W-1:0] RB_LUMA0 = 6'd7;
  localparam [BEAT_W-1:0] RB_CDC = 6'd39;
  localparam [BEAT_W-1:0] RB_CHROMA0 = 6'd40;
  localparam [BEAT_W-1:0] RB_LAST = TQ_REC_BEATS[BEAT_W-1:0] - 1'b1;

  // pixel beats
  localparam [BEAT_W-1:0] PB_LUMA0 = 6'd1;
  localparam [BEAT_W-1:0] PB_CHROMA0 = 6'd17;
  localparam [BEAT_W-1:0] PB_LAST = TQ_PIX_BEATS[BEAT_W-1:0] - 1'b1;
  localparam [3:0] PIX_ROW_START = 4'd0 - PB_LUMA0[3:0];

  input wire clk;
  input wire rst_n;
  input wire [TQ_ID_W-1:0] instance_id;

  // handoff
  input wire cost_h_valid;
  output wire out_h_ready;
  input wire [QID_W-1:0] cost_h_qid;
  input wire [TQ_REC_W-1:0] cost_h_hdr;
  input wire [TQ_REC_W-1:0] cost_h_modes;
  input wire [TQ_REC_W-1:0] cost_h_nz;
  input wire [TQ_REC_W-1:0] cost_h_mv;
  input wire [TQ_REC_W-1:0] cost_h_mvd;
  input wire cost_h_i16;
  input wire [BUF_W-1:0] cost_h_lbuf;
  input wire [BUF_W-1:0] cost_h_cbuf;

  // pool reads
  output wire [BUF_W-1:0] out_rd_lbuf;
  output reg [3:0] out_rd_lblk;
  input wire [TQ_BLKLEV_W-1:0] pool_rd_llev;
  output wire [BUF_W-1:0] out_rd_cbuf;
  output wire [2:0] out_rd_cblk;
  input wire [TQ_BLKLEV_W-1:0] pool_rd_clev;
  input wire [TQ_BLKLEV_W-1:0] pool_rd_ldc;
  input wire [TQ_BLK_W-1:0] pool_rd_cdc;
  output wire [BUF_W-1:0] out_px_lbuf;
  output wire [3:0] out_px_row;
  input wire [TQ_PIX_W-1:0] pool_px_lrow;
  output wire [BUF_W-1:0] out_px_cbuf;
  output wire [2:0] out_px_crow;
  input wire [TQ_PIX_W-1:0] pool_px_crow;

  // release
  output reg [POOL_BUFS-1:0] out_lfree;
  output reg [POOL_BUFS-1:0] out_cfree;
  output reg out_dq_retire;
  output reg [QID_W-1:0] out_dq_qid;

  // abort
  input wire regs_abort_valid;
  input wire [TQ_STREAM_W-1:0] regs_abort_stream;
  input wire [TQ_TAG_W-1:0] regs_abort_tag;
  input wire [TQ_GEN_W-1:0] regs_abort_gen;
  output wire out_mk_hold;

  // streams
  output wire m_rec_tvalid;
  input wire m_rec_tready;
  output wire [TQ_REC_W-1:0] m_rec_tdata;
  output wire m_rec_tlast;
  output wire m_pix_tvalid;
  input wire m_pix_tready;
  output wire [TQ_PIX_W-1:0] m_pix_tdata;
  output wire m_pix_tlast;

  // ---------------------------------------------------------------------------
  // Zigzag scan of a 4x4 block
  // ---------------------------------------------------------------------------
  function [TQ_BLKLEV_W-1:0] zigzag;
    input [TQ_BLKLEV_W-1:0] raster;
    reg [63:0] order;
    integer s;
    begin
      // raster position of each scan position, scan 0 in the low nibble
      order  = 64'hFEB7_ADC9_6325_8410;
      zigzag = {TQ_BLKLEV_W{1'b0}};
      for (s = 0; s < 16; s = s + 1) begin
        zigzag[TQ_LEV_BITS*s+:TQ_LEV_BITS] = raster[TQ_LEV_BITS*order[4*s+:4]+:TQ_LEV_BITS];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Abort markers
  // ---------------------------------------------------------------------------
  // Every accepted abort queues one marker. A marker leaves on both outputs once the MB in
  // stage 3 is done, ahead of any later handoff.
  reg  [ MK_W-1:0] mk_fifo                  [0:MK_DEPTH-1];
  reg  [MK_AW-1:0] mk_wr;
  reg  [MK_AW-1:0] mk_rd;
  reg  [  MK_AW:0] mk_count;
  reg              mk_item;
  wire             mk_pop;
  reg  [  MK_AW:0] mk_count_next;
  wire [ MK_W-1:0] mk_head = mk_fifo[mk_rd];

  // The count is stepped from flops and the pop, which follows the output ready, only picks
  // the step.
  always @(*) begin
    if (mk_pop == regs_abort_valid) begin
      mk_count_next = mk_count;
    end else if (mk_pop) begin
      mk_count_next = mk_count - 1'b1;
    end else begin
      mk_count_next = mk_count + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mk_wr    <= {MK_AW{1'b0}};
      mk_rd    <= {MK_AW{1'b0}};
      mk_count <= {(MK_AW + 1) {1'b0}};
    end else begin
      if (regs_abort_valid) mk_wr <= mk_wr + 1'b1;
      if (mk_pop) mk_rd <= mk_rd + 1'b1;
      mk_count <= mk_count_next;
    end
  end

  always @(posedge clk) begin
    if (regs_abort_valid) begin
      mk_fifo[mk_wr] <= {regs_abort_gen, regs_abort_tag, regs_abort_stream};
    end
  end

  assign out_mk_hold = (mk_count >= MK_HOLD);

  reg [TQ_REC_W-1:0] mk_hdr;

  always @(*) begin
    mk_hdr = {TQ_REC_W{1'b0}};
    mk_hdr[TQ_OH_KIND_LSB+:2] = TQ_KIND_ABORT;
    mk_hdr[TQ_OH_STREAM_LSB+:TQ_STREAM_W] = mk_head[0+:TQ_STREAM_W];
    mk_hdr[TQ_OH_TAG_LSB+:TQ_TAG_W] = mk_head[TQ_STREAM_W+:TQ_TAG_W];
    mk_hdr[TQ_OH_ID_LSB+:TQ_ID_W] = instance_id;
    mk_hdr[TQ_OH_GEN_LSB+:TQ_GEN_W] = mk_head[TQ_STREAM_W+TQ_TAG_W+:TQ_GEN_W];
  end

  // ---------------------------------------------------------------------------
  // Handoff and release
  // ---------------------------------------------------------------------------
  reg busy;
  reg rec_act;
  reg pix_act;
  reg rec_sent;
  reg pix_sent;
  reg [QID_W-1:0] qid;
  reg [BUF_W-1:0] lbuf;
  reg [BUF_W-1:0] cbuf;
  reg i16;
  reg [TQ_REC_W-1:0] hdr;
  reg [TQ_REC_W-1:0] modes;
  reg [TQ_REC_W-1:0] nz;
  reg [TQ_REC_W-1:0] mv;
  reg [TQ_REC_W-1:0] mvd;
  reg [BEAT_W-1:0] rec_beat;
  reg [BEAT_W-1:0] pix_beat;
  reg [3:0] pix_row;

  // An MB of the aborted picture is dropped while neither packet has issued a beat
  wire                abort_hit = regs_abort_valid && busy && !mk_item &&
      hdr[TQ_OH_STREAM_LSB+:TQ_STREAM_W] == regs_abort_stream &&
      hdr[TQ_OH_TAG_LSB+:TQ_TAG_W] == regs_abort_tag;
  wire                s3_drop = abort_hit && rec_act && pix_act && rec_beat == {BEAT_W{1'b0}} &&
      pix_beat == {BEAT_W{1'b0}};

  // Markers go first, and the abort cycle itself takes no handoff, so stage 2 sees its
  // MB marked before it can be handed on
  wire mk_take = !busy && mk_count != {(MK_AW + 1) {1'b0}};
  wire take = cost_h_valid && out_h_ready;
  wire [BEAT_W-1:0] rec_last_beat = mk_item ? {BEAT_W{1'b0}} : RB_LAST;
  wire [BEAT_W-1:0] pix_last_beat = mk_item ? {BEAT_W{1'b0}} : PB_LAST;
  wire rec_issue;
  wire pix_issue;
  wire rec_end = m_rec_tvalid && m_rec_tready && m_rec_tlast;
  wire pix_end = m_pix_tvalid && m_pix_tready && m_pix_tlast;
  wire both_sent = (rec_sent || rec_end) && (pix_sent || pix_end);

  assign out_h_ready = !busy && mk_count == {(MK_AW + 1) {1'b0}} && !regs_abort_valid;
  assign mk_pop = busy && mk_item && both_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      rec_act       <= 1'b0;
      pix_act       <= 1'b0;
      rec_sent      <= 1'b0;
      pix_sent      <= 1'b0;
      rec_beat      <= {BEAT_W{1'b0}};
      pix_beat      <= {BEAT_W{1'b0}};
      pix_row       <= PIX_ROW_START;
      qid           <= {QID_W{1'b0}};
      lbuf          <= {BUF_W{1'b0}};
      cbuf          <= {BUF_W{1'b0}};
      i16           <= 1'b0;
      mk_item       <= 1'b0;
      out_lfree     <= {POOL_BUFS{1'b0}};
      out_cfree     <= {POOL_BUFS{1'b0}};
      out_dq_retire <= 1'b0;
      out_dq_qid    <= {QID_W{1'b0}};
    end else begin
      out_lfree     <= {POOL_BUFS{1'b0}};
      out_cfree     <= {POOL_BUFS{1'b0}};
      out_dq_retire <= 1'b0;

      if (mk_take) begin
        busy     <= 1'b1;
        mk_item  <= 1'b1;
        rec_act  <= 1'b1;
        pix_act  <= 1'b1;
        rec_sent <= 1'b0;
        pix_sent <= 1'b0;
        rec_beat <= {BEAT_W{1'b0}};
        pix_beat <= {BEAT_W{1'b0}};
        pix_row  <= PIX_ROW_START;
      end else if (take) begin
        busy     <= 1'b1;
        mk_item  <= 1'b0;
        rec_act  <= 1'b1;
        pix_act  <= 1'b1;
        rec_sent <= 1'b0;
        pix_sent <= 1'b0;
        rec_beat <= {BEAT_W{1'b0}};
        pix_beat <= {BEAT_W{1'b0}};
        pix_row  <= PIX_ROW_START;
        qid      <= cost_h_qid;
        lbuf     <= cost_h_lbuf;
        cbuf     <= cost_h_cbuf;
        i16      <= cost_h_i16;
      end else begin
        if (rec_issue) begin
          rec_beat <= rec_beat + 1'b1;
          if (rec_beat == rec_last_beat) rec_act <= 1'b0;
        end
        if (pix_issue) begin
          pix_beat <= pix_beat + 1'b1;
          pix_row  <= pix_row + 1'b1;
          if (pix_beat == pix_last_beat) pix_act <= 1'b0;
        end
        if (rec_end) rec_sent <= 1'b1;
        if (pix_end) pix_sent <= 1'b1;
        if (s3_drop) begin
          rec_act  <= 1'b0;
          pix_act  <= 1'b0;
          rec_sent <= 1'b1;
          pix_sent <= 1'b1;
        end

        // both packets out: free the buffers and retire the entry, then
        // accept the next handoff
        if (mk_pop) begin
          busy    <= 1'b0;
          mk_item <= 1'b0;
        end else if (out_dq_retire) begin
          busy <= 1'b0;
        end else if (busy && both_sent) begin
          out_lfree[lbuf] <= 1'b1;
          out_cfree[cbuf] <= 1'b1;
          out_dq_retire   <= 1'b1;
          out_dq_qid      <= qid;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mk_take) begin
      hdr <= mk_hdr;
    end else if (take) begin
      hdr   <= cost_h_hdr;
      modes <= cost_h_modes;
      nz    <= cost_h_nz;
      mv    <= cost_h_mv;
      mvd   <= cost_h_mvd;
    end
  end

  // ---------------------------------------------------------------------------
  // Record read stage
  // ---------------------------------------------------------------------------
  // rec_beat addresses the pool one beat ahead of the beat held in stage 1
  reg                     rec_valid_p1;
  reg                     rec_last_p1;
  reg  [      BEAT_W-1:0] rec_beat_p1;
  reg  [    TQ_REC_W-1:0] rec_pool_p1;
  reg  [SKID_COUNT_W-1:0] rec_skid_count;
  wire                    rec_push = rec_valid_p1 && rec_skid_count != SKID_DEPTH;

  assign rec_issue = rec_act && !s3_drop && (!rec_valid_p1 || rec_push);

  wire [4:0] luma_beat = rec_beat[4:0] - RB_LUMA0[4:0];
  wire [3:0] chroma_beat = rec_beat[3:0] - RB_CHROMA0[3:0];
  wire ldc_half = (rec_beat != RB_LDC0);

  assign out_rd_lbuf = lbuf;
  assign out_rd_cbuf = cbuf;
  assign out_rd_cblk = chroma_beat[3:1];

  always @(*) begin
    out_rd_lblk = blk_raster(luma_beat[4:1]);
  end

  wire [TQ_BLKLEV_W-1:0] luma_scan = zigzag(pool_rd_llev);
  wire [TQ_BLKLEV_W-1:0] chroma_scan = zigzag(pool_rd_clev);
  wire [TQ_BLKLEV_W-1:0] ldc_scan = zigzag(pool_rd_ldc);
  reg  [   TQ_REC_W-1:0] rec_pool;

  always @(*) begin
    if (rec_beat < RB_LUMA0) begin
      rec_pool = i16 ? ldc_scan[TQ_REC_W*ldc_half+:TQ_REC_W] : {TQ_REC_W{1'b0}};
    end else if (rec_beat < RB_CDC) begin
      rec_pool = luma_scan[TQ_REC_W*luma_beat[0]+:TQ_REC_W];
    end else if (rec_beat == RB_CDC) begin
      rec_pool = pool_rd_cdc;
    end else begin
      rec_pool = chroma_scan[TQ_REC_W*chroma_beat[0]+:TQ_REC_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_p1 <= 1'b0;
    end else if (rec_issue) begin
      rec_valid_p1 <= 1'b1;
    end else if (rec_push) begin
      rec_valid_p1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rec_issue) begin
      rec_last_p1 <= (rec_beat == rec_last_beat);
      rec_beat_p1 <= rec_beat;
      rec_pool_p1 <= rec_pool;
    end
  end

  // ---------------------------------------------------------------------------
  // Record beat assembly
  // ---------------------------------------------------------------------------
  reg [TQ_REC_W-1:0] rec_data;

  always @(*) begin
    if (rec_beat_p1 == RB_HDR) begin
      rec_data = hdr;
    end else if (rec_beat_p1 == RB_MODES) begin
      rec_data = modes;
    end else if (rec_beat_p1 == RB_NZ) begin
      rec_data = nz;
    end else if (rec_beat_p1 == RB_MV) begin
      rec_data = mv;
    end else if (rec_beat_p1 == RB_MVD) begin
      rec_data = mvd;
    end else begin
      rec_data = rec_pool_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record skid buffer
  // ---------------------------------------------------------------------------
  // The port flops hold the oldest beat and the spare entry the next one, so every record
  // output comes straight from a flop, and m_rec_tready drives only the count, the load
  // enables and the clear of TLAST.
  reg rec_out_valid;
  reg [TQ_REC_W-1:0] rec_out_data;
  reg rec_out_last;
  reg [TQ_REC_W-1:0] rec_spare_data;
  reg rec_spare_last;
  wire rec_pop = rec_out_valid && m_rec_tready;
  wire rec_spare_full = (rec_skid_count == SKID_DEPTH);
  wire rec_load = rec_spare_full ? rec_pop : (rec_push && (rec_pop || !rec_out_valid));
  wire rec_spare_load = rec_push && rec_out_valid && !rec_pop;
  wire [SKID_COUNT_W-1:0] rec_count_next = rec_skid_count + {1'b0, rec_push} - {1'b0, rec_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_skid_count <= {SKID_COUNT_W{1'b0}};
      rec_out_valid  <= 1'b0;
      rec_out_last   <= 1'b0;
    end else begin
      rec_skid_count <= rec_count_next;
      rec_out_valid  <= (rec_count_next != {SKID_COUNT_W{1'b0}});
      if (rec_load) begin
        rec_out_last <= rec_spare_full ? rec_spare_last : rec_last_p1;
      end else if (rec_pop) begin
        rec_out_last <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_load) begin
      rec_out_data <= rec_spare_full ? rec_spare_data : rec_data;
    end
    if (rec_spare_load) begin
      rec_spare_data <= rec_data;
      rec_spare_last <= rec_last_p1;
    end
  end

  assign m_rec_tvalid = rec_out_valid;
  assign m_rec_tdata  = rec_out_data;
  assign m_rec_tlast  = rec_out_last;

  // ---------------------------------------------------------------------------
  // Pixel beats
  // ---------------------------------------------------------------------------
  reg  [SKID_COUNT_W-1:0] pix_skid_count;
  wire                    pix_push = pix_issue;

  assign pix_issue = pix_act && !s3_drop && pix_skid_count != SKID_DEPTH;

  // The pool row is counted beside the beat, one behind it, so no subtract sits in front of
  // the pool read. The chroma rows start at beat 17 and take the low bits of the same count.
  wire [3:0] prow_luma = pix_row;
  wire [2:0] prow_chroma = pix_row[2:0];
  reg [TQ_PIX_W-1:0] pix_data;

  assign out_px_lbuf = lbuf;
  assign out_px_cbuf = cbuf;
  assign out_px_row  = prow_luma;
  assign out_px_crow = prow_chroma;

  always @(*) begin
    if (pix_beat == {BEAT_W{1'b0}}) begin
      pix_data = {{(TQ_PIX_W - HDR_ID_W) {1'b0}}, hdr[HDR_ID_W-1:0]};
    end else if (pix_beat < PB_CHROMA0) begin
      pix_data = pool_px_lrow;
    end else begin
      pix_data = pool_px_crow;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel skid buffer
  // ---------------------------------------------------------------------------
  reg pix_out_valid;
  reg [TQ_PIX_W-1:0] pix_out_data;
  reg pix_out_last;
  reg [TQ_PIX_W-1:0] pix_spare_data;
  reg pix_spare_last;
  wire pix_last = (pix_beat == pix_last_beat);
  wire pix_pop = pix_out_valid && m_pix_tready;
  wire pix_spare_full = (pix_skid_count == SKID_DEPTH);
  wire pix_load = pix_spare_full ? pix_pop : (pix_push && (pix_pop || !pix_out_valid));
  wire pix_spare_load = pix_push && pix_out_valid && !pix_pop;
  wire [SKID_COUNT_W-1:0] pix_count_next = pix_skid_count + {1'b0, pix_push} - {1'b0, pix_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_skid_count <= {SKID_COUNT_W{1'b0}};
      pix_out_valid  <= 1'b0;
      pix_out_last   <= 1'b0;
    end else begin
      pix_skid_count <= pix_count_next;
      pix_out_valid  <= (pix_count_next != {SKID_COUNT_W{1'b0}});
      if (pix_load) begin
        pix_out_last <= pix_spare_full ? pix_spare_last : pix_last;
      end else if (pix_pop) begin
        pix_out_last <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pix_load) begin
      pix_out_data <= pix_spare_full ? pix_spare_data : pix_data;
    end
    if (pix_spare_load) begin
      pix_spare_data <= pix_data;
      pix_spare_last <= pix_last;
    end
  end

  assign m_pix_tvalid = pix_out_valid;
  assign m_pix_tdata  = pix_out_data;
  assign m_pix_tlast  = pix_out_last;

endmodule
