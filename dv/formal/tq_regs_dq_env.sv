// =============================================================================
// tq_regs_dq_env.sv : formal environment of the descriptor queue
// =============================================================================

module tq_regs_dq_env (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_valid,
    input logic [2:0] alloc_stream,
    input logic [3:0] alloc_tag,
    input logic [7:0] alloc_mbx,
    input logic [7:0] alloc_mby,
    input logic       alloc_slice,
    input logic [3:0] alloc_bank,
    input logic [7:0] alloc_gen,
    input logic [5:0] alloc_qp,
    input logic       alloc_ptype,
    input logic [8:0] alloc_width,
    input logic [7:0] alloc_height,
    input logic       pre_dq_drop,
    input logic [1:0] pre_dq_qid,
    input logic       out_dq_retire,
    input logic [1:0] out_dq_qid,
    input logic [1:0] rd_qid
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  logic       dq_ready;
  logic [3:0] dq_valid;

  tq_regs_dq u_dq (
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
      .alloc_qid    (),
      .dq_ready     (dq_ready),
      .pre_dq_drop  (pre_dq_drop),
      .pre_dq_qid   (pre_dq_qid),
      .out_dq_retire(out_dq_retire),
      .out_dq_qid   (out_dq_qid),
      .entry_streams(),
      .entry_tags   (),
      .entry_lasts  (),
      .dq_valid     (dq_valid),
      .dq_bank_ref  (),
      .rd_qid       (rd_qid),
      .rd_stream    (),
      .rd_tag       (),
      .rd_mbx       (),
      .rd_mby       (),
      .rd_slice     (),
      .rd_bank      (),
      .rd_gen       (),
      .rd_qp        (),
      .rd_ptype     (),
      .rd_width     (),
      .rd_height    ()
  );

  // The register file allocates only while the queue is ready, and the slot ring and the
  // formatter release only valid entries, never one entry twice in a cycle. The register
  // file checker asserts the same in simulation.
  always @* begin
    if (rst_n) begin
      assume (!alloc_valid || dq_ready);
      assume (!pre_dq_drop || dq_valid[pre_dq_qid]);
      assume (!out_dq_retire || dq_valid[out_dq_qid]);
      assume (!(pre_dq_drop && out_dq_retire) || pre_dq_qid != out_dq_qid);
    end
  end

  // reachability
  logic was_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_full <= 1'b0;
    else was_full <= &dq_valid;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_full : cover (&dq_valid);
      c_alloc_and_two_releases : cover (alloc_valid && dq_ready && out_dq_retire && pre_dq_drop);
      c_alloc_after_full : cover (was_full && alloc_valid && dq_ready);
    end
  end

endmodule
