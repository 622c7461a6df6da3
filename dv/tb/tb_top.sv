// =============================================================================
// tb_top.sv : top-level testbench of tq_top
// =============================================================================

module tb;

  import tq_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // Delays are whole time units, so that the testbench runs under any time
  // scale the simulator sets. The clock period is ten units.
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and engine
  // ---------------------------------------------------------------------------
  tq_sys_if sys (.clk(clk));
  tq_apb_if apb (.clk(clk));
  tq_axis_tx_if #(.W(64)) src (.clk(clk));
  tq_axis_tx_if #(.W(128)) cand (.clk(clk));
  tq_axis_rx_if #(.W(128)) rec (.clk(clk));
  tq_axis_rx_if #(.W(128)) pix (.clk(clk));

  tq_top u_dut (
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
  // Test
  // ---------------------------------------------------------------------------
  tq_env env;
  tq_ctrl_tests tests;
  longint max_cycles = 20_000_000;

  initial begin
    string name;
    int    id;

    // Reset falls after time zero so that its edge reaches every flop, also
    // when the engine starts from a random two-state image.
    sys.rst_n = 1'b1;
    #1 sys.rst_n = 1'b0;
    id = $urandom % 8;
    void'($value$plusargs("ID=%d", id));
    sys.instance_id = 3'(id);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if (!$value$plusargs("TEST=%s", name)) name = "";

    env   = new(name, sys, apb, src, cand, rec, pix);
    tests = new(env);
    $display("test %s, instance %0d", name, id);
    env.start();
    repeat (5) @(posedge clk);
    #2 sys.rst_n = 1'b1;
    repeat (3) @(posedge clk);

    tests.run(name);
    env.finish();
  end

  // cycle cap
  always @(posedge clk) begin
    if (sys.cycle > max_cycles && env != null) begin
      tq_tb_report::note_fail($sformatf("cycle limit %0d reached", max_cycles));
      env.finish();
    end
  end

endmodule
