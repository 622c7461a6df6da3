// =============================================================================
// tq_formal_chk.sv : reference-model checks shared with the formal proofs
// =============================================================================

// -----------------------------------------------------------------------------
// Descriptor queue
// -----------------------------------------------------------------------------
module tq_regs_dq_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid,
    input logic [ 2:0] alloc_stream,
    input logic [ 3:0] alloc_tag,
    input logic [ 7:0] alloc_mbx,
    input logic [ 7:0] alloc_mby,
    input logic        alloc_slice,
    input logic [ 3:0] alloc_bank,
    input logic [ 7:0] alloc_gen,
    input logic [ 5:0] alloc_qp,
    input logic        alloc_ptype,
    input logic [ 8:0] alloc_width,
    input logic [ 7:0] alloc_height,
    input logic [ 1:0] alloc_qid,
    input logic        dq_ready,
    input logic        pre_dq_drop,
    input logic [ 1:0] pre_dq_qid,
    input logic        out_dq_retire,
    input logic [ 1:0] out_dq_qid,
    input logic [11:0] entry_streams,
    input logic [15:0] entry_tags,
    input logic [ 3:0] entry_lasts,
    input logic [ 3:0] dq_valid,
    input logic [15:0] dq_bank_ref,
    input logic [ 1:0] rd_qid,
    input logic [ 2:0] rd_stream,
    input logic [ 3:0] rd_tag,
    input logic [ 7:0] rd_mbx,
    input logic [ 7:0] rd_mby,
    input logic        rd_slice,
    input logic [ 3:0] rd_bank,
    input logic [ 7:0] rd_gen,
    input logic [ 5:0] rd_qp,
    input logic        rd_ptype,
    input logic [ 8:0] rd_width,
    input logic [ 7:0] rd_height
);

  localparam int ENTRIES = 4;
  localparam int FIELDS_W = 60;
  localparam int BANK_LSB = 32;
  localparam int ID_W = 7;  // stream and tag at the top

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  logic [ ENTRIES-1:0] model_valid;
  logic [FIELDS_W-1:0] model_fields   [ENTRIES];
  logic [ ENTRIES-1:0] model_last;
  logic [         1:0] model_free;
  logic [FIELDS_W-1:0] alloc_fields;
  logic [FIELDS_W-1:0] rd_fields;
  logic                alloc_is_last;
  logic                alloc_take;
  logic [        15:0] model_bank_ref;

  assign alloc_fields = {
    alloc_stream,
    alloc_tag,
    alloc_mbx,
    alloc_mby,
    alloc_slice,
    alloc_bank,
    alloc_gen,
    alloc_qp,
    alloc_ptype,
    alloc_width,
    alloc_height
  };
  assign rd_fields = {
    rd_stream,
    rd_tag,
    rd_mbx,
    rd_mby,
    rd_slice,
    rd_bank,
    rd_gen,
    rd_qp,
    rd_ptype,
    rd_width,
    rd_height
  };
  assign alloc_is_last = ({1'b0, alloc_mbx} + 9'd1 == alloc_width) &&
      ({1'b0, alloc_mby} + 9'd1 == {1'b0, alloc_height});
  assign alloc_take = alloc_valid && dq_ready;

  always_comb begin
    model_free = 2'd3;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!model_valid[e]) model_free = 2'(e);
    end
  end

  always_comb begin
    model_bank_ref = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (model_valid[e]) model_bank_ref[model_fields[e][BANK_LSB+:4]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid <= '0;
    end else begin
      if (pre_dq_drop) model_valid[pre_dq_qid] <= 1'b0;
      if (out_dq_retire) model_valid[out_dq_qid] <= 1'b0;
      if (alloc_take) model_valid[model_free] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc_take) begin
      model_fields[model_free] <= alloc_fields;
      model_last[model_free]   <= alloc_is_last;
    end
  end

  logic [FIELDS_W-1:0] rd_model;
  logic [ ENTRIES-1:0] entry_id_match;

  assign rd_model = model_fields[rd_qid];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_id_match[e] = !model_valid[e] ||
          {entry_streams[3*e+:3], entry_tags[4*e+:4], entry_lasts[e]} ==
          {model_fields[e][FIELDS_W-1-:ID_W], model_last[e]};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // nothing lost or duplicated
  f_dq_valid_match :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid == model_valid);
  f_dq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dq_ready == !(&model_valid));
  f_dq_alloc_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dq_ready || (alloc_qid == model_free && !model_valid[alloc_qid]));

  // fields intact while the entry lives
  f_dq_read_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !model_valid[rd_qid] || rd_fields == rd_model);
  // stream, tag and last flag of every live entry, which the releases select from
  f_dq_entry_ids :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_id_match);

  // bank reference tracking
  f_dq_bank_ref :
  assert property (@(posedge clk) disable iff (!rst_n) dq_bank_ref == model_bank_ref);

