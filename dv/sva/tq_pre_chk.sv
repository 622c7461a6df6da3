// =============================================================================
// tq_pre_chk.sv : bound assertions for stage-1 ingest and the ring
// =============================================================================

module tq_pre_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_src_tvalid,
    input logic         s_src_tready,
    input logic [ 63:0] s_src_tdata,
    input logic         s_src_tlast,
    input logic         s_cand_tvalid,
    input logic         s_cand_tready,
    input logic [127:0] s_cand_tdata,
    input logic         s_cand_tlast,
    input logic         regs_dq_ready,
    input logic         pre_desc_valid,
    input logic         regs_rsp_valid,
    input logic         regs_rsp_drop,
    input logic         pre_dq_drop,
    input logic         pre_s1_start,
    input logic         pre_s1_slot,
    input logic [  1:0] regs_ws_done,
    input logic [  1:0] nbr_fetch_done,
    input logic         pre_s2_valid,
    input logic         pre_s2_slot,
    input logic [  1:0] pre_s2_qid,
    input logic [  2:0] pre_s2_ncand,
    input logic [  6:0] pre_s2_flags,
    input logic         cost_s2_release,
    input logic         cost_s2_drop,
    input logic         pre_abort_valid,
    input logic [  2:0] pre_abort_stream,
    input logic [  3:0] pre_abort_tag,
    input logic         regs_abort_ack,
    input logic         regs_abort_valid,
    input logic         desc_aborted,
    input logic         desc_drop,
    input logic         desc_origin,
    input logic         desc_bad,
    input logic         cur_open,
    input logic [  2:0] cur_stream_q,
    input logic [  3:0] cur_tag_q,
    input logic         pre_s2_abort,
    input logic         inter_cand_rd,
    input logic         pre_ev_cand_ignored,
    input logic         pre_ev_cand_missing,
    input logic         pre_ev_cand_framing,
    input logic         pre_ev_src_malformed,
    input logic [  1:0] slot_used_q,
    input logic [  1:0] slot_filled_q,
    input logic [  1:0] slot_drain_q,
    input logic         fill_ptr_q,
    input logic         mb_resp_q,
    input logic         mb_drop_q,
    input logic         mb_finish,
    input logic [  1:0] drain_done,
    input logic         s2_ptr_q,
    input logic         pre_s2_slot_ws,
    input logic [  1:0] spp_done,
    input logic         cur_resp,
    input logic         cur_abort,
    input logic [  7:0] mb_x_q,
    input logic [  7:0] mb_y_q,
    input logic [  8:0] regs_rsp_width,
    input logic [  7:0] regs_rsp_height,
    input logic [  7:0] cur_next_x_q,
    input logic [  7:0] cur_next_y_q,
    input logic         cur_done_q
);

  // ---------------------------------------------------------------------------
  // Stream inputs
  // ---------------------------------------------------------------------------
  a_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_src_tvalid && !s_src_tready |=> s_src_tvalid && $stable(
      s_src_tdata
  ) && $stable(
      s_src_tlast
  ))
  else $error("source stream dropped or changed a beat before it was taken");

  a_cand_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cand_tvalid && !s_cand_tready
      |=> s_cand_tvalid && $stable(
      s_cand_tdata
  ) && $stable(
      s_cand_tlast
  ))
  else $error("candidate stream dropped or changed a beat before it was taken");

  // ---------------------------------------------------------------------------
  // Descriptor resolution
  // ---------------------------------------------------------------------------
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_desc_valid |-> regs_dq_ready && !slot_used_q[fill_ptr_q])
  else $error("descriptor accepted without a free slot and queue entry");

  a_desc_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_desc_valid |-> s_src_tvalid && s_src_tready)
  else $error("pre_desc_valid without a transfer");

  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_rsp_valid == ($past(pre_desc_valid) && $past(rst_n)))
  else $error("response not one cycle after the descriptor");

  a_start_after_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) pre_s1_start |-> $past(
      regs_rsp_valid && !regs_rsp_drop
  ))
  else $error("pre_s1_start without a kept response");

  a_drop_has_qid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_dq_drop |-> (drain_done != 2'b00) || (mb_resp_q && !mb_drop_q) ||
      (cost_s2_release && cost_s2_drop))
  else $error("pre_dq_drop for an MB without a queue entry");

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_abort_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_abort_valid && !regs_abort_ack |=> pre_abort_valid && $stable(
      {pre_abort_stream, pre_abort_tag}
  ))
  else $error("abort request changed before regs took it");

  a_abort_req_stops_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_abort_valid && !regs_abort_ack |=> !s_src_tready)
  else $error("source beat taken while an abort request waits");

  a_abort_req_with_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_abort_valid && s_src_tready |-> pre_desc_valid && desc_origin && cur_open)
  else $error("abort request raised with a source beat that is no restart");

  // A restart aborts in the cycle it is taken, a misplaced descriptor in the next cycle
  a_misplaced_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_desc_valid && desc_bad |-> !pre_abort_valid ##1 pre_abort_valid)
  else $error("misplaced descriptor taken without its abort request in the next cycle");

  a_restart_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_desc_valid && desc_origin && cur_open
      |-> pre_abort_valid && pre_abort_stream == cur_stream_q && pre_abort_tag == cur_tag_q)
  else $error("picture start inside a picture without the abort of that picture");

  a_aborted_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) desc_aborted |-> !pre_desc_valid)
  else $error("descriptor of an aborted picture passed to the queue");

  a_discard_not_origin :
  assert property (@(posedge clk) disable iff (!rst_n) desc_drop && desc_aborted |-> !desc_origin)
  else $error("picture start discarded as aborted");

  a_s2_abort_full :
  assert property (@(posedge clk) disable iff (!rst_n) pre_s2_abort |-> slot_filled_q[pre_s2_slot])
  else $error("abort mark on a stage-2 slot that is not full");

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) desc_drop && desc_aborted);
  c_discard_bad :
  cover property (@(posedge clk) disable iff (!rst_n) desc_drop && !desc_aborted);
  c_s2_drop :
  cover property (@(posedge clk) disable iff (!rst_n) cost_s2_release && cost_s2_drop);
  c_req_waits :
  cover property (@(posedge clk) disable iff (!rst_n) pre_abort_valid && !regs_abort_ack);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) pre_desc_valid && desc_origin && cur_open);
  c_misplaced_open :
  cover property (@(posedge clk) disable iff (!rst_n) pre_desc_valid && desc_bad && !cur_open);

  // ---------------------------------------------------------------------------
  // Expected position
  // ---------------------------------------------------------------------------
  wire row_last = (int'(mb_x_q) + 1 == int'(regs_rsp_width));
  wire pic_last = row_last && (int'(mb_y_q) + 1 == int'(regs_rsp_height));

  // The MB after the last column is column 0 of the next row, at every width up to 256
  a_next_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_resp && !cur_abort |=> cur_next_x_q == $past(
      row_last ? 8'd0 : mb_x_q + 8'd1
  ) && cur_next_y_q == $past(
      row_last ? mb_y_q + 8'd1 : mb_y_q
  ) && cur_done_q == $past(
      pic_last
  ))
  else $error("next expected position is not the raster successor of the MB");

  c_row_end_widest :
  cover property (@(posedge clk) disable iff (!rst_n)
      cur_resp && !cur_abort && row_last && regs_rsp_width == 9'd256 && !pic_last);

  // ---------------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------------
  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start |-> !slot_used_q[pre_s1_slot] && !slot_filled_q[pre_s1_slot])
  else $error("slot filled twice");

  a_s2_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s2_valid |-> slot_filled_q[pre_s2_slot] && slot_used_q[pre_s2_slot]
      && regs_ws_done[pre_s2_slot] && nbr_fetch_done[pre_s2_slot] && !slot_drain_q[pre_s2_slot])
  else $error("stage 2 offered a slot that is not full");

  a_s2_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s2_valid && !cost_s2_release |=> pre_s2_valid && $stable(
      pre_s2_slot
  ) && $stable(
      pre_s2_qid
  ) && $stable(
      pre_s2_ncand
  ) && $stable(
      pre_s2_flags
  ))
  else $error("stage-2 slot changed before its release");

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) cost_s2_release |-> pre_s2_valid)
  else $error("cost_s2_release without a stage-2 slot");

  a_cand_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) inter_cand_rd |-> pre_s2_valid)
  else $error("candidate read outside a stage-2 MB");

  a_drain_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done != 2'b00
      |-> pre_dq_drop && (regs_ws_done & nbr_fetch_done & drain_done) == drain_done)
  else $error("abandoned slot freed before its fetches ended");

  a_slot_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) pre_s2_slot == s2_ptr_q)
  else $error("stage-2 slot select differs from the slot pointer");

  a_slot_ws_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pre_s2_slot == $past(
      pre_s2_slot_ws
  ))
  else $error("working-set slot select is not the stage-2 slot of the next cycle");

  a_s2_ranked :
  assert property (@(posedge clk) disable iff (!rst_n) pre_s2_valid |-> spp_done[pre_s2_slot])
  else $error("stage 2 offered a slot before its SPP ranking was stored");

  a_ranked_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start |=> !spp_done[$past(pre_s1_slot)])
  else $error("SPP ranking of an earlier MB left in a restarted slot");

  a_drain_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_drain_q & slot_filled_q) == 2'b00)
  else $error("abandoned slot marked full");

  // ---------------------------------------------------------------------------
  // Record fields and buffers
  // ---------------------------------------------------------------------------
  a_ncand :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s2_valid |-> pre_s2_ncand <= 3'd4 && (pre_s2_ncand == 3'd0 || pre_s2_flags[1:0] == 2'b00))
  else $error("candidate count and flags disagree");

  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) mb_finish |=> !mb_finish)
  else $error("MB finished twice");

  a_event_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pre_ev_cand_ignored, pre_ev_cand_missing, pre_ev_cand_framing}
  ))
  else $error("two candidate events at once");

  // ---------------------------------------------------------------------------
  // Coverage of the outcomes
  // ---------------------------------------------------------------------------
  c_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) pre_ev_src_malformed);
  c_missing :
  cover property (@(posedge clk) disable iff (!rst_n) pre_ev_cand_missing);
  c_framing :
  cover property (@(posedge clk) disable iff (!rst_n) pre_ev_cand_framing);
  c_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) pre_ev_cand_ignored);
  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) slot_drain_q != 2'b00);

