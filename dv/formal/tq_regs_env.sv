// =============================================================================
// tq_regs_env.sv : formal environment of the register file
// =============================================================================

module tq_regs_env (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [16:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pre_desc_valid,
    input logic [ 2:0] src_desc_stream,
    input logic [ 3:0] src_desc_tag,
    input logic [ 7:0] src_desc_mbx,
    input logic [ 7:0] src_desc_mby,
    input logic        pre_desc_slice,
    input logic [ 6:0] src_desc_qpd,
    input logic        pre_dq_drop,
    input logic [ 1:0] pre_dq_qid,
    input logic        out_dq_retire,
    input logic [ 1:0] out_dq_qid,
    input logic        pre_s1_start,
    input logic        pre_s1_slot,
    input logic [ 1:0] pre_s1_qid,
    input logic        pre_s2_slot,
    input logic        pre_ev_cand_ignored,
    input logic        pre_ev_cand_missing,
    input logic        pre_ev_cand_framing,
    input logic        pre_ev_src_malformed,
    input logic [ 2:0] pre_ev_stream,
    input logic        cost_perf_done,
    input logic [15:0] cost_perf_cycles,
    input logic        pre_abort_valid,
    input logic [ 2:0] pre_abort_stream,
    input logic [ 3:0] pre_abort_tag
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  logic       pready;
  logic       regs_dq_ready;
  logic       rsp_valid;
  logic       rsp_drop;
  logic [1:0] rsp_qid;

  tq_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .irq                 (),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (3'd0),
      .prdata              (),
      .pready              (pready),
      .pslverr             (),
      .regs_dq_ready       (regs_dq_ready),
      .pre_desc_valid      (pre_desc_valid),
      .src_desc_stream     (src_desc_stream),
      .src_desc_tag        (src_desc_tag),
      .src_desc_mbx        (src_desc_mbx),
      .src_desc_mby        (src_desc_mby),
      .pre_desc_slice      (pre_desc_slice),
      .src_desc_qpd        (src_desc_qpd),
      .regs_rsp_valid      (rsp_valid),
      .regs_rsp_drop       (rsp_drop),
      .regs_rsp_qid        (rsp_qid),
      .regs_rsp_width      (),
      .regs_rsp_height     (),
      .regs_rsp_ptype      (),
      .pre_dq_drop         (pre_dq_drop),
      .pre_dq_qid          (pre_dq_qid),
      .out_dq_retire       (out_dq_retire),
      .out_dq_qid          (out_dq_qid),
      .regs_last_tag       (),
      .regs_tag_valid      (),
      .pre_s1_start        (pre_s1_start),
      .pre_s1_slot         (pre_s1_slot),
      .pre_s1_qid          (pre_s1_qid),
      .pre_s2_slot         (pre_s2_slot),
      .regs_ws_done        (),
      .ws_qp_y             (),
      .ws_qp_cb            (),
      .ws_qp_cr            (),
      .ws_mf               (),
      .ws_ls               (),
      .ws_lambda           (),
      .ws_token            (),
      .ws_level            (),
      .ws_last             (),
      .ws_round_intra      (),
      .ws_round_inter      (),
      .ws_modebits0        (),
      .ws_modebits1        (),
      .ws_modebits2        (),
      .ws_thr0             (),
      .ws_thr1             (),
      .ws_thr2             (),
      .ws_policy           (),
      .ws_ptype            (),
      .ws_width            (),
      .ws_height           (),
      .ws_stream           (),
      .ws_tag              (),
      .ws_mbx              (),
      .ws_mby              (),
      .ws_slice            (),
      .ws_gen              (),
      .ws_qid              (),
      .pre_ev_cand_ignored (pre_ev_cand_ignored),
      .pre_ev_cand_missing (pre_ev_cand_missing),
      .pre_ev_cand_framing (pre_ev_cand_framing),
      .pre_ev_src_malformed(pre_ev_src_malformed),
      .pre_ev_stream       (pre_ev_stream),
      .cost_perf_done      (cost_perf_done),
      .cost_perf_cycles    (cost_perf_cycles),
      .pre_abort_valid     (pre_abort_valid),
      .pre_abort_stream    (pre_abort_stream),
      .pre_abort_tag       (pre_abort_tag),
      .regs_abort_ack      (),
      .regs_abort_valid    (),
      .regs_abort_stream   (),
      .regs_abort_tag      (),
      .regs_abort_gen      ()
  );

  // ---------------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------------
  logic        prev_psel;
  logic        prev_penable;
  logic        prev_pready;
  logic        prev_pwrite;
  logic [16:0] prev_paddr;
  logic [31:0] prev_pwdata;
  logic [ 3:0] prev_pstrb;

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

  always @(posedge clk) begin
    prev_pwrite <= pwrite;
    prev_paddr  <= paddr;
    prev_pwdata <= pwdata;
    prev_pstrb  <= pstrb;
  end

  // ---------------------------------------------------------------------------
  // Queue entries known to the requesters
  // ---------------------------------------------------------------------------
  // An entry is known from the answer that carries its index until it is
  // dropped or retired.
  logic [3:0] known_q;
  logic [3:0] dq_valid;

  assign dq_valid = known_q | (rsp_valid && !rsp_drop ? 4'd1 << rsp_qid : 4'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 4'd0;
    end else begin
      known_q <= dq_valid & ~(pre_dq_drop ? 4'd1 << pre_dq_qid : 4'd0) &
          ~(out_dq_retire ? 4'd1 << out_dq_qid : 4'd0);
    end
  end

  // An access phase that was already up when reset ended only has to complete
  logic reset_access;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_access <= 1'b1;
    else if (!(psel && penable && !pready)) reset_access <= 1'b0;
  end

  logic in_transfer;
  logic same_request;

  assign in_transfer = prev_psel && !(prev_penable && prev_pready);
  assign same_request = pwrite == prev_pwrite && paddr == prev_paddr && pwdata == prev_pwdata &&
      pstrb == prev_pstrb;

  // The stage-1 and stage-3 requesters keep the queue contract that the register file checker
  // asserts in simulation
  always @* begin
    if (rst_n) begin
      assume (!penable || psel);
      assume (!in_transfer || (psel && penable && same_request));
      assume (!(psel && penable) || in_transfer || reset_access);
      assume (!pre_desc_valid || regs_dq_ready);
      assume (!pre_dq_drop || dq_valid[pre_dq_qid]);
      assume (!out_dq_retire || dq_valid[out_dq_qid]);
      assume (!(pre_dq_drop && out_dq_retire) || pre_dq_qid != out_dq_qid);
    end
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) begin
      c_commit_taken : cover (|(u_regs.start_vec & u_regs.pending_q));
      c_bank_write : cover (u_regs.write_done && u_regs.hit_scalar);
      c_second_commit : cover (|(u_regs.start_vec & u_regs.pending_q & u_regs.active_valid_q));
    end
  end

endmodule