endmodule

bind tq_regs_dq tq_regs_dq_formal_chk u_tq_regs_dq_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_stream (alloc_stream),
    .alloc_tag    (alloc_tag),
    .alloc_mbx    (alloc_mbx),
    .alloc_mby    (alloc_mby),
    .alloc_slice  (alloc_slice),
    .alloc_bank   (alloc_bank),
    .alloc_gen    (alloc_gen),
    .alloc_qp     (alloc_qp),
    .alloc_ptype  (alloc_ptype),
    .alloc_width  (alloc_width),
    .alloc_height (alloc_height),
    .alloc_qid    (alloc_qid),
    .dq_ready     (dq_ready),
    .pre_dq_drop  (pre_dq_drop),
    .pre_dq_qid   (pre_dq_qid),
    .out_dq_retire(out_dq_retire),
    .out_dq_qid   (out_dq_qid),
    .entry_streams(entry_streams),
    .entry_tags   (entry_tags),
    .entry_lasts  (entry_lasts),
    .dq_valid     (dq_valid),
    .dq_bank_ref  (dq_bank_ref),
    .rd_qid       (rd_qid),
    .rd_stream    (rd_stream),
    .rd_tag       (rd_tag),
    .rd_mbx       (rd_mbx),
    .rd_mby       (rd_mby),
    .rd_slice     (rd_slice),
    .rd_bank      (rd_bank),
    .rd_gen       (rd_gen),
    .rd_qp        (rd_qp),
    .rd_ptype     (rd_ptype),
    .rd_width     (rd_width),
    .rd_height    (rd_height)
);

// -----------------------------------------------------------------------------
// Pool ownership
// -----------------------------------------------------------------------------
module tq_pool_formal_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pool_la_valid,
    input logic [2:0] pool_la_id,
    input logic       cost_la_take,
    input logic       pool_lb_valid,
    input logic [2:0] pool_lb_id,
    input logic       inter_lb_take,
    input logic       pool_cb_valid,
    input logic [2:0] pool_cb_id,
    input logic       inter_cb_take,
    input logic [7:0] cost_lfree,
    input logic [7:0] inter_lfree,
    input logic [7:0] inter_cfree,
    input logic [7:0] out_lfree,
    input logic [7:0] out_cfree
);

  logic [7:0] l_owned;
  logic [7:0] c_owned;
  logic [7:0] l_taken;
  logic [7:0] c_taken;
  logic [7:0] l_freed;
  logic [7:0] c_freed;
  logic [3:0] l_unowned_count;

  assign l_taken = (cost_la_take && pool_la_valid ? 8'd1 << pool_la_id : 8'd0) |
      (inter_lb_take && pool_lb_valid ? 8'd1 << pool_lb_id : 8'd0);
  assign c_taken = inter_cb_take && pool_cb_valid ? 8'd1 << pool_cb_id : 8'd0;
  assign l_freed = cost_lfree | inter_lfree | out_lfree;
  assign c_freed = inter_cfree | out_cfree;

  always_comb begin
    l_unowned_count = '0;
    for (int b = 0; b < 8; b++) l_unowned_count += {3'd0, !l_owned[b]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_owned <= '0;
      c_owned <= '0;
    end else begin
      l_owned <= (l_owned | l_taken) & ~l_freed;
      c_owned <= (c_owned | c_taken) & ~c_freed;
    end
  end

  // a buffer is never handed to a second owner
  f_pool_la_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_la_valid || !l_owned[pool_la_id]);
  f_pool_lb_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_lb_valid || !l_owned[pool_lb_id]);
  f_pool_cb_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_cb_valid || !c_owned[pool_cb_id]);
  f_pool_luma_ports_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pool_la_valid && pool_lb_valid) || pool_la_id != pool_lb_id);

  // freed buffers come back, so none is lost
  f_pool_luma_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (l_unowned_count >= 4'd2) == (pool_la_valid && pool_lb_valid));
  f_pool_luma_ports_together :
  assert property (@(posedge clk) disable iff (!rst_n) pool_la_valid == pool_lb_valid);
  f_pool_chroma_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (&c_owned) != pool_cb_valid);

endmodule

bind tq_pool tq_pool_formal_chk u_tq_pool_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pool_la_valid(pool_la_valid),
    .pool_la_id   (pool_la_id),
    .cost_la_take (cost_la_take),
    .pool_lb_valid(pool_lb_valid),
    .pool_lb_id   (pool_lb_id),
    .inter_lb_take(inter_lb_take),
    .pool_cb_valid(pool_cb_valid),
    .pool_cb_id   (pool_cb_id),
    .inter_cb_take(inter_cb_take),
    .cost_lfree   (cost_lfree),
    .inter_lfree  (inter_lfree),
    .inter_cfree  (inter_cfree),
    .out_lfree    (out_lfree),
    .out_cfree    (out_cfree)
);

