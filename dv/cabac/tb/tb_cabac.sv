// =============================================================================
// tb_cabac.sv : top-level testbench of tq_cabac
// =============================================================================

module tb_cabac;

  import tq_cabac_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // Delays are whole time units, so the clock period is ten units under any
  // time scale.
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and coder
  // ---------------------------------------------------------------------------
  tqc_sys_if sys (.clk(clk));
  tqc_apb_if apb (.clk(clk));
  tqc_rec_if rec (.clk(clk));
  tqc_nal_if nal (.clk(clk));

  tq_cabac u_dut (
      .clk         (clk),
      .rst_n       (sys.rst_n),
      .irq         (sys.irq),
      .psel        (apb.psel),
      .penable     (apb.penable),
      .pwrite      (apb.pwrite),
      .paddr       (apb.paddr),
      .pwdata      (apb.pwdata),
      .pstrb       (apb.pstrb),
      .pprot       (apb.pprot),
      .prdata      (apb.prdata),
      .pready      (apb.pready),
      .pslverr     (apb.pslverr),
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

  // bin tokens for the cycle figures
  assign sys.tok_valid = u_dut.se_tok_valid;
  assign sys.tok_ready = u_dut.ae_se_ready;
  assign sys.tok_kind  = u_dut.se_tok_kind;
  assign sys.tok_data  = u_dut.se_tok_data;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  tqc_env   env;
  tqc_tests tests;
  longint   max_cycles = 4_000_000;

  initial begin
    string name;

    // Reset falls after time zero so that its edge reaches every flop, also
    // when the coder starts from a random two-state image.
    sys.rst_n = 1'b1;
    #1 sys.rst_n = 1'b0;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    if (!$value$plusargs("TEST=%s", name)) name = "";
    $display("test %s", name);

    env   = new(sys, apb, rec, nal);
    tests = new(env);
    env.start();
    repeat (4) @(posedge clk);
    #2 sys.rst_n = 1'b1;
    repeat (3) @(posedge clk);

    tests.run(name);
    env.finish();
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (sys.cycle > max_cycles && env != null) begin
      tqc_report::fail($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      env.finish();
    end
  end

endmodule
