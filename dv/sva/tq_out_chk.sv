// =============================================================================
// tq_out_chk.sv : bound assertions for the output formatter
// =============================================================================

module tq_out_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cost_h_valid,
    input logic         out_h_ready,
    input logic [  1:0] cost_h_qid,
    input logic [  2:0] cost_h_lbuf,
    input logic [  2:0] cost_h_cbuf,
    input logic [  7:0] out_lfree,
    input logic [  7:0] out_cfree,
    input logic         out_dq_retire,
    input logic [  1:0] out_dq_qid,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tlast,
    input logic         m_pix_tvalid,
    input logic         m_pix_tready,
    input logic [127:0] m_pix_tdata,
    input logic         m_pix_tlast,
    input logic         regs_abort_valid,
    input logic         mk_item,
    input logic         mk_pop,
    input logic [  5:0] mk_count,
    input logic         s3_drop,
    input logic [  1:0] rec_skid_count,
    input logic [  1:0] pix_skid_count,
    input logic         rec_push,
    input logic         pix_push,
    input logic         rec_valid_p1
);

  localparam int REC_BEATS = 56;
  localparam int PIX_BEATS = 25;
  localparam int MK_DEPTH = 32;
  localparam logic [1:0] KIND_ABORT = 2'd1;

  // ---------------------------------------------------------------------------
  // AXI4-Stream master rules
  // ---------------------------------------------------------------------------
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid && $stable(
      m_rec_tdata
  ) && $stable(
      m_rec_tlast
  ))
  else $error("record beat changed or dropped while stalled");

  a_pix_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pix_tvalid && !m_pix_tready |=> m_pix_tvalid && $stable(
      m_pix_tdata
  ) && $stable(
      m_pix_tlast
  ))
  else $error("pixel beat changed or dropped while stalled");

  // A random power-up image is only cleared once the first edge sees the reset, so the check
  // starts on the second cycle of a reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !m_rec_tvalid && !m_pix_tvalid && !out_dq_retire)
  else $error("output active in reset");

  // ---------------------------------------------------------------------------
  // Packet lengths
  // ---------------------------------------------------------------------------
  int rec_count;
  int pix_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count <= 0;
      pix_count <= 0;
    end else begin
      if (m_rec_tvalid && m_rec_tready) rec_count <= m_rec_tlast ? 0 : rec_count + 1;
      if (m_pix_tvalid && m_pix_tready) pix_count <= m_pix_tlast ? 0 : pix_count + 1;
    end
  end

  // an abort marker is one beat
  wire rec_marker = (rec_count == 0) && (m_rec_tdata[1:0] == KIND_ABORT);
  wire pix_marker = (pix_count == 0) && (m_pix_tdata[1:0] == KIND_ABORT);

  a_rec_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid |-> (m_rec_tlast == (rec_marker || rec_count == REC_BEATS - 1)))
  else $error("record TLAST not on beat %0d (beat %0d)", REC_BEATS - 1, rec_count);

  a_pix_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pix_tvalid |-> (m_pix_tlast == (pix_marker || pix_count == PIX_BEATS - 1)))
  else $error("pixel TLAST not on beat %0d (beat %0d)", PIX_BEATS - 1, pix_count);

  a_marker_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rec_tvalid && rec_marker |-> m_rec_tdata[127:36] == '0) and
      (m_pix_tvalid && pix_marker |-> m_pix_tdata[127:36] == '0))
  else $error("abort marker with bits above 35 set");

  // ---------------------------------------------------------------------------
  // Handoff, release and retire
  // ---------------------------------------------------------------------------
  logic       held;
  logic       rec_done;
  logic       pix_done;
  logic [1:0] held_qid;
  logic [2:0] held_lbuf;
  logic [2:0] held_cbuf;

  wire        take = cost_h_valid && out_h_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      rec_done  <= 1'b0;
      pix_done  <= 1'b0;
      held_qid  <= '0;
      held_lbuf <= '0;
      held_cbuf <= '0;
    end else begin
      if (take) begin
        held      <= 1'b1;
        rec_done  <= 1'b0;
        pix_done  <= 1'b0;
        held_qid  <= cost_h_qid;
        held_lbuf <= cost_h_lbuf;
        held_cbuf <= cost_h_cbuf;
      end else begin
        if (m_rec_tvalid && m_rec_tready && m_rec_tlast) rec_done <= 1'b1;
        if (m_pix_tvalid && m_pix_tready && m_pix_tlast) pix_done <= 1'b1;
        if (s3_drop) begin
          rec_done <= 1'b1;
          pix_done <= 1'b1;
        end
        if (out_dq_retire) held <= 1'b0;
      end
    end
  end

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !held)
  else $error("handoff accepted while an MB is still being sent");

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_dq_retire |-> held && !take)
  else $error("retire without a handoff");

  a_retire_qid :
  assert property (@(posedge clk) disable iff (!rst_n) out_dq_retire |-> out_dq_qid == held_qid)
  else $error("retired queue entry %0d, handoff had %0d", out_dq_qid, held_qid);

  a_free_after_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_lfree != 8'h00 || out_cfree != 8'h00) |-> held && rec_done && pix_done)
  else $error("buffers freed before both packets were sent");

  a_free_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_lfree != 8'h00 || out_cfree != 8'h00 || out_dq_retire) |->
      out_dq_retire && out_lfree == (8'h01 << held_lbuf) && out_cfree == (8'h01 << held_cbuf))
  else $error("release does not name the handed-off buffers");

  // the MB's packets all end before it is retired
  a_retire_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) out_dq_retire |-> rec_done && pix_done)
  else $error("retire before both packets were sent");

  // no beat outside an MB or a marker
  a_beats_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rec_tvalid || m_pix_tvalid) |-> held || mk_item)
  else $error("output beat with no MB handed off");

  // ---------------------------------------------------------------------------
  // Abort markers and drops
  // ---------------------------------------------------------------------------
  a_marker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_abort_valid |-> mk_count < MK_DEPTH || mk_pop)
  else $error("abort marker queue overflow");

  a_marker_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) mk_count != 0 |-> !take)
  else $error("handoff taken ahead of a pending abort marker");

  a_abort_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) regs_abort_valid |-> !take)
  else $error("handoff taken in the cycle of an abort");

  // a dropped MB never raised TVALID on either output
  a_drop_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_drop |-> held && !rec_done && !pix_done && rec_count == 0 && pix_count == 0 &&
      !m_rec_tvalid && !m_pix_tvalid)
  else $error("stage-3 MB dropped after one of its packets started");

  // ---------------------------------------------------------------------------
  // Skid buffers
  // ---------------------------------------------------------------------------
  a_rec_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_skid_count <= 2 && !(rec_push && rec_skid_count == 2))
  else $error("record skid buffer overflow");

  a_pix_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_skid_count <= 2 && !(pix_push && pix_skid_count == 2))
  else $error("pixel skid buffer overflow");

  a_rec_stage_empty_at_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !rec_valid_p1 && rec_skid_count == 0 && pix_skid_count == 0)
  else $error("handoff taken while beats of the previous packet are queued");

  // one beat a cycle once the packet is under way and the sink is ready
  a_rec_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && m_rec_tready && !m_rec_tlast ##1 m_rec_tready |-> m_rec_tvalid)
  else $error("record bubble with the sink ready");

  a_pix_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pix_tvalid && m_pix_tready && !m_pix_tlast ##1 m_pix_tready |-> m_pix_tvalid)
  else $error("pixel bubble with the sink ready");

  c_rec_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) rec_skid_count == 2);
  c_pix_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) pix_skid_count == 2);

  c_s3_drop :
  cover property (@(posedge clk) disable iff (!rst_n) s3_drop);
  c_marker_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) mk_count != 0 && held);

  c_rec_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_rec_tvalid && !m_rec_tready);
  c_pix_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_pix_tvalid && !m_pix_tready);

endmodule

bind tq_out tq_out_chk u_tq_out_chk (.*);
