// =============================================================================
// tq_pre.v : source and candidate ingest, stage-1 slot ring
// =============================================================================

module tq_pre (
    input wire clk,
    input wire rst_n,

    // Source stream
    input  wire        s_src_tvalid,
    output wire        s_src_tready,
    input  wire [63:0] s_src_tdata,
    input  wire        s_src_tlast,

    // Candidate stream
    input  wire         s_cand_tvalid,
    output wire         s_cand_tready,
    input  wire [127:0] s_cand_tdata,
    input  wire         s_cand_tlast,

    // Descriptor resolution
    input  wire        regs_dq_ready,
    output wire        pre_desc_valid,
    output wire        pre_desc_slice,
    input  wire        regs_rsp_valid,
    input  wire        regs_rsp_drop,
    input  wire [ 1:0] regs_rsp_qid,
    input  wire [ 8:0] regs_rsp_width,
    input  wire [ 7:0] regs_rsp_height,
    input  wire        regs_rsp_ptype,
    output wire        pre_dq_drop,
    output wire [ 1:0] pre_dq_qid,
    input  wire [31:0] regs_last_tag,
    input  wire [ 7:0] regs_tag_valid,

    // Abort
    input  wire       regs_abort_valid,
    input  wire [2:0] regs_abort_stream,
    input  wire [3:0] regs_abort_tag,
    output wire       pre_abort_valid,
    output wire [2:0] pre_abort_stream,
    output wire [3:0] pre_abort_tag,
    input  wire       regs_abort_ack,
    input  wire       out_mk_hold,

    // Slot ring
    output wire         pre_s1_start,
    output wire         pre_s1_slot,
    output wire [  1:0] pre_s1_qid,
    output wire [  7:0] pre_s1_mbx,
    output wire [  7:0] pre_s1_mby,
    output wire         pre_s1_slice,
    output wire [  8:0] pre_s1_width,
    output wire [  7:0] pre_s1_height,
    input  wire [  1:0] regs_ws_done,
    input  wire [  1:0] nbr_fetch_done,
    input  wire [  2:0] nbr_s1_avail,
    output wire         pre_s2_valid,
    output wire         pre_s2_slot,
    output wire         pre_s2_slot_ws,
    output wire [  1:0] pre_s2_qid,
    output wire [  2:0] pre_s2_ncand,
    output wire [  6:0] pre_s2_flags,
    output wire [455:0] pre_s2_cand_hdr,
    output wire         pre_s2_abort,
    input  wire         cost_s2_release,
    input  wire         cost_s2_drop,

    // Buffer read ports
    input  wire [  3:0] cost_src_blk,
    output wire [127:0] pre_src_l,
    input  wire [  4:0] inter_src_blk,
    output wire [127:0] pre_src_x,
    input  wire         inter_cand_rd,
    input  wire [  1:0] inter_cand_idx,
    input  wire [  4:0] inter_cand_beat,
    output wire [127:0] pre_cand_data,
    input  wire [  3:0] cost_spp_blk,
    output wire [  3:0] pre_spp_m1,
    output wire [  3:0] pre_spp_m2,
    output wire         pre_spp_has2,
    output wire [ 10:0] pre_spp_c1,
    output wire [ 10:0] pre_spp_c2,

    // Error events
    output wire       pre_ev_cand_ignored,
    output wire       pre_ev_cand_missing,
    output wire       pre_ev_cand_framing,
    output wire       pre_ev_src_malformed,
    output wire [2:0] pre_ev_stream
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer SLOTS = 2;
  localparam integer LUMA_BLOCKS = 16;
  localparam integer CHROMA_BLOCKS = 8;
  localparam integer ROW_W = 4 * TQ_PIX_BITS;  // one row of a 4x4 block
  localparam integer PIX_BEATS = TQ_SRC_BEATS - 1;  // 48
  localparam integer BEAT_W = 6;
  localparam integer COUNT_W = 3;
  localparam integer QID_W = 2;
  localparam integer STATE_W = 3;
  localparam [6:0] ROW_STEP = ROW_W[6:0];

  localparam [BEAT_W-1:0] LAST_PIX = PIX_BEATS[BEAT_W-1:0] - 1'b1;

  localparam [STATE_W-1:0] SRC_DESC = 3'd0;
  localparam [STATE_W-1:0] SRC_PIX = 3'd1;
  localparam [STATE_W-1:0] SRC_SKIP = 3'd2;
  localparam [STATE_W-1:0] SRC_WAIT = 3'd3;
  localparam [STATE_W-1:0] SRC_DISCARD = 3'd4;

  integer i;

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] slot_used_q;  // from pre_s1_start until release or drain
  reg [SLOTS-1:0] slot_filled_q;  // source and candidates complete
  reg [SLOTS-1:0] slot_drain_q;  // abandoned, waiting for the fetches
  reg fill_ptr_q;
  reg s2_ptr_q;
  reg [QID_W-1:0] slot_qid_q[0:SLOTS-1];
  reg [COUNT_W-1:0] slot_ncand_q[0:SLOTS-1];
  reg [TQ_FLAG_W-1:0] slot_flags_q[0:SLOTS-1];
  reg [TQ_STREAM_W-1:0] slot_stream_q[0:SLOTS-1];
  reg [TQ_TAG_W-1:0] slot_tag_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_abort_q;

  // ---------------------------------------------------------------------------
  // MB being filled
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] src_state_q;
  reg [BEAT_W-1:0] beat_q;
  reg mb_resp_q;
  reg mb_drop_q;
  reg mb_bad_q;
  reg mb_started_q;
  reg mb_abort_q;
  reg mb_in_order_q;
  reg [QID_W-1:0] mb_qid_q;
  reg [TQ_STREAM_W-1:0] mb_stream_q;
  reg [TQ_TAG_W-1:0] mb_tag_q;
  reg [TQ_MBX_W-1:0] mb_x_q;
  reg [TQ_MBY_W-1:0] mb_y_q;
  reg [TQ_WIDTH_MB_W-1:0] mb_next_x_q;
  reg [TQ_WIDTH_MB_W-1:0] mb_next_y_q;
  reg mb_slice_q;
  reg mb_ptype_q;

  // ---------------------------------------------------------------------------
  // Aborted pictures and the current picture of the source stream
  // ---------------------------------------------------------------------------
  reg [TQ_STREAMS-1:0] ab_valid_q;
  reg [TQ_TAG_W-1:0] ab_tag_q[0:TQ_STREAMS-1];
  reg cur_valid_q;
  reg cur_checked_q;
  reg cur_done_q;
  reg [TQ_STREAM_W-1:0] cur_stream_q;
  reg [TQ_TAG_W-1:0] cur_tag_q;
  reg [TQ_MBX_W-1:0] cur_next_x_q;
  reg [TQ_MBY_W-1:0] cur_next_y_q;
  reg req_valid_q;
  reg [TQ_STREAM_W-1:0] req_stream_q;
  reg [TQ_TAG_W-1:0] req_tag_q;

  // ---------------------------------------------------------------------------
  // Source acceptance
  // ---------------------------------------------------------------------------
  // Descriptor fields
  wire [TQ_STREAM_W-1:0] desc_stream = s_src_tdata[TQ_SD_STREAM_LSB+:TQ_STREAM_W];
  wire [TQ_TAG_W-1:0] desc_tag = s_src_tdata[TQ_SD_TAG_LSB+:TQ_TAG_W];
  wire [TQ_MBX_W-1:0] desc_mbx = s_src_tdata[TQ_SD_MBX_LSB+:TQ_MBX_W];
  wire [TQ_MBY_W-1:0] desc_mby = s_src_tdata[TQ_SD_MBY_LSB+:TQ_MBY_W];
  wire desc_origin = (desc_mbx == 8'd0) & (desc_mby == 8'd0);

  // Descriptor against the aborted pictures and the current picture
  wire desc_abort_now = regs_abort_valid & (regs_abort_stream == desc_stream) &
      (regs_abort_tag == desc_tag);
  wire desc_aborted = ~desc_origin & (desc_abort_now |
      (ab_valid_q[desc_stream] & (ab_tag_q[desc_stream] == desc_tag)));
  wire desc_same_pic = cur_valid_q & (desc_stream == cur_stream_q) & (desc_tag == cur_tag_q);
  wire desc_in_order = ~cur_checked_q |
      (~cur_done_q & (desc_mbx == cur_next_x_q) & (desc_mby == cur_next_y_q));
  wire desc_bad = ~desc_origin & ~(desc_same_pic & desc_in_order);
  wire cur_open = cur_valid_q & cur_checked_q & ~cur_done_q;

  // The ready of a descriptor beat looks at no field of the beat, to keep TDATA off TREADY.
  // Every descriptor waits for a slot and a queue entry, even one that is discarded, and
  // every descriptor waits while the abort markers back up, which bounds the marker queue.
  wire desc_ready = (src_state_q == SRC_DESC) & ~slot_used_q[fill_ptr_q] & regs_dq_ready &
      ~out_mk_hold;

  // An internal abort request stops the source for the cycle or two regs takes to accept it
  assign s_src_tready = ~req_valid_q & (desc_ready | (src_state_q == SRC_PIX) |
      (src_state_q == SRC_SKIP) | (src_state_q == SRC_DISCARD));

  wire src_beat = s_src_tvalid & s_src_tready;
  wire desc_beat = src_beat & (src_state_q == SRC_DESC);
  wire desc_take = desc_beat & ~desc_aborted;
  wire desc_drop = desc_beat & desc_aborted;
  wire pix_take = src_beat & (src_state_q == SRC_PIX);
  wire pix_last = (beat_q == LAST_PIX);
  wire pix_early = pix_take & s_src_tlast & ~pix_last;
  wire pix_unclosed = pix_take & ~s_src_tlast & pix_last;

  // A restart inside a picture raises its abort in the cycle its descriptor is taken, so that
  // the abort is taken with the picture start that the descriptor makes. Its stream and tag
  // come from flops. An MB out of order, of another stream or another picture raises its abort
  // from a flop in the next cycle, to keep the compare of the descriptor off the open-picture
  // registers. The misplaced MB is taken and dropped like one of the wrong length.
  wire mal_restart = desc_take & desc_origin & cur_open;
  wire mal_misplaced = desc_take & desc_bad;
  wire mal_desc = mal_misplaced | mal_restart;
  wire [TQ_STREAM_W-1:0] mal_stream = cur_open ? cur_stream_q : desc_stream;
  wire [TQ_TAG_W-1:0] mal_tag = cur_open ? cur_tag_q : desc_tag;

  // verilog_format: off
  assign pre_desc_valid  = desc_take;
  assign pre_desc_slice  = s_src_tdata[TQ_SD_SLICE_BIT] | desc_origin;
  // verilog_format: on

  // Resolution of the MB being filled
  wire resp_take = regs_rsp_valid & (src_state_q != SRC_DESC) & ~mb_resp_q;
  wire resp_inside = ({1'b0, mb_x_q} < regs_rsp_width) & (mb_y_q < regs_rsp_height);
  wire resp_keep = resp_take & ~regs_rsp_drop & resp_inside;

  wire abort_mb_now = regs_abort_valid & (regs_abort_stream == mb_stream_q) &
      (regs_abort_tag == mb_tag_q);
  wire mb_aborted = mb_abort_q | abort_mb_now;

  // ---------------------------------------------------------------------------
  // Candidate input, pairing and buffers
  // ---------------------------------------------------------------------------
  reg [TQ_STREAMS*TQ_TAG_W-1:0] ab_tags;
  wire cand_idle;
  wire [COUNT_W-1:0] mb_ncand;
  wire [TQ_FLAG_W-1:0] mb_flags;
  wire bind_ignored;
  wire missing;
  wire framing;
  wire s2_next;

  always @(*) begin
    for (i = 0; i < TQ_STREAMS; i = i + 1) begin
      ab_tags[i*TQ_TAG_W+:TQ_TAG_W] = ab_tag_q[i];
    end
  end

  tq_pre_cand u_cand (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cand_tvalid  (s_cand_tvalid),
      .s_cand_tready  (s_cand_tready),
      .s_cand_tdata   (s_cand_tdata),
      .s_cand_tlast   (s_cand_tlast),
      .regs_last_tag  (regs_last_tag),
      .regs_tag_valid (regs_tag_valid),
      .abort_valid    (ab_valid_q),
      .abort_tags     (ab_tags),
      .desc_take      (desc_take),
      .resp_take      (resp_take),
      .mb_stream      (mb_stream_q),
      .mb_tag         (mb_tag_q),
      .mb_x           (mb_x_q),
      .mb_y           (mb_y_q),
      .mb_started     (mb_started_q),
      .mb_ptype       (mb_ptype_q),
      .mb_abort       (mb_abort_q | ~mb_in_order_q),
      .cand_idle      (cand_idle),
      .cand_ncand     (mb_ncand),
      .cand_flags     (mb_flags),
      .ev_ignored     (bind_ignored),
      .cand_missing   (missing),
      .ev_framing     (framing),
      .fill_slot      (fill_ptr_q),
      .s2_slot        (s2_ptr_q),
      .s2_slot_next   (s2_next),
      .pre_s2_cand_hdr(pre_s2_cand_hdr),
      .inter_cand_rd  (inter_cand_rd),
      .inter_cand_idx (inter_cand_idx),
      .inter_cand_beat(inter_cand_beat),
      .pre_cand_data  (pre_cand_data)
  );


  // ---------------------------------------------------------------------------
  // MB completion
  // ---------------------------------------------------------------------------
  wire slot_restart0 = pre_s1_start & ~pre_s1_slot;
  wire slot_restart1 = pre_s1_start & pre_s1_slot;
  wire [SLOTS-1:0] slot_restart = {slot_restart1, slot_restart0};
  // A stage-2 drop takes the queue release port first, and the other releases wait a cycle
  wire s2_drop = cost_s2_release & cost_s2_drop;
  wire [SLOTS-1:0] drain_done = slot_drain_q & regs_ws_done & nbr_fetch_done & ~slot_restart &
      {SLOTS{~s2_drop}};
  wire [SLOTS-1:0] spp_done;
  wire mb_finish = (src_state_q == SRC_WAIT) & mb_resp_q & cand_idle & ~(|drain_done) &
      ~s2_drop & ~req_valid_q;

  // A packet of the wrong length aborts its picture when it ends
  wire mal_length = mb_finish & mb_bad_q & mb_in_order_q;
  wire mb_good = ~mb_drop_q & ~mb_bad_q & ~mb_aborted;

  reg s1_start_q;
  reg [QID_W-1:0] s1_qid_q;
  reg [TQ_WIDTH_MB_W-1:0] s1_width_q;
  reg [TQ_HEIGHT_MB_W-1:0] s1_height_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_state_q   <= SRC_DESC;
      beat_q        <= 6'd0;
      mb_resp_q     <= 1'b0;
      mb_drop_q     <= 1'b0;
      mb_bad_q      <= 1'b0;
      mb_started_q  <= 1'b0;
      mb_abort_q    <= 1'b0;
      mb_in_order_q <= 1'b0;
      mb_qid_q      <= 2'd0;
      mb_stream_q   <= 3'd0;
      mb_tag_q      <= 4'd0;
      mb_x_q        <= 8'd0;
      mb_y_q        <= 8'd0;
      mb_next_x_q   <= 9'd1;
      mb_next_y_q   <= 9'd1;
      mb_slice_q    <= 1'b0;
      mb_ptype_q    <= 1'b0;
      s1_start_q    <= 1'b0;
      s1_qid_q      <= 2'd0;
      s1_width_q    <= 9'd0;
      s1_height_q   <= 8'd0;
    end else begin
      s1_start_q <= resp_keep;

      // Source packet
      case (src_state_q)
        SRC_DESC: begin
          if (desc_drop) begin
            src_state_q <= s_src_tlast ? SRC_DESC : SRC_DISCARD;
          end
          if (desc_take) begin
            src_state_q   <= s_src_tlast ? SRC_WAIT : SRC_PIX;
            beat_q        <= 6'd0;
            mb_resp_q     <= 1'b0;
            mb_drop_q     <= 1'b0;
            mb_bad_q      <= s_src_tlast | desc_bad;
            mb_started_q  <= 1'b0;
            mb_abort_q    <= 1'b0;
            mb_in_order_q <= ~desc_bad;
            mb_stream_q   <= desc_stream;
            mb_tag_q      <= desc_tag;
            mb_x_q        <= desc_mbx;
            mb_y_q        <= desc_mby;
            mb_next_x_q   <= {1'b0, desc_mbx} + 9'd1;
            mb_next_y_q   <= {1'b0, desc_mby} + 9'd1;
            mb_slice_q    <= pre_desc_slice;
          end
        end
        SRC_PIX: begin
          if (pix_take) begin
            beat_q <= beat_q + 6'd1;
            if (pix_early) begin
              src_state_q <= SRC_WAIT;
              mb_bad_q    <= 1'b1;
            end else if (pix_unclosed) begin
              src_state_q <= SRC_SKIP;
              mb_bad_q    <= 1'b1;
            end else if (pix_last) begin
              src_state_q <= SRC_WAIT;
            end
          end
        end
        SRC_SKIP: begin
          if (src_beat & s_src_tlast) begin
            src_state_q <= SRC_WAIT;
          end
        end
        SRC_DISCARD: begin
          if (src_beat & s_src_tlast) begin
            src_state_q <= SRC_DESC;
          end
        end
        default: begin
          if (mb_finish) begin
            src_state_q <= SRC_DESC;
          end
        end
      endcase

      if (abort_mb_now & (src_state_q != SRC_DESC)) begin
        mb_abort_q <= 1'b1;
      end

      // Response
      if (resp_take) begin
        mb_resp_q    <= 1'b1;
        mb_drop_q    <= regs_rsp_drop;
        mb_qid_q     <= regs_rsp_qid;
        mb_ptype_q   <= regs_rsp_ptype;
        mb_started_q <= resp_keep;
        s1_qid_q     <= regs_rsp_qid;
        s1_width_q   <= regs_rsp_width;
        s1_height_q  <= regs_rsp_height;
        if (~regs_rsp_drop & ~resp_inside) begin
          mb_bad_q <= 1'b1;
        end
      end
    end
  end

  assign pre_s1_start  = s1_start_q;
  assign pre_s1_slot   = fill_ptr_q;
  assign pre_s1_qid    = s1_qid_q;
  assign pre_s1_mbx    = mb_x_q;
  assign pre_s1_mby    = mb_y_q;
  assign pre_s1_slice  = mb_slice_q;
  assign pre_s1_width  = s1_width_q;
  assign pre_s1_height = s1_height_q;

  // ---------------------------------------------------------------------------
  // Ring bookkeeping
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q   <= {SLOTS{1'b0}};
      slot_filled_q <= {SLOTS{1'b0}};
      slot_drain_q  <= {SLOTS{1'b0}};
      slot_abort_q  <= {SLOTS{1'b0}};
      fill_ptr_q    <= 1'b0;
      s2_ptr_q      <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_qid_q[i] <= 2'd0;
        slot_ncand_q[i] <= 3'd0;
        slot_flags_q[i] <= {TQ_FLAG_W{1'b0}};
        slot_stream_q[i] <= 3'd0;
        slot_tag_q[i] <= 4'd0;
      end
    end else begin
      // Filled MBs of an aborted picture are left to stage 2 to drop in order
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (regs_abort_valid & slot_filled_q[i] & (slot_stream_q[i] == regs_abort_stream) &
            (slot_tag_q[i] == regs_abort_tag)) begin
          slot_abort_q[i] <= 1'b1;
        end
      end

      if (s1_start_q) begin
        slot_used_q[fill_ptr_q] <= 1'b1;
      end

      // Fill complete or abandoned
      if (mb_finish & mb_started_q) begin
        if (mb_good) begin
          slot_filled_q[fill_ptr_q] <= 1'b1;
          slot_qid_q[fill_ptr_q]    <= mb_qid_q;
          slot_ncand_q[fill_ptr_q]  <= mb_ncand;
          slot_flags_q[fill_ptr_q]  <= mb_flags;
          slot_stream_q[fill_ptr_q] <= mb_stream_q;
          slot_tag_q[fill_ptr_q]    <= mb_tag_q;
          slot_abort_q[fill_ptr_q]  <= 1'b0;
          fill_ptr_q                <= ~fill_ptr_q;
        end else begin
          slot_drain_q[fill_ptr_q] <= 1'b1;
        end
      end

      for (i = 0; i < SLOTS; i = i + 1) begin
        if (drain_done[i]) begin
          slot_drain_q[i] <= 1'b0;
          slot_used_q[i]  <= 1'b0;
        end
      end

      if (cost_s2_release) begin
        slot_filled_q[s2_ptr_q] <= 1'b0;
        slot_abort_q[s2_ptr_q]  <= 1'b0;
        slot_used_q[s2_ptr_q]   <= 1'b0;
        s2_ptr_q                <= ~s2_ptr_q;
      end
    end
  end

  // Stage-2 slot
  // The working set and the candidate headers register the half of the slot that stage 2
  // holds in the next cycle, so no flop drives their wide selects.
  assign s2_next = s2_ptr_q ^ cost_s2_release;

  assign pre_s2_slot = s2_ptr_q;
  assign pre_s2_slot_ws = s2_next;
  assign pre_s2_valid = slot_filled_q[s2_ptr_q] & regs_ws_done[s2_ptr_q] &
      nbr_fetch_done[s2_ptr_q] & spp_done[s2_ptr_q];
  assign pre_s2_qid = slot_qid_q[s2_ptr_q];
  assign pre_s2_ncand = slot_ncand_q[s2_ptr_q];
  assign pre_s2_flags = slot_flags_q[s2_ptr_q];
  assign pre_s2_abort = slot_abort_q[s2_ptr_q];

  // A started MB gives its entry back once the working-set fetch that reads it is over. No
  // descriptor is taken while its slot drains, so the entry is still the one in mb_qid_q.
  assign pre_dq_drop = s2_drop | (|drain_done) |
      (mb_finish & ~mb_good & ~mb_drop_q & ~mb_started_q);
  assign pre_dq_qid = s2_drop ? slot_qid_q[s2_ptr_q] : mb_qid_q;

  // ---------------------------------------------------------------------------
  // Aborted pictures, current picture and internal abort requests
  // ---------------------------------------------------------------------------
  // The position after the MB is counted when the descriptor is taken, to keep the increments
  // off the response compare
  wire resp_row_end = (mb_next_x_q == regs_rsp_width);
  wire resp_last = resp_row_end & (mb_next_y_q == {1'b0, regs_rsp_height});
  wire       cur_resp = resp_take & mb_in_order_q & (mb_stream_q == cur_stream_q) &
      (mb_tag_q == cur_tag_q);
  wire       cur_abort = regs_abort_valid & (regs_abort_stream == cur_stream_q) &
      (regs_abort_tag == cur_tag_q);
  wire [TQ_TAG_W-1:0] abort_latest_tag = regs_last_tag[{regs_abort_stream, 2'b00}+:TQ_TAG_W];
  wire       abort_latest = regs_abort_valid & regs_tag_valid[regs_abort_stream] &
      (abort_latest_tag == regs_abort_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_valid_q    <= {TQ_STREAMS{1'b0}};
      cur_valid_q   <= 1'b0;
      cur_checked_q <= 1'b0;
      cur_done_q    <= 1'b0;
      cur_stream_q  <= 3'd0;
      cur_tag_q     <= 4'd0;
      cur_next_x_q  <= 8'd0;
      cur_next_y_q  <= 8'd0;
      req_valid_q   <= 1'b0;
      req_stream_q  <= 3'd0;
      req_tag_q     <= 4'd0;
      for (i = 0; i < TQ_STREAMS; i = i + 1) begin
        ab_tag_q[i] <= 4'd0;
      end
    end else begin
      // a new picture of a stream ends its aborted record
      if (desc_take & desc_origin) begin
        ab_valid_q[desc_stream] <= 1'b0;
      end
      // Only the stream's latest picture can still send MBs, because an older one has fully
      // entered. Recording the abort of an older picture would forget the latest one.
      if (abort_latest) begin
        ab_valid_q[regs_abort_stream] <= 1'b1;
        ab_tag_q[regs_abort_stream]   <= regs_abort_tag;
      end

      // position of the next MB of the current picture
      if (desc_take & desc_origin) begin
        cur_valid_q   <= 1'b1;
        cur_checked_q <= 1'b0;
        cur_done_q    <= 1'b0;
        cur_stream_q  <= desc_stream;
        cur_tag_q     <= desc_tag;
      end else if (cur_abort) begin
        cur_valid_q <= 1'b0;
      end else if (cur_resp) begin
        if (mb_x_q == 8'd0 && mb_y_q == 8'd0) begin
          cur_checked_q <= ~regs_rsp_drop;
        end
        cur_next_x_q <= resp_row_end ? 8'd0 : mb_next_x_q[TQ_MBX_W-1:0];
        cur_next_y_q <= resp_row_end ? mb_next_y_q[TQ_MBY_W-1:0] : mb_y_q;
        cur_done_q   <= resp_last;
      end

      // One request at a time, held until regs takes it. A restart's request goes out in its
      // own cycle and is held only when regs does not take it there.
      if (regs_abort_ack) begin
        req_valid_q <= 1'b0;
      end
      if (mal_restart) begin
        req_valid_q  <= ~regs_abort_ack;
        req_stream_q <= cur_stream_q;
        req_tag_q    <= cur_tag_q;
      end else if (mal_misplaced) begin
        req_valid_q  <= 1'b1;
        req_stream_q <= mal_stream;
        req_tag_q    <= mal_tag;
      end else if (mal_length) begin
        req_valid_q  <= 1'b1;
        req_stream_q <= mb_stream_q;
        req_tag_q    <= mb_tag_q;
      end
    end
  end

  assign pre_abort_valid  = req_valid_q | mal_restart;
  assign pre_abort_stream = req_valid_q ? req_stream_q : cur_stream_q;
  assign pre_abort_tag    = req_valid_q ? req_tag_q : cur_tag_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  reg                   ev_ignored_q;
  reg                   ev_missing_q;
  reg                   ev_framing_q;
  reg                   ev_malformed_q;
  reg [TQ_STREAM_W-1:0] ev_stream_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ignored_q   <= 1'b0;
      ev_missing_q   <= 1'b0;
      ev_framing_q   <= 1'b0;
      ev_malformed_q <= 1'b0;
      ev_stream_q    <= 3'd0;
    end else begin
      ev_ignored_q   <= bind_ignored;
      ev_missing_q   <= mb_finish & mb_started_q & mb_good & missing;
      ev_framing_q   <= framing;
      ev_malformed_q <= mal_length | mal_desc;
      ev_stream_q    <= mal_desc ? desc_stream : mb_stream_q;
    end
  end

  assign pre_ev_cand_ignored  = ev_ignored_q;
  assign pre_ev_cand_missing  = ev_missing_q;
  assign pre_ev_cand_framing  = ev_framing_q;
  assign pre_ev_src_malformed = ev_malformed_q;
  assign pre_ev_stream        = ev_stream_q;

  // ---------------------------------------------------------------------------
  // Source buffers
  // ---------------------------------------------------------------------------
  reg  [TQ_BLK_W-1:0] luma0_q                                          [  0:LUMA_BLOCKS-1];
  reg  [TQ_BLK_W-1:0] luma1_q                                          [  0:LUMA_BLOCKS-1];
  reg  [TQ_BLK_W-1:0] chroma0_q                                        [0:CHROMA_BLOCKS-1];
  reg  [TQ_BLK_W-1:0] chroma1_q                                        [0:CHROMA_BLOCKS-1];

  // Each pixel beat is one row of two horizontally adjacent blocks
  wire                pix_chroma = beat_q[5];
  wire [         3:0] luma_even = {beat_q[4:3], beat_q[0], 1'b0};
  wire [         3:0] luma_odd = {beat_q[4:3], beat_q[0], 1'b1};
  wire [         2:0] chroma_even = {beat_q[3:2], 1'b0};
  wire [         2:0] chroma_odd = {beat_q[3:2], 1'b1};
  wire [         1:0] blk_row = pix_chroma ? beat_q[1:0] : beat_q[2:1];
  wire [         6:0] row_lsb = {5'd0, blk_row} * ROW_STEP;
  wire [   ROW_W-1:0] row_even = s_src_tdata[0+:ROW_W];
  wire [   ROW_W-1:0] row_odd = s_src_tdata[ROW_W+:ROW_W];

  always @(posedge clk) begin
    if (pix_take) begin
      case ({
        fill_ptr_q, pix_chroma
      })
        2'b00: begin
          luma0_q[luma_even][row_lsb+:ROW_W] <= row_even;
          luma0_q[luma_odd][row_lsb+:ROW_W]  <= row_odd;
        end
        2'b01: begin
          chroma0_q[chroma_even][row_lsb+:ROW_W] <= row_even;
          chroma0_q[chroma_odd][row_lsb+:ROW_W]  <= row_odd;
        end
        2'b10: begin
          luma1_q[luma_even][row_lsb+:ROW_W] <= row_even;
          luma1_q[luma_odd][row_lsb+:ROW_W]  <= row_odd;
        end
        default: begin
          chroma1_q[chroma_even][row_lsb+:ROW_W] <= row_even;
          chroma1_q[chroma_odd][row_lsb+:ROW_W]  <= row_odd;
        end
      endcase
    end
  end

  // Reads for stage 2, blocks 24 to 31 alias the chroma blocks
  wire [         3:0] x_luma = inter_src_blk[3:0];
  wire [         2:0] x_chroma = inter_src_blk[2:0];
  wire [TQ_BLK_W-1:0] src_l0 = luma0_q[cost_src_blk];
  wire [TQ_BLK_W-1:0] src_l1 = luma1_q[cost_src_blk];
  wire [TQ_BLK_W-1:0] src_x0 = inter_src_blk[4] ? chroma0_q[x_chroma] : luma0_q[x_luma];
  wire [TQ_BLK_W-1:0] src_x1 = inter_src_blk[4] ? chroma1_q[x_chroma] : luma1_q[x_luma];

  assign pre_src_l = s2_ptr_q ? src_l1 : src_l0;
  assign pre_src_x = s2_ptr_q ? src_x1 : src_x0;

  // ---------------------------------------------------------------------------
  // SPP ranking
  // ---------------------------------------------------------------------------
  // A luma row of blocks is complete with the last beat of its fourth pixel row
  wire row_done = pix_take & ~pix_chroma & (beat_q[2:0] == 3'd7) & mb_started_q;

  // A slot drops its ranking when it drains or is released. Both come after the
  // last pixel beat of its MB, and a slot restarts only after one of them.
  wire [SLOTS-1:0] s2_free = {cost_s2_release & s2_ptr_q, cost_s2_release & ~s2_ptr_q};
  wire [SLOTS-1:0] spp_clear = drain_done | s2_free;

  wire spp_rd_slot;
  wire [3:0] spp_rd_blk;
  wire [TQ_BLK_W-1:0] spp_rd_data = spp_rd_slot ? luma1_q[spp_rd_blk] : luma0_q[spp_rd_blk];

  tq_pre_spp u_spp (
      .clk         (clk),
      .rst_n       (rst_n),
      .pre_s1_start(pre_s1_start),
      .pre_s1_slot (pre_s1_slot),
      .nbr_s1_avail(nbr_s1_avail),
      .slot_clear  (spp_clear),
      .row_done    (row_done),
      .row_index   (beat_q[4:3]),
      .row_slot    (fill_ptr_q),
      .spp_rd_slot (spp_rd_slot),
      .spp_rd_blk  (spp_rd_blk),
      .spp_rd_data (spp_rd_data),
      .spp_done    (spp_done),
      .rd_slot     (s2_ptr_q),
      .cost_spp_blk(cost_spp_blk),
      .pre_spp_m1  (pre_spp_m1),
      .pre_spp_m2  (pre_spp_m2),
      .pre_spp_has2(pre_spp_has2),
      .pre_spp_c1  (pre_spp_c1),
      .pre_spp_c2  (pre_spp_c2)
  );

endmodule