// -----------------------------------------------------------------------------
// Stage-1 slot ring
// -----------------------------------------------------------------------------
module tq_pre_formal_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pre_s1_start,
    input logic       pre_s1_slot,
    input logic [1:0] pre_s1_qid,
    input logic       pre_s2_valid,
    input logic       pre_s2_slot,
    input logic [1:0] pre_s2_qid,
    input logic       cost_s2_release,
    input logic       pre_dq_drop,
    input logic [1:0] pre_dq_qid,
    input logic [1:0] slot_used_q,
    input logic [1:0] slot_filled_q,
    input logic [1:0] slot_drain_q,
    input logic [1:0] drain_done,
    input logic       pre_abort_valid,
    input logic       regs_abort_ack
);

  // ---------------------------------------------------------------------------
  // Ring model
  // ---------------------------------------------------------------------------
  // Slots enter the model FIFO in the order they become full, and stage 2
  // must see them in that order, each with the queue entry it started with.
  logic [1:0] start_qid_q [2];
  logic [1:0] filled_rise;
  logic [1:0] fifo_slot;
  logic [1:0] fifo_qid    [2];
  logic [1:0] fifo_count;
  logic       push;
  logic       push_slot;
  logic       pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_qid_q[0] <= '0;
      start_qid_q[1] <= '0;
    end else if (pre_s1_start) begin
      start_qid_q[pre_s1_slot] <= pre_s1_qid;
    end
  end

  logic [1:0] filled_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled_d <= '0;
    else filled_d <= slot_filled_q;
  end

  assign filled_rise = slot_filled_q & ~filled_d;
  assign push        = |filled_rise;
  assign push_slot   = filled_rise[1];
  assign pop         = cost_s2_release && fifo_count + 2'(push) != 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count  <= '0;
      fifo_slot   <= '0;
      fifo_qid[0] <= '0;
      fifo_qid[1] <= '0;
    end else begin
      case ({
        push, pop
      })
        2'b10: begin
          fifo_slot[fifo_count[0]] <= push_slot;
          fifo_qid[fifo_count[0]]  <= start_qid_q[push_slot];
          fifo_count               <= fifo_count + 2'd1;
        end
        2'b01: begin
          fifo_slot[0] <= fifo_slot[1];
          fifo_qid[0]  <= fifo_qid[1];
          fifo_count   <= fifo_count - 2'd1;
        end
        2'b11: begin
          // the pushed slot goes behind the popped head, or straight out when alone
          if (fifo_count == 2'd1) begin
            fifo_slot[0] <= push_slot;
            fifo_qid[0]  <= start_qid_q[push_slot];
          end else if (fifo_count == 2'd2) begin
            fifo_slot[0] <= fifo_slot[1];
            fifo_qid[0]  <= fifo_qid[1];
            fifo_slot[1] <= push_slot;
            fifo_qid[1]  <= start_qid_q[push_slot];
          end
        end
        default: ;
      endcase
    end
  end

  // The FIFO takes a slot at the edge after it fills, so this view adds it at once
  logic [1:0] count_now;
  logic       head_slot;
  logic [1:0] head_qid;
  logic [1:0] drain_qid;

  assign count_now = fifo_count + 2'(push);
  assign head_slot = fifo_count == 2'd0 ? push_slot : fifo_slot[0];
  assign head_qid  = fifo_count == 2'd0 ? start_qid_q[push_slot] : fifo_qid[0];
  assign drain_qid = start_qid_q[drain_done[1]];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // no slot given twice
  f_pre_start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !pre_s1_start || !slot_used_q[pre_s1_slot]);
  f_pre_filled_is_used :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_filled_q & ~slot_used_q) == 2'b00);
  f_pre_drain_is_used :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_drain_q & ~slot_used_q) == 2'b00);
  f_pre_filled_not_drained :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_filled_q & slot_drain_q) == 2'b00);
  f_pre_one_fill_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) filled_rise != 2'b11);

  // stage 2 takes slots in fill order, with their own queue entries
  f_pre_s2_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pre_s2_valid || (count_now != 2'd0 && pre_s2_slot == head_slot && pre_s2_qid == head_qid));
  f_pre_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cost_s2_release || count_now != 2'd0);
  f_pre_filled_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_now == 2'(slot_filled_q[0]) + 2'(slot_filled_q[1]));

  // an abandoned slot returns the entry it started with
  f_pre_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done != 2'b11);
  f_pre_drain_drops_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done == 2'b00 || (pre_dq_drop && pre_dq_qid == drain_qid));

  // The proof assumes this of the register file, so the simulator checks it
  f_pre_env_abort_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_abort_ack || pre_abort_valid);

