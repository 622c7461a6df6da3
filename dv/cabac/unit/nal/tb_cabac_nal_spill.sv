// =============================================================================
// tb_cabac_nal_spill.sv : unit testbench of the packer's spill buffer
// =============================================================================

module tb_cabac_nal_spill;

  `include "tq_cabac_defs.vh"

  localparam int WATCHDOG = 200_000;
  localparam int PHASE_TOKENS = 3000;
  localparam int RATE_CYCLES = 500;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      in_valid = 1'b0;
  logic                      in_ready;
  logic [TQC_TOK_KIND_W-1:0] in_kind = '0;
  logic [     TQC_TOK_W-1:0] in_data = '0;
  logic                      out_valid;
  logic                      out_ready = 1'b0;
  logic [TQC_TOK_KIND_W-1:0] out_kind;
  logic [     TQC_TOK_W-1:0] out_data;
  logic                      busy;

  always #1 clk = !clk;

  tq_cabac_nal_spill dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_kind  (in_kind),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_kind (out_kind),
      .out_data (out_data),
      .busy     (busy)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 10) $display("ERROR: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Source, sink and expected order
  // ---------------------------------------------------------------------------
  logic [TQC_TOK_KIND_W+TQC_TOK_W-1:0] expected[$];
  int cycle = 0;
  int sent = 0;
  int received = 0;
  int valid_pct = 100;
  int ready_pct = 100;
  int max_level = 0;
  int full_seen = 0;

  function automatic logic [TQC_TOK_KIND_W+TQC_TOK_W-1:0] next_token(int n);
    logic [TQC_TOK_KIND_W+TQC_TOK_W-1:0] token;
    token = {$urandom, $urandom};
    token[TQC_TOK_W-1:TQC_TOK_W-16] = n[15:0];
    return token;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (in_valid && in_ready) begin
        expected.push_back({in_kind, in_data});
        sent <= sent + 1;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          check(0, $sformatf("token %h left with none expected", {out_kind, out_data}));
        end else begin
          check({out_kind, out_data} == expected[0],
                $sformatf("token %0d: %h, expected %h", received, {out_kind, out_data},
                          expected[0]));
          void'(expected.pop_front());
        end
        received <= received + 1;
      end
      if (expected.size() > max_level) max_level = expected.size();
      if (!in_ready) full_seen++;
    end
  end

  // A token is held while it waits, and a new one is drawn after each transfer.
  always @(posedge clk) begin
    if (rst_n) begin
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < valid_pct);
        {in_kind, in_data} <= next_token(sent + (in_valid && in_ready ? 1 : 0));
      end
      out_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  task automatic run_phase(string name, int vpct, int rpct, int tokens);
    int target;
    valid_pct = vpct;
    ready_pct = rpct;
    target = sent + tokens;
    while (sent < target && cycle < WATCHDOG) @(posedge clk);
    valid_pct = 0;
    ready_pct = 100;
    while ((received < sent || busy) && cycle < WATCHDOG) @(posedge clk);
    check(cycle < WATCHDOG, {"watchdog in phase ", name});
    check(expected.size() == 0 && !busy && !out_valid, {"buffer empty after phase ", name});
    $display("phase %s: %0d tokens, %0d held at most", name, tokens, max_level);
    max_level = 0;
  endtask

  initial begin
    int start_cycle;
    int start_received;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // one token a cycle with no backpressure and nothing held
    valid_pct = 100;
    ready_pct = 100;
    repeat (8) @(posedge clk);
    start_cycle = cycle;
    start_received = received;
    repeat (RATE_CYCLES) @(posedge clk);
    check(received - start_received >= RATE_CYCLES - 2,
          $sformatf("rate: %0d tokens in %0d cycles", received - start_received,
                    cycle - start_cycle));
    run_phase("rate", 100, 100, 1);

    // the RAM fills to the top and drains
    full_seen = 0;
    run_phase("fill", 100, 10, PHASE_TOKENS);
    check(full_seen > 0, "in_ready never fell with the RAM full");
    run_phase("random", 60, 50, PHASE_TOKENS);
    run_phase("sparse", 15, 30, PHASE_TOKENS);
    run_phase("dense", 90, 95, PHASE_TOKENS);

    // output stopped for a while, then free
    valid_pct = 40;
    ready_pct = 0;
    repeat (400) @(posedge clk);
    run_phase("stall", 40, 100, PHASE_TOKENS);

    check(sent == received && sent > 5 * PHASE_TOKENS, $sformatf(
          "%0d tokens sent, %0d received", sent, received));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
