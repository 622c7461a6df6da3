// =============================================================================
// tq_top_chk.sv : port protocol checker of tq_top
// =============================================================================

module tq_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] instance_id,
    input logic         irq,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 16:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [  2:0] pprot,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         s_src_tvalid,
    input logic         s_src_tready,
    input logic [ 63:0] s_src_tdata,
    input logic         s_src_tlast,
    input logic         s_cand_tvalid,
    input logic         s_cand_tready,
    input logic [127:0] s_cand_tdata,
    input logic         s_cand_tlast,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tlast,
    input logic         m_pix_tvalid,
    input logic         m_pix_tready,
    input logic [127:0] m_pix_tdata,
    input logic         m_pix_tlast
);

  localparam int REC_BEATS = 56;
  localparam int PIX_BEATS = 25;
  localparam logic [1:0] KIND_MB = 2'd0;
  localparam logic [1:0] KIND_ABORT = 2'd1;

  // ---------------------------------------------------------------------------
  // Reset as the engine sees it: released on the second edge after rst_n rises
  // ---------------------------------------------------------------------------
  logic [1:0] up_count;
  logic       up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_count <= 2'd0;
    else if (up_count != 2'd2) up_count <= up_count + 2'd1;
  end

  assign up = rst_n && up_count == 2'd2;

  // The reset checks start at the second edge of the first reset. A flop that
  // powers up in a random two-state image sees its asynchronous reset only at
  // the first edge when the synchronized reset was already low at time zero.
  int reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n && reset_edges < 2) reset_edges <= reset_edges + 1;
  end

  logic in_reset;

  assign in_reset = !up && reset_edges != 0;

  // ---------------------------------------------------------------------------
  // Nothing accepted or offered in reset
  // ---------------------------------------------------------------------------
  a_src_ready_reset :
  assert property (@(posedge clk) in_reset |-> !s_src_tready)
  else $error("s_src_tready high while the engine is in reset");

  a_cand_ready_reset :
  assert property (@(posedge clk) in_reset |-> !s_cand_tready)
  else $error("s_cand_tready high while the engine is in reset");

  a_pready_reset :
  assert property (@(posedge clk) in_reset |-> !pready)
  else $error("pready high while the engine is in reset");

  a_rec_valid_reset :
  assert property (@(posedge clk) in_reset |-> !m_rec_tvalid)
  else $error("m_rec_tvalid high while the engine is in reset");

  a_pix_valid_reset :
  assert property (@(posedge clk) in_reset |-> !m_pix_tvalid)
  else $error("m_pix_tvalid high while the engine is in reset");

  a_irq_reset :
  assert property (@(posedge clk) in_reset |-> !irq)
  else $error("irq high while the engine is in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_src_tready, s_cand_tready, m_rec_tvalid, m_pix_tvalid, pready, irq}
  ))
  else $error("control output unknown");

  // ---------------------------------------------------------------------------
  // AXI4-Stream outputs: hold until taken
  // ---------------------------------------------------------------------------
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!up)
      m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid && $stable(
      m_rec_tdata
  ) && $stable(
      m_rec_tlast
  ))
  else $error("record stream changed before its beat was taken");

  a_pix_hold :
  assert property (@(posedge clk) disable iff (!up)
      m_pix_tvalid && !m_pix_tready |=> m_pix_tvalid && $stable(
      m_pix_tdata
  ) && $stable(
      m_pix_tlast
  ))
  else $error("pixel stream changed before its beat was taken");

  a_rec_data_known :
  assert property (@(posedge clk) disable iff (!up) m_rec_tvalid |-> !$isunknown(
      {m_rec_tdata, m_rec_tlast}
  ))
  else $error("record beat unknown");

  a_pix_data_known :
  assert property (@(posedge clk) disable iff (!up) m_pix_tvalid |-> !$isunknown(
      {m_pix_tdata, m_pix_tlast}
  ))
  else $error("pixel beat unknown");

  // testbench side of the inputs
  a_src_hold :
  assert property (@(posedge clk) disable iff (!up)
      s_src_tvalid && !s_src_tready |=> s_src_tvalid && $stable(
      s_src_tdata
  ) && $stable(
      s_src_tlast
  ))
  else $error("source driver changed a beat before it was taken");

  a_cand_hold :
  assert property (@(posedge clk) disable iff (!up)
      s_cand_tvalid && !s_cand_tready |=> s_cand_tvalid && $stable(
      s_cand_tdata
  ) && $stable(
      s_cand_tlast
  ))
  else $error("candidate driver changed a beat before it was taken");

  // ---------------------------------------------------------------------------
  // TLAST positions of the outputs
  // ---------------------------------------------------------------------------
  logic       rec_take;
  logic       pix_take;
  logic [5:0] rec_beat;
  logic [4:0] pix_beat;
  logic       rec_marker;
  logic       pix_marker;

  assign rec_take = m_rec_tvalid && m_rec_tready;
  assign pix_take = m_pix_tvalid && m_pix_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_beat <= '0;
      pix_beat <= '0;
    end else if (!up) begin
      rec_beat <= '0;
      pix_beat <= '0;
    end else begin
      if (rec_take) rec_beat <= m_rec_tlast ? 6'd0 : rec_beat + 6'd1;
      if (pix_take) pix_beat <= m_pix_tlast ? 5'd0 : pix_beat + 5'd1;
    end
  end

  assign rec_marker = m_rec_tdata[1:0] == KIND_ABORT;
  assign pix_marker = m_pix_tdata[1:0] == KIND_ABORT;

  a_rec_kind :
  assert property (@(posedge clk) disable iff (!up)
      rec_take && rec_beat == 0 |-> m_rec_tdata[1:0] == KIND_MB || rec_marker)
  else $error("record header with an unknown kind");

  a_rec_last :
  assert property (@(posedge clk) disable iff (!up)
      rec_take |-> m_rec_tlast == ((rec_beat == 0 && rec_marker) || rec_beat == REC_BEATS - 1))
  else $error("record TLAST on beat %0d", rec_beat);

  a_pix_kind :
  assert property (@(posedge clk) disable iff (!up)
      pix_take && pix_beat == 0 |-> m_pix_tdata[1:0] == KIND_MB || pix_marker)
  else $error("pixel header with an unknown kind");

  a_pix_last :
  assert property (@(posedge clk) disable iff (!up)
      pix_take |-> m_pix_tlast == ((pix_beat == 0 && pix_marker) || pix_beat == PIX_BEATS - 1))
  else $error("pixel TLAST on beat %0d", pix_beat);

  a_rec_id :
  assert property (@(posedge clk) disable iff (!up)
      rec_take && rec_beat == 0 |-> m_rec_tdata[27:25] == instance_id)
  else $error("record header without the strapped instance ID");

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------
  logic [2:0] access_cycles;
  logic       access_in_reset;
  logic       is_table;

  assign is_table = paddr >= 17'h10000 && paddr < 17'h18000;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_cycles   <= '0;
      access_in_reset <= 1'b1;
    end else if (psel && penable && !pready) begin
      if (access_cycles != 3'd7) access_cycles <= access_cycles + 3'd1;
      if (!up) access_in_reset <= 1'b1;
    end else begin
      access_cycles   <= '0;
      access_in_reset <= !up;
    end
  end

  // master side
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by the access phase");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("APB request changed during wait states");

  // slave side: two wait states for registers, at most three for the table RAM
  a_apb_reg_wait :
  assert property (@(posedge clk) disable iff (!up)
      psel && penable && !is_table && !access_in_reset |-> pready == (access_cycles == 3'd2))
  else $error("register access at 0x%05h not completed with exactly two wait states", paddr);

  a_apb_table_wait :
  assert property (@(posedge clk) disable iff (!up)
      psel && penable && is_table && !access_in_reset && access_cycles == 3'd3 |-> pready)
  else $error("table RAM access at 0x%05h took more than three wait states", paddr);

  a_apb_known :
  assert property (@(posedge clk) disable iff (!up) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("APB response unknown");

endmodule

bind tq_top tq_top_chk u_tq_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .instance_id  (instance_id),
    .irq          (irq),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .s_src_tvalid (s_src_tvalid),
    .s_src_tready (s_src_tready),
    .s_src_tdata  (s_src_tdata),
    .s_src_tlast  (s_src_tlast),
    .s_cand_tvalid(s_cand_tvalid),
    .s_cand_tready(s_cand_tready),
    .s_cand_tdata (s_cand_tdata),
    .s_cand_tlast (s_cand_tlast),
    .m_rec_tvalid (m_rec_tvalid),
    .m_rec_tready (m_rec_tready),
    .m_rec_tdata  (m_rec_tdata),
    .m_rec_tlast  (m_rec_tlast),
    .m_pix_tvalid (m_pix_tvalid),
    .m_pix_tready (m_pix_tready),
    .m_pix_tdata  (m_pix_tdata),
    .m_pix_tlast  (m_pix_tlast)
);
