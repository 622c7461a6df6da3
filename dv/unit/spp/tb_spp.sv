// =============================================================================
// tb_spp.sv : SPP ranking unit against a reference
// =============================================================================

`timescale 1ns / 1ps

package tb_spp_pkg;
  import tq_spp_ref_pkg::*;

  localparam int DONE_LIMIT = 24;

  typedef byte unsigned byte_block_t[16];

  typedef enum int {
    PAT_RANDOM,
    PAT_FLAT,
    PAT_CHECKER,
    PAT_GRADIENT,
    PAT_TIES,
    PAT_STRIPES
  } pattern_e;

  // ---------------------------------------------------------------------------
  // One MB of luma and the MB's neighbor availability
  // ---------------------------------------------------------------------------
  class spp_mb;
    rand pattern_e pattern;
    rand bit [2:0] avail;
    rand int row_gap;
    byte unsigned px[16][16];
    spp_rank expected[16];

    constraint c_gap {row_gap inside {[0 : 8]};}
    constraint c_pattern {
      pattern dist {
        PAT_RANDOM := 6,
        PAT_FLAT := 1,
        PAT_CHECKER := 1,
        PAT_GRADIENT := 1,
        PAT_TIES := 3,
        PAT_STRIPES := 1
      };
    }

    function void fill();
      byte unsigned base = 8'($urandom_range(0, 254));
      bit phase = 1'($urandom);
      int dir = $urandom_range(0, 3);
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          case (pattern)
            PAT_FLAT: px[y][x] = base;
            PAT_CHECKER: px[y][x] = (((x + y) % 2 == 1) ^ phase) ? 8'd255 : 8'd0;
            // 0 and 255 in alternate rows or columns, or a steep ramp
            PAT_GRADIENT: begin
              case (dir)
                0: px[y][x] = (y % 2 == 1) ? 8'd255 : 8'd0;
                1: px[y][x] = (x % 2 == 1) ? 8'd255 : 8'd0;
                2: px[y][x] = 8'((x % 4) * 85);
                default: px[y][x] = 8'(255 - (y % 4) * 85);
              endcase
            end
            PAT_TIES: px[y][x] = base + 8'($urandom_range(0, 1));
            PAT_STRIPES: px[y][x] = ((x / 2 + y) % 3 == 0) ? 8'd255 : base;
            default: px[y][x] = 8'($urandom);
          endcase
        end
      end
    endfunction

    function void post_randomize();
      fill();
      predict();
    endfunction

    function void predict();
      for (int b = 0; b < 16; b++) expected[b] = spp_ref::rank(block_pixels(b), b, avail);
    endfunction

    function byte_block_t block_pixels(int blk);
      byte_block_t r;
      for (int i = 0; i < 16; i++) r[i] = px[(blk/4)*4+i/4][(blk%4)*4+i%4];
      return r;
    endfunction

    function bit [127:0] block(int blk);
      byte_block_t p = block_pixels(blk);
      for (int i = 0; i < 16; i++) block[8*i+:8] = p[i];
    endfunction
  endclass

endpackage

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
module tb_spp;
  import tq_spp_ref_pkg::*;
  import tb_spp_pkg::*;

  localparam int RANDOM_MBS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pre_s1_start = 1'b0;
  logic pre_s1_slot = 1'b0;
  logic [2:0] nbr_s1_avail = '0;
  logic [1:0] slot_clear = '0;
  logic row_done = 1'b0;
  logic [1:0] row_index = '0;
  logic row_slot = 1'b0;
  wire spp_rd_slot;
  wire [3:0] spp_rd_blk;
  logic [127:0] spp_rd_data;
  wire [1:0] spp_done;
  logic rd_slot = 1'b0;
  logic [3:0] cost_spp_blk = '0;
  wire [3:0] pre_spp_m1;
  wire [3:0] pre_spp_m2;
  wire pre_spp_has2;
  wire [10:0] pre_spp_c1;
  wire [10:0] pre_spp_c2;

  always #1 clk = ~clk;

  // Source buffer of two slots, written a luma row at a time as tq_pre does
  logic [127:0] buffer_q[2][16];
  assign spp_rd_data = buffer_q[spp_rd_slot][spp_rd_blk];

  tq_pre_spp dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pre_s1_start(pre_s1_start),
      .pre_s1_slot (pre_s1_slot),
      .nbr_s1_avail(nbr_s1_avail),
      .slot_clear  (slot_clear),
      .row_done    (row_done),
      .row_index   (row_index),
      .row_slot    (row_slot),
      .spp_rd_slot (spp_rd_slot),
      .spp_rd_blk  (spp_rd_blk),
      .spp_rd_data (spp_rd_data),
      .spp_done    (spp_done),
      .rd_slot     (rd_slot),
      .cost_spp_blk(cost_spp_blk),
      .pre_spp_m1  (pre_spp_m1),
      .pre_spp_m2  (pre_spp_m2),
      .pre_spp_has2(pre_spp_has2),
      .pre_spp_c1  (pre_spp_c1),
      .pre_spp_c2  (pre_spp_c2)
  );

  int cycle = 0;
  int errors = 0;
  int blocks_checked = 0;
  int mbs_checked = 0;
  int max_latency = 0;
  int ties_first = 0;
  int only_dc = 0;
  int max_cost = 0;
  int avail_hits[8];
  int m1_hits[9];
  int m2_hits[9];

  // MB of each slot, the cycle of its last luma row, and whether it may finish
  spp_mb slot_mb[2];
  int slot_row3_cycle[2];
  bit slot_live[2];
  bit slot_checked[2];

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The port is combinational, so all sixteen blocks are read between two edges
  // The done monitor and the stimulus both read, one at a time
  semaphore read_port = new(1);

  task automatic check_slot(int s, string where);
    spp_mb mb = slot_mb[s];
    logic saved_slot;
    logic [3:0] saved_blk;
    read_port.get(1);
    saved_slot = rd_slot;
    saved_blk  = cost_spp_blk;
    for (int b = 0; b < 16; b++) begin
      spp_rank e = mb.expected[b];
      rd_slot = 1'(s);
      cost_spp_blk = 4'(b);
      #0.01;
      if (pre_spp_m1 !== 4'(e.m1) || pre_spp_c1 !== 11'(e.c1) || pre_spp_has2 !== e.has2 ||
          pre_spp_m2 !== 4'(e.m2) || pre_spp_c2 !== 11'(e.c2)) begin
        $error(
            "%s slot %0d block %0d avail %b: got M1 %0d MC1 %0d M2 %0d MC2 %0d has2 %0b, expected M1 %0d MC1 %0d M2 %0d MC2 %0d has2 %0b",
            where, s, b, mb.avail, pre_spp_m1, pre_spp_c1, pre_spp_m2, pre_spp_c2, pre_spp_has2,
            e.m1, e.c1, e.m2, e.c2, e.has2);
        errors++;
      end
      blocks_checked++;
    end
    rd_slot = saved_slot;
    cost_spp_blk = saved_blk;
    read_port.put(1);
  endtask

  // Each live slot must become done within the limit after its last row, and
  // never before it
  always @(posedge clk) begin
    #0.1;
    for (int s = 0; s < 2; s++) begin
      if (rst_n && spp_done[s] && !slot_checked[s]) begin
        if (!slot_live[s] || slot_row3_cycle[s] < 0) begin
          $error("slot %0d done without a complete MB", s);
          errors++;
          slot_checked[s] = 1'b1;
        end else begin
          automatic int latency = cycle - slot_row3_cycle[s];
          if (latency > max_latency) max_latency = latency;
          if (latency > DONE_LIMIT) begin
            $error("slot %0d done %0d cycles after the last luma row", s, latency);
            errors++;
          end
          check_slot(s, "at done");
          count(slot_mb[s]);
          mbs_checked++;
          slot_checked[s] = 1'b1;
        end
      end
    end
  end

  task automatic count(spp_mb mb);
    avail_hits[mb.avail]++;
    for (int b = 0; b < 16; b++) begin
      spp_rank e = mb.expected[b];
      m1_hits[e.m1]++;
      if (e.has2) m2_hits[e.m2]++;
      else only_dc++;
      if (e.has2 && e.c1 == e.c2) ties_first++;
      if (e.c2 > max_cost) max_cost = e.c2;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic pulse_clear(int s);
    slot_clear[s] <= 1'b1;
    @(posedge clk);
    slot_clear <= '0;
  endtask

  // Start an MB in slot s: the start clears the slot, and the rows not yet in
  // hold leftovers
  task automatic start(int s, spp_mb mb);
    pre_s1_start  <= 1'b1;
    pre_s1_slot   <= 1'(s);
    nbr_s1_avail  <= mb.avail;
    slot_clear[s] <= 1'b1;
    for (int b = 0; b < 16; b++) buffer_q[s][b] <= {4{$urandom}};
    @(posedge clk);
    // the slot belongs to the new MB once the start has cleared it
    slot_mb[s]         = mb;
    slot_row3_cycle[s] = -1;
    slot_live[s]       = 1'b1;
    slot_checked[s]    = 1'b0;
    pre_s1_start <= 1'b0;
    nbr_s1_avail <= 3'($urandom);
    slot_clear   <= '0;
  endtask

  // The row pulse comes in the cycle of the row's last beat, which the buffer
  // holds from the next cycle on
  task automatic send_row(int s, spp_mb mb, int r);
    row_done  <= 1'b1;
    row_index <= 2'(r);
    row_slot  <= 1'(s);
    if (r == 3) slot_row3_cycle[s] = cycle + 1;
    @(posedge clk);
    row_done  <= 1'b0;
    row_index <= 2'($urandom);
    row_slot  <= 1'($urandom);
    for (int b = 4 * r; b < 4 * r + 4; b++) buffer_q[s][b] <= mb.block(b);
  endtask

  task automatic send_rows(int s, spp_mb mb, int first, int last);
    for (int r = first; r <= last; r++) begin
      send_row(s, mb, r);
      // rows come at least eight beats apart in tq_pre, four here
      repeat (3 + mb.row_gap) @(posedge clk);
    end
  endtask

  task automatic wait_checked(int s);
    int waited = 0;
    while (!slot_checked[s]) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * DONE_LIMIT) begin
        $error("slot %0d never done", s);
        errors++;
        slot_checked[s] = 1'b1;
      end
    end
  endtask

  // Stage 2 releases the slot once it has read it
  task automatic release_slot(int s);
    slot_live[s] = 1'b0;
    pulse_clear(s);
  endtask

  task automatic expect_quiet(int s, int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.2;
      if (spp_done[s]) begin
        $error("slot %0d done for an MB that was dropped", s);
        errors++;
      end
    end
  endtask

  initial begin
    spp_mb mb;
    spp_mb other;
    int s;
    slot_row3_cycle = '{-1, -1};
    slot_live = '{1'b0, 1'b0};
    slot_checked = '{1'b1, 1'b1};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every availability against the directed patterns
    s = 0;
    for (int p = 0; p < 6; p++) begin
      for (int av = 0; av < 8; av++) begin
        mb = new();
        if (!mb.randomize() with {
              pattern == pattern_e'(p);
              avail == 3'(av);
            })
          $fatal(1, "randomize failed");
        start(s, mb);
        send_rows(s, mb, 0, 3);
        wait_checked(s);
        release_slot(s);
        s = 1 - s;
      end
    end

    // Random MBs through the ring. The next MB starts while the previous one
    // is still being ranked, and the slot it ranked is read again meanwhile.
    for (int n = 0; n < RANDOM_MBS; n++) begin
      mb = new();
      if (!mb.randomize()) $fatal(1, "randomize failed");
      wait_checked(s);
      if (slot_live[s]) release_slot(s);
      start(s, mb);
      send_rows(s, mb, 0, 3);
      repeat ($urandom_range(0, 12)) @(posedge clk);
      if (slot_checked[1-s] && slot_live[1-s]) check_slot(1 - s, "while the other slot fills");
      s = 1 - s;
    end
    wait_checked(0);
    wait_checked(1);
    check_slot(0, "after the ring");
    check_slot(1, "after the ring");
    release_slot(0);
    release_slot(1);

    // An MB dropped at any point of its ranking leaves no done, and the next MB
    // of the slot is ranked afresh. With no gap between rows, k steps the clear
    // through every stage of the last block.
    for (int k = 0; k < 14; k++) begin
      for (int restart = 0; restart < 2; restart++) begin
        s  = (k + restart) % 2;
        mb = new();
        if (!mb.randomize() with {row_gap == 0;}) $fatal(1, "randomize failed");
        start(s, mb);
        send_rows(s, mb, 0, (k % 4 == 3) ? 1 : 3);
        repeat (k) @(posedge clk);
        slot_live[s] = 1'b0;
        slot_checked[s] = 1'b1;
        if (restart != 0) begin
          mb = new();
          if (!mb.randomize()) $fatal(1, "randomize failed");
          start(s, mb);
          send_rows(s, mb, 0, 3);
          wait_checked(s);
          release_slot(s);
        end else begin
          pulse_clear(s);
          expect_quiet(s, DONE_LIMIT + 4);
        end
      end
    end

    // A done slot that is dropped loses its done at once
    mb = new();
    if (!mb.randomize()) $fatal(1, "randomize failed");
    start(0, mb);
    send_rows(0, mb, 0, 3);
    wait_checked(0);
    slot_live[0] = 1'b0;
    pulse_clear(0);
    #0.2;
    if (spp_done[0]) begin
      $error("done survived the drain of its slot");
      errors++;
    end
    // Both slots ranked at once, each row of one between rows of the other
    mb = new();
    other = new();
    if (!mb.randomize() with {row_gap >= 4;}) $fatal(1, "randomize failed");
    if (!other.randomize() with {row_gap >= 4;}) $fatal(1, "randomize failed");
    start(0, mb);
    start(1, other);
    for (int r = 0; r < 4; r++) begin
      send_row(0, mb, r);
      repeat (3) @(posedge clk);
      send_row(1, other, r);
      repeat (3) @(posedge clk);
    end
    wait_checked(0);
    wait_checked(1);
    release_slot(0);
    release_slot(1);

    // Reset in the middle of a ranking, then an MB from the first cycle after it
    mb = new();
    if (!mb.randomize()) $fatal(1, "randomize failed");
    start(1, mb);
    send_rows(1, mb, 0, 3);
    rst_n <= 1'b0;
    slot_live = '{1'b0, 1'b0};
    slot_checked = '{1'b1, 1'b1};
    @(posedge clk);
    #0.2;
    if (spp_done !== 2'b00) begin
      $error("done not cleared by reset");
      errors++;
    end
    rst_n <= 1'b1;
    mb = new();
    if (!mb.randomize()) $fatal(1, "randomize failed");
    start(1, mb);
    send_rows(1, mb, 0, 3);
    wait_checked(1);
    release_slot(1);
    repeat (4) @(posedge clk);

    // Outcomes the run must have reached
    foreach (avail_hits[a]) begin
      if (avail_hits[a] == 0) begin
        $error("availability %b never ranked", a);
        errors++;
      end
    end
    foreach (m1_hits[m]) begin
      if (m1_hits[m] == 0 || m2_hits[m] == 0) begin
        $error("mode %0d never ranked first (%0d) or second (%0d)", m, m1_hits[m], m2_hits[m]);
        errors++;
      end
    end
    // 0/255 patterns give a second mode of five or six full-scale terms
    if (max_cost < 5 * 255) begin
      $error("largest ranked cost %0d, so the extremes were not reached", max_cost);
      errors++;
    end
    if (ties_first == 0 || only_dc == 0) begin
      $error("ties %0d or DC-only blocks %0d never seen", ties_first, only_dc);
      errors++;
    end
    $display("spp: %0d MBs, %0d block reads, %0d first-place ties, %0d DC-only blocks",
             mbs_checked, blocks_checked, ties_first, only_dc);
    $display("spp: largest MC2 %0d, longest done latency %0d", max_cost, max_latency);
    $display("spp: %0d passed, %0d failed", blocks_checked, errors);
    if (errors != 0) $error("FAIL");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: testbench did not finish");
  end

endmodule
