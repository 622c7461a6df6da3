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
  localparam [2:0] ST_HEAD = 3'd0;  // waiting for beat 0
  localparam [2:0] ST_DECIDE = 3'd1;  // beat 0 held, checks
  localparam [2:0] ST_BIND = 3'd2;  // slice entry requested
  localparam [2:0] ST_ALLOC = 3'd3;  // waiting for a free slot
  localparam [2:0] ST_TAKE = 3'd4;  // beats into the slot
  localparam [2:0] ST_DROP = 3'd5;  // beats dropped, framing checked
  localparam [2:0] ST_RESYNC = 3'd6;  // beats dropped up to TLAST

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
  reg hdr_last_q;
  reg [TQC_BEAT_W-1:0] beat_q;
  reg [TQC_SLOT_W-1:0] cur_slot_q;
  reg rec_entry_q;
  reg rec_last_q;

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

  // dropped picture and pending cut slot
  reg drop_valid_q;
  reg [TQC_STREAM_W-1:0] drop_stream_q;
  reg [TQC_TAG_W-1:0] drop_tag_q;
  reg cutonly_q;
  reg [TQC_STREAM_W-1:0] cutonly_stream_q;
  reg [TQC_TAG_W-1:0] cutonly_tag_q;

  // ---------------------------------------------------------------------------
  // Header fields of the held beat 0
  // ---------------------------------------------------------------------------
  wire [1:0] hdr_kind = hdr_q[TQC_RH_KIND_LSB+:2];
  wire [TQC_STREAM_W-1:0] hdr_stream = hdr_q[TQC_RH_STREAM_LSB+:TQC_STREAM_W];
  wire [TQC_TAG_W-1:0] hdr_tag = hdr_q[TQC_RH_TAG_LSB+:TQC_TAG_W];
  wire [TQC_MBX_W-1:0] hdr_x = hdr_q[TQC_RH_MBX_LSB+:TQC_MBX_W];
  wire [TQC_MBY_W-1:0] hdr_y = hdr_q[TQC_RH_MBY_LSB+:TQC_MBY_W];
  wire [2:0] hdr_type = hdr_q[TQC_RH_TYPE_LSB+:3];
  wire [TQC_QP_W-1:0] hdr_qp = hdr_q[TQC_RH_QP_LSB+:TQC_QP_W];
  wire hdr_slice = hdr_q[TQC_RH_SLICE_BIT];
  wire hdr_ptype = hdr_q[TQC_RH_PTYPE_BIT];
  wire [5:0] hdr_cbp = hdr_q[TQC_RH_CBP_LSB+:6];
  wire [1:0] hdr_chroma_mode = hdr_q[TQC_RH_CMODE_LSB+:2];
  wire [1:0] hdr_i16_mode = hdr_q[TQC_RH_I16M_LSB+:2];

  // I_16x16 luma pattern is all or nothing
  wire hdr_i16 = (hdr_type == TQC_MB_I16X16);
  wire [5:0] hdr_cbp_adj = (hdr_i16 && (|hdr_cbp[3:0])) ? {hdr_cbp[5:4], 4'hF} : hdr_cbp;

  // framing of beat 0
  wire hdr_reserved = hdr_kind[1];
  wire hdr_marker = (hdr_kind == TQC_KIND_ABORT[1:0]);
  wire hdr_framing_bad = hdr_reserved || (hdr_marker != hdr_last_q);

  // picture relations
  wire hdr_aborted = abort_valid_q[hdr_stream] && (abort_tag_q[hdr_stream] == hdr_tag);
  wire hdr_closed = closed_valid_q[hdr_stream] && (closed_tag_q[hdr_stream] == hdr_tag);
  wire hdr_dropped = drop_valid_q && (drop_stream_q == hdr_stream) && (drop_tag_q == hdr_tag);
  wire hdr_same = open_valid_q && (open_stream_q == hdr_stream) && (open_tag_q == hdr_tag);
  wire hdr_outside = ({1'b0, hdr_x} >= pic_width_q) || (hdr_y >= pic_height_q);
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
  reg alloc_cutonly;
  reg beat_go;
  reg complete_go;
  reg eos_go;
  reg [TQC_SLOTS-1:0] cut_mask;

  wire [2:0] alloc_stream = alloc_cutonly ? cutonly_stream_q : hdr_stream;
  wire [3:0] alloc_tag = alloc_cutonly ? cutonly_tag_q : hdr_tag;
  wire alloc_live = alloc_go && !alloc_cut;

  tq_cabac_in_slots u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_go),
      .alloc_cut        (alloc_cut),
      .alloc_stream     (alloc_stream),
      .alloc_tag        (alloc_tag),
      .alloc_x          (hdr_x),
      .alloc_y          (hdr_y),
      .alloc_type       (hdr_type),
      .alloc_qp         (hdr_qp),
      .alloc_cbp        (hdr_cbp_adj),
      .alloc_chroma_mode(hdr_chroma_mode),
      .alloc_i16_mode   (hdr_i16_mode),
      .alloc_slice_first(rec_entry_q && !alloc_cutonly),
      .alloc_pic_first  (hdr_start && rec_entry_q && !alloc_cutonly),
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
      .complete_valid   (complete_go),
      .complete_slot    (cur_slot_q),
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
  // Abort taken from the register file
  // ---------------------------------------------------------------------------
  // An abort cycle freezes every record step but the bind answer, so that the
  // abort goes first on any record of its picture.
  wire abort_hit_open = regs_abort_valid && open_valid_q &&
      (regs_abort_stream == open_stream_q) && (regs_abort_tag == open_tag_q);
  wire frozen = regs_abort_valid;

  // ---------------------------------------------------------------------------
  // Record steps
  // ---------------------------------------------------------------------------
  reg [2:0] state_d;
  reg fsm_cut;
  reg fsm_cut_has_slot;
  reg [TQC_ERR_W-1:0] err_d;
  reg close_go;
  reg [TQC_STREAM_W-1:0] close_stream;
  reg [TQC_TAG_W-1:0] close_tag;
  reg pic_open_go;
  reg pic_close_go;
  reg slice_go;
  reg drop_set;
  reg drop_clear;
  reg closed_go;
  reg abort_forget;
  reg pic_start_go;
  reg bind_go;
  reg bind_end;

  wire alloc_ready = slot_free && !cutonly_q && !frozen;
  wire alloc_is_live = open_valid_q && (open_stream_q == hdr_stream) && (open_tag_q == hdr_tag);
  wire beat_in = head_valid && !frozen;
  wire beat_last = (beat_q == LAST_BEAT);
  wire framing_end = head_last != beat_last;

  always @(*) begin
    state_d          = state_q;
    head_pop         = 1'b0;
    fsm_cut          = 1'b0;
    fsm_cut_has_slot = 1'b0;
    err_d            = {TQC_ERR_W{1'b0}};
    close_go         = 1'b0;
    close_stream     = hdr_stream;
    close_tag        = hdr_tag;
    pic_open_go      = 1'b0;
    pic_close_go     = 1'b0;
    slice_go         = 1'b0;
    drop_set         = 1'b0;
    drop_clear       = 1'b0;
    closed_go        = 1'b0;
    abort_forget     = 1'b0;
    pic_start_go     = 1'b0;
    bind_go          = 1'b0;
    bind_end         = 1'b0;
    alloc_go         = 1'b0;
    alloc_cut        = 1'b0;
    alloc_cutonly    = 1'b0;
    beat_go          = 1'b0;
    complete_go      = 1'b0;
    eos_go           = 1'b0;

    case (state_q)
      // -----------------------------------------------------------------------
      ST_HEAD: begin
        if (head_valid) begin
          head_pop = 1'b1;
          state_d  = ST_DECIDE;
        end
      end

      // -----------------------------------------------------------------------
      ST_DECIDE: begin
        if (!frozen && !cutonly_q) begin
          if (hdr_framing_bad) begin
            err_d[TQC_ERR_FRAMING] = 1'b1;
            fsm_cut = open_valid_q;
            state_d = hdr_last_q ? ST_HEAD : ST_RESYNC;

          end else if (hdr_marker) begin
            state_d = ST_HEAD;
            if (hdr_aborted) begin
              abort_forget = 1'b1;
            end else if (hdr_same) begin
              fsm_cut = 1'b1;
            end else if (!hdr_closed) begin
              close_go  = 1'b1;
              closed_go = 1'b1;
            end

          end else if (hdr_aborted) begin
            state_d = ST_DROP;

          end else if (open_valid_q && !hdr_same) begin
            // cut first, then look at the record again as a picture start
            err_d[TQC_ERR_ORDER] = 1'b1;
            fsm_cut = 1'b1;

          end else if (hdr_same) begin
            if (hdr_outside) begin
              err_d[TQC_ERR_RECORD] = 1'b1;
              fsm_cut = 1'b1;
              state_d = ST_DROP;
            end else if (!hdr_expected || (hdr_slice && sl_last_q)) begin
              err_d[TQC_ERR_ORDER] = 1'b1;
              fsm_cut = 1'b1;
              state_d = ST_DROP;
            end else begin
              eos_go = prev_valid_q;
              if (hdr_slice) begin
                bind_go = 1'b1;
                state_d = ST_BIND;
              end else if (hdr_bad_in_slice) begin
                err_d[TQC_ERR_RECORD] = 1'b1;
                fsm_cut = 1'b1;
                state_d = ST_DROP;
              end else if (alloc_ready) begin
                alloc_go = 1'b1;
                state_d  = ST_TAKE;
              end else begin
                state_d = ST_ALLOC;
              end
            end

          end else begin
            drop_clear = !hdr_dropped;
            if (hdr_dropped) begin
              state_d = ST_DROP;
            end else if (hdr_closed) begin
              err_d[TQC_ERR_ORDER] = 1'b1;
              state_d = ST_DROP;
            end else if (!hdr_start) begin
              err_d[TQC_ERR_PIC_DROPPED] = 1'b1;
              close_go = 1'b1;
              closed_go = 1'b1;
              drop_set = 1'b1;
              state_d = ST_DROP;
            end else begin
              bind_go = 1'b1;
              state_d = ST_BIND;
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // The answer is taken even in an abort cycle, because it is a pulse.
      ST_BIND: begin
        if (regs_bind_done) begin
          bind_end = 1'b1;
          state_d  = ST_DROP;
          case (regs_bind_result)
            TQC_BIND_OK: begin
              slice_go = 1'b1;
              pic_start_go = in_bind_first;
              state_d = ST_ALLOC;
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
                drop_set = 1'b1;
              end else begin
                err_d[TQC_ERR_ORDER] = 1'b1;
                fsm_cut = open_valid_q;
              end
            end
            default: begin
            end
          endcase
        end
      end

      // -----------------------------------------------------------------------
      // A record whose picture was cut while it waited keeps a slot only to
      // release the entry it took.
      ST_ALLOC: begin
        if (!frozen) begin
          if (!alloc_is_live && !rec_entry_q) begin
            state_d = ST_DROP;
          end else if (alloc_ready) begin
            alloc_go  = 1'b1;
            alloc_cut = !alloc_is_live;
            state_d   = alloc_is_live ? ST_TAKE : ST_DROP;
          end
        end
      end

      // -----------------------------------------------------------------------
      ST_TAKE: begin
        if (beat_in && !se_rd_valid) begin
          head_pop = 1'b1;
          beat_go  = 1'b1;
          if (framing_end) begin
            err_d[TQC_ERR_FRAMING] = 1'b1;
            fsm_cut = 1'b1;
            state_d = head_last ? ST_HEAD : ST_RESYNC;
          end else if (beat_last) begin
            complete_go = 1'b1;
            state_d     = ST_HEAD;
            if (rec_last_q) begin
              pic_close_go                 = 1'b1;
              close_go                     = 1'b1;
              close_stream                 = open_stream_q;
              close_tag                    = open_tag_q;
              err_d[TQC_ERR_LAST_MISMATCH] = !sl_last_q;
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      ST_DROP: begin
        if (beat_in) begin
          head_pop = 1'b1;
          if (framing_end) begin
            err_d[TQC_ERR_FRAMING] = 1'b1;
            fsm_cut = open_valid_q;
            state_d = head_last ? ST_HEAD : ST_RESYNC;
          end else if (beat_last) begin
            state_d = ST_HEAD;
          end
        end
      end

      // -----------------------------------------------------------------------
      ST_RESYNC: begin
        if (beat_in) begin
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

    // cut slot of a picture with no MB left in the buffer
    if (cutonly_q && slot_free && !frozen) begin
      alloc_go      = 1'b1;
      alloc_cut     = 1'b1;
      alloc_cutonly = 1'b1;
    end

    // an abort cut turns the record being written into a dropped one
    if (abort_hit_open && (state_q == ST_TAKE)) begin
      state_d = ST_DROP;
    end
  end

  // ---------------------------------------------------------------------------
  // Cut of the open picture
  // ---------------------------------------------------------------------------
  // A slot released in this cycle is not counted, or the cut would be lost.
  wire cut_go = fsm_cut || abort_hit_open;
  wire cut_has_slot = (|(slot_open_q & occupied_after)) || fsm_cut_has_slot ||
      (abort_hit_open && (state_q == ST_ALLOC) && rec_entry_q);

  always @(*) begin
    cut_mask = cut_go ? (slot_open_q & occupied_after) : {TQC_SLOTS{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Record and picture state
  // ---------------------------------------------------------------------------
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_HEAD;
      hdr_last_q       <= 1'b0;
      beat_q           <= {TQC_BEAT_W{1'b0}};
      cur_slot_q       <= {TQC_SLOT_W{1'b0}};
      rec_entry_q      <= 1'b0;
      rec_last_q       <= 1'b0;
      open_valid_q     <= 1'b0;
      open_stream_q    <= {TQC_STREAM_W{1'b0}};
      open_tag_q       <= {TQC_TAG_W{1'b0}};
      pic_width_q      <= {TQC_WIDTH_W{1'b0}};
      pic_height_q     <= {TQC_HEIGHT_W{1'b0}};
      next_x_q         <= {TQC_MBX_W{1'b0}};
      next_y_q         <= {TQC_MBY_W{1'b0}};
      prev_valid_q     <= 1'b0;
      prev_slot_q      <= {TQC_SLOT_W{1'b0}};
      slot_open_q      <= {TQC_SLOTS{1'b0}};
      sl_last_q        <= 1'b0;
      abort_valid_q    <= {TQC_STREAMS{1'b0}};
      closed_valid_q   <= {TQC_STREAMS{1'b0}};
      drop_valid_q     <= 1'b0;
      drop_stream_q    <= {TQC_STREAM_W{1'b0}};
      drop_tag_q       <= {TQC_TAG_W{1'b0}};
      cutonly_q        <= 1'b0;
      cutonly_stream_q <= {TQC_STREAM_W{1'b0}};
      cutonly_tag_q    <= {TQC_TAG_W{1'b0}};
      for (s = 0; s < TQC_STREAMS; s = s + 1) begin
        abort_tag_q[s]  <= {TQC_TAG_W{1'b0}};
        closed_tag_q[s] <= {TQC_TAG_W{1'b0}};
      end
    end else begin
      state_q <= state_d;

      // held header
      if (head_pop && (state_q == ST_HEAD)) begin
        hdr_last_q <= head_last;
      end

      // beat count
      if (state_q != ST_TAKE && state_q != ST_DROP) begin
        beat_q <= {{(TQC_BEAT_W - 1) {1'b0}}, 1'b1};
      end else if (head_pop) begin
        beat_q <= beat_q + 1'b1;
      end

      // record
      if (bind_go) begin
        rec_entry_q <= 1'b0;
      end else if (bind_end) begin
        rec_entry_q <= (regs_bind_result == TQC_BIND_OK);
      end else if (state_q == ST_HEAD) begin
        rec_entry_q <= 1'b0;
      end
      if (alloc_live && !alloc_cutonly) begin
        cur_slot_q <= slot_tail;
        rec_last_q <= hdr_pic_last;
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

      // MB taken into a slot
      if (alloc_live && !alloc_cutonly) begin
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
      end else if (alloc_cutonly) begin
        cutonly_q <= 1'b0;
      end

      if (slice_go) begin
        sl_last_q <= regs_bind_last;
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

      // pictures closed before they start
      if (closed_go) begin
        closed_valid_q[hdr_stream] <= 1'b1;
        closed_tag_q[hdr_stream]   <= hdr_tag;
      end

      if (drop_set) begin
        drop_valid_q  <= 1'b1;
        drop_stream_q <= hdr_stream;
        drop_tag_q    <= hdr_tag;
      end else if (drop_clear) begin
        drop_valid_q <= 1'b0;
      end
    end
  end

  // Header, slice parameters and bind request fields carry no reset: each is
  // loaded before the flag that qualifies it is set.
  always @(posedge clk) begin
    if (head_pop && (state_q == ST_HEAD)) begin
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
  wire close_any = close_go || (fsm_cut && !close_go);
  wire [TQC_STREAM_W-1:0] close_stream_any = close_go ? close_stream : open_stream_q;
  wire [TQC_TAG_W-1:0] close_tag_any = close_go ? close_tag : open_tag_q;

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
      in_top_rd_valid <= alloc_live && !alloc_cutonly;
      in_busy         <= open_valid_q || (slot_count != 3'd0) || cutonly_q ||
          (state_q == ST_BIND) || (state_q == ST_ALLOC);
    end
  end

  always @(posedge clk) begin
    if (bind_go) begin
      in_bind_stream <= hdr_stream;
      in_bind_tag    <= hdr_tag;
      in_bind_x      <= hdr_x;
      in_bind_y      <= hdr_y;
    end
    if (close_any) begin
      in_close_stream <= close_stream_any;
      in_close_tag    <= close_tag_any;
    end
    if (alloc_live && !alloc_cutonly) begin
      in_top_rd_slot   <= slot_tail;
      in_top_rd_column <= hdr_x;
    end
  end

  assign in_open_valid  = open_valid_q;
  assign in_open_stream = open_stream_q;
  assign in_open_tag    = open_tag_q;

endmodule
