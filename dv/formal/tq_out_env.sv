// =============================================================================
// tq_out_env.sv : formal environment of the output formatter
// =============================================================================

module tq_out_env (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] instance_id,
    input logic         cost_h_valid,
    input logic [  1:0] cost_h_qid,
    input logic [127:0] cost_h_hdr,
    input logic         cost_h_i16,
    input logic [  2:0] cost_h_lbuf,
    input logic [  2:0] cost_h_cbuf,
    input logic [255:0] pool_rd_llev,
    input logic [255:0] pool_rd_clev,
    input logic [255:0] pool_rd_ldc,
    input logic [127:0] pool_rd_cdc,
    input logic [127:0] pool_px_lrow,
    input logic [127:0] pool_px_crow,
    input logic         regs_abort_valid,
    input logic [  2:0] regs_abort_stream,
    input logic [  3:0] regs_abort_tag,
    input logic [  7:0] regs_abort_gen,
    input logic         m_rec_tready,
    input logic         m_pix_tready
);

  // The register file never lets the marker queue overflow
  localparam int MARKER_DEPTH = 32;

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  logic out_h_ready;
  logic out_dq_retire;
  logic m_rec_tvalid;
  logic m_pix_tvalid;

  tq_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .instance_id      (instance_id),
      .cost_h_valid     (cost_h_valid),
      .out_h_ready      (out_h_ready),
      .cost_h_qid       (cost_h_qid),
      .cost_h_hdr       (cost_h_hdr),
      .cost_h_modes     (128'd0),
      .cost_h_nz        (128'd0),
      .cost_h_mv        (128'd0),
      .cost_h_mvd       (128'd0),
      .cost_h_i16       (cost_h_i16),
      .cost_h_lbuf      (cost_h_lbuf),
      .cost_h_cbuf      (cost_h_cbuf),
      .out_rd_lbuf      (),
      .out_rd_lblk      (),
      .pool_rd_llev     (pool_rd_llev),
      .out_rd_cbuf      (),
      .out_rd_cblk      (),
      .pool_rd_clev     (pool_rd_clev),
      .pool_rd_ldc      (pool_rd_ldc),
      .pool_rd_cdc      (pool_rd_cdc),
      .out_px_lbuf      (),
      .out_px_row       (),
      .pool_px_lrow     (pool_px_lrow),
      .out_px_cbuf      (),
      .out_px_crow      (),
      .pool_px_crow     (pool_px_crow),
      .out_lfree        (),
      .out_cfree        (),
      .out_dq_retire    (out_dq_retire),
      .out_dq_qid       (),
      .regs_abort_valid (regs_abort_valid),
      .regs_abort_stream(regs_abort_stream),
      .regs_abort_tag   (regs_abort_tag),
      .regs_abort_gen   (regs_abort_gen),
      .out_mk_hold      (),
      .m_rec_tvalid     (m_rec_tvalid),
      .m_rec_tready     (m_rec_tready),
      .m_rec_tdata      (),
      .m_rec_tlast      (),
      .m_pix_tvalid     (m_pix_tvalid),
      .m_pix_tready     (m_pix_tready),
      .m_pix_tdata      (),
      .m_pix_tlast      ()
  );

  // Accepted aborts find room in the marker queue, and the instance ID is strapped. The
  // abort sequence is otherwise free, back-to-back aborts and repeated names included.
  logic       abort_before;
  logic [2:0] id_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_before <= 1'b0;
    else abort_before <= regs_abort_valid;
  end

  always @(posedge clk) id_before <= instance_id;

  always @* begin
    if (started) assume (instance_id == id_before);
    if (rst_n) assume (!regs_abort_valid || u_out.mk_count < MARKER_DEPTH || u_out.mk_pop);
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) begin
      c_retire : cover (out_dq_retire);
      c_marker : cover (m_rec_tvalid && !u_out.u_tq_out_formal_chk.mb_inflight);
      c_skip : cover (out_dq_retire && u_out.u_tq_out_formal_chk.rec_count == 0);
      c_back_to_back : cover (cost_h_valid && out_h_ready && u_out.u_tq_out_formal_chk.age != 0);
      c_abort_pair : cover (regs_abort_valid && abort_before && u_out.abort_hit);
    end
  end

endmodule