endmodule

bind tq_pre tq_pre_chk u_tq_pre_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_src_tvalid        (s_src_tvalid),
    .s_src_tready        (s_src_tready),
    .s_src_tdata         (s_src_tdata),
    .s_src_tlast         (s_src_tlast),
    .s_cand_tvalid       (s_cand_tvalid),
    .s_cand_tready       (s_cand_tready),
    .s_cand_tdata        (s_cand_tdata),
    .s_cand_tlast        (s_cand_tlast),
    .regs_dq_ready       (regs_dq_ready),
    .pre_desc_valid      (pre_desc_valid),
    .regs_rsp_valid      (regs_rsp_valid),
    .regs_rsp_drop       (regs_rsp_drop),
    .pre_dq_drop         (pre_dq_drop),
    .pre_s1_start        (pre_s1_start),
    .pre_s1_slot         (pre_s1_slot),
    .regs_ws_done        (regs_ws_done),
    .nbr_fetch_done      (nbr_fetch_done),
    .pre_s2_valid        (pre_s2_valid),
    .pre_s2_slot         (pre_s2_slot),
    .pre_s2_qid          (pre_s2_qid),
    .pre_s2_ncand        (pre_s2_ncand),
    .pre_s2_flags        (pre_s2_flags),
    .cost_s2_release     (cost_s2_release),
    .cost_s2_drop        (cost_s2_drop),
    .pre_abort_valid     (pre_abort_valid),
    .pre_abort_stream    (pre_abort_stream),
    .pre_abort_tag       (pre_abort_tag),
    .regs_abort_ack      (regs_abort_ack),
    .regs_abort_valid    (regs_abort_valid),
    .desc_aborted        (desc_aborted),
    .desc_drop           (desc_drop),
    .desc_origin         (desc_origin),
    .desc_bad            (desc_bad),
    .cur_open            (cur_open),
    .cur_stream_q        (cur_stream_q),
    .cur_tag_q           (cur_tag_q),
    .pre_s2_abort        (pre_s2_abort),
    .inter_cand_rd       (inter_cand_rd),
    .pre_ev_cand_ignored (pre_ev_cand_ignored),
    .pre_ev_cand_missing (pre_ev_cand_missing),
    .pre_ev_cand_framing (pre_ev_cand_framing),
    .pre_ev_src_malformed(pre_ev_src_malformed),
    .slot_used_q         (slot_used_q),
    .slot_filled_q       (slot_filled_q),
    .slot_drain_q        (slot_drain_q),
    .fill_ptr_q          (fill_ptr_q),
    .mb_resp_q           (mb_resp_q),
    .mb_drop_q           (mb_drop_q),
    .mb_finish           (mb_finish),
    .drain_done          (drain_done),
    .s2_ptr_q            (s2_ptr_q),
    .pre_s2_slot_ws      (pre_s2_slot_ws),
    .spp_done            (spp_done),
    .cur_resp            (cur_resp),
    .cur_abort           (cur_abort),
    .mb_x_q              (mb_x_q),
    .mb_y_q              (mb_y_q),
    .regs_rsp_width      (regs_rsp_width),
    .regs_rsp_height     (regs_rsp_height),
    .cur_next_x_q        (cur_next_x_q),
    .cur_next_y_q        (cur_next_y_q),
    .cur_done_q          (cur_done_q)
);

