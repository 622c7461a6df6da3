// =============================================================================
// tq_cabac_in.v : record input, picture tracking and record buffer
// =============================================================================

module tq_cabac_in (
    input  wire         clk,
    input  wire         rst_n,
    // record stream
    input  wire         s_rec_tvalid,
    output wire         s_rec_tready,
    input  wire [127:0] s_rec_tdata,
    input  wire         s_rec_tlast,
    // record buffer reads of the sequencer
    input  wire         se_rd_valid,
    input  wire [  1:0] se_rd_slot,
    input  wire [  5:0] se_rd_beat,
    output wire [127:0] in_rd_data,
    // head slot
    input  wire         se_mb_done,
    output wire         in_mb_valid,
    output wire [  1:0] in_mb_slot,
    output wire         in_mb_cut,
    output wire [  2:0] in_mb_stream,
    output wire [  3:0] in_mb_tag,
    output wire [  7:0] in_mb_x,
    output wire [  7:0] in_mb_y,
    output wire [  2:0] in_mb_type,
    output wire [  5:0] in_mb_qp,
    output wire [  5:0] in_mb_cbp,
    output wire [  1:0] in_mb_chroma_mode,
    output wire [  1:0] in_mb_i16_mode,
    output wire [ 15:0] in_mb_mpm,
    output wire [ 47:0] in_mb_rem,
    output wire [111:0] in_mb_mv,
    output wire [119:0] in_mb_mvd,
    output wire         in_mb_slice_first,
    output wire         in_mb_pic_first,
    output wire         in_mb_pic_last,
    output wire         in_mb_eos,
    output wire [  4:0] in_mb_entry,
    output wire [ 10:0] in_mb_hdr_bits,
    output wire         in_mb_slice_type,
    output wire [  5:0] in_mb_slice_qp,
    output wire [  1:0] in_mb_init_idc,
    output wire [  8:0] in_mb_width,
    output wire [  7:0] in_mb_height,
    output wire [  7:0] in_mb_first_x,
    output wire [  7:0] in_mb_first_y,
    output wire [431:0] in_mb_sig,
    output wire [107:0] in_mb_lastpos,
    output wire [ 26:0] in_mb_cbf,
    // top-row reads of the neighbor unit
    output reg          in_top_rd_valid,
    output reg  [  1:0] in_top_rd_slot,
    output reg  [  7:0] in_top_rd_column,
    // slice binding
    output reg          in_bind_valid,
    output reg  [  2:0] in_bind_stream,
    output reg  [  3:0] in_bind_tag,
    output reg  [  7:0] in_bind_x,
    output reg  [  7:0] in_bind_y,
    output reg          in_bind_first,
    input  wire         regs_bind_done,
    input  wire [  1:0] regs_bind_result,
    input  wire [  4:0] regs_bind_entry,
    input  wire [ 10:0] regs_bind_hdr_bits,
    input  wire         regs_bind_slice_type,
    input  wire [  5:0] regs_bind_qp,
    input  wire [  1:0] regs_bind_init_idc,
    input  wire [  8:0] regs_bind_width,
    input  wire [  7:0] regs_bind_height,
    input  wire         regs_bind_last,
    // closing and aborts
    output reg          in_close_valid,
    output reg  [  2:0] in_close_stream,
    output reg  [  3:0] in_close_tag,
    input  wire         regs_abort_valid,
    input  wire [  2:0] regs_abort_stream,
    input  wire [  3:0] regs_abort_tag,
    // status and flags
    output reg  [ 10:0] in_err,
    output wire         in_open_valid,
    output wire [  2:0] in_open_stream,
    output wire [  3:0] in_open_tag,
    output reg          in_busy
);

  `include "tq_cabac_defs.vh"


  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [2:0] ST_HEAD = 3'd0;  // beat 0, markers, slot for the record
  localparam [2:0] ST_TAKE = 3'd1;  // beats 1..55 into the record's slot
  localparam [2:0] ST_DECIDE = 3'd2;  // record complete, order checks
  localparam [2:0] ST_BIND = 3'd3;  // slice entry requested
  localparam [2:0] ST_COMMIT = 3'd4;  // slot allocated to the record
  localparam [2:0] ST_RESYNC = 3'd5;  // beats dropped up to TLAST

  localparam [5:0] LAST_BEAT = 6'd55;
  localparam integer HDR_W = TQC_RH_I16M_LSB + 2;

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  wire         head_valid;
  wire [127:0] head_data;
  wire         head_last;
  reg          head_pop;

  tq_cabac_in_buf u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_rec_tvalid(s_rec_tvalid),
      .s_rec_tready(s_rec_tready),
      .s_rec_tdata (s_rec_tdata),
      .s_rec_tlast (s_rec_tlast),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_last   (head_last),
      .head_pop    (head_pop)
  );

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg [HDR_W-1:0] hdr_q;
  reg [TQC_BEAT_W-1:0] beat_q;
  reg [TQC_SLOT_W-1:0] cur_slot_q;
  reg rec_entry_q;

  // A record of another picture than the open one streams into the slot after
  // the tail, which stays free for the cut slot of the open picture.
  reg rsv_q;
  reg [TQC_STREAM_W-1:0] rsv_stream_q;
  reg [TQC_TAG_W-1:0] rsv_tag_q;

  // open picture
  reg open_valid_q;
  reg [TQC_STREAM_W-1:0] open_stream_q;
  reg [TQC_TAG_W-1:0] open_tag_q;
  reg [TQC_WIDTH_W-1:0] pic_width_q;
  reg [TQC_HEIGHT_W-1:0] pic_height_q;
  reg [TQC_MBX_W-1:0] next_x_q;
  reg [TQC_MBY_W-1:0] next_y_q;
  reg prev_valid_q;
  reg [TQC_SLOT_W-1:0] prev_slot_q;
  reg [TQC_SLOTS-1:0] slot_open_q;

  // current slice
  reg [TQC_ENTRY_W-1:0] sl_entry_q;
  reg [TQC_HDR_BITS_W-1:0] sl_hdr_bits_q;
  reg sl_type_q;
  reg [TQC_QP_W-1:0] sl_qp_q;
  reg [1:0] sl_idc_q;
  reg [TQC_MBX_W-1:0] sl_first_x_q;
  reg [TQC_MBY_W-1:0] sl_first_y_q;
  reg sl_last_q;

  // per-stream history
  reg [TQC_STREAMS-1:0] abort_valid_q;
  reg [TQC_TAG_W-1:0] abort_tag_q[0:TQC_STREAMS-1];
  reg [TQC_STREAMS-1:0] closed_valid_q;
  reg [TQC_TAG_W-1:0] closed_tag_q[0:TQC_STREAMS-1];

  // A close decided by the record steps is written a cycle later, under the
  // other writes of that cycle, and is looked through until then.
  reg close_wr_q;
  reg [TQC_STREAM_W-1:0] close_wr_stream_q;
  reg [TQC_TAG_W-1:0] close_wr_tag_q;

  // APB abort of the open picture, applied between records
  reg cut_pend_q;
  reg [TQC_STREAM_W-1:0] cut_pend_stream_q;
  reg [TQC_TAG_W-1:0] cut_pend_tag_q;

  // cut slot of a picture with no MB left in the buffer
  reg cutonly_q;
  reg [TQC_STREAM_W-1:0] cutonly_stream_q;
  reg [TQC_TAG_W-1:0] cutonly_tag_q;

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------
  // Beat 0 is examined at the buffer head, then held until the record is decided.
  wire [HDR_W-1:0] hdr = (state_q == ST_HEAD) ? head_data[HDR_W-1:0] : hdr_q;
  wire [1:0] hdr_kind = hdr[TQC_RH_KIND_LSB+:2];
  wire [TQC_STREAM_W-1:0] hdr_stream = hdr[TQC_RH_STREAM_LSB+:TQC_STREAM_W];
  wire [TQC_TAG_W-1:0] hdr_tag = hdr[TQC_RH_TAG_LSB+:TQC_TAG_W];
  wire [TQC_MBX_W-1:0] hdr_x = hdr[TQC_RH_MBX_LSB+:TQC_MBX_W];
  wire [TQC_MBY_W-1:0] hdr_y = hdr[TQC_RH_MBY_LSB+:TQC_MBY_W];
  wire [2:0] hdr_type = hdr[TQC_RH_TYPE_LSB+:3];
  wire [TQC_QP_W-1:0] hdr_qp = hdr[TQC_RH_QP_LSB+:TQC_QP_W];
  wire hdr_slice = hdr[TQC_RH_SLICE_BIT];
  wire hdr_ptype = hdr[TQC_RH_PTYPE_BIT];
  wire [5:0] hdr_cbp = hdr[TQC_RH_CBP_LSB+:6];
  wire [1:0] hdr_chroma_mode = hdr[TQC_RH_CMODE_LSB+:2];
  wire [1:0] hdr_i16_mode = hdr[TQC_RH_I16M_LSB+:2];

  // I_16x16 luma pattern is all or nothing
  wire hdr_i16 = (hdr_type == TQC_MB_I16X16);
  wire [5:0] hdr_cbp_adj = (hdr_i16 && (|hdr_cbp[3:0])) ? {hdr_cbp[5:4], 4'hF} : hdr_cbp;

  // framing of beat 0
  wire hdr_mb = (hdr_kind == TQC_KIND_MB[1:0]);
  wire hdr_marker = (hdr_kind == TQC_KIND_ABORT[1:0]);
  wire hdr_framing_bad = hdr_kind[1] || (hdr_marker != head_last);

  // picture relations
  wire hdr_aborted = abort_valid_q[hdr_stream] && (abort_tag_q[hdr_stream] == hdr_tag);
  wire hdr_closed = (close_wr_q && (close_wr_stream_q == hdr_stream)) ?
      (close_wr_tag_q == hdr_tag) :
      (closed_valid_q[hdr_stream] && (closed_tag_q[hdr_stream] == hdr_tag));
  wire hdr_same = open_valid_q && (open_stream_q == hdr_stream) && (open_tag_q == hdr_tag);
  wire hdr_expected = (hdr_x == next_x_q) && (hdr_y == next_y_q);
  wire hdr_start = (hdr_x == {TQC_MBX_W{1'b0}}) && (hdr_y == {TQC_MBY_W{1'b0}}) && hdr_slice;

  // field checks against a slice type
  wire hdr_fields_bad = (hdr_type > TQC_MB_I16X16) || (hdr_qp > TQC_QP_MAX[TQC_QP_W-1:0]) ||
      (hdr_cbp[5:4] == 2'd3);
  wire hdr_bad_in_slice = hdr_fields_bad || (hdr_ptype != sl_type_q) ||
      (!sl_type_q && !hdr_type[2]);
  wire hdr_bad_in_answer = hdr_fields_bad || (hdr_ptype != regs_bind_slice_type) ||
      (!regs_bind_slice_type && !hdr_type[2]);

  // next raster position and last MB
  wire [TQC_WIDTH_W-1:0] hdr_x_next = {1'b0, hdr_x} + 1'b1;
  wire hdr_row_end = (hdr_x_next == pic_width_q);
  wire hdr_pic_last = hdr_row_end && ({1'b0, hdr_y} + 1'b1 == {1'b0, pic_height_q});

  // ---------------------------------------------------------------------------
  // Slot store
  // ---------------------------------------------------------------------------
  wire [TQC_SLOT_W-1:0] slot_tail;
  wire [2:0] slot_count;
  wire [TQC_SLOTS-1:0] slot_occupied;
  wire [TQC_SLOTS-1:0] slot_release;
  wire [TQC_SLOTS-1:0] occupied_after = slot_occupied & ~slot_release;
  wire slot_free = (slot_count != TQC_SLOTS[2:0]);

  reg alloc_go;
  reg alloc_cut;
  reg alloc_aux;
  reg alloc_filler;
  reg beat_go;
  reg eos_go;
  reg [TQC_SLOTS-1:0] cut_mask;

  wire [2:0] alloc_stream = !alloc_aux ? hdr_stream : alloc_filler ? rsv_stream_q : cutonly_stream_q;
  wire [3:0] alloc_tag = !alloc_aux ? hdr_tag : alloc_filler ? rsv_tag_q : cutonly_tag_q;
  wire alloc_live = alloc_go && !alloc_cut;
  wire alloc_entry = rec_entry_q && !alloc_aux;

  tq_cabac_in_slots u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_go),
      .alloc_cut        (alloc_cut),
      .alloc_complete   (!alloc_aux),
      .alloc_stream     (alloc_stream),
      .alloc_tag        (alloc_tag),
      .alloc_x          (hdr_x),
      .alloc_y          (hdr_y),
      .alloc_type       (hdr_type),
      .alloc_qp         (hdr_qp),
      .alloc_cbp        (hdr_cbp_adj),
      .alloc_chroma_mode(hdr_chroma_mode),
      .alloc_i16_mode   (hdr_i16_mode),
      .alloc_slice_first(alloc_entry),
      .alloc_pic_first  (alloc_entry && hdr_start),
      .alloc_pic_last   (alloc_live && hdr_pic_last),
      .alloc_entry      (sl_entry_q),
      .alloc_hdr_bits   (sl_hdr_bits_q),
      .alloc_slice_type (sl_type_q),
      .alloc_slice_qp   (sl_qp_q),
      .alloc_init_idc   (sl_idc_q),
      .alloc_width      (pic_width_q),
      .alloc_height     (pic_height_q),
      .alloc_first_x    (sl_first_x_q),
      .alloc_first_y    (sl_first_y_q),
      .slot_tail        (slot_tail),
      .slot_count       (slot_count),
      .slot_occupied    (slot_occupied),
      .slot_release     (slot_release),
      .beat_valid       (beat_go),
      .beat_slot        (cur_slot_q),
      .beat_index       (beat_q),
      .beat_data        (head_data),
      .beat_type        (hdr_type),
      .beat_cbp         (hdr_cbp_adj),
      .eos_valid        (eos_go),
      .eos_slot         (prev_slot_q),
      .eos_value        (hdr_slice),
      .cut_mask         (cut_mask),
      .se_mb_done       (se_mb_done),
      .in_mb_valid      (in_mb_valid),
      .in_mb_slot       (in_mb_slot),
      .in_mb_cut        (in_mb_cut),
      .in_mb_stream     (in_mb_stream),
      .in_mb_tag        (in_mb_tag),
      .in_mb_x          (in_mb_x),
      .in_mb_y          (in_mb_y),
      .in_mb_type       (in_mb_type),
      .in_mb_qp         (in_mb_qp),
      .in_mb_cbp        (in_mb_cbp),
      .in_mb_chroma_mode(in_mb_chroma_mode),
      .in_mb_i16_mode   (in_mb_i16_mode),
      .in_mb_mpm        (in_mb_mpm),
      .in_mb_rem        (in_mb_rem),
      .in_mb_mv         (in_mb_mv),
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
      .in_mb_first_x    (in_mb_first_x),
      .in_mb_first_y    (in_mb_first_y),
      .in_mb_sig        (in_mb_sig),
      .in_mb_lastpos    (in_mb_lastpos),
      .in_mb_cbf        (in_mb_cbf)
  );

  // ---------------------------------------------------------------------------
  // Record buffer RAM
  // ---------------------------------------------------------------------------
  // A sequencer read takes the port, and the ingest beat waits for the next cycle.
  wire ram_write = beat_go;
  wire ram_en = se_rd_valid || ram_write;
  wire [TQC_RBUF_AW-1:0] ram_addr = se_rd_valid ? {se_rd_slot, se_rd_beat} : {cur_slot_q, beat_q};

  tq_ram_sp #(
      .DEPTH (TQC_RBUF_DEPTH),
      .WIDTH (TQC_REC_W),
      .ADDR_W(TQC_RBUF_AW)
  ) u_rbuf (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(head_data),
      .rdata(in_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Record steps
  // ---------------------------------------------------------------------------
  // An abort cycle holds every step but the bind answer, which is a pulse. The
  // abort's cut of the open picture waits for the next step between records.
  wire frozen = regs_abort_valid;
  wire abort_hit_open = regs_abort_valid && open_valid_q &&
      (regs_abort_stream == open_stream_q) && (regs_abort_tag == open_tag_q);
  wire pend_open = open_valid_q && (cut_pend_stream_q == open_stream_q) &&
      (cut_pend_tag_q == open_tag_q);

  wire lookahead = hdr_mb && hdr_same && hdr_expected && prev_valid_q;
  wire rsv_need = open_valid_q && !hdr_same;
  wire slot_room = rsv_need ? (slot_count <= 3'd2) : (slot_count <= 3'd3);
  wire beat_last = (beat_q == LAST_BEAT);
  wire framing_end = head_last != beat_last;
  wire commit_live = open_valid_q && (open_stream_q == hdr_stream) && (open_tag_q == hdr_tag);

  reg [2:0] state_d;
  reg fsm_cut;
  reg fsm_cut_has_slot;
  reg pend_apply;
  reg [TQC_ERR_W-1:0] err_d;
  reg close_go;
  reg [TQC_STREAM_W-1:0] close_stream;
  reg [TQC_TAG_W-1:0] close_tag;
  reg pic_open_go;
  reg pic_close_go;
  reg slice_go;
  reg closed_go;
  reg abort_forget;
  reg pic_start_go;
  reg bind_go;
  reg bind_end;
  reg record_go;

  always @(*) begin
    state_d          = state_q;
    head_pop         = 1'b0;
    fsm_cut          = 1'b0;
    fsm_cut_has_slot = 1'b0;
    pend_apply       = 1'b0;
    err_d            = {TQC_ERR_W{1'b0}};
    close_go         = 1'b0;
    close_stream     = hdr_stream;
    close_tag        = hdr_tag;
    pic_open_go      = 1'b0;
    pic_close_go     = 1'b0;
    slice_go         = 1'b0;
    closed_go        = 1'b0;
    abort_forget     = 1'b0;
    pic_start_go     = 1'b0;
    bind_go          = 1'b0;
    bind_end         = 1'b0;
    record_go        = 1'b0;
    alloc_go         = 1'b0;
    alloc_cut        = 1'b0;
    alloc_aux        = 1'b0;
    alloc_filler     = 1'b0;
    beat_go          = 1'b0;
    eos_go           = 1'b0;

    case (state_q)
      // -----------------------------------------------------------------------
      ST_HEAD: begin
        if (frozen) begin
          state_d = ST_HEAD;
        end else if (cut_pend_q) begin
          pend_apply = 1'b1;
        end else if (cutonly_q || !head_valid) begin
          state_d = ST_HEAD;
        end else if (hdr_framing_bad) begin
          head_pop = 1'b1;
          eos_go = lookahead;
          err_d[TQC_ERR_FRAMING] = 1'b1;
          fsm_cut = open_valid_q;
          state_d = head_last ? ST_HEAD : ST_RESYNC;
        end else if (hdr_marker) begin
          head_pop = 1'b1;
          if (hdr_aborted) begin
            abort_forget = 1'b1;
          end else if (hdr_same) begin
            fsm_cut = 1'b1;
          end else if (!hdr_closed) begin
            close_go  = 1'b1;
            closed_go = 1'b1;
          end
        end else if (slot_room) begin
          head_pop  = 1'b1;
          eos_go    = lookahead;
          record_go = 1'b1;
          state_d   = ST_TAKE;
        end
      end

      // -----------------------------------------------------------------------
      ST_TAKE: begin
        if (!frozen && head_valid && !se_rd_valid) begin
          head_pop = 1'b1;
          beat_go  = 1'b1;
          if (framing_end) begin
            err_d[TQC_ERR_FRAMING] = 1'b1;
            fsm_cut = open_valid_q;
            state_d = head_last ? ST_HEAD : ST_RESYNC;
          end else if (beat_last) begin
            state_d = ST_DECIDE;
          end
        end
      end

      // -----------------------------------------------------------------------
      ST_DECIDE: begin
        if (frozen || (cutonly_q && !cut_pend_q)) begin
          state_d = ST_DECIDE;
        end else if (cut_pend_q) begin
          pend_apply = 1'b1;
        end else if (hdr_aborted) begin
          state_d = ST_HEAD;

        end else if (open_valid_q && !hdr_same) begin
          // cut first, then look at the record again as a picture start
          err_d[TQC_ERR_ORDER] = 1'b1;
          fsm_cut = 1'b1;

        end else if (!open_valid_q) begin
          state_d = ST_HEAD;
          if (hdr_closed) begin
            err_d[TQC_ERR_ORDER] = 1'b1;
          end else if (!hdr_start) begin
            err_d[TQC_ERR_PIC_DROPPED] = 1'b1;
            close_go = 1'b1;
            closed_go = 1'b1;
          end else begin
            bind_go = 1'b1;
            state_d = ST_BIND;
          end

        end else if (!hdr_expected || (hdr_slice && sl_last_q)) begin
          err_d[TQC_ERR_ORDER] = 1'b1;
          fsm_cut = 1'b1;
          state_d = ST_HEAD;
        end else if (hdr_slice) begin
          bind_go = 1'b1;
          state_d = ST_BIND;
        end else if (hdr_bad_in_slice) begin
          err_d[TQC_ERR_RECORD] = 1'b1;
          fsm_cut = 1'b1;
          state_d = ST_HEAD;
        end else begin
          state_d = ST_COMMIT;
        end
      end

      // -----------------------------------------------------------------------
      // The answer is taken even in an abort cycle, because it is a pulse.
      ST_BIND: begin
        if (regs_bind_done) begin
          bind_end = 1'b1;
          state_d  = ST_HEAD;
          case (regs_bind_result)
            TQC_BIND_OK: begin
              slice_go = 1'b1;
              pic_start_go = in_bind_first;
              state_d = ST_COMMIT;
              if (in_bind_first && hdr_bad_in_answer) begin
                // started and cut at once; the record's cut slot releases the entry
                err_d[TQC_ERR_PIC_CUT] = 1'b1;
                err_d[TQC_ERR_RECORD]  = 1'b1;
                close_go               = 1'b1;
                closed_go              = 1'b1;
              end else if (in_bind_first) begin
                pic_open_go = 1'b1;
              end else if (hdr_bad_in_answer) begin
                err_d[TQC_ERR_RECORD] = 1'b1;
                fsm_cut               = open_valid_q;
                fsm_cut_has_slot      = 1'b1;
              end
            end
            TQC_BIND_NO_ENTRY, TQC_BIND_MISMATCH: begin
              if (in_bind_first) begin
                err_d[TQC_ERR_PIC_DROPPED] = 1'b1;
                close_go = 1'b1;
                closed_go = 1'b1;
              end else begin
                err_d[TQC_ERR_ORDER] = 1'b1;
                fsm_cut = open_valid_q;
              end
            end
            default: begin
              state_d = ST_HEAD;
            end
          endcase
        end else if (cut_pend_q && !frozen) begin
          pend_apply = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // A reserved slot before the record is filled first: by the cut slot of
      // the picture that the record cut, or by a copy of it when that picture
      // still had MBs in the buffer.
      ST_COMMIT: begin
        if (cutonly_q) begin
          state_d = ST_COMMIT;
        end else if (rsv_q && (slot_tail != cur_slot_q)) begin
          alloc_go     = 1'b1;
          alloc_cut    = 1'b1;
          alloc_aux    = 1'b1;
          alloc_filler = 1'b1;
        end else if (!commit_live && !rec_entry_q) begin
          state_d = ST_HEAD;
        end else begin
          alloc_go  = 1'b1;
          alloc_cut = !commit_live;
          state_d   = ST_HEAD;
          if (commit_live && hdr_pic_last) begin
            pic_close_go                 = 1'b1;
            close_go                     = 1'b1;
            err_d[TQC_ERR_LAST_MISMATCH] = !sl_last_q;
          end
        end
      end

      // -----------------------------------------------------------------------
      ST_RESYNC: begin
        if (!frozen && head_valid) begin
          head_pop = 1'b1;
          if (head_last) begin
            state_d = ST_HEAD;
          end
        end
      end

      default: begin
        state_d = ST_HEAD;
      end
    endcase

    if (cutonly_q && slot_free && !frozen && (state_q != ST_TAKE)) begin
      alloc_go  = 1'b1;
      alloc_cut = 1'b1;
      alloc_aux = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cut of the open picture
  // ---------------------------------------------------------------------------
  // Neither a slot released in this cycle nor the presented one counts as a
  // carrier: the sequencer may already have decided to release the presented
  // slot, and would then never see its mark, so a cut-only slot follows.
  wire [TQC_SLOTS-1:0] presented = in_mb_valid ? ({{(TQC_SLOTS - 1) {1'b0}}, 1'b1} << in_mb_slot) :
      {TQC_SLOTS{1'b0}};
  wire cut_go = fsm_cut || (pend_apply && pend_open);
  wire cut_has_slot = (|(slot_open_q & occupied_after & ~presented)) || fsm_cut_has_slot;

  always @(*) begin
    cut_mask = cut_go ? (slot_open_q & occupied_after) : {TQC_SLOTS{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Record and picture state
  // ---------------------------------------------------------------------------
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_HEAD;
      beat_q            <= {TQC_BEAT_W{1'b0}};
      cur_slot_q        <= {TQC_SLOT_W{1'b0}};
      rec_entry_q       <= 1'b0;
      rsv_q             <= 1'b0;
      rsv_stream_q      <= {TQC_STREAM_W{1'b0}};
      rsv_tag_q         <= {TQC_TAG_W{1'b0}};
      open_valid_q      <= 1'b0;
      open_stream_q     <= {TQC_STREAM_W{1'b0}};
      open_tag_q        <= {TQC_TAG_W{1'b0}};
      pic_width_q       <= {TQC_WIDTH_W{1'b0}};
      pic_height_q      <= {TQC_HEIGHT_W{1'b0}};
      next_x_q          <= {TQC_MBX_W{1'b0}};
      next_y_q          <= {TQC_MBY_W{1'b0}};
      prev_valid_q      <= 1'b0;
      prev_slot_q       <= {TQC_SLOT_W{1'b0}};
      slot_open_q       <= {TQC_SLOTS{1'b0}};
      sl_last_q         <= 1'b0;
      abort_valid_q     <= {TQC_STREAMS{1'b0}};
      closed_valid_q    <= {TQC_STREAMS{1'b0}};
      cut_pend_q        <= 1'b0;
      cut_pend_stream_q <= {TQC_STREAM_W{1'b0}};
      cut_pend_tag_q    <= {TQC_TAG_W{1'b0}};
      cutonly_q         <= 1'b0;
      cutonly_stream_q  <= {TQC_STREAM_W{1'b0}};
      cutonly_tag_q     <= {TQC_TAG_W{1'b0}};
      close_wr_q        <= 1'b0;
      close_wr_stream_q <= {TQC_STREAM_W{1'b0}};
      close_wr_tag_q    <= {TQC_TAG_W{1'b0}};
      for (s = 0; s < TQC_STREAMS; s = s + 1) begin
        abort_tag_q[s]  <= {TQC_TAG_W{1'b0}};
        closed_tag_q[s] <= {TQC_TAG_W{1'b0}};
      end
    end else begin
      state_q <= state_d;

      // close of the previous cycle, first so that this cycle's writes win
      if (close_wr_q) begin
        closed_valid_q[close_wr_stream_q] <= 1'b1;
        closed_tag_q[close_wr_stream_q]   <= close_wr_tag_q;
      end
      close_wr_q        <= closed_go;
      close_wr_stream_q <= hdr_stream;
      close_wr_tag_q    <= hdr_tag;

      // beat count and the record's slot
      if (state_q != ST_TAKE) begin
        beat_q <= {{(TQC_BEAT_W - 1) {1'b0}}, 1'b1};
      end else if (head_pop) begin
        beat_q <= beat_q + 1'b1;
      end
      if (record_go) begin
        cur_slot_q   <= rsv_need ? slot_tail + 1'b1 : slot_tail;
        rsv_q        <= rsv_need;
        rsv_stream_q <= open_stream_q;
        rsv_tag_q    <= open_tag_q;
      end

      // entry taken by the record
      if (state_q == ST_HEAD) begin
        rec_entry_q <= 1'b0;
      end else if (bind_end) begin
        rec_entry_q <= (regs_bind_result == TQC_BIND_OK);
      end

      // picture opens at the bind of its first slice
      if (pic_open_go) begin
        open_valid_q  <= 1'b1;
        open_stream_q <= hdr_stream;
        open_tag_q    <= hdr_tag;
        pic_width_q   <= regs_bind_width;
        pic_height_q  <= regs_bind_height;
        next_x_q      <= {TQC_MBX_W{1'b0}};
        next_y_q      <= {TQC_MBY_W{1'b0}};
      end

      // MB taken into its slot
      if (alloc_live && !alloc_aux) begin
        slot_open_q  <= slot_open_q | ({{(TQC_SLOTS - 1) {1'b0}}, 1'b1} << slot_tail);
        prev_valid_q <= 1'b1;
        prev_slot_q  <= slot_tail;
        next_x_q     <= hdr_row_end ? {TQC_MBX_W{1'b0}} : hdr_x_next[TQC_MBX_W-1:0];
        next_y_q     <= hdr_row_end ? hdr_y + 1'b1 : hdr_y;
      end

      // picture ends, completed or cut
      if (pic_close_go || cut_go) begin
        open_valid_q <= 1'b0;
        slot_open_q <= {TQC_SLOTS{1'b0}};
        prev_valid_q <= 1'b0;
        closed_valid_q[open_stream_q] <= 1'b1;
        closed_tag_q[open_stream_q] <= open_tag_q;
      end
      if (cut_go && !cut_has_slot) begin
        cutonly_q        <= 1'b1;
        cutonly_stream_q <= open_stream_q;
        cutonly_tag_q    <= open_tag_q;
      end else if (alloc_aux && !alloc_filler) begin
        cutonly_q <= 1'b0;
      end

      if (slice_go) begin
        sl_last_q <= regs_bind_last;
      end

      // APB abort: the open picture is cut between records
      if (abort_hit_open) begin
        cut_pend_q        <= 1'b1;
        cut_pend_stream_q <= regs_abort_stream;
        cut_pend_tag_q    <= regs_abort_tag;
      end else if (pend_apply) begin
        cut_pend_q <= 1'b0;
      end

      // APB abort record, kept until its marker or a new picture of the stream
      if (regs_abort_valid) begin
        abort_valid_q[regs_abort_stream]  <= 1'b1;
        abort_tag_q[regs_abort_stream]    <= regs_abort_tag;
        closed_valid_q[regs_abort_stream] <= 1'b1;
        closed_tag_q[regs_abort_stream]   <= regs_abort_tag;
      end
      if (abort_forget) begin
        abort_valid_q[hdr_stream] <= 1'b0;
      end
      if (pic_start_go && (abort_tag_q[hdr_stream] != hdr_tag) &&
          !(regs_abort_valid && (regs_abort_stream == hdr_stream))) begin
        abort_valid_q[hdr_stream] <= 1'b0;
      end

      // closed tags: a start clears the stream's, a close or drop sets it
      if (pic_open_go && !(regs_abort_valid && (regs_abort_stream == hdr_stream))) begin
        closed_valid_q[hdr_stream] <= 1'b0;
      end
    end
  end

  // Header, slice parameters and request fields carry no reset: each is
  // loaded before the flag that qualifies it is set.
  always @(posedge clk) begin
    if (record_go) begin
      hdr_q <= head_data[HDR_W-1:0];
    end
    if (slice_go) begin
      sl_entry_q    <= regs_bind_entry;
      sl_hdr_bits_q <= regs_bind_hdr_bits;
      sl_type_q     <= regs_bind_slice_type;
      sl_qp_q       <= regs_bind_qp;
      sl_idc_q      <= regs_bind_init_idc;
      sl_first_x_q  <= hdr_x;
      sl_first_y_q  <= hdr_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire [TQC_ERR_W-1:0] cut_err = cut_go ?
      ({{(TQC_ERR_W - 1) {1'b0}}, 1'b1} << TQC_ERR_PIC_CUT) : {TQC_ERR_W{1'b0}};
  wire close_any = close_go || fsm_cut;
  wire close_open = pic_close_go || !close_go;
  wire [TQC_STREAM_W-1:0] close_stream_any = close_open ? open_stream_q : close_stream;
  wire [TQC_TAG_W-1:0] close_tag_any = close_open ? open_tag_q : close_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_bind_valid   <= 1'b0;
      in_bind_first   <= 1'b0;
      in_close_valid  <= 1'b0;
      in_err          <= {TQC_ERR_W{1'b0}};
      in_top_rd_valid <= 1'b0;
      in_busy         <= 1'b0;
    end else begin
      if (bind_go) begin
        in_bind_valid <= 1'b1;
        in_bind_first <= !open_valid_q;
      end else if (regs_bind_done) begin
        in_bind_valid <= 1'b0;
      end
      in_close_valid <= close_any;
      in_err <= err_d | cut_err;
      in_top_rd_valid <= record_go;
      in_busy         <= open_valid_q || (slot_count != 3'd0) || cutonly_q ||
          (state_q == ST_BIND) || (state_q == ST_COMMIT);
    end
  end

  always @(posedge clk) begin
    if (bind_go) begin
      in_bind_stream <= hdr_stream;
      in_bind_tag    <= hdr_tag;
      in_bind_x      <= hdr_x;
      in_bind_y      <= hdr_y;
    end
    in_close_stream <= close_stream_any;
    in_close_tag    <= close_tag_any;
    if (record_go) begin
      in_top_rd_slot   <= rsv_need ? slot_tail + 1'b1 : slot_tail;
      in_top_rd_column <= hdr_x;
    end
  end

  assign in_open_valid  = open_valid_q;
  assign in_open_stream = open_stream_q;
  assign in_open_tag    = open_tag_q;

endmodule
