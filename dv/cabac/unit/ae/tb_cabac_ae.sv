// =============================================================================
// tb_cabac_ae.sv : unit testbench of the arithmetic coder
// =============================================================================

module tb_cabac_ae;

  import tq_cabac_model_pkg::*;

  `include "tq_cabac_defs.vh"

  localparam int SLICES = 64;
  localparam int WATCHDOG = 4_000_000;
  localparam int RATE_SKIP = 64;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      se_tok_valid = 1'b0;
  logic [TQC_TOK_KIND_W-1:0] se_tok_kind = '0;
  logic [     TQC_TOK_W-1:0] se_tok_data = '0;
  logic                      ae_se_ready;
  logic                      ae_tok_valid;
  logic [TQC_TOK_KIND_W-1:0] ae_tok_kind;
  logic [     TQC_TOK_W-1:0] ae_tok_data;
  logic                      nal_ae_ready = 1'b0;

  always #1 clk = !clk;

  tq_cabac_ae dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .se_tok_valid(se_tok_valid),
      .se_tok_kind (se_tok_kind),
      .se_tok_data (se_tok_data),
      .ae_se_ready (ae_se_ready),
      .ae_tok_valid(ae_tok_valid),
      .ae_tok_kind (ae_tok_kind),
      .ae_tok_data (ae_tok_data),
      .nal_ae_ready(nal_ae_ready)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [TQC_TOK_KIND_W-1:0] kind;
    logic [TQC_TOK_W-1:0]      data;
  } token_t;

  typedef struct {
    logic [TQC_TOK_W-1:0] slice_data;
    bit                   cut;
    logic [TQC_TOK_W-1:0] cut_data;
    byte unsigned         bytes[$];
    int                   bin_count;
    bit                   pend;
  } slice_t;

  token_t in_q[$];
  slice_t exp_q[$];
  int passed = 0;
  int failed = 0;
  int ready_percent = 100;
  int valid_percent = 100;
  tqc_arith arith = new();

  // Stall settings change at each slice token the driver sends.
  int stall_ready[$];
  int stall_valid[$];

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  function automatic bit ctx_used(int ctx, bit p_slice);
    if (ctx >= 3 && ctx <= 10) return 1;
    if (ctx >= 11 && ctx <= 23) return p_slice;
    if (ctx >= 40 && ctx <= 53) return p_slice;
    if (ctx >= 60 && ctx <= 69) return 1;
    return ctx >= 73 && ctx <= 275;
  endfunction

  function automatic int random_ctx(bit p_slice);
    int ctx;
    do ctx = $urandom_range(275); while (!ctx_used(ctx, p_slice));
    return ctx;
  endfunction

  function automatic logic [TQC_TOK_W-1:0] bin_data(tqc_bin_t b, bit pend);
    logic [TQC_TOK_W-1:0] d = '0;
    d[TQC_BIN_VAL_BIT]                = b.val;
    d[TQC_BIN_MODE_LSB+:2]            = b.mode;
    d[TQC_BIN_CTX_LSB+:TQC_CTX_W]     = b.ctx;
    d[TQC_BIN_PEND_BIT]               = pend;
    return d;
  endfunction

  // One bin to the DUT queue and the model
  function automatic void push_bin(tqc_bin_t b, bit pend);
    token_t t;
    t.kind = TQC_SE_BIN;
    t.data = bin_data(b, pend);
    in_q.push_back(t);
    arith.code(b);
  endfunction

  function automatic tqc_bin_t regular(int ctx, int mps_percent);
    tqc_bin_t b;
    b.mode = 2'(TQC_M_REGULAR);
    b.ctx  = 9'(ctx);
    b.val  = ($urandom_range(99) < mps_percent) ? arith.ctx_mps(ctx) : !arith.ctx_mps(ctx);
    return b;
  endfunction

  function automatic tqc_bin_t bypass(bit val);
    tqc_bin_t b;
    b.mode = 2'(TQC_M_BYPASS);
    b.ctx  = 0;
    b.val  = val;
    return b;
  endfunction

  function automatic tqc_bin_t terminate(bit val);
    tqc_bin_t b;
    b.mode = 2'(TQC_M_TERMINATE);
    b.ctx  = 9'(TQC_M_CTX_END);
    b.val  = val;
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // One slice: header token, bin runs of several shapes, terminate or cut
  // ---------------------------------------------------------------------------
  function automatic void make_slice(int n, bit p_slice, int idc, int qp, int runs, bit cut);
    slice_t s;
    token_t t;
    int kind;
    int len;
    int ctx;
    int skew;
    bit val;

    s.slice_data                                = '0;
    s.slice_data[TQC_SL_STREAM_LSB+:3]          = 3'(n);
    s.slice_data[TQC_SL_TAG_LSB+:4]             = 4'($urandom);
    s.slice_data[TQC_SL_ENTRY_LSB+:5]           = 5'($urandom);
    s.slice_data[TQC_SL_HBITS_LSB+:11]          = 11'($urandom);
    s.slice_data[TQC_SL_TYPE_BIT]               = p_slice;
    s.slice_data[TQC_SL_IDC_LSB+:2]             = 2'(idc);
    s.slice_data[TQC_SL_QP_LSB+:6]              = 6'(qp);
    s.slice_data[TQC_SL_WIDTH_LSB+:9]           = 9'($urandom_range(256, 4));
    s.slice_data[TQC_SL_HEIGHT_LSB+:8]          = 8'($urandom_range(144, 1));
    s.slice_data[TQC_SL_PFIRST_BIT]             = 1'($urandom);
    t.kind                                      = TQC_SE_SLICE;
    t.data                                      = s.slice_data;
    in_q.push_back(t);
    arith.start_slice(p_slice, idc, qp);

    for (int r = 0; r < runs; r++) begin
      kind = $urandom_range(9);
      len  = $urandom_range(40, 1);
      case (kind)
        0, 1: begin
          // random contexts and values
          for (int i = 0; i < len; i++) push_bin(regular(random_ctx(p_slice), 50), 0);
        end
        2: begin
          // one context back to back
          ctx  = random_ctx(p_slice);
          skew = $urandom_range(100);
          for (int i = 0; i < 4 * len; i++) push_bin(regular(ctx, skew), 0);
        end
        3: begin
          // long MPS run, carry and 0xFF runs build up
          ctx = random_ctx(p_slice);
          for (int i = 0; i < 20 * len; i++) push_bin(regular(ctx, 98), 0);
        end
        4: begin
          // bypass bins of one value, long 0xFF runs
          val = 1'($urandom);
          len = ($urandom_range(3) == 0) ? $urandom_range(400, 64) : len;
          for (int i = 0; i < len; i++) push_bin(bypass(val), 0);
          push_bin(regular(random_ctx(p_slice), 0), 0);
        end
        5: begin
          for (int i = 0; i < len; i++) push_bin(bypass(1'($urandom)), 0);
        end
        6: begin
          push_bin(terminate(0), 0);
        end
        default: begin
          // mixed modes, as residual blocks interleave them
          for (int i = 0; i < len; i++) begin
            case ($urandom_range(3))
              0: push_bin(bypass(1'($urandom)), 0);
              1: push_bin(regular(random_ctx(p_slice), 80), 0);
              default: push_bin(regular(random_ctx(p_slice), 50), 0);
            endcase
          end
        end
      endcase
    end

    s.cut = cut;
    if (cut) begin
      s.cut_data                           = '0;
      s.cut_data[TQC_CUT_STREAM_LSB+:3]    = 3'(n);
      s.cut_data[TQC_CUT_TAG_LSB+:4]       = 4'($urandom);
      s.cut_data[TQC_CUT_CLOSE_BIT]        = 1'($urandom);
      s.cut_data[TQC_CUT_REL_BIT]          = 1'($urandom);
      s.cut_data[TQC_CUT_ENTRY_LSB+:5]     = 5'($urandom);
      t.kind                               = TQC_SE_CUT;
      t.data                               = s.cut_data;
      in_q.push_back(t);
    end else begin
      s.pend = 1'($urandom);
      push_bin(terminate(1), s.pend);
    end
    s.bytes     = arith.bytes;
    s.bin_count = arith.bin_count;
    exp_q.push_back(s);
  endfunction

  // P slice of random regular bins for the rate measurement
  function automatic void make_rate_slice(int count);
    slice_t s;
    token_t t;
    s.slice_data                   = '0;
    s.slice_data[TQC_SL_TYPE_BIT]  = 1'b1;
    s.slice_data[TQC_SL_QP_LSB+:6] = 6'd26;
    s.cut                          = 0;
    t.kind                         = TQC_SE_SLICE;
    t.data                         = s.slice_data;
    in_q.push_back(t);
    arith.start_slice(1, 0, 26);
    for (int i = 0; i < count; i++) push_bin(regular(random_ctx(1), 60), 0);
    s.pend = 1;
    push_bin(terminate(1), 1);
    s.bytes     = arith.bytes;
    s.bin_count = arith.bin_count;
    exp_q.push_back(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int slices_sent = 0;
  int bins_sent = 0;
  longint first_bin_cycle = -1;
  longint last_bin_cycle = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // The driver can wait on ae_se_ready without end, so the watchdog ends the
  // run from here rather than from the sequence.
  always @(posedge clk) begin
    if (cycle == WATCHDOG + 1000) begin
      check(0, $sformatf("watchdog: no end after %0d cycles", cycle));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  task automatic drive();
    token_t t;
    while (in_q.size() != 0 && !abort_drive) begin
      t = in_q.pop_front();
      if (t.kind == TQC_SE_SLICE) begin
        ready_percent = stall_ready[slices_sent];
        valid_percent = stall_valid[slices_sent];
        slices_sent++;
      end
      // An idle cycle drops valid; back-to-back tokens keep it high.
      if ($urandom_range(99) >= valid_percent) begin
        se_tok_valid <= 1'b0;
        do @(posedge clk); while ($urandom_range(99) >= valid_percent);
      end
      se_tok_valid <= 1'b1;
      se_tok_kind  <= t.kind;
      se_tok_data  <= t.data;
      @(posedge clk);
      while (!ae_se_ready && !abort_drive) @(posedge clk);
      if (t.kind == TQC_SE_BIN && slices_sent == 1) begin
        // the first bins wait for the context initialization
        bins_sent++;
        if (bins_sent == RATE_SKIP) first_bin_cycle = cycle;
        last_bin_cycle = cycle;
      end
    end
    se_tok_valid <= 1'b0;
    in_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  bit abort_drive = 0;
  longint reset_at = -1;
  localparam int RESET_CYCLES = 4;

  always @(posedge clk) begin
    if (reset_at >= 0 && cycle == reset_at) begin
      abort_drive = 1;
      rst_n <= 1'b0;
    end
    if (reset_at >= 0 && cycle > reset_at + 1 && cycle <= reset_at + RESET_CYCLES) begin
      check(!ae_se_ready && !ae_tok_valid, "ports idle in reset");
    end
    if (reset_at >= 0 && cycle == reset_at + RESET_CYCLES) rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    nal_ae_ready <= $urandom_range(99) < ready_percent;
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  byte unsigned got_bytes[$];
  int bytes_total = 0;
  int carries = 0;
  int drains = 0;
  int longest_run = 0;

  // stimulus reach: carries, runs released over several tokens
  always @(posedge clk) begin
    if (dut.u_out.release_now && dut.u_out.release_byte == 8'h00) carries++;
    if (dut.u_out.release_now && dut.u_out.run_count > 3) drains++;
    if (dut.u_out.run_count > longest_run) longest_run = int'(dut.u_out.run_count);
  end
  bit in_slice = 0;
  slice_t cur;
  int slices_done = 0;

  always @(posedge clk) begin
    if (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + RESET_CYCLES) begin
      exp_q.delete();
      in_slice = 0;
    end
    if (rst_n && ae_tok_valid && nal_ae_ready) begin
      case (ae_tok_kind)
        TQC_AE_SLICE: begin
          check(!in_slice, "SLICE inside an open slice");
          check(exp_q.size() != 0, "SLICE with none expected");
          if (exp_q.size() != 0) begin
            cur = exp_q.pop_front();
            check(ae_tok_data == cur.slice_data, "SLICE payload");
          end
          got_bytes.delete();
          in_slice = 1;
        end
        TQC_AE_DATA: begin
          int count;
          count = int'(ae_tok_data[TQC_DATA_COUNT_LSB+:3]);
          if (!in_slice || count < 1 || count > 4) check(0, "DATA outside a slice or count");
          for (int i = 0; i < count && i < 4; i++) begin
            got_bytes.push_back(ae_tok_data[TQC_DATA_BYTES_LSB+8*i+:8]);
            bytes_total++;
          end
        end
        TQC_AE_END: begin
          bit same;
          check(in_slice && !cur.cut, "END without an open slice");
          same = got_bytes.size() == cur.bytes.size();
          for (int i = 0; same && i < got_bytes.size(); i++) same = got_bytes[i] == cur.bytes[i];
          if (!same) begin
            $display("  slice %0d: %0d bytes, model %0d", slices_done, got_bytes.size(),
                     cur.bytes.size());
            for (int i = 0; i < got_bytes.size() && i < cur.bytes.size(); i++) begin
              if (got_bytes[i] != cur.bytes[i]) begin
                $display("  first difference at byte %0d: %02x, model %02x", i, got_bytes[i],
                         cur.bytes[i]);
                break;
              end
            end
          end
          check(same, $sformatf("slice %0d bytes", slices_done));
          check(ae_tok_data[TQC_END_BINS_LSB+:TQC_BINS_W] == 32'(cur.bin_count),
                $sformatf("slice %0d bin count %0d, model %0d", slices_done,
                          ae_tok_data[TQC_END_BINS_LSB+:TQC_BINS_W], cur.bin_count));
          check(ae_tok_data[TQC_END_PEND_BIT] == cur.pend, "END picture mark");
          in_slice = 0;
          slices_done++;
        end
        default: begin
          bit prefix;
          check(in_slice && cur.cut, "CUT not expected");
          check(ae_tok_data == cur.cut_data, "CUT payload");
          prefix = 1;
          for (int i = 0; i < got_bytes.size() && i < cur.bytes.size(); i++) begin
            prefix &= got_bytes[i] == cur.bytes[i];
          end
          check(prefix && got_bytes.size() <= cur.bytes.size() + 8,
                $sformatf("slice %0d bytes before the cut", slices_done));
          in_slice = 0;
          slices_done++;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int qp;
    int idc;
    bit p_slice;
    // Slice 0 runs without stalls to measure the bin rate. The others cover
    // both slice types, every cabac_init_idc and QPs 0 to 51.
    for (int n = 0; n < SLICES; n++) begin
      p_slice = (n % 4) != 0;
      idc     = n % 3;
      qp      = (n < 52) ? (n * 19) % 52 : $urandom_range(51);
      if (n == 0) begin
        make_rate_slice(3000);
        stall_ready.push_back(100);
        stall_valid.push_back(100);
      end else begin
        make_slice(n, p_slice, idc, qp, $urandom_range(120, 1), (n % 9) == 5);
        case (n % 4)
          0: begin
            stall_ready.push_back(100);
            stall_valid.push_back(100);
          end
          1: begin
            stall_ready.push_back(30);
            stall_valid.push_back(100);
          end
          2: begin
            stall_ready.push_back(80);
            stall_valid.push_back(60);
          end
          default: begin
            stall_ready.push_back($urandom_range(100, 5));
            stall_valid.push_back($urandom_range(100, 20));
          end
        endcase
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive();
    ready_percent = 100;
    while (slices_done < SLICES && cycle < WATCHDOG) @(posedge clk);
    check(slices_done == SLICES, $sformatf("%0d of %0d slices ended", slices_done, SLICES));

    // A reset cuts a long slice under backpressure, and the next slice is
    // offered from the first cycle after the reset.
    make_slice(1, 1, 2, 30, 400, 0);
    stall_ready.push_back(40);
    stall_valid.push_back(100);
    reset_at = cycle + 600;
    drive();
    while (cycle != reset_at + RESET_CYCLES) @(posedge clk);
    abort_drive = 0;
    slices_done = 0;
    make_slice(2, 0, 0, 40, 30, 0);
    stall_ready.push_back(100);
    stall_valid.push_back(100);
    drive();
    while (slices_done < 1 && cycle < WATCHDOG) @(posedge clk);
    check(slices_done == 1, "slice after a reset in mid-traffic");

    // one bin a cycle: the first slice's bins enter back to back
    check(last_bin_cycle - first_bin_cycle <= bins_sent - RATE_SKIP,
          $sformatf("bin rate: %0d bins in %0d cycles", bins_sent - RATE_SKIP,
                    last_bin_cycle - first_bin_cycle));
    $display("bin rate: %0d bins in %0d cycles", bins_sent - RATE_SKIP,
             last_bin_cycle - first_bin_cycle);
    $display("%0d bytes in %0d slices, %0d cycles", bytes_total, slices_done, cycle);
    $display("%0d carries, %0d long runs, longest 0xFF run %0d", carries, drains, longest_run);
    check(carries > 0 && drains > 0, "carries and long 0xFF runs reached");
    check(dut.u_tq_cabac_ae_chk.errors == 0, "bound assertions");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