// -----------------------------------------------------------------------------
// Candidate input register and buffers
// -----------------------------------------------------------------------------
module tq_pre_cand_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_cand_tvalid,
    input logic         s_cand_tready,
    input logic         cand_head_valid,
    input logic         cand_head_take,
    input logic [127:0] cand_head_data,
    input logic         cand_head_last,
    input logic         cand_skid_valid,
    input logic         body_pred,
    input logic [  2:0] cand_state_q,
    input logic         cand_body_q,
    input logic         cand_beat_nz_q,
    input logic [  4:0] cand_beat_q,
    input logic         cand_need_q,
    input logic         resp_take,
    input logic [ 31:0] regs_last_tag,
    input logic [  7:0] regs_tag_valid,
    input logic         mb_ptype,
    input logic         ev_ignored,
    input logic         ev_framing,
    input logic [  6:0] cand_addr_q,
    input logic         fill_slot,
    input logic         s2_slot,
    input logic         inter_cand_rd
);

  a_cand_ready_flop :
  assert property (@(posedge clk) disable iff (!rst_n) s_cand_tready == !cand_skid_valid)
  else $error("candidate TREADY not taken from the skid flop");

  a_cand_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) cand_skid_valid |-> cand_head_valid)
  else $error("skid entry filled with the head empty");

  a_cand_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_head_valid && !cand_head_take |=> cand_head_valid && $stable(
      cand_head_data
  ) && $stable(
      cand_head_last
  ))
  else $error("candidate head changed before it was taken");

  // The write enable is formed from these copies
  a_cand_body_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cand_body_q == (cand_state_q == 3'd2))
  else $error("body flag differs from the pairing state");

  a_cand_beat_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cand_beat_nz_q == (cand_beat_q != 5'd0))
  else $error("beat flag differs from the beat count");

  a_cand_addr :
  assert property (@(posedge clk) disable iff (!rst_n) body_pred |-> cand_addr_q < 7'd96)
  else $error("candidate beat past the buffer");

  // I-picture groups are checked for framing but never stored
  a_cand_i_not_stored :
  assert property (@(posedge clk) disable iff (!rst_n) body_pred |-> mb_ptype)
  else $error("candidate beat of an I-picture MB written to the buffer");

  a_cand_ignored_i_only :
  assert property (@(posedge clk) disable iff (!rst_n) ev_ignored |-> !mb_ptype)
  else $error("CAND_IGNORED for an MB of a P picture");

  c_cand_framing_i :
  cover property (@(posedge clk) disable iff (!rst_n) ev_framing && !mb_ptype);

  // A group one to six pictures behind its stream leaves without waiting for an MB
  logic [2:0] head_stream;
  logic [3:0] head_behind;

  assign head_stream = cand_head_data[2:0];
  assign head_behind = regs_last_tag[4*head_stream+:4] - cand_head_data[7:4];

  a_cand_older_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_state_q == 3'd0 && !cand_need_q && !resp_take && cand_head_valid &&
      regs_tag_valid[head_stream] && head_behind >= 4'd1 && head_behind <= 4'd6 |-> cand_head_take)
  else $error("group %0d pictures behind its stream held with no MB waiting", head_behind);

  c_cand_older_leaves :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_state_q == 3'd0 && !cand_need_q && !resp_take && cand_head_take &&
      regs_tag_valid[head_stream] && head_behind >= 4'd1 && head_behind <= 4'd6);

  // A write to the RAM of the stage-2 slot would silently drop the read that meets it
  a_cand_read_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_cand_rd |-> !(body_pred && fill_slot == s2_slot))
  else $error("candidate read met a write to the same slot");

  c_cand_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) cand_skid_valid && s_cand_tvalid);
  c_cand_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_head_take && s_cand_tvalid && s_cand_tready ##1 cand_head_take && s_cand_tvalid &&
      s_cand_tready);

