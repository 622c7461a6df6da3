// =============================================================================
// tb_join.sv : engine feeding the coder through the record stream
// =============================================================================

module tb_join;

  import tq_tb_pkg::*;
  import tq_join_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  tq_sys_if sys (.clk(clk));
  tq_apb_if apb (.clk(clk));
  tq_apb_if capb (.clk(clk));
  tq_axis_tx_if #(.W(64)) src (.clk(clk));
  tq_axis_tx_if #(.W(128)) cand (.clk(clk));
  tq_axis_rx_if #(.W(128)) pix (.clk(clk));
  tq_join_link_if #(.W(128)) rec (.clk(clk));
  tq_join_nal_if nal (.clk(clk));

  // The engine's record monitor of the environment has nothing to watch,
  // because the coder takes the records.
  tq_axis_rx_if #(.W(128)) rec_unused (.clk(clk));
  assign rec_unused.tvalid = 1'b0;
  assign rec_unused.tdata  = '0;
  assign rec_unused.tlast  = 1'b0;

  logic coder_irq;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  tq_top u_engine (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .instance_id  (sys.instance_id),
      .irq          (sys.irq),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .s_src_tvalid (src.tvalid),
      .s_src_tready (src.tready),
      .s_src_tdata  (src.tdata),
      .s_src_tlast  (src.tlast),
      .s_cand_tvalid(cand.tvalid),
      .s_cand_tready(cand.tready),
      .s_cand_tdata (cand.tdata),
      .s_cand_tlast (cand.tlast),
      .m_rec_tvalid (rec.tvalid),
      .m_rec_tready (rec.tready),
      .m_rec_tdata  (rec.tdata),
      .m_rec_tlast  (rec.tlast),
      .m_pix_tvalid (pix.tvalid),
      .m_pix_tready (pix.tready),
      .m_pix_tdata  (pix.tdata),
      .m_pix_tlast  (pix.tlast)
  );

  // ---------------------------------------------------------------------------
  // Coder
  // ---------------------------------------------------------------------------
  tq_cabac u_coder (
      .clk         (clk),
      .rst_n       (sys.rst_n),
      .irq         (coder_irq),
      .psel        (capb.psel),
      .penable     (capb.penable),
      .pwrite      (capb.pwrite),
      .paddr       (capb.paddr[8:0]),
      .pwdata      (capb.pwdata),
      .pstrb       (capb.pstrb),
      .pprot       (capb.pprot),
      .prdata      (capb.prdata),
      .pready      (capb.pready),
      .pslverr     (capb.pslverr),
      .s_rec_tvalid(rec.tvalid),
      .s_rec_tready(rec.tready),
      .s_rec_tdata (rec.tdata),
      .s_rec_tlast (rec.tlast),
      .m_nal_tvalid(nal.tvalid),
      .m_nal_tready(nal.tready),
      .m_nal_tdata (nal.tdata),
      .m_nal_tkeep (nal.tkeep),
      .m_nal_tlast (nal.tlast),
      .m_nal_tuser (nal.tuser)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  tq_env   env;
  tqj_test test;
  longint  max_cycles;
  bit      irq_seen;

  initial begin
    int id;

    // Reset falls after time zero so that its edge reaches every flop.
    max_cycles = 3_000_000;
    sys.rst_n  = 1'b1;
    #1 sys.rst_n = 1'b0;
    id = $urandom % 8;
    void'($value$plusargs("ID=%d", id));
    sys.instance_id = 3'(id);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));

    env  = new("join", sys, apb, src, cand, rec_unused, pix);
    test = new(env, capb, rec, nal);
    $display("test join, instance %0d", id);
    env.start();
    test.cfw.apb.idle();
    repeat (5) @(posedge clk);
    #2 sys.rst_n = 1'b1;
    repeat (3) @(posedge clk);

    test.run();
    env.finish();
  end

  // Every coder flag is enabled, and none may rise in a clean run.
  always @(posedge clk) begin
    if (sys.rst_n && coder_irq && !irq_seen) begin
      irq_seen = 1'b1;
      tq_tb_report::note_fail($sformatf("coder irq rose at cycle %0d", sys.cycle));
    end
  end

  // cycle cap
  always @(posedge clk) begin
    if (sys.cycle > max_cycles && env != null) begin
      tq_tb_report::note_fail($sformatf("cycle limit %0d reached", max_cycles));
      env.finish();
    end
  end

endmodule