endmodule

bind tq_pre tq_pre_formal_chk u_tq_pre_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pre_s1_start   (pre_s1_start),
    .pre_s1_slot    (pre_s1_slot),
    .pre_s1_qid     (pre_s1_qid),
    .pre_s2_valid   (pre_s2_valid),
    .pre_s2_slot    (pre_s2_slot),
    .pre_s2_qid     (pre_s2_qid),
    .cost_s2_release(cost_s2_release),
    .pre_dq_drop    (pre_dq_drop),
    .pre_dq_qid     (pre_dq_qid),
    .slot_used_q    (slot_used_q),
    .slot_filled_q  (slot_filled_q),
    .slot_drain_q   (slot_drain_q),
    .drain_done     (drain_done),
    .pre_abort_valid(pre_abort_valid),
    .regs_abort_ack (regs_abort_ack)
);

// -----------------------------------------------------------------------------
// Output formatter
// -----------------------------------------------------------------------------
module tq_out_formal_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] instance_id,
    input logic         cost_h_valid,
    input logic         out_h_ready,
    input logic [  1:0] cost_h_qid,
    input logic [127:0] cost_h_hdr,
    input logic [  2:0] cost_h_lbuf,
    input logic [  2:0] cost_h_cbuf,
    input logic [  7:0] out_lfree,
    input logic [  7:0] out_cfree,
    input logic         out_dq_retire,
    input logic [  1:0] out_dq_qid,
    input logic         regs_abort_valid,
    input logic [  2:0] regs_abort_stream,
    input logic [  3:0] regs_abort_tag,
    input logic [  7:0] regs_abort_gen,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tlast,
    input logic         m_pix_tvalid,
    input logic         m_pix_tready,
    input logic [127:0] m_pix_tdata,
    input logic         m_pix_tlast,
    // internal state for the invariants
    input logic         busy,
    input logic         mk_item,
    input logic [  4:0] mk_wr,
    input logic [  4:0] mk_rd,
    input logic [  5:0] mk_count,
    input logic [ 14:0] mk_fifo       [0:31],
    input logic [127:0] hdr,
    input logic [  1:0] qid,
    input logic [  2:0] lbuf,
    input logic [  2:0] cbuf,
    input logic         rec_act,
    input logic         rec_sent,
    input logic [  5:0] rec_beat,
    input logic         rec_valid_p1,
    input logic [  5:0] rec_beat_p1,
    input logic         rec_last_p1,
    input logic [  1:0] rec_skid_count,
    input logic         rec_skid_order,
    input logic         rec_second_last,
    input logic         pix_act,
    input logic         pix_sent,
    input logic [  5:0] pix_beat,
    input logic [  3:0] pix_row,
    input logic [  1:0] pix_skid_count,
    input logic         pix_skid_order,
    input logic         pix_second_last
);

  localparam int REC_BEATS = 56;
  localparam int PIX_BEATS = 25;
  localparam int HDR_ID_W = 36;
  localparam int MARKERS = 32;
  localparam int MK_AW = 5;
  localparam int STREAM_LSB = 2;
  localparam int TAG_LSB = 5;
  // TREADY low for at most MAX_STALL cycles in a row retires an MB within
  // PROGRESS_BOUND cycles of its handoff
  localparam int MAX_STALL = 2;
  localparam int PROGRESS_BOUND = 171;

  // ---------------------------------------------------------------------------
  // MB model
  // ---------------------------------------------------------------------------
  logic         take;
  logic         rec_beat_take;
  logic         pix_beat_take;
  logic         mb_inflight;
  logic         mb_may_skip;
  logic         mb_raised;
  logic [  1:0] model_qid;
  logic [  2:0] model_lbuf;
  logic [  2:0] model_cbuf;
  logic [127:0] model_hdr;
  logic [  6:0] rec_count;
  logic [  5:0] pix_count;
  logic         abort_names_mb;

  assign take = cost_h_valid && out_h_ready;
  assign rec_beat_take = m_rec_tvalid && m_rec_tready;
  assign pix_beat_take = m_pix_tvalid && m_pix_tready;
  assign abort_names_mb = regs_abort_valid &&
      regs_abort_stream == model_hdr[STREAM_LSB+:3] && regs_abort_tag == model_hdr[TAG_LSB+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_inflight <= 1'b0;
      mb_may_skip <= 1'b0;
      mb_raised   <= 1'b0;
      rec_count   <= '0;
      pix_count   <= '0;
    end else if (take) begin
      mb_inflight <= 1'b1;
      mb_may_skip <= 1'b0;
      mb_raised   <= 1'b0;
      rec_count   <= '0;
      pix_count   <= '0;
    end else if (mb_inflight) begin
      if (out_dq_retire) mb_inflight <= 1'b0;
      if (m_rec_tvalid || m_pix_tvalid) mb_raised <= 1'b1;
      if (abort_names_mb && !mb_raised && !m_rec_tvalid && !m_pix_tvalid) mb_may_skip <= 1'b1;
      if (rec_beat_take) rec_count <= rec_count + 7'd1;
      if (pix_beat_take) pix_count <= pix_count + 6'd1;
    end
  end

  // handoff age while both TREADY stayed fair
  logic [8:0] age;
  logic [1:0] rec_stall;
  logic [1:0] pix_stall;
  logic       fair;
  logic       unfair_now;

  assign unfair_now = (!m_rec_tready && rec_stall >= MAX_STALL) ||
      (!m_pix_tready && pix_stall >= MAX_STALL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age       <= '0;
      rec_stall <= '0;
      pix_stall <= '0;
      fair      <= 1'b1;
    end else begin
      rec_stall <= m_rec_tready ? 2'd0 : (rec_stall == 2'd3 ? 2'd3 : rec_stall + 2'd1);
      pix_stall <= m_pix_tready ? 2'd0 : (pix_stall == 2'd3 ? 2'd3 : pix_stall + 2'd1);
      if (take) begin
        age  <= '0;
        fair <= 1'b1;
      end else begin
        if (mb_inflight && age != 9'h1FF) age <= age + 9'd1;
        if (unfair_now) fair <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      model_qid  <= cost_h_qid;
      model_lbuf <= cost_h_lbuf;
      model_cbuf <= cost_h_cbuf;
      model_hdr  <= cost_h_hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Abort marker model
  // ---------------------------------------------------------------------------
  logic [     14:0] mk_model        [MARKERS];
  logic [MK_AW-1:0] model_mk_wr;
  logic [MK_AW-1:0] mk_rec_rd;
  logic [MK_AW-1:0] mk_pix_rd;
  logic [  MK_AW:0] mk_rec_pend;
  logic [  MK_AW:0] mk_pix_pend;
  logic             rec_marker_beat;
  logic             pix_marker_beat;
  logic [     14:0] rec_head;
  logic [     14:0] pix_head;

  assign rec_marker_beat = m_rec_tvalid && !mb_inflight;
  assign pix_marker_beat = m_pix_tvalid && !mb_inflight;
  assign rec_head = mk_model[mk_rec_rd];
  assign pix_head = mk_model[mk_pix_rd];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_mk_wr <= '0;
      mk_rec_rd   <= '0;
      mk_pix_rd   <= '0;
      mk_rec_pend <= '0;
      mk_pix_pend <= '0;
    end else begin
      if (regs_abort_valid) model_mk_wr <= model_mk_wr + 1'b1;
      if (rec_marker_beat && m_rec_tready) mk_rec_rd <= mk_rec_rd + 1'b1;
      if (pix_marker_beat && m_pix_tready) mk_pix_rd <= mk_pix_rd + 1'b1;
      mk_rec_pend <= mk_rec_pend + (MK_AW + 1)'(regs_abort_valid) -
          (MK_AW + 1)'(rec_marker_beat && m_rec_tready);
      mk_pix_pend <= mk_pix_pend + (MK_AW + 1)'(regs_abort_valid) -
          (MK_AW + 1)'(pix_marker_beat && m_pix_tready);
    end
  end

  always @(posedge clk) begin
    if (regs_abort_valid) mk_model[model_mk_wr] <= {regs_abort_gen, regs_abort_tag, regs_abort_stream};
  end

  function automatic logic [127:0] marker_word(input logic [14:0] entry);
    marker_word = {72'd0, 20'd0, entry[14:7], instance_id, 8'd0, 8'd0, entry[6:3], entry[2:0], 2'd1};
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // one MB at a time, retired exactly once
  f_out_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !take || !mb_inflight);
  f_out_retire_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) !out_dq_retire || mb_inflight);

  // both packets complete before the free and retire, or neither started
  f_out_retire_after_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_dq_retire || (rec_count == REC_BEATS && pix_count == PIX_BEATS) ||
      (rec_count == 0 && pix_count == 0 && mb_may_skip));
  f_out_free_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_lfree == (out_dq_retire ? 8'd1 << model_lbuf : 8'd0) &&
      out_cfree == (out_dq_retire ? 8'd1 << model_cbuf : 8'd0));
  f_out_retire_qid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_dq_retire || out_dq_qid == model_qid);

  // MB beats in count, TLAST on the last beat alone
  f_out_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_rec_tvalid && mb_inflight) || (rec_count < REC_BEATS &&
      m_rec_tlast == (rec_count == REC_BEATS - 1)));
  f_out_pix_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_pix_tvalid && mb_inflight) || (pix_count < PIX_BEATS &&
      m_pix_tlast == (pix_count == PIX_BEATS - 1)));
  f_out_rec_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_rec_tvalid && mb_inflight && rec_count == 0) || m_rec_tdata == model_hdr);
  f_out_pix_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_pix_tvalid && mb_inflight && pix_count == 0) ||
      m_pix_tdata == {{(128 - HDR_ID_W) {1'b0}}, model_hdr[HDR_ID_W-1:0]});

  // one marker beat on each output per accepted abort, in order
  f_out_rec_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_marker_beat || (mk_rec_pend != 0 && m_rec_tlast && m_rec_tdata == marker_word(rec_head)));
  f_out_pix_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pix_marker_beat || (mk_pix_pend != 0 && m_pix_tlast && m_pix_tdata == marker_word(pix_head)));

  // progress within a bound under a fair TREADY
  f_out_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mb_inflight && fair && !unfair_now) ||
      age <= PROGRESS_BOUND);

  f_out_marker_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mk_rec_pend <= MARKERS && mk_pix_pend <= MARKERS);

  // The proof assumes a strapped ID, so the simulator checks it
  logic [2:0] id_before;

  always @(posedge clk) id_before <= instance_id;

  f_out_env_id_stable :
  assert property (@(posedge clk) disable iff (!rst_n) instance_id == id_before);

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These tie the models above to the formatter's own state. They make the
  // properties inductive, so the proof needs no depth bound, and the simulator
  // checks them as well.
  logic         mk_busy;
  logic         mb_busy;
  logic         dropped;
  logic [ 31:0] mk_match;
  logic [127:0] pix_hdr;
  logic [  6:0] rec_held;
  logic [  5:0] pix_held;
  logic [  8:0] rec_slack;
  logic [  8:0] pix_slack;

  assign mk_busy        = busy && mk_item;
  assign mb_busy        = busy && !mk_item;
  assign dropped        = rec_sent && rec_beat == 6'd0;
  assign pix_hdr        = {{(128 - HDR_ID_W) {1'b0}}, model_hdr[HDR_ID_W-1:0]};
  assign rec_held       = rec_count + 7'(rec_skid_count) + 7'(rec_valid_p1);
  assign pix_held       = pix_count + 6'(pix_skid_count);
  // latest age of the next beat, counting MAX_STALL + 1 cycles a beat
  assign rec_slack      = 9'd3 * 9'(rec_count) + 9'd2 + 9'(rec_stall > 2'd2 ? 2'd2 : rec_stall);
  assign pix_slack      = 9'd3 * 9'(pix_count) + 9'd1 + 9'(pix_stall > 2'd2 ? 2'd2 : pix_stall);

  always_comb begin
    for (int k = 0; k < MARKERS; k++) begin
      mk_match[k] = {1'b0, 5'(k) - mk_rd} >= mk_count || mk_model[k] == mk_fifo[k];
    end
  end

  // marker queue
  f_out_inv_mk_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_mk_wr == mk_wr && mk_wr == 5'(mk_rd + 5'(mk_count)) && mk_count <= MARKERS);
  f_out_inv_mk_entries :
  assert property (@(posedge clk) disable iff (!rst_n) &mk_match);
  f_out_inv_mk_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
      mk_rec_pend == mk_count - 6'(mk_busy && rec_sent) &&
      mk_pix_pend == mk_count - 6'(mk_busy && pix_sent) &&
      mk_rec_rd == 5'(mk_rd + 5'(mk_busy && rec_sent)) &&
      mk_pix_rd == 5'(mk_rd + 5'(mk_busy && pix_sent)));

  // idle formatter
  f_out_inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy || (!rec_act && !pix_act && !rec_valid_p1 && rec_skid_count == 2'd0 &&
      pix_skid_count == 2'd0 && !mk_item && !out_dq_retire));

  // The skid buffers hold up to two beats, the first on the port. The bind
  // gives the buffer's own consistency and the TLAST of the second beat.
  f_out_inv_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_skid_count <= 2'd2 && pix_skid_count <= 2'd2 && rec_skid_order && pix_skid_order &&
      m_rec_tvalid == (rec_skid_count != 2'd0) && m_pix_tvalid == (pix_skid_count != 2'd0));

  // one marker in flight
  f_out_inv_mk_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mk_busy || (mk_count != 6'd0 && hdr == marker_word(mk_fifo[mk_rd]) &&
      rec_beat <= 6'd1 && pix_beat <= 6'd1 &&
      rec_act == (rec_beat == 6'd0) && pix_act == (pix_beat == 6'd0) &&
      6'(rec_sent) + 6'(rec_skid_count) + 6'(rec_valid_p1) == rec_beat &&
      6'(pix_sent) + 6'(pix_skid_count) == pix_beat &&
      (!rec_valid_p1 || (rec_beat_p1 == 6'd0 && rec_last_p1)) &&
      (!m_rec_tvalid || (m_rec_tdata == hdr && m_rec_tlast)) &&
      (!m_pix_tvalid || (m_pix_tdata == hdr && m_pix_tlast))));

  // one MB in flight
  f_out_inv_mb_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      mb_inflight == mb_busy && (!mb_busy || (hdr == model_hdr && qid == model_qid &&
      lbuf == model_lbuf && cbuf == model_cbuf)));
  f_out_inv_mb_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || (out_dq_retire ? rec_sent && pix_sent : !(rec_sent && pix_sent) || dropped));
  f_out_inv_mb_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || (dropped == (pix_sent && pix_beat == 6'd0) &&
      (rec_beat != 6'd0 || pix_beat != 6'd0 || !mb_raised) && (!dropped ||
      (mb_may_skip && rec_count == 7'd0 && pix_count == 6'd0 && !rec_valid_p1 &&
      rec_skid_count == 2'd0 && pix_skid_count == 2'd0))));

  // record path of an MB
  f_out_inv_rec_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || dropped || (rec_held == 7'(rec_beat) && rec_beat <= REC_BEATS &&
      rec_act == (rec_beat != REC_BEATS) && rec_sent == (rec_count == REC_BEATS) &&
      (!rec_valid_p1 || (rec_beat_p1 == rec_beat - 6'd1 &&
      rec_last_p1 == (rec_beat_p1 == REC_BEATS - 1)))));
  f_out_inv_rec_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || !m_rec_tvalid ||
      (m_rec_tlast == (rec_count == REC_BEATS - 1) &&
      (rec_count != 7'd0 || m_rec_tdata == model_hdr) &&
      (rec_skid_count != 2'd2 || rec_second_last == (rec_count == REC_BEATS - 2))));

  // pool row counted one behind the pixel beat
  f_out_inv_pix_row :
  assert property (@(posedge clk) disable iff (!rst_n) pix_row == pix_beat[3:0] - 4'd1);

  // pixel path of an MB
  f_out_inv_pix_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || dropped || (pix_held == pix_beat && pix_beat <= PIX_BEATS &&
      pix_act == (pix_beat != PIX_BEATS) && pix_sent == (pix_count == PIX_BEATS)));
  f_out_inv_pix_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mb_busy || !m_pix_tvalid ||
      (m_pix_tlast == (pix_count == PIX_BEATS - 1) &&
      (pix_count != 6'd0 || m_pix_tdata == pix_hdr) &&
      (pix_skid_count != 2'd2 || pix_second_last == (pix_count == PIX_BEATS - 2))));

  // Both outputs drain one beat in MAX_STALL + 1 cycles at worst once their
  // first beat is up, so the age stays within the next beat's latest time.
  f_out_inv_rec_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mb_busy && fair) || dropped || rec_sent ||
      (rec_skid_count == 2'd0 ? (age <= 9'd1 && rec_count == 7'd0 &&
      rec_beat == 6'(age) && rec_valid_p1 == (age == 9'd1)) :
      (age <= rec_slack && (rec_valid_p1 || rec_beat == REC_BEATS) && age >= 9'd2)));
  f_out_inv_pix_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mb_busy && fair) || dropped || pix_sent ||
      (pix_skid_count == 2'd0 ? (age == 9'd0 && pix_beat == 6'd0) : age <= pix_slack));
  f_out_inv_done_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mb_busy && fair && rec_sent && pix_sent) || dropped || age <= 9'd170);
  f_out_inv_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mb_busy && fair && age != 9'd0) || (rec_stall <= 2'd2 && pix_stall <= 2'd2));

endmodule

bind tq_out tq_out_formal_chk u_tq_out_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .instance_id      (instance_id),
    .cost_h_valid     (cost_h_valid),
    .out_h_ready      (out_h_ready),
    .cost_h_qid       (cost_h_qid),
    .cost_h_hdr       (cost_h_hdr),
    .cost_h_lbuf      (cost_h_lbuf),
    .cost_h_cbuf      (cost_h_cbuf),
    .out_lfree        (out_lfree),
    .out_cfree        (out_cfree),
    .out_dq_retire    (out_dq_retire),
    .out_dq_qid       (out_dq_qid),
    .regs_abort_valid (regs_abort_valid),
    .regs_abort_stream(regs_abort_stream),
    .regs_abort_tag   (regs_abort_tag),
    .regs_abort_gen   (regs_abort_gen),
    .m_rec_tvalid     (m_rec_tvalid),
    .m_rec_tready     (m_rec_tready),
    .m_rec_tdata      (m_rec_tdata),
    .m_rec_tlast      (m_rec_tlast),
    .m_pix_tvalid     (m_pix_tvalid),
    .m_pix_tready     (m_pix_tready),
    .m_pix_tdata      (m_pix_tdata),
    .m_pix_tlast      (m_pix_tlast),
    .busy             (busy),
    .mk_item          (mk_item),
    .mk_wr            (mk_wr),
    .mk_rd            (mk_rd),
    .mk_count         (mk_count),
    .mk_fifo          (mk_fifo),
    .hdr              (hdr),
    .qid              (qid),
    .lbuf             (lbuf),
    .cbuf             (cbuf),
    .rec_act          (rec_act),
    .rec_sent         (rec_sent),
    .rec_beat         (rec_beat),
    .rec_valid_p1     (rec_valid_p1),
    .rec_beat_p1      (rec_beat_p1),
    .rec_last_p1      (rec_last_p1),
    .rec_skid_count   (rec_skid_count),
    .rec_skid_order   (1'b1),
    .rec_second_last  (rec_spare_last),
    .pix_act          (pix_act),
    .pix_sent         (pix_sent),
    .pix_beat         (pix_beat),
    .pix_row          (pix_row),
    .pix_skid_count   (pix_skid_count),
    .pix_skid_order   (1'b1),
    .pix_second_last  (pix_spare_last)
);

// -----------------------------------------------------------------------------
// Commit, generation and bank ownership
// -----------------------------------------------------------------------------
module tq_regs_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] gen_q          [0:7],
    input logic [ 7:0] start_vec,
    input logic [ 7:0] pending_q,
    input logic [ 7:0] active_valid_q,
    input logic [ 7:0] active_bank_q,
    input logic [15:0] bank_ref,
    input logic        apb_table_write,
    input logic        write_done,
    input logic        hit_scalar,
    input logic [ 3:0] target_bank,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [16:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready
);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic       armed;
  logic [7:0] gen_before   [8];
  logic [7:0] took_commit;
  logic [7:0] start_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      took_commit <= '0;
      start_before <= '0;
      for (int s = 0; s < 8; s++) gen_before[s] <= '0;
    end else begin
      armed <= 1'b1;
      took_commit <= start_vec & pending_q;
      start_before <= start_vec;
      for (int s = 0; s < 8; s++) gen_before[s] <= gen_q[s];
    end
  end

  logic [7:0] gen_ok;
  logic [7:0] commit_ok;

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      gen_ok[s] = took_commit[s] ? gen_q[s] == gen_before[s] + 8'd1 : gen_q[s] == gen_before[s];
      commit_ok[s] = !took_commit[s] || (!pending_q[s] && active_valid_q[s]);
    end
  end

  logic       bank_write;
  logic [2:0] write_stream;
  logic       write_to_active;

  assign bank_write = apb_table_write || (write_done && hit_scalar);
  assign write_stream = target_bank[3:1];
  assign write_to_active = active_valid_q[write_stream] &&
      active_bank_q[write_stream] == target_bank[0];

  // generation increments only at a picture start that takes a pending commit
  f_regs_generation :
  assert property (@(posedge clk) disable iff (!rst_n) !armed || gen_ok == 8'hFF);
  f_regs_commit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !armed || commit_ok == 8'hFF);

  // no bank write reaches the active bank, a bank under commit or one in use
  f_regs_bank_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bank_write || !(write_to_active || pending_q[write_stream] || bank_ref[target_bank]));

  // ---------------------------------------------------------------------------
  // APB4 master contract
  // ---------------------------------------------------------------------------
  // The proof assumes this of the firmware port, so the simulator checks it
  logic        prev_psel;
  logic        prev_penable;
  logic        prev_pready;
  logic [53:0] prev_request;
  logic        in_transfer;
  logic        reset_access;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_psel    <= 1'b0;
      prev_penable <= 1'b0;
      prev_pready  <= 1'b0;
    end else begin
      prev_psel    <= psel;
      prev_penable <= penable;
      prev_pready  <= pready;
    end
  end

  always @(posedge clk) prev_request <= {pwrite, paddr, pwdata, pstrb};

  // An access phase that was already up when reset ended only has to complete
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_access <= 1'b1;
    else if (!(psel && penable && !pready)) reset_access <= 1'b0;
  end

  assign in_transfer = prev_psel && !(prev_penable && prev_pready);

  f_regs_env_apb_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !penable || psel);
  f_regs_env_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_transfer || (psel && penable && {pwrite, paddr, pwdata, pstrb} == prev_request));
  f_regs_env_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable) || in_transfer || reset_access);

endmodule

bind tq_regs tq_regs_formal_chk u_tq_regs_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gen_q          (gen_q),
    .start_vec      (start_vec),
    .pending_q      (pending_q),
    .active_valid_q (active_valid_q),
    .active_bank_q  (active_bank_q),
    .bank_ref       (bank_ref),
    .apb_table_write(apb_table_write),
    .write_done     (write_done),
    .hit_scalar     (hit_scalar),
    .target_bank    (target_bank),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready)
);
