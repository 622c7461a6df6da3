// =============================================================================
// tq_tb_bank_mon.sv : descriptor-queue bank reference probe
// =============================================================================

module tq_tb_bank_mon (
    input logic       clk,
    input logic       rst_n,
    input logic       psel,
    input logic       penable,
    input logic       pready,
    input logic       pre_desc_valid,
    input logic [2:0] src_desc_stream,
    input logic [3:0] src_desc_tag,
    input logic [7:0] src_desc_mbx,
    input logic [7:0] src_desc_mby,
    input logic       regs_rsp_valid,
    input logic       regs_rsp_drop,
    input logic [1:0] regs_rsp_qid,
    input logic       pre_dq_drop,
    input logic [1:0] pre_dq_qid,
    input logic       out_dq_retire,
    input logic [1:0] out_dq_qid
);

  import tq_tb_pkg::*;

  longint cycle;

  initial begin
    cycle                = 0;
    tq_bank_probe::bound = 1'b1;
    tq_bank_probe::reset();
  end

  // Releases are taken before the answer of the same edge, so that an entry
  // freed and taken again in one edge is seen in that order.
  always @(posedge clk) begin
    if (!rst_n) begin
      tq_bank_probe::reset();
    end else begin
      tq_bank_probe::apb(psel && penable, pready, cycle);
      if (pre_dq_drop) tq_bank_probe::release_entry(int'(pre_dq_qid), cycle, 1'b0);
      if (out_dq_retire) tq_bank_probe::release_entry(int'(out_dq_qid), cycle, 1'b1);
      if (regs_rsp_valid) tq_bank_probe::answer(regs_rsp_drop, int'(regs_rsp_qid), cycle);
      if (pre_desc_valid)
        tq_bank_probe::present(int'(src_desc_stream), int'(src_desc_tag), int'(src_desc_mbx),
                               int'(src_desc_mby));
    end
    cycle++;
  end

endmodule

bind tq_top tq_tb_bank_mon u_tq_tb_bank_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .pre_desc_valid (pre_desc_valid),
    .src_desc_stream(src_desc_stream),
    .src_desc_tag   (src_desc_tag),
    .src_desc_mbx   (src_desc_mbx),
    .src_desc_mby   (src_desc_mby),
    .regs_rsp_valid (regs_rsp_valid),
    .regs_rsp_drop  (regs_rsp_drop),
    .regs_rsp_qid   (regs_rsp_qid),
    .pre_dq_drop    (pre_dq_drop),
    .pre_dq_qid     (pre_dq_qid),
    .out_dq_retire  (out_dq_retire),
    .out_dq_qid     (out_dq_qid)
);
