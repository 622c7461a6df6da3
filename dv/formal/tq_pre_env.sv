// =============================================================================
// tq_pre_env.sv : formal environment of the stage-1 slot ring
// =============================================================================

module tq_pre_env (
    input logic         clk,
    input logic         rst_n,
    input logic         s_src_tvalid,
    input logic [ 63:0] s_src_tdata,
    input logic         s_src_tlast,
    input logic         s_cand_tvalid,
    input logic [127:0] s_cand_tdata,
    input logic         s_cand_tlast,
    input logic         regs_dq_ready,
    input logic         regs_rsp_drop,
    input logic [  1:0] regs_rsp_qid,
    input logic [  8:0] regs_rsp_width,
    input logic [  7:0] regs_rsp_height,
    input logic         regs_rsp_ptype,
    input logic [ 31:0] regs_last_tag,
    input logic [  7:0] regs_tag_valid,
    input logic         regs_abort_valid,
    input logic [  2:0] regs_abort_stream,
    input logic [  3:0] regs_abort_tag,
    input logic         regs_abort_ack,
    input logic         out_mk_hold,
    input logic [  1:0] ws_finish,
    input logic [  1:0] nbr_finish,
    input logic         cost_s2_release,
    input logic         cost_s2_drop
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  logic       pre_desc_valid;
  logic       pre_abort_valid;
  logic       pre_s1_start;
  logic       pre_s1_slot;
  logic       pre_s2_valid;
  logic [1:0] pre_s2_qid;
  logic       pre_dq_drop;

  // ---------------------------------------------------------------------------
  // Register file and fetch models
  // ---------------------------------------------------------------------------
  // The answer follows the descriptor by one cycle, and each slot's fetches
  // clear at its start and finish at a free time afterwards.
  logic       rsp_valid;
  logic [1:0] ws_done;
  logic [1:0] nbr_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      ws_done   <= 2'b00;
      nbr_done  <= 2'b00;
    end else begin
      rsp_valid <= pre_desc_valid;
      for (int s = 0; s < 2; s++) begin
        if (pre_s1_start && pre_s1_slot == s) begin
          ws_done[s]  <= 1'b0;
          nbr_done[s] <= 1'b0;
        end else begin
          if (ws_finish[s]) ws_done[s] <= 1'b1;
          if (nbr_finish[s]) nbr_done[s] <= 1'b1;
        end
      end
    end
  end

  tq_pre u_pre (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_src_tvalid        (s_src_tvalid),
      .s_src_tready        (),
      .s_src_tdata         (s_src_tdata),
      .s_src_tlast         (s_src_tlast),
      .s_cand_tvalid       (s_cand_tvalid),
      .s_cand_tready       (),
      .s_cand_tdata        (s_cand_tdata),
      .s_cand_tlast        (s_cand_tlast),
      .regs_dq_ready       (regs_dq_ready),
      .pre_desc_valid      (pre_desc_valid),
      .pre_desc_slice      (),
      .regs_rsp_valid      (rsp_valid),
      .regs_rsp_drop       (regs_rsp_drop),
      .regs_rsp_qid        (regs_rsp_qid),
      .regs_rsp_width      (regs_rsp_width),
      .regs_rsp_height     (regs_rsp_height),
      .regs_rsp_ptype      (regs_rsp_ptype),
      .pre_dq_drop         (pre_dq_drop),
      .pre_dq_qid          (),
      .regs_last_tag       (regs_last_tag),
      .regs_tag_valid      (regs_tag_valid),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .pre_abort_valid     (pre_abort_valid),
      .pre_abort_stream    (),
      .pre_abort_tag       (),
      .regs_abort_ack      (regs_abort_ack),
      .out_mk_hold         (out_mk_hold),
      .pre_s1_start        (pre_s1_start),
      .pre_s1_slot         (pre_s1_slot),
      .pre_s1_qid          (),
      .pre_s1_mbx          (),
      .pre_s1_mby          (),
      .pre_s1_slice        (),
      .pre_s1_width        (),
      .pre_s1_height       (),
      .regs_ws_done        (ws_done),
      .nbr_fetch_done      (nbr_done),
      .nbr_s1_avail        (3'd0),
      .pre_s2_valid        (pre_s2_valid),
      .pre_s2_slot         (),
      .pre_s2_qid          (pre_s2_qid),
      .pre_s2_ncand        (),
      .pre_s2_flags        (),
      .pre_s2_cand_hdr     (),
      .pre_s2_abort        (),
      .cost_s2_release     (cost_s2_release),
      .cost_s2_drop        (cost_s2_drop),
      .cost_src_blk        (4'd0),
      .pre_src_l           (),
      .inter_src_blk       (5'd0),
      .pre_src_x           (),
      .inter_cand_rd       (1'b0),
      .inter_cand_idx      (2'd0),
      .inter_cand_beat     (5'd0),
      .pre_cand_data       (),
      .cost_spp_blk        (4'd0),
      .pre_spp_m1          (),
      .pre_spp_m2          (),
      .pre_spp_has2        (),
      .pre_spp_c1          (),
      .pre_spp_c2          (),
      .pre_ev_cand_ignored (),
      .pre_ev_cand_missing (),
      .pre_ev_cand_framing (),
      .pre_ev_src_malformed(),
      .pre_ev_stream       ()
  );

  // Stage 2 releases only the MB it holds, and the register file acknowledges only a
  // pending abort request
  always @* begin
    if (rst_n) begin
      assume (!cost_s2_release || pre_s2_valid);
      assume (!cost_s2_drop || cost_s2_release);
      assume (!regs_abort_ack || pre_abort_valid);
    end
  end

  // reachability
  logic [1:0] released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 2'd0;
    else if (cost_s2_release && released != 2'd3) released <= released + 2'd1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_first_release : cover (cost_s2_release && released == 2'd0);
      c_drain : cover (|u_pre.drain_done);
    end
  end

endmodule
