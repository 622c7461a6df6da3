// =============================================================================
// tb_satd.sv : 16x16 SATD unit against a reference
// =============================================================================

`timescale 1ns / 1ps

package tb_satd_pkg;

  localparam int MODES = 4;
  localparam int DONE_LIMIT = 12;

  // Pixel patterns of one MB
  typedef enum int {
    PAT_RANDOM,
    PAT_FLAT,
    PAT_CHECKER,
    PAT_BENT,
    PAT_NEAR,
    PAT_RAMP
  } pattern_e;

  // ---------------------------------------------------------------------------
  // One MB: source, a prediction per mode, and the issue plan
  // ---------------------------------------------------------------------------
  class satd_job;
    rand pattern_e pattern;
    rand bit [3:0] issued;
    rand bit shuffle_modes;
    rand bit shuffle_blocks;
    rand int gap_percent;
    rand int tie_kind;
    byte unsigned src[16][16];
    byte unsigned pred[MODES][16][16];
    int mode_order[$];
    int blk_order[MODES][16];

    constraint c_issued {issued != 4'd0;}
    constraint c_gap {
      gap_percent dist {
        0  := 6,
        10 := 2,
        50 := 1
      };
    }
    constraint c_tie {tie_kind inside {[0 : 3]};}
    constraint c_pattern {
      pattern dist {
        PAT_RANDOM := 6,
        PAT_FLAT := 1,
        PAT_CHECKER := 1,
        PAT_BENT := 1,
        PAT_NEAR := 2,
        PAT_RAMP := 1
      };
    }

    static function byte unsigned checkerboard(int x, int y, bit phase);
      return (((x + y) % 2 == 1) ^ phase) ? 8'd255 : 8'd0;
    endfunction

    // A bent sign pattern inside each 4x4 block, which gives the largest sum of
    // Hadamard magnitudes that a residual of +-255 can reach
    static function bit bent(int x, int y);
      return ((x & 1) & (y & 1)) ^ (((x >> 1) & 1) & ((y >> 1) & 1));
    endfunction

    function void fill_pixels();
      bit phase = 1'($urandom);
      byte unsigned flat = 8'($urandom);
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          case (pattern)
            PAT_FLAT: src[y][x] = flat;
            PAT_CHECKER: src[y][x] = checkerboard(x, y, phase);
            PAT_BENT:
            src[y][x] = (bent(x % 4, y % 4) ^ phase ^ ((x / 4 + y / 4) % 2 == 1)) ? 8'd255 : 8'd0;
            PAT_RAMP: src[y][x] = 8'((x * 17 + y * 16) % 256);
            default: src[y][x] = 8'($urandom);
          endcase
        end
      end
      for (int m = 0; m < MODES; m++) begin
        byte unsigned level = 8'($urandom);
        int choice = $urandom_range(0, 3);
        for (int y = 0; y < 16; y++) begin
          for (int x = 0; x < 16; x++) begin
            case (pattern)
              PAT_FLAT: pred[m][y][x] = (choice == 0) ? flat : level;
              PAT_CHECKER: pred[m][y][x] = (choice == 0) ? 8'd128 : 8'(255 - src[y][x]);
              PAT_BENT: pred[m][y][x] = (choice == 0) ? src[y][x] : 8'(255 - src[y][x]);
              PAT_NEAR: pred[m][y][x] = 8'($urandom);
              PAT_RAMP: pred[m][y][x] = (choice < 2) ? 8'(255 - src[y][x]) : level;
              default: pred[m][y][x] = 8'($urandom);
            endcase
          end
        end
      end
      // Near misses: the source is a prediction plus a small error
      if (pattern == PAT_NEAR) begin
        int base = $urandom_range(0, MODES - 1);
        for (int y = 0; y < 16; y++) begin
          for (int x = 0; x < 16; x++) begin
            int v = int'(pred[base][y][x]) + $urandom_range(0, 6) - 3;
            src[y][x] = 8'((v < 0) ? 0 : (v > 255) ? 255 : v);
          end
        end
      end
      // Ties: copy one prediction over another, or give every mode the same one
      case (tie_kind)
        1: pred[3] = pred[0];
        2: begin
          pred[1] = pred[2];
          pred[3] = pred[2];
        end
        3: for (int m = 1; m < MODES; m++) pred[m] = pred[0];
        default: ;
      endcase
    endfunction

    function void post_randomize();
      int modes[$];
      fill_pixels();
      for (int m = 0; m < MODES; m++) if (issued[m]) modes.push_back(m);
      if (shuffle_modes) modes.shuffle();
      mode_order = modes;
      for (int m = 0; m < MODES; m++) begin
        int order[$];
        for (int b = 0; b < 16; b++) order.push_back(b);
        if (shuffle_blocks) order.shuffle();
        foreach (order[b]) blk_order[m][b] = order[b];
      end
    endfunction

    function bit [127:0] block(bit is_pred, int mode, int blk);
      bit [127:0] r;
      for (int py = 0; py < 4; py++) begin
        for (int px = 0; px < 4; px++) begin
          int x = (blk % 4) * 4 + px;
          int y = (blk / 4) * 4 + py;
          r[8*(4*py+px)+:8] = is_pred ? pred[mode][y][x] : src[y][x];
        end
      end
      return r;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference, written from the procedure as matrix products
  // ---------------------------------------------------------------------------
  typedef struct {
    int value[MODES];
    int mode;
  } satd_result;

  class satd_model;
    static const int h[4][4] = '{'{1, 1, 1, 1}, '{1, 1, -1, -1}, '{1, -1, -1, 1}, '{1, -1, 1, -1}};

    static function void hadamard(input int a[4][4], output int t[4][4]);
      int m[4][4];
      for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) begin
        m[i][j] = 0;
        for (int k = 0; k < 4; k++) m[i][j] += h[i][k] * a[k][j];
      end
      for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) begin
        t[i][j] = 0;
        for (int k = 0; k < 4; k++) t[i][j] += m[i][k] * h[k][j];
      end
    endfunction

    static function int abs_int(int v);
      return (v < 0) ? -v : v;
    endfunction

    static function int mode_satd(satd_job job, int mode);
      int dc[4][4];
      int u[4][4];
      int total = 0;
      for (int by = 0; by < 4; by++) begin
        for (int bx = 0; bx < 4; bx++) begin
          int r[4][4];
          int t[4][4];
          for (int y = 0; y < 4; y++)
          for (int x = 0; x < 4; x++)
          r[y][x] = int'(job.src[4*by+y][4*bx+x]) - int'(job.pred[mode][4*by+y][4*bx+x]);
          hadamard(r, t);
          for (int i = 0; i < 4; i++)
          for (int j = 0; j < 4; j++) if (i != 0 || j != 0) total += abs_int(t[i][j]);
          dc[by][bx] = t[0][0] >>> 2;
        end
      end
      hadamard(dc, u);
      for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) total += abs_int(u[i][j]);
      return total;
    endfunction

    static function satd_result predict(satd_job job);
      satd_result r;
      int best = -1;
      r.mode = 0;
      for (int m = 0; m < MODES; m++) begin
        r.value[m] = job.issued[m] ? mode_satd(job, m) : 0;
        if (job.issued[m] && (best < 0 || r.value[m] < best)) begin
          best   = r.value[m];
          r.mode = m;
        end
      end
      return r;
    endfunction
  endclass

endpackage

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
module tb_satd;
  import tb_satd_pkg::*;

  localparam int JOBS = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic satd_clear = 1'b0;
  logic satd_in_valid = 1'b0;
  logic [1:0] satd_in_mode = '0;
  logic [3:0] satd_in_blk = '0;
  logic satd_in_mode_last = 1'b0;
  logic satd_in_last = 1'b0;
  logic [127:0] satd_in_pred = '0;
  logic [127:0] satd_in_src = '0;
  wire satd_done;
  wire [1:0] satd_mode;
  wire [79:0] satd_value;

  always #1 clk = ~clk;

  tq_cost_satd dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .satd_clear       (satd_clear),
      .satd_in_valid    (satd_in_valid),
      .satd_in_mode     (satd_in_mode),
      .satd_in_blk      (satd_in_blk),
      .satd_in_mode_last(satd_in_mode_last),
      .satd_in_last     (satd_in_last),
      .satd_in_pred     (satd_in_pred),
      .satd_in_src      (satd_in_src),
      .satd_done        (satd_done),
      .satd_mode        (satd_mode),
      .satd_value       (satd_value)
  );

  satd_result expected[$];
  int last_cycle[$];
  int cycle = 0;
  int checked = 0;
  int errors = 0;
  int ties_seen = 0;
  int max_value = 0;
  int max_latency = 0;
  int pattern_hits[6];

  always @(posedge clk) cycle <= cycle + 1;

  // Every offered last block waits for one done, unless a clear drops it
  always @(posedge clk) begin
    if (rst_n && satd_done) begin
      satd_result e;
      int latency;
      if (expected.size() == 0) begin
        $error("satd_done with no MB outstanding");
        errors++;
      end else begin
        e = expected.pop_front();
        latency = cycle - last_cycle.pop_front();
        if (latency > max_latency) max_latency = latency;
        if (latency > DONE_LIMIT) begin
          $error("satd_done %0d cycles after the last block, limit %0d", latency, DONE_LIMIT);
          errors++;
        end
        for (int m = 0; m < MODES; m++) begin
          if (satd_value[20*m+:20] !== 20'(e.value[m])) begin
            $error("mode %0d SATD %0d, expected %0d", m, satd_value[20*m+:20], e.value[m]);
            errors++;
          end
        end
        if (satd_mode !== 2'(e.mode)) begin
          $error("least mode %0d, expected %0d", satd_mode, e.mode);
          errors++;
        end
        checked++;
      end
    end
  end

  task automatic idle(int cycles);
    satd_in_valid     <= 1'b0;
    satd_in_last      <= 1'b0;
    satd_in_mode_last <= 1'b0;
    satd_in_pred      <= {16{8'hA5}};
    satd_in_src       <= {16{8'h5A}};
    repeat (cycles) @(posedge clk);
  endtask

  task automatic clear_pulse();
    wait_idle();
    satd_clear <= 1'b1;
    @(posedge clk);
    satd_clear <= 1'b0;
  endtask

  // Blocks of a job; stop_after cuts it short for the clear and reset cases.
  // With clear_first the clear rides on the first block.
  task automatic send(satd_job job, bit clear_first, int stop_after);
    int sent = 0;
    satd_result r = satd_model::predict(job);
    if (clear_first) wait_idle();
    for (int k = 0; k < job.mode_order.size(); k++) begin
      int m = job.mode_order[k];
      for (int b = 0; b < 16; b++) begin
        int blk = job.blk_order[m][b];
        if (stop_after >= 0 && sent == stop_after) return;
        if (b != 0 && job.gap_percent != 0 && $urandom_range(1, 100) <= job.gap_percent)
          idle($urandom_range(1, 3));
        satd_clear        <= clear_first && sent == 0;
        satd_in_valid     <= 1'b1;
        satd_in_mode      <= 2'(m);
        satd_in_blk       <= 4'(blk);
        satd_in_mode_last <= (b == 15);
        satd_in_last      <= (b == 15) && (k == job.mode_order.size() - 1);
        satd_in_pred      <= job.block(1'b1, m, blk);
        satd_in_src       <= job.block(1'b0, m, blk);
        if ((b == 15) && (k == job.mode_order.size() - 1)) begin
          expected.push_back(r);
          last_cycle.push_back(cycle + 1);
        end
        sent++;
        @(posedge clk);
        satd_clear <= 1'b0;
      end
      // modes back to back or with a gap
      if (job.gap_percent != 0 && k != job.mode_order.size() - 1) idle($urandom_range(0, 2));
    end
    idle(0);
  endtask

  task automatic count(satd_job job);
    satd_result r = satd_model::predict(job);
    int least = -1;
    int winners = 0;
    for (int m = 0; m < MODES; m++) begin
      if (!job.issued[m]) continue;
      if (r.value[m] > max_value) max_value = r.value[m];
      if (least < 0 || r.value[m] < least) least = r.value[m];
    end
    for (int m = 0; m < MODES; m++) if (job.issued[m] && r.value[m] == least) winners++;
    if (winners > 1) ties_seen++;
    pattern_hits[int'(job.pattern)]++;
  endtask

  task automatic wait_done();
    repeat (DONE_LIMIT + 2) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d results missing", expected.size());
      errors += expected.size();
      expected.delete();
      last_cycle.delete();
    end
  endtask

  // Directed extremes: bent residuals of +-255 inside each block and across the
  // block DCs, a flat prediction, a checkerboard, and a tie between modes 0 and 2
  task automatic extremes(satd_job job);
    job.issued     = 4'hF;
    job.mode_order = '{0, 1, 2, 3};
    for (int m = 0; m < MODES; m++) for (int b = 0; b < 16; b++) job.blk_order[m][b] = b;
    job.gap_percent = 0;
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        job.src[y][x] = (satd_job::bent(x / 4, y / 4) ^ satd_job::bent(x % 4, y % 4)) ? 8'd255 :
            8'd0;
        job.pred[0][y][x] = 8'(255 - job.src[y][x]);
        job.pred[1][y][x] = 8'd0;
        job.pred[2][y][x] = 8'(255 - job.src[y][x]);
        job.pred[3][y][x] = satd_job::checkerboard(x, y, 1'b0);
      end
    end
  endtask

  // A clear must not drop a result that is still on its way
  task automatic wait_idle();
    while (expected.size() != 0) @(posedge clk);
  endtask

  initial begin
    satd_job job;
    job = new();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Flat residual of 255 and 0 everywhere, then the largest reachable sums
    if (!job.randomize() with {
          pattern == PAT_FLAT;
          issued == 4'hF;
          tie_kind == 0;
        })
      $fatal(1, "randomize failed");
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        job.src[y][x] = 8'd255;
        job.pred[0][y][x] = 8'd0;
        job.pred[1][y][x] = 8'd255;
        job.pred[2][y][x] = 8'd255;
        job.pred[3][y][x] = 8'd0;
      end
    end
    count(job);
    clear_pulse();
    send(job, 1'b0, -1);
    wait_done();
    if (!job.randomize()) $fatal(1, "randomize failed");
    extremes(job);
    count(job);
    clear_pulse();
    send(job, 1'b0, -1);
    wait_done();

    // Random MBs, with the clear alone or on the first block
    for (int n = 0; n < JOBS; n++) begin
      bit with_block;
      if (!job.randomize()) $fatal(1, "randomize failed");
      count(job);
      with_block = 1'($urandom);
      if (!with_block) clear_pulse();
      send(job, with_block, -1);
      // the next MB starts in the cycle after the result, or later
      if ($urandom_range(0, 3) == 0) wait_done();
    end
    wait_done();

    // A clear in the middle of an MB drops it
    for (int n = 0; n < 20; n++) begin
      if (!job.randomize()) $fatal(1, "randomize failed");
      clear_pulse();
      send(job, 1'b0, $urandom_range(1, 16 * job.mode_order.size() - 1));
      if (!job.randomize()) $fatal(1, "randomize failed");
      count(job);
      send(job, 1'b1, -1);
    end
    // and a clear soon after the last block drops its result too
    for (int n = 0; n < 10; n++) begin
      if (!job.randomize()) $fatal(1, "randomize failed");
      send(job, 1'b1, -1);
      expected.pop_back();
      last_cycle.pop_back();
      repeat (n) @(posedge clk);
      satd_clear <= 1'b1;
      @(posedge clk);
      satd_clear <= 1'b0;
      wait_done();
    end

    // Reset in the middle of an MB, then an MB in the first cycle after reset
    if (!job.randomize() with {issued == 4'hF;}) $fatal(1, "randomize failed");
    send(job, 1'b1, 20);
    rst_n <= 1'b0;
    idle(1);
    expected.delete();
    last_cycle.delete();
    #0.1;
    if (satd_done !== 1'b0 || satd_value !== '0 || satd_mode !== 2'd0) begin
      $error("results not cleared by reset");
      errors++;
    end
    rst_n <= 1'b1;
    if (!job.randomize()) $fatal(1, "randomize failed");
    count(job);
    send(job, 1'b0, -1);
    wait_done();

    if (ties_seen == 0) begin
      $error("no tie between modes was exercised");
      errors++;
    end
    foreach (pattern_hits[p]) begin
      if (pattern_hits[p] == 0) begin
        $error("pattern %0d not exercised", p);
        errors++;
      end
    end
    $display("satd: %0d MBs, %0d with ties, largest SATD %0d, longest done latency %0d", checked,
             ties_seen, max_value, max_latency);
    $display("satd: %0d passed, %0d failed", checked, errors);
    if (errors != 0) $error("FAIL");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish");
  end

endmodule
