// =============================================================================
// tq_pre_cand.v : candidate input register, pairing and candidate buffers
// =============================================================================

module tq_pre_cand (
    clk,
    rst_n,
    s_cand_tvalid,
    s_cand_tready,
    s_cand_tdata,
    s_cand_tlast,
    regs_last_tag,
    regs_tag_valid,
    abort_valid,
    abort_tags,
    desc_take,
    resp_take,
    mb_stream,
    mb_tag,
    mb_x,
    mb_y,
    mb_started,
    mb_ptype,
    mb_abort,
    cand_idle,
    cand_ncand,
    cand_flags,
    ev_ignored,
    cand_missing,
    ev_framing,
    fill_slot,
    s2_slot,
    s2_slot_next,
    pre_s2_cand_hdr,
    inter_cand_rd,
    inter_cand_idx,
    inter_cand_beat,
    pre_cand_data
);

  `include "tq_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam integer SLOTS = 2;
  localparam integer PRED_BEATS = TQ_CAND_BEATS - 1;  // 24
  localparam integer CAND_DEPTH = TQ_MAX_CANDS * PRED_BEATS;  // 96
  localparam integer CAND_AW = 7;
  localparam integer CAND_IDX_W = 2;
  localparam integer CAND_BEAT_W = 5;
  localparam integer COUNT_W = 3;
  localparam integer SHAPE_W = 2;
  localparam integer HDR_MV_W = TQ_MAX_CANDS * TQ_MVP_W;
  localparam integer HDR_W = HDR_MV_W + SHAPE_W;  // {mvs, shape}
  localparam integer STATE_W = 3;

  localparam [CAND_BEAT_W-1:0] LAST_PRED = PRED_BEATS[CAND_BEAT_W-1:0];
  localparam [COUNT_W-1:0] MAX_CANDS = TQ_MAX_CANDS[COUNT_W-1:0];

  localparam [STATE_W-1:0] CAND_IDLE = 3'd0;
  localparam [STATE_W-1:0] CAND_HEAD = 3'd1;
  localparam [STATE_W-1:0] CAND_BODY = 3'd2;
  localparam [STATE_W-1:0] CAND_STALE = 3'd3;
  localparam [STATE_W-1:0] CAND_FLUSH = 3'd4;
  localparam [STATE_W-1:0] CAND_DISCARD = 3'd5;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // candidate stream
  input wire s_cand_tvalid;
  output wire s_cand_tready;
  input wire [TQ_CAND_W-1:0] s_cand_tdata;
  input wire s_cand_tlast;

  // latest pictures and aborted pictures per stream
  input wire [TQ_STREAMS*TQ_TAG_W-1:0] regs_last_tag;
  input wire [TQ_STREAMS-1:0] regs_tag_valid;
  input wire [TQ_STREAMS-1:0] abort_valid;
  input wire [TQ_STREAMS*TQ_TAG_W-1:0] abort_tags;

  // MB being filled
  input wire desc_take;
  input wire resp_take;
  input wire [TQ_STREAM_W-1:0] mb_stream;
  input wire [TQ_TAG_W-1:0] mb_tag;
  input wire [TQ_MBX_W-1:0] mb_x;
  input wire [TQ_MBY_W-1:0] mb_y;
  input wire mb_started;
  input wire mb_ptype;
  input wire mb_abort;
  output wire cand_idle;
  output wire [COUNT_W-1:0] cand_ncand;
  output wire [TQ_FLAG_W-1:0] cand_flags;
  output wire ev_ignored;
  output wire cand_missing;
  output wire ev_framing;

  // buffers
  input wire fill_slot;
  input wire s2_slot;
  input wire s2_slot_next;
  output wire [TQ_MAX_CANDS*HDR_W-1:0] pre_s2_cand_hdr;
  input wire inter_cand_rd;
  input wire [CAND_IDX_W-1:0] inter_cand_idx;
  input wire [CAND_BEAT_W-1:0] inter_cand_beat;
  output wire [TQ_CAND_W-1:0] pre_cand_data;

  // ---------------------------------------------------------------------------
  // Pairing state
  // ---------------------------------------------------------------------------
  reg  [    STATE_W-1:0] cand_state_q;
  reg  [    COUNT_W-1:0] cand_count_q;
  reg  [ CAND_IDX_W-1:0] cand_idx_q;
  reg  [CAND_BEAT_W-1:0] cand_beat_q;
  reg  [    CAND_AW-1:0] cand_addr_q;
  reg                    cand_need_q;
  reg  [    COUNT_W-1:0] ncand_q;
  reg  [  TQ_FLAG_W-1:0] flags_q;
  reg                    missing_q;

  // Copies of (cand_state_q == CAND_BODY) and (cand_beat_q != 0). The RAM's enable and
  // address pins need their values early, so the write enable is formed from these flops
  // and not from the state and beat decodes.
  reg                    cand_body_q;
  reg                    cand_beat_nz_q;

  // ---------------------------------------------------------------------------
  // Candidate input register
  // ---------------------------------------------------------------------------
  // Pairing decides on a registered beat, so TREADY comes from flops. A beat that arrives
  // while the head waits goes to the skid entry, and the head refills from it.
  reg                    cand_head_valid;
  reg  [  TQ_CAND_W-1:0] cand_head_data;
  reg                    cand_head_last;
  reg                    cand_skid_valid;
  reg  [  TQ_CAND_W-1:0] cand_skid_data;
  reg                    cand_skid_last;
  wire                   cand_head_take;

  assign s_cand_tready = ~cand_skid_valid;

  wire cand_push = s_cand_tvalid & ~cand_skid_valid;
  wire cand_head_free = ~cand_head_valid | cand_head_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_head_valid <= 1'b0;
      cand_skid_valid <= 1'b0;
    end else if (cand_head_free) begin
      cand_head_valid <= cand_skid_valid | cand_push;
      cand_skid_valid <= 1'b0;
    end else if (cand_push) begin
      cand_skid_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cand_head_free & cand_skid_valid) begin
      cand_head_data <= cand_skid_data;
      cand_head_last <= cand_skid_last;
    end else if (cand_head_free & cand_push) begin
      cand_head_data <= s_cand_tdata;
      cand_head_last <= s_cand_tlast;
    end
    if (~cand_head_free & cand_push) begin
      cand_skid_data <= s_cand_tdata;
      cand_skid_last <= s_cand_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate pairing
  // ---------------------------------------------------------------------------
  wire [TQ_STREAM_W-1:0] group_stream = cand_head_data[TQ_GH_STREAM_LSB+:TQ_STREAM_W];
  wire [TQ_TAG_W-1:0] group_tag = cand_head_data[TQ_GH_TAG_LSB+:TQ_TAG_W];
  wire [TQ_MBX_W-1:0] group_x = cand_head_data[TQ_GH_MBX_LSB+:TQ_MBX_W];
  wire [TQ_MBY_W-1:0] group_y = cand_head_data[TQ_GH_MBY_LSB+:TQ_MBY_W];
  wire [COUNT_W-1:0] group_count = cand_head_data[TQ_GH_COUNT_LSB+:COUNT_W];

  wire [TQ_TAG_W-1:0] group_latest = regs_last_tag[{group_stream, 2'b00}+:TQ_TAG_W];
  wire [TQ_TAG_W-1:0] group_abort_tag = abort_tags[{group_stream, 2'b00}+:TQ_TAG_W];
  wire [TQ_TAG_W-1:0] group_age = group_latest - group_tag;
  wire group_same_pic = (group_stream == mb_stream) & (group_tag == mb_tag);
  wire group_names_mb = group_same_pic & (group_x == mb_x) & (group_y == mb_y);
  wire group_before = (group_y < mb_y) | ((group_y == mb_y) & (group_x < mb_x));
  wire group_old_pic = regs_tag_valid[group_stream] & ~group_age[TQ_TAG_W-1];
  wire group_aborted = (abort_valid[group_stream] & (group_abort_tag == group_tag));
  wire group_stale = group_aborted | (group_same_pic ? group_before : group_old_pic);

  // A group one to six pictures behind stays stale through the next picture start of its
  // stream, so it can leave before any MB asks for it. One seven behind is left to the next MB.
  wire group_older = regs_tag_valid[group_stream] & (group_age != 4'd0) & (group_age < 4'd7);

  // An aborted or misplaced MB gives up its pairing, and groups of aborted and older pictures
  // are taken between MBs
  wire at_head = (cand_state_q == CAND_HEAD) & cand_head_valid & ~mb_abort;
  wire cand_next = resp_take | cand_need_q;
  wire idle_discard = (cand_state_q == CAND_IDLE) & ~cand_next & cand_head_valid &
      (group_aborted | group_older);
  wire head_bind = at_head & group_names_mb;
  wire head_stale = at_head & ~group_names_mb & group_stale;
  wire head_missing = at_head & ~group_names_mb & ~group_stale;

  // Bound header outcomes, none for a dropped MB whose group is only discarded
  wire bind_mb = head_bind & mb_started;
  wire missing = head_missing & mb_started;
  wire bind_empty = (group_count == 3'd0) & cand_head_last;
  wire bind_body = bind_mb & (group_count != 3'd0) & (group_count <= MAX_CANDS) & ~cand_head_last;
  wire bind_bad = bind_mb & ~bind_body & ~bind_empty;

  // Candidate body
  // An I-picture group is walked beat by beat like a P group, so that its framing is checked,
  // but nothing of it is stored.
  wire body_take = (cand_state_q == CAND_BODY) & cand_head_valid;
  wire body_store = body_take & mb_ptype;
  wire body_pred = cand_body_q & cand_head_valid & mb_ptype & cand_beat_nz_q;
  wire body_end = (cand_idx_q == cand_count_q[1:0] - 2'd1) & (cand_beat_q == LAST_PRED);
  wire body_early = body_take & cand_head_last & ~body_end;
  wire body_unclosed = body_take & ~cand_head_last & body_end;
  wire body_done = body_take & cand_head_last & body_end;
  wire body_ignored = body_done & ~mb_ptype;

  wire skip_take = cand_head_valid & ((cand_state_q == CAND_STALE) | (cand_state_q == CAND_FLUSH) |
      (cand_state_q == CAND_DISCARD));

  assign cand_head_take = cand_head_valid & (head_bind | head_stale | idle_discard |
      (cand_state_q == CAND_BODY) | (cand_state_q == CAND_STALE) |
      (cand_state_q == CAND_FLUSH) | (cand_state_q == CAND_DISCARD));

  wire framing = bind_bad | body_early | body_unclosed;

  assign cand_idle = (cand_state_q == CAND_IDLE) & ~cand_need_q;
  assign cand_ncand = ncand_q;
  assign cand_flags = flags_q;
  assign ev_ignored = body_ignored;
  assign cand_missing = missing_q;
  assign ev_framing = framing;

  // ---------------------------------------------------------------------------
  // Candidate state
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_state_q <= CAND_IDLE;
      cand_count_q <= 3'd0;
      cand_idx_q <= 2'd0;
      cand_beat_q <= 5'd0;
      cand_addr_q <= {CAND_AW{1'b0}};
      ncand_q <= 3'd0;
      flags_q <= {TQ_FLAG_W{1'b0}};
      missing_q <= 1'b0;
      cand_need_q <= 1'b0;
      cand_body_q <= 1'b0;
      cand_beat_nz_q <= 1'b0;
    end else begin
      if (resp_take & (cand_state_q != CAND_IDLE)) begin
        cand_need_q <= 1'b1;
      end
      if (desc_take) begin
        ncand_q   <= 3'd0;
        flags_q   <= {TQ_FLAG_W{1'b0}};
        missing_q <= 1'b0;
      end
      if (missing) begin
        missing_q <= 1'b1;
      end

      case (cand_state_q)
        CAND_IDLE: begin
          if (cand_next) begin
            cand_state_q <= CAND_HEAD;
            cand_need_q  <= 1'b0;
          end else if (idle_discard & ~cand_head_last) begin
            cand_state_q <= CAND_DISCARD;
          end
        end
        CAND_HEAD: begin
          if (mb_abort) begin
            cand_state_q <= CAND_IDLE;
          end else if (head_missing) begin
            cand_state_q            <= CAND_IDLE;
            flags_q[TQ_FLAG_NOCAND] <= 1'b1;
          end else if (head_stale) begin
            cand_state_q <= cand_head_last ? CAND_HEAD : CAND_STALE;
          end else if (head_bind) begin
            cand_count_q <= group_count;
            cand_idx_q <= 2'd0;
            cand_beat_q <= 5'd0;
            cand_beat_nz_q <= 1'b0;
            cand_addr_q <= {CAND_AW{1'b0}};
            if (bind_body) begin
              cand_state_q <= CAND_BODY;
              cand_body_q  <= 1'b1;
            end else begin
              cand_state_q <= cand_head_last ? CAND_IDLE : CAND_FLUSH;
            end
            if (bind_bad) begin
              flags_q[TQ_FLAG_NOCAND] <= 1'b1;
            end
          end
        end
        CAND_BODY: begin
          if (body_take) begin
            if (body_pred) begin
              cand_addr_q <= cand_addr_q + 1'b1;
            end
            if (cand_beat_q == LAST_PRED) begin
              cand_beat_q <= 5'd0;
              cand_beat_nz_q <= 1'b0;
              cand_idx_q <= cand_idx_q + 2'd1;
            end else begin
              cand_beat_q <= cand_beat_q + 5'd1;
              cand_beat_nz_q <= 1'b1;
            end
            if (body_done) begin
              cand_body_q              <= 1'b0;
              cand_state_q             <= CAND_IDLE;
              ncand_q                  <= mb_ptype ? cand_count_q : 3'd0;
              flags_q[TQ_FLAG_IGNORED] <= ~mb_ptype;
            end else if (body_early) begin
              cand_body_q             <= 1'b0;
              cand_state_q            <= CAND_IDLE;
              flags_q[TQ_FLAG_NOCAND] <= 1'b1;
            end else if (body_unclosed) begin
              cand_body_q             <= 1'b0;
              cand_state_q            <= CAND_FLUSH;
              flags_q[TQ_FLAG_NOCAND] <= 1'b1;
            end
          end
        end
        CAND_STALE: begin
          if (skip_take & cand_head_last) begin
            cand_state_q <= CAND_HEAD;
          end
        end
        CAND_DISCARD: begin
          if (skip_take & cand_head_last) begin
            cand_state_q <= CAND_IDLE;
          end
        end
        default: begin
          if (skip_take & cand_head_last) begin
            cand_state_q <= CAND_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate headers and prediction buffers
  // ---------------------------------------------------------------------------
  reg [HDR_W-1:0] hdr_q[0:2*TQ_MAX_CANDS-1];

  always @(posedge clk) begin
    if (body_store & (cand_beat_q == 5'd0)) begin
      hdr_q[{
        fill_slot, cand_idx_q
      }] <= {
        cand_head_data[TQ_CH_MV_LSB+:HDR_MV_W], cand_head_data[TQ_CH_SHAPE_LSB+:SHAPE_W]
      };
    end
  end

  // Headers of the slot that stage 2 holds in the next cycle. A header is written at least
  // 25 beats before its slot can reach stage 2, so the copy is never behind.
  reg [TQ_MAX_CANDS*HDR_W-1:0] s2_hdr_q;

  always @(posedge clk) begin
    s2_hdr_q <= {
      hdr_q[{s2_slot_next, 2'd3}],
      hdr_q[{s2_slot_next, 2'd2}],
      hdr_q[{s2_slot_next, 2'd1}],
      hdr_q[{s2_slot_next, 2'd0}]
    };
  end

  assign pre_s2_cand_hdr = s2_hdr_q;

  // candidate c starts at word 24 c
  wire [CAND_AW-1:0] rd_addr = {1'b0, inter_cand_idx, 4'b0000} + {2'b00, inter_cand_idx, 3'b000} +
      {2'b00, inter_cand_beat};
  reg rd_slot_q;
  wire [TQ_CAND_W-1:0] cand_rdata[0:SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_cand
      localparam [0:0] SLOT = s;
      wire wr_en = body_pred & (fill_slot == SLOT);
      wire rd_en = inter_cand_rd & (s2_slot == SLOT) & ~wr_en;

      tq_ram_sp #(
          .DEPTH (CAND_DEPTH),
          .WIDTH (TQ_CAND_W),
          .ADDR_W(CAND_AW)
      ) u_cand_ram (
          .clk  (clk),
          .en   (wr_en | rd_en),
          .we   (wr_en),
          .addr (wr_en ? cand_addr_q : rd_addr),
          .wdata(cand_head_data),
          .rdata(cand_rdata[s])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q <= 1'b0;
    end else if (inter_cand_rd) begin
      rd_slot_q <= s2_slot;
    end
  end

  assign pre_cand_data = cand_rdata[rd_slot_q];

endmodule
