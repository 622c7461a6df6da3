// =============================================================================
// tq_cabac_se.v : syntax sequencer of the CABAC coder
// =============================================================================

module tq_cabac_se (
    clk,
    rst_n,
    in_mb_valid,
    in_mb_slot,
    in_mb_cut,
    in_mb_stream,
    in_mb_tag,
    in_mb_type,
    in_mb_qp,
    in_mb_cbp,
    in_mb_chroma_mode,
    in_mb_i16_mode,
    in_mb_mpm,
    in_mb_rem,
    in_mb_mvd,
    in_mb_slice_first,
    in_mb_pic_first,
    in_mb_pic_last,
    in_mb_eos,
    in_mb_entry,
    in_mb_hdr_bits,
    in_mb_slice_type,
    in_mb_slice_qp,
    in_mb_init_idc,
    in_mb_width,
    in_mb_height,
    in_mb_sig,
    in_mb_lastpos,
    in_mb_cbf,
    se_mb_done,
    se_rd_valid,
    se_rd_slot,
    se_rd_beat,
    in_rd_data,
    se_mb_start,
    nbr_ctx_valid,
    nbr_skip,
    nbr_skip_ctx,
    nbr_mbtype_ctx,
    nbr_chroma_ctx,
    nbr_cbp_a,
    nbr_cbp_b,
    nbr_cbpc_a,
    nbr_cbpc_b,
    nbr_cbf_a,
    nbr_cbf_b,
    nbr_mvd_a,
    nbr_mvd_b,
    nbr_qpd_prev,
    se_tok_valid,
    se_tok_kind,
    se_tok_data,
    ae_se_ready
);

  `include "tq_cabac_defs.vh"

  localparam integer TOKQ_DEPTH = 4;
  localparam integer TOKQ_W = TQC_TOK_KIND_W + TQC_TOK_W;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_WAIT = 3'd1;
  localparam [2:0] S_CODE = 3'd2;
  localparam [2:0] S_ABORT = 3'd3;
  localparam [2:0] S_DONE = 3'd4;

  input wire clk;
  input wire rst_n;

  // head slot of the record input
  input wire in_mb_valid;
  input wire [TQC_SLOT_W-1:0] in_mb_slot;
  input wire in_mb_cut;
  input wire [TQC_STREAM_W-1:0] in_mb_stream;
  input wire [TQC_TAG_W-1:0] in_mb_tag;
  input wire [2:0] in_mb_type;
  input wire [TQC_QP_W-1:0] in_mb_qp;
  input wire [5:0] in_mb_cbp;
  input wire [1:0] in_mb_chroma_mode;
  input wire [1:0] in_mb_i16_mode;
  input wire [15:0] in_mb_mpm;
  input wire [47:0] in_mb_rem;
  input wire [4*2*TQC_MVD_W-1:0] in_mb_mvd;
  input wire in_mb_slice_first;
  input wire in_mb_pic_first;
  input wire in_mb_pic_last;
  input wire in_mb_eos;
  input wire [TQC_ENTRY_W-1:0] in_mb_entry;
  input wire [TQC_HDR_BITS_W-1:0] in_mb_hdr_bits;
  input wire in_mb_slice_type;
  input wire [TQC_QP_W-1:0] in_mb_slice_qp;
  input wire [1:0] in_mb_init_idc;
  input wire [TQC_WIDTH_W-1:0] in_mb_width;
  input wire [TQC_HEIGHT_W-1:0] in_mb_height;
  input wire [TQC_BLOCKS*16-1:0] in_mb_sig;
  input wire [TQC_BLOCKS*4-1:0] in_mb_lastpos;
  input wire [TQC_BLOCKS-1:0] in_mb_cbf;
  output reg se_mb_done;

  // record buffer reads
  output wire se_rd_valid;
  output wire [TQC_SLOT_W-1:0] se_rd_slot;
  output wire [TQC_BEAT_W-1:0] se_rd_beat;
  input wire [TQC_REC_W-1:0] in_rd_data;

  // neighbor context
  output reg se_mb_start;
  input wire nbr_ctx_valid;
  input wire nbr_skip;
  input wire [1:0] nbr_skip_ctx;
  input wire [1:0] nbr_mbtype_ctx;
  input wire [1:0] nbr_chroma_ctx;
  input wire [1:0] nbr_cbp_a;
  input wire [1:0] nbr_cbp_b;
  input wire [1:0] nbr_cbpc_a;
  input wire [1:0] nbr_cbpc_b;
  input wire [TQC_NCBF_W-1:0] nbr_cbf_a;
  input wire [TQC_NCBF_W-1:0] nbr_cbf_b;
  input wire [TQC_NMVD_W-1:0] nbr_mvd_a;
  input wire [TQC_NMVD_W-1:0] nbr_mvd_b;
  input wire nbr_qpd_prev;

  // tokens to the arithmetic coder
  output wire se_tok_valid;
  output wire [TQC_TOK_KIND_W-1:0] se_tok_kind;
  output wire [TQC_TOK_W-1:0] se_tok_data;
  input wire ae_se_ready;

  integer i;

  // ---------------------------------------------------------------------------
  // Token queue, head entry in flops at the port
  // ---------------------------------------------------------------------------
  reg [TOKQ_W-1:0] tq_data[0:TOKQ_DEPTH-1];
  reg [TOKQ_DEPTH-1:0] tq_valid;
  wire tq_room = !tq_valid[TOKQ_DEPTH-1];
  wire tq_pop = tq_valid[0] && ae_se_ready;
  reg tq_push;
  reg [TOKQ_W-1:0] tq_new;
  reg [TOKQ_DEPTH-1:0] tq_valid_sh;

  always @(*) begin
    tq_valid_sh = tq_pop ? {1'b0, tq_valid[TOKQ_DEPTH-1:1]} : tq_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid <= {TOKQ_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < TOKQ_DEPTH; i = i + 1) begin
        tq_valid[i] <= tq_valid_sh[i] || (tq_push && ((i == 0) ? 1'b1 : tq_valid_sh[i-1]));
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < TOKQ_DEPTH; i = i + 1) begin
      if (tq_push && !tq_valid_sh[i] && ((i == 0) || tq_valid_sh[i-1])) begin
        tq_data[i] <= tq_new;
      end else if (tq_pop) begin
        tq_data[i] <= (i == TOKQ_DEPTH - 1) ? tq_data[i] : tq_data[i+1];
      end
    end
  end

  assign se_tok_valid = tq_valid[0];
  assign se_tok_kind  = tq_data[0][TOKQ_W-1-:TQC_TOK_KIND_W];
  assign se_tok_data  = tq_data[0][TQC_TOK_W-1:0];

  // ---------------------------------------------------------------------------
  // Slot control
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg cut_seen_q;
  reg [TQC_STREAM_W-1:0] cut_stream_q;
  reg [TQC_TAG_W-1:0] cut_tag_q;

  wire cut_close = !(cut_seen_q && (cut_stream_q == in_mb_stream) && (cut_tag_q == in_mb_tag));
  wire cut_release = in_mb_slice_first;
  wire cut_token = cut_close || cut_release;
  wire rd_busy;
  wire mb_done;

  wire idle_cut = (state_q == S_IDLE) && in_mb_valid && in_mb_cut;
  wire idle_start = (state_q == S_IDLE) && in_mb_valid && !in_mb_cut &&
      (!in_mb_slice_first || tq_room);
  wire abort_send = (state_q == S_ABORT) && !rd_busy && tq_room;
  wire engines_clear = state_q == S_ABORT;
  wire adv = tq_room && (state_q == S_CODE) && !in_mb_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      se_mb_start  <= 1'b0;
      se_mb_done   <= 1'b0;
      cut_seen_q   <= 1'b0;
      cut_stream_q <= {TQC_STREAM_W{1'b0}};
      cut_tag_q    <= {TQC_TAG_W{1'b0}};
    end else begin
      se_mb_start <= idle_start;
      se_mb_done  <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (idle_cut && (!cut_token || tq_room)) begin
            state_q      <= S_DONE;
            se_mb_done   <= 1'b1;
            cut_seen_q   <= 1'b1;
            cut_stream_q <= in_mb_stream;
            cut_tag_q    <= in_mb_tag;
          end else if (idle_start) begin
            state_q    <= S_WAIT;
            cut_seen_q <= 1'b0;
          end
        end
        S_WAIT: begin
          if (in_mb_cut) begin
            state_q <= S_ABORT;
          end else if (nbr_ctx_valid) begin
            state_q <= S_CODE;
          end
        end
        S_CODE: begin
          if (in_mb_cut) begin
            state_q <= S_ABORT;
          end else if (mb_done) begin
            state_q    <= S_DONE;
            se_mb_done <= 1'b1;
          end
        end
        S_ABORT: begin
          if (abort_send) begin
            state_q      <= S_DONE;
            se_mb_done   <= 1'b1;
            cut_seen_q   <= 1'b1;
            cut_stream_q <= in_mb_stream;
            cut_tag_q    <= in_mb_tag;
          end
        end
        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Element engines
  // ---------------------------------------------------------------------------
  wire mb_res_go;
  wire mb_bin_valid;
  wire mb_bin_val;
  wire [1:0] mb_bin_mode;
  wire [TQC_CTX_W-1:0] mb_bin_ctx;
  wire mb_bin_pend;
  wire res_bin_valid;
  wire res_bin_val;
  wire [1:0] res_bin_mode;
  wire [TQC_CTX_W-1:0] res_bin_ctx;
  wire res_bin_last;
  wire mb_go = (state_q == S_WAIT) && nbr_ctx_valid && !in_mb_cut;

  tq_cabac_se_mb u_mb (
      .clk           (clk),
      .rst_n         (rst_n),
      .mb_clear      (engines_clear),
      .mb_start      (idle_start),
      .mb_go         (mb_go),
      .mb_adv        (adv),
      .slice_p       (in_mb_slice_type),
      .slice_first   (in_mb_slice_first),
      .slice_qp      (in_mb_slice_qp),
      .mb_type       (in_mb_type),
      .mb_qp         (in_mb_qp),
      .mb_cbp        (in_mb_cbp),
      .mb_chroma_mode(in_mb_chroma_mode),
      .mb_i16_mode   (in_mb_i16_mode),
      .mb_mpm        (in_mb_mpm),
      .mb_rem        (in_mb_rem),
      .mb_mvd        (in_mb_mvd),
      .mb_eos        (in_mb_eos),
      .mb_pic_last   (in_mb_pic_last),
      .nbr_skip      (nbr_skip),
      .nbr_skip_ctx  (nbr_skip_ctx),
      .nbr_mbtype_ctx(nbr_mbtype_ctx),
      .nbr_chroma_ctx(nbr_chroma_ctx),
      .nbr_cbp_a     (nbr_cbp_a),
      .nbr_cbp_b     (nbr_cbp_b),
      .nbr_cbpc_a    (nbr_cbpc_a),
      .nbr_cbpc_b    (nbr_cbpc_b),
      .nbr_mvd_a     (nbr_mvd_a),
      .nbr_mvd_b     (nbr_mvd_b),
      .nbr_qpd_prev  (nbr_qpd_prev),
      .res_last      (res_bin_last),
      .mb_res_go     (mb_res_go),
      .mb_bin_valid  (mb_bin_valid),
      .mb_bin_val    (mb_bin_val),
      .mb_bin_mode   (mb_bin_mode),
      .mb_bin_ctx    (mb_bin_ctx),
      .mb_bin_pend   (mb_bin_pend),
      .mb_done       (mb_done)
  );

  tq_cabac_se_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .res_clear    (engines_clear),
      .res_arm      (idle_start),
      .res_prime    (mb_go),
      .res_go       (mb_res_go),
      .res_adv      (adv),
      .mb_slot      (in_mb_slot),
      .mb_i16       (in_mb_type == TQC_MB_I16X16),
      .mb_cbp       (in_mb_cbp),
      .mb_sig       (in_mb_sig),
      .mb_lastpos   (in_mb_lastpos),
      .mb_cbf       (in_mb_cbf),
      .nbr_cbf_a    (nbr_cbf_a),
      .nbr_cbf_b    (nbr_cbf_b),
      .rd_data      (in_rd_data),
      .res_rd_valid (se_rd_valid),
      .res_rd_slot  (se_rd_slot),
      .res_rd_beat  (se_rd_beat),
      .res_rd_busy  (rd_busy),
      .res_bin_valid(res_bin_valid),
      .res_bin_val  (res_bin_val),
      .res_bin_mode (res_bin_mode),
      .res_bin_ctx  (res_bin_ctx),
      .res_bin_last (res_bin_last)
  );

  // ---------------------------------------------------------------------------
  // Token selection
  // ---------------------------------------------------------------------------
  wire [TQC_TOK_W-1:0] slice_payload = {
    in_mb_pic_first,
    in_mb_height,
    in_mb_width,
    in_mb_slice_qp,
    in_mb_init_idc,
    in_mb_slice_type,
    in_mb_hdr_bits,
    in_mb_entry,
    in_mb_tag,
    in_mb_stream
  };

  wire [TQC_TOK_W-1:0] cut_payload = {
    {(TQC_TOK_W - TQC_CUT_ENTRY_LSB - TQC_ENTRY_W) {1'b0}},
    in_mb_entry,
    idle_cut && cut_release,
    idle_cut ? cut_close : 1'b1,
    in_mb_tag,
    in_mb_stream
  };

  wire mb_fire = mb_bin_valid && adv;
  wire res_fire = res_bin_valid && adv;

  always @(*) begin
    tq_push = 1'b0;
    tq_new  = {TOKQ_W{1'b0}};
    if (idle_cut && cut_token && tq_room) begin
      tq_push = 1'b1;
      tq_new  = {TQC_SE_CUT, cut_payload};
    end else if (abort_send) begin
      tq_push = 1'b1;
      tq_new  = {TQC_SE_CUT, cut_payload};
    end else if (idle_start && in_mb_slice_first) begin
      tq_push = 1'b1;
      tq_new  = {TQC_SE_SLICE, slice_payload};
    end else if (mb_fire) begin
      tq_push = 1'b1;
      tq_new = {
        TQC_SE_BIN,
        {(TQC_TOK_W - TQC_BIN_PEND_BIT - 1) {1'b0}},
        mb_bin_pend,
        mb_bin_ctx,
        mb_bin_mode,
        mb_bin_val
      };
    end else if (res_fire) begin
      tq_push = 1'b1;
      tq_new = {
        TQC_SE_BIN,
        {(TQC_TOK_W - TQC_BIN_PEND_BIT - 1) {1'b0}},
        1'b0,
        res_bin_ctx,
        res_bin_mode,
        res_bin_val
      };
    end
  end

endmodule
