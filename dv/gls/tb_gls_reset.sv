// =============================================================================
// tb_gls_reset.sv : reset from unknown state, control outputs known
// =============================================================================

module tb_gls_reset;

  localparam int ResetCycles = 8;
  localparam int WatchCycles = 200;

  // ---------------------------------------------------------------------------
  // Clock and ports
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  always #5 clk = ~clk;

  logic         rst_n;
  logic [  2:0] instance_id;
  logic         irq;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 16:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         s_src_tvalid;
  logic         s_src_tready;
  logic [ 63:0] s_src_tdata;
  logic         s_src_tlast;
  logic         s_cand_tvalid;
  logic         s_cand_tready;
  logic [127:0] s_cand_tdata;
  logic         s_cand_tlast;
  logic         m_rec_tvalid;
  logic         m_rec_tready;
  logic [127:0] m_rec_tdata;
  logic         m_rec_tlast;
  logic         m_pix_tvalid;
  logic         m_pix_tready;
  logic [127:0] m_pix_tdata;
  logic         m_pix_tlast;

  tq_top u_dut (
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  wire [8:0] control = {
    s_src_tready, s_cand_tready, m_rec_tvalid, m_rec_tlast, m_pix_tvalid, m_pix_tlast,
    pready, pslverr, irq
  };

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s (control outputs %b)", $time, what, control);
    end
  endtask

  // While the synchronized reset is asserted, the readies, valids, pready and
  // irq are low.
  task automatic check_in_reset();
    check(s_src_tready === 1'b0 && s_cand_tready === 1'b0, "input ready not low in reset");
    check(m_rec_tvalid === 1'b0 && m_pix_tvalid === 1'b0, "output valid not low in reset");
    check(pready === 1'b0, "pready not low in reset");
    check(irq === 1'b0, "irq not low in reset");
  endtask

  // After reset every control output is known, and with no input and no APB
  // access nothing is sent.
  task automatic check_after_reset();
    check(!$isunknown(control), "control output unknown after reset");
    check(m_rec_tvalid === 1'b0 && m_pix_tvalid === 1'b0, "output valid without input");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    // every input unknown until reset is asserted
    {rst_n, instance_id, psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = 'x;
    {s_src_tvalid, s_src_tdata, s_src_tlast, s_cand_tvalid, s_cand_tdata, s_cand_tlast} = 'x;
    {m_rec_tready, m_pix_tready} = 'x;
    repeat (3) @(posedge clk);

    #2 rst_n = 1'b0;
    instance_id = 3'd5;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = '0;
    {s_src_tvalid, s_src_tdata, s_src_tlast, s_cand_tvalid, s_cand_tdata, s_cand_tlast} = '0;
    {m_rec_tready, m_pix_tready} = 2'b11;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_in_reset();
    end

    #2 rst_n = 1'b1;
    repeat (WatchCycles) begin
      @(negedge clk);
      check_after_reset();
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