endmodule

bind tq_pre_cand tq_pre_cand_chk u_tq_pre_cand_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_cand_tvalid  (s_cand_tvalid),
    .s_cand_tready  (s_cand_tready),
    .cand_head_valid(cand_head_valid),
    .cand_head_take (cand_head_take),
    .cand_head_data (cand_head_data),
    .cand_head_last (cand_head_last),
    .cand_skid_valid(cand_skid_valid),
    .body_pred      (body_pred),
    .cand_state_q   (cand_state_q),
    .cand_body_q    (cand_body_q),
    .cand_beat_nz_q (cand_beat_nz_q),
    .cand_beat_q    (cand_beat_q),
    .cand_need_q    (cand_need_q),
    .resp_take      (resp_take),
    .regs_last_tag  (regs_last_tag),
    .regs_tag_valid (regs_tag_valid),
    .mb_ptype       (mb_ptype),
    .ev_ignored     (ev_ignored),
    .ev_framing     (ev_framing),
    .cand_addr_q    (cand_addr_q),
    .fill_slot      (fill_slot),
    .s2_slot        (s2_slot),
    .inter_cand_rd  (inter_cand_rd)
);

// -----------------------------------------------------------------------------
// SPP ranking
// -----------------------------------------------------------------------------
module tq_pre_spp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] slot_clear,
    input logic        row_done,
    input logic [ 1:0] row_index,
    input logic        row_slot,
    input logic [ 1:0] spp_done,
    input logic        issue_active_q,
    input logic        issue_valid,
    input logic [ 3:0] issue_blk_q,
    input logic        store,
    input logic        slot_p5,
    input logic        second_ok_p5,
    input logic [ 8:0] first_p5,
    input logic [ 8:0] second_p5,
    input logic [ 3:0] first_mode,
    input logic [ 3:0] second_mode,
    input logic [10:0] first_cost,
    input logic [10:0] second_cost,
    input logic        rd_slot,
    input logic [ 3:0] pre_spp_m1,
    input logic [ 3:0] pre_spp_m2,
    input logic        pre_spp_has2,
    input logic [10:0] pre_spp_c1,
    input logic [10:0] pre_spp_c2
);

  localparam int DONE_LIMIT = 24;

  a_row_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done |-> !issue_active_q || issue_blk_q[1:0] == 2'd3)
  else $error("luma row complete while the previous row is still being issued");

  a_issue_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_blk_q[1:0] != 2'd3 |=> issue_active_q)
  else $error("row issue stopped before its fourth block");

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      a_done_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          row_done && row_index == 2'd3 && row_slot == s
          |-> ##[1:DONE_LIMIT] (spp_done[s] || slot_clear[s]))
      else $error("slot %0d ranking later than %0d cycles after its last luma row", s, DONE_LIMIT);

      a_done_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          spp_done[s] && !slot_clear[s] |=> spp_done[s])
      else $error("slot %0d lost its ranking without a clear", s);

      a_clear_drops :
      assert property (@(posedge clk) disable iff (!rst_n) slot_clear[s] |=> !spp_done[s])
      else $error("slot %0d kept its ranking through a clear", s);

      c_done :
      cover property (@(posedge clk) disable iff (!rst_n) $rose(spp_done[s]));
      c_clear_in_flight :
      cover property (@(posedge clk) disable iff (!rst_n) slot_clear[s] && store && slot_p5 == s);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Ranking
  // ---------------------------------------------------------------------------
  a_one_first :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> $onehot(
      first_p5
  ) && $onehot(
      second_p5
  ) && (first_p5 & second_p5) == '0)
  else $error("ranking without exactly one first and one second mode");

  a_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && second_ok_p5 |-> first_cost < second_cost ||
      (first_cost == second_cost && first_mode < second_mode))
  else $error("second mode ranked ahead of the first");

  a_dc_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && !second_ok_p5 |-> first_mode == 4'd2 && second_mode == 4'd0 && second_cost == '0)
  else $error("block without a second mode whose first mode is not DC");

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) spp_done[rd_slot] |-> !$isunknown(
      {pre_spp_m1, pre_spp_m2, pre_spp_has2, pre_spp_c1, pre_spp_c2}
  ) && pre_spp_m1 <= 4'd8 && pre_spp_m2 <= 4'd8)
  else $error("ranking read of a done slot unknown or out of range");

  c_only_dc :
  cover property (@(posedge clk) disable iff (!rst_n) store && !second_ok_p5);
  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      store && second_ok_p5 && first_cost == second_cost);

endmodule

bind tq_pre_spp tq_pre_spp_chk u_tq_pre_spp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_clear    (slot_clear),
    .row_done      (row_done),
    .row_index     (row_index),
    .row_slot      (row_slot),
    .spp_done      (spp_done),
    .issue_active_q(issue_active_q),
    .issue_valid   (issue_valid),
    .issue_blk_q   (issue_blk_q),
    .store         (store),
    .slot_p5       (slot_p5),
    .second_ok_p5  (second_ok_p5),
    .first_p5      (first_p5),
    .second_p5     (second_p5),
    .first_mode    (first_mode),
    .second_mode   (second_mode),
    .first_cost    (first_cost),
    .second_cost   (second_cost),
    .rd_slot       (rd_slot),
    .pre_spp_m1    (pre_spp_m1),
    .pre_spp_m2    (pre_spp_m2),
    .pre_spp_has2  (pre_spp_has2),
    .pre_spp_c1    (pre_spp_c1),
    .pre_spp_c2    (pre_spp_c2)
);
