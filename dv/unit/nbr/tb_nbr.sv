// =============================================================================
// tb_nbr.sv : unit testbench of the neighbor manager
// =============================================================================

package tb_nbr_pkg;

  // ---------------------------------------------------------------------------
  // One MB and its write-back
  // ---------------------------------------------------------------------------
  class nbr_mb;
    int         n;
    int         width;
    int         x;
    int         y;
    bit         slice;
    bit         late;
    bit         dropped;
    int         hold;
    bit [  3:0] avail;
    bit [  2:0] s1_avail;

    bit [127:0] bottom_y;
    bit [127:0] right_y;
    bit [ 63:0] bottom_cb;
    bit [ 63:0] bottom_cr;
    bit [ 63:0] right_cb;
    bit [ 63:0] right_cr;
    bit [ 63:0] i4mode;
    bit [ 79:0] nz;
    bit [ 19:0] nz_cb;
    bit [ 19:0] nz_cr;
    bit [447:0] mv;
    bit [  1:0] kind;

    static function bit [31:0] word();
      return $urandom();
    endfunction

    function void fill();
      for (int i = 0; i < 4; i++) begin
        bottom_y[32*i+:32] = word();
        right_y[32*i+:32]  = word();
      end
      for (int i = 0; i < 2; i++) begin
        bottom_cb[32*i+:32] = word();
        bottom_cr[32*i+:32] = word();
        right_cb[32*i+:32]  = word();
        right_cr[32*i+:32]  = word();
      end
      for (int i = 0; i < 16; i++) begin
        i4mode[4*i+:4] = 4'($urandom_range(0, 8));
        nz[5*i+:5]     = 5'($urandom_range(0, 16));
        mv[28*i+:28]   = 28'(word());
      end
      for (int i = 0; i < 4; i++) begin
        nz_cb[5*i+:5] = 5'($urandom_range(0, 16));
        nz_cr[5*i+:5] = 5'($urandom_range(0, 16));
      end
      kind = 2'($urandom_range(0, 2));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Picture sequence and availability by MB address
  // ---------------------------------------------------------------------------
  localparam int SLICE_ONE = 0;
  localparam int SLICE_EVERY = 1;
  localparam int SLICE_RANDOM = 2;
  localparam int SLICE_MIDROW = 3;

  class nbr_model;
    nbr_mb mbs[$];

    function bit neighbor_in(int width, int nx, int ny, int first);
      if (nx < 0 || ny < 0 || nx >= width) return 1'b0;
      return (ny * width + nx) >= first;
    endfunction

    int suppressed = 0;

    // A neighbor counts when it is inside the picture and the slice and was not dropped
    function bit neighbor_ok(int base, int width, int nx, int ny, int first);
      if (!neighbor_in(width, nx, ny, first)) return 1'b0;
      if (mbs[base+ny*width+nx].dropped) begin
        suppressed++;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void add_picture(int width, int height, int slice_mode, int late_pct, int hold_max,
                              int drop_pct = 0, int drop_x = -1, int drop_y = -1);
      add_picture_at(width, height, slice_mode, late_pct, hold_max, drop_pct,
                     (drop_x < 0) ? -1 : drop_y * width + drop_x, -1);
    endfunction

    // Drops the MBs from address drop_first to drop_last and holds the MB before them in
    // stage 2, so that stage 1 runs ahead of its write-back
    function void add_picture_run(int width, int height, int drop_first, int drop_last);
      int base;
      base = mbs.size();
      add_picture_at(width, height, SLICE_ONE, 0, 4, 0, drop_first, drop_last);
      mbs[base+drop_first-1].hold = 60;
    endfunction

    function void add_picture_at(int width, int height, int slice_mode, int late_pct, int hold_max,
                                 int drop_pct, int drop_first, int drop_last);
      int first;
      int base;
      first = 0;
      base  = mbs.size();
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          nbr_mb m = new();
          m.n     = mbs.size();
          m.width = width;
          m.x     = x;
          m.y     = y;
          case (slice_mode)
            SLICE_EVERY:  m.slice = 1'b1;
            SLICE_RANDOM: m.slice = ($urandom_range(0, 7) == 0);
            SLICE_MIDROW: m.slice = (x == width / 2) && (y % 2 == 1);
            default:      m.slice = 1'b0;
          endcase
          if (x == 0 && y == 0) m.slice = 1'b1;
          if (m.slice) first = y * width + x;
          // stage 1 knows position and slice, not yet the drops
          m.s1_avail[0] = neighbor_in(width, x - 1, y, first);
          m.s1_avail[1] = neighbor_in(width, x, y - 1, first);
          m.s1_avail[2] = neighbor_in(width, x - 1, y - 1, first);
          m.avail[0] = neighbor_ok(base, width, x - 1, y, first);
          m.avail[1] = neighbor_ok(base, width, x, y - 1, first);
          m.avail[2] = neighbor_ok(base, width, x - 1, y - 1, first);
          m.avail[3] = neighbor_ok(base, width, x + 1, y - 1, first);
          m.dropped = ($urandom_range(0, 99) < drop_pct) ||
              (m.n - base >= drop_first && m.n - base <= drop_last) ||
              (m.n - base == drop_first && drop_last < 0);
          m.late = ($urandom_range(0, 99) < late_pct);
          m.hold = $urandom_range(0, hold_max);
          m.fill();
          mbs.push_back(m);
        end
      end
    endfunction
  endclass

endpackage

module tb_nbr;
  import tb_nbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         pre_s1_start = 1'b0;
  logic         pre_s1_slot = 1'b0;
  logic [  7:0] pre_s1_mbx = '0;
  logic [  7:0] pre_s1_mby = '0;
  logic         pre_s1_slice = 1'b0;
  logic [  8:0] pre_s1_width = '0;
  logic [  1:0] nbr_fetch_done;
  logic [  2:0] nbr_s1_avail;
  logic         pre_s2_slot_ws = 1'b0;
  logic         cost_mb_start_next = 1'b0;
  logic [  3:0] nbr_avail;
  logic [127:0] nbr_top_y;
  logic [ 31:0] nbr_topright_y;
  logic [  7:0] nbr_topleft_y;
  logic [127:0] nbr_left_y;
  logic [ 63:0] nbr_top_cb;
  logic [ 63:0] nbr_top_cr;
  logic [ 63:0] nbr_left_cb;
  logic [ 63:0] nbr_left_cr;
  logic [  7:0] nbr_topleft_cb;
  logic [  7:0] nbr_topleft_cr;
  logic [  1:0] nbr_top_kind;
  logic [  1:0] nbr_left_kind;
  logic [  1:0] nbr_topright_kind;
  logic [  1:0] nbr_topleft_kind;
  logic [ 15:0] nbr_top_i4mode;
  logic [ 15:0] nbr_left_i4mode;
  logic [ 19:0] nbr_top_nz;
  logic [ 19:0] nbr_left_nz;
  logic [  9:0] nbr_top_nz_cb;
  logic [  9:0] nbr_top_nz_cr;
  logic [  9:0] nbr_left_nz_cb;
  logic [  9:0] nbr_left_nz_cr;
  logic [111:0] nbr_top_mv;
  logic [111:0] nbr_left_mv;
  logic [ 27:0] nbr_topright_mv;
  logic [ 27:0] nbr_topleft_mv;
  logic         cost_wb_valid = 1'b0;
  logic         nbr_wb_busy;
  logic [127:0] pool_wb_bottom_y = '0;
  logic [127:0] pool_wb_right_y = '0;
  logic [ 63:0] pool_wb_bottom_cb = '0;
  logic [ 63:0] pool_wb_bottom_cr = '0;
  logic [ 63:0] pool_wb_right_cb = '0;
  logic [ 63:0] pool_wb_right_cr = '0;
  logic [ 63:0] cost_wb_i4mode = '0;
  logic [ 79:0] cost_wb_nz = '0;
  logic [ 19:0] cost_wb_nz_cb = '0;
  logic [ 19:0] cost_wb_nz_cr = '0;
  logic [447:0] cost_wb_mv = '0;
  logic [  1:0] cost_wb_kind = '0;

  tq_nbr dut (.*);

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  nbr_model       model;
  int             errors = 0;
  int             checks = 0;
  bit       [1:0] slot_free = 2'b11;
  int             fetched = 0;
  int             written = 0;
  longint         cycle = 0;
  longint         start_at               [int];
  longint         fetch_at               [int];
  longint         wb_at                  [int];
  int             fetch_first            [int];
  int             slot_of                [int];
  int             fill_slot = 0;
  int             arrive_after           [int];
  int             topright_uses = 0;
  int             topleft_uses = 0;
  int             near_collisions = 0;
  int             resets_mid_wb = 0;
  int             resets_mid_fetch = 0;
  bit             prompt = 1'b0;
  int             corner_from_fetch = 0;
  int             forwards               [3] = '{0, 0, 0};
  bit             fetch_in_flight = 1'b0;
  int             first_after_reset = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic expect_bits(string name, int n, logic [511:0] got, logic [511:0] want);
    checks++;
    if (got !== want) begin
      fail($sformatf("MB %0d %s: got %0h, expected %0h", n, name, got, want));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected context of one MB
  // ---------------------------------------------------------------------------
  task automatic check_context(nbr_mb m);
    nbr_mb a;
    nbr_mb b;
    nbr_mb c;
    nbr_mb d;
    expect_bits("nbr_avail", m.n, 512'(nbr_avail), 512'(m.avail));
    if (m.avail[0]) begin
      a = model.mbs[m.n-1];
      expect_bits("nbr_left_y", m.n, 512'(nbr_left_y), 512'(a.right_y));
      expect_bits("nbr_left_cb", m.n, 512'(nbr_left_cb), 512'(a.right_cb));
      expect_bits("nbr_left_cr", m.n, 512'(nbr_left_cr), 512'(a.right_cr));
      expect_bits("nbr_left_kind", m.n, 512'(nbr_left_kind), 512'(a.kind));
      for (int k = 0; k < 4; k++) begin
        expect_bits($sformatf("nbr_left_i4mode[%0d]", k), m.n, 512'(nbr_left_i4mode[4*k+:4]),
                    512'(a.i4mode[4*(4*k+3)+:4]));
        expect_bits($sformatf("nbr_left_nz[%0d]", k), m.n, 512'(nbr_left_nz[5*k+:5]),
                    512'(a.nz[5*(4*k+3)+:5]));
        expect_bits($sformatf("nbr_left_mv[%0d]", k), m.n, 512'(nbr_left_mv[28*k+:28]),
                    512'(a.mv[28*(4*k+3)+:28]));
      end
      for (int k = 0; k < 2; k++) begin
        expect_bits($sformatf("nbr_left_nz_cb[%0d]", k), m.n, 512'(nbr_left_nz_cb[5*k+:5]),
                    512'(a.nz_cb[5*(2*k+1)+:5]));
        expect_bits($sformatf("nbr_left_nz_cr[%0d]", k), m.n, 512'(nbr_left_nz_cr[5*k+:5]),
                    512'(a.nz_cr[5*(2*k+1)+:5]));
      end
    end
    if (m.avail[1]) begin
      b = model.mbs[m.n-m.width];
      expect_bits("nbr_top_y", m.n, 512'(nbr_top_y), 512'(b.bottom_y));
      expect_bits("nbr_top_cb", m.n, 512'(nbr_top_cb), 512'(b.bottom_cb));
      expect_bits("nbr_top_cr", m.n, 512'(nbr_top_cr), 512'(b.bottom_cr));
      expect_bits("nbr_top_kind", m.n, 512'(nbr_top_kind), 512'(b.kind));
      for (int k = 0; k < 4; k++) begin
        expect_bits($sformatf("nbr_top_i4mode[%0d]", k), m.n, 512'(nbr_top_i4mode[4*k+:4]),
                    512'(b.i4mode[4*(12+k)+:4]));
        expect_bits($sformatf("nbr_top_nz[%0d]", k), m.n, 512'(nbr_top_nz[5*k+:5]),
                    512'(b.nz[5*(12+k)+:5]));
        expect_bits($sformatf("nbr_top_mv[%0d]", k), m.n, 512'(nbr_top_mv[28*k+:28]),
                    512'(b.mv[28*(12+k)+:28]));
      end
      for (int k = 0; k < 2; k++) begin
        expect_bits($sformatf("nbr_top_nz_cb[%0d]", k), m.n, 512'(nbr_top_nz_cb[5*k+:5]),
                    512'(b.nz_cb[5*(2+k)+:5]));
        expect_bits($sformatf("nbr_top_nz_cr[%0d]", k), m.n, 512'(nbr_top_nz_cr[5*k+:5]),
                    512'(b.nz_cr[5*(2+k)+:5]));
      end
    end
    if (m.avail[3]) begin
      c = model.mbs[m.n-m.width+1];
      topright_uses++;
      expect_bits("nbr_topright_y", m.n, 512'(nbr_topright_y), 512'(c.bottom_y[31:0]));
      expect_bits("nbr_topright_kind", m.n, 512'(nbr_topright_kind), 512'(c.kind));
      expect_bits("nbr_topright_mv", m.n, 512'(nbr_topright_mv), 512'(c.mv[28*12+:28]));
    end
    if (m.avail[2]) begin
      d = model.mbs[m.n-m.width-1];
      topleft_uses++;
      expect_bits("nbr_topleft_y", m.n, 512'(nbr_topleft_y), 512'(d.bottom_y[127:120]));
      expect_bits("nbr_topleft_cb", m.n, 512'(nbr_topleft_cb), 512'(d.bottom_cb[63:56]));
      expect_bits("nbr_topleft_cr", m.n, 512'(nbr_topleft_cr), 512'(d.bottom_cr[63:56]));
      expect_bits("nbr_topleft_kind", m.n, 512'(nbr_topleft_kind), 512'(d.kind));
      expect_bits("nbr_topleft_mv", m.n, 512'(nbr_topleft_mv), 512'(d.mv[28*15+:28]));
    end
  endtask

  function automatic logic [971:0] context_now();
    return {
      nbr_avail,
      nbr_top_y,
      nbr_topright_y,
      nbr_topleft_y,
      nbr_left_y,
      nbr_top_cb,
      nbr_top_cr,
      nbr_left_cb,
      nbr_left_cr,
      nbr_topleft_cb,
      nbr_topleft_cr,
      nbr_top_kind,
      nbr_left_kind,
      nbr_topright_kind,
      nbr_topleft_kind,
      nbr_top_i4mode,
      nbr_left_i4mode,
      nbr_top_nz,
      nbr_left_nz,
      nbr_top_nz_cb,
      nbr_top_nz_cr,
      nbr_left_nz_cb,
      nbr_left_nz_cr,
      nbr_top_mv,
      nbr_left_mv,
      nbr_topright_mv,
      nbr_topleft_mv
    };
  endfunction

  task automatic junk_bus();
    pool_wb_bottom_y    = {$urandom(), $urandom(), $urandom(), $urandom()};
    pool_wb_right_y     = {$urandom(), $urandom(), $urandom(), $urandom()};
    pool_wb_bottom_cb   = {$urandom(), $urandom()};
    cost_wb_kind        = 2'($urandom());
    cost_wb_mv[31:0]    = $urandom();
    cost_wb_mv[447:416] = $urandom();
  endtask

  // ---------------------------------------------------------------------------
  // Stage 1: fetches in arrival order
  // ---------------------------------------------------------------------------
  task automatic stage1(int first, int last);
    for (int n = first; n <= last; n++) begin
      nbr_mb m = model.mbs[n];
      int    slot = fill_slot;
      while (!slot_free[slot]) @(negedge clk);
      if (m.late) begin
        while (written < n) @(negedge clk);
      end
      // tq_pre holds the position from the cycle before the start, and the
      // reset shows the position of the first MB after it
      pre_s1_mbx = 8'(m.x);
      pre_s1_mby = 8'(m.y);
      if (prompt) begin
        prompt = 1'b0;
        first_after_reset++;
      end else begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end
      slot_free[slot] = 1'b0;
      pre_s1_start    = 1'b1;
      pre_s1_slot     = slot[0];
      pre_s1_slice    = m.slice;
      pre_s1_width    = 9'(m.width);
      start_at[n]     = cycle;
      fetch_in_flight = 1'b1;
      #1;
      expect_bits("nbr_s1_avail", m.n, 512'(nbr_s1_avail), 512'(m.s1_avail));
      @(negedge clk);
      pre_s1_start = 1'b0;
      pre_s1_mbx   = 8'($urandom());
      pre_s1_mby   = 8'($urandom());
      pre_s1_slice = 1'($urandom());
      while (!nbr_fetch_done[slot]) @(negedge clk);
      fetch_at[n]     = cycle;
      fetch_in_flight = 1'b0;
      slot_of[n]      = slot;
      fetched         = n + 1;

      // A dropped MB gives its slot back after the fetch, and the next MB reuses it
      if (m.dropped) slot_free[slot] = 1'b1;
      else fill_slot = 1 - fill_slot;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stage 2: context check and write-back
  // ---------------------------------------------------------------------------
  task automatic stage2(int first, int last);
    logic [971:0] held;
    for (int n = first; n <= last; n++) begin
      nbr_mb m = model.mbs[n];
      int    slot;
      if (m.dropped) begin
        while (fetched <= n) @(negedge clk);
        written = n + 1;
        continue;
      end
      while (fetched <= n || nbr_wb_busy) @(negedge clk);
      slot = slot_of[n];
      repeat ($urandom_range(0, 2)) @(negedge clk);
      // Slot and start are given one cycle ahead, and the context shows in the start cycle
      pre_s2_slot_ws     = slot[0];
      cost_mb_start_next = 1'b1;
      @(negedge clk);
      cost_mb_start_next = 1'b0;
      pre_s2_slot_ws     = 1'($urandom());
      check_context(m);
      held = context_now();
      @(negedge clk);
      if (context_now() !== held) fail($sformatf("MB %0d context changed after the start", n));

      // Decision time, with the context held
      repeat (m.hold) begin
        @(negedge clk);
        if (context_now() !== held) fail($sformatf("MB %0d context changed during stage 2", n));
      end

      cost_wb_valid     = 1'b1;
      pool_wb_bottom_y  = m.bottom_y;
      pool_wb_right_y   = m.right_y;
      pool_wb_bottom_cb = m.bottom_cb;
      pool_wb_bottom_cr = m.bottom_cr;
      pool_wb_right_cb  = m.right_cb;
      pool_wb_right_cr  = m.right_cr;
      cost_wb_i4mode    = m.i4mode;
      cost_wb_nz        = m.nz;
      cost_wb_nz_cb     = m.nz_cb;
      cost_wb_nz_cr     = m.nz_cr;
      cost_wb_mv        = m.mv;
      cost_wb_kind      = m.kind;
      @(negedge clk);
      cost_wb_valid = 1'b0;
      junk_bus();
      if (!nbr_wb_busy) fail($sformatf("MB %0d nbr_wb_busy did not rise", n));
      while (nbr_wb_busy) begin
        @(negedge clk);
        if (context_now() !== held) fail($sformatf("MB %0d context changed in write-back", n));
      end
      wb_at[n] = cycle;
      written  = n + 1;

      // Hold the context a little after the write-back too
      repeat ($urandom_range(
          0, 2
      )) begin
        @(negedge clk);
        if (context_now() !== held) fail($sformatf("MB %0d context changed after write-back", n));
      end
      slot_free[slot] = 1'b1;
    end
  endtask

  // Corners taken from the fetch, because the MB before never wrote back
  always @(posedge clk) begin
    if (cost_mb_start_next && dut.live_d && !dut.corner_hit) corner_from_fetch++;
    if (|dut.forward_b) forwards[0]++;
    if (|dut.forward_c) forwards[1]++;
    if (|dut.forward_d) forwards[2]++;
  end

  // Write-backs close to a fetch show that the arbiter keeps both
  always @(posedge clk) begin
    if (cost_wb_valid && (pre_s1_start || dut.fe_active_q)) near_collisions++;
  end

  // ---------------------------------------------------------------------------
  // Order of fetch and previous write-back, per width
  // ---------------------------------------------------------------------------
  task automatic tally(int first, int last);
    for (int n = first + 1; n <= last; n++) begin
      int w = model.mbs[n].width;
      if (!fetch_first.exists(w)) begin
        fetch_first[w]  = 0;
        arrive_after[w] = 0;
      end
      if (!wb_at.exists(n - 1)) continue;
      if (fetch_at[n] < wb_at[n-1]) fetch_first[w]++;
      if (start_at[n] > wb_at[n-1]) arrive_after[w]++;
    end
  endtask

  task automatic run(int first, int last);
    fork
      stage1(first, last);
      stage2(first, last);
    join
    tally(first, last);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic run_until_reset(int first, int last, int cycles, bit in_fetch);
    fork
      begin
        fork
          stage1(first, last);
          stage2(first, last);
        join
      end
      begin
        repeat (cycles) @(negedge clk);
        // Look after the drivers of this edge have run
        forever begin
          @(negedge clk);
          #1;
          if (in_fetch ? fetch_in_flight : nbr_wb_busy) break;
        end
      end
    join_any
    disable fork;
    if (written > last) fail("reset came after the traffic ended");
    resets_mid_wb += nbr_wb_busy;
    resets_mid_fetch += fetch_in_flight;
    fetch_in_flight = 1'b0;

    // Assert between edges, as the pin is asynchronous
    #1;
    rst_n = 1'b0;
    pre_s1_start = 1'b0;
    cost_mb_start_next = 1'b0;
    cost_wb_valid = 1'b0;
    #1;
    if (nbr_fetch_done !== 2'b00 || nbr_wb_busy !== 1'b0 || nbr_avail !== 4'd0) begin
      fail("reset did not clear the fetch, write-back and context state");
    end
    slot_free = 2'b11;
    fill_slot = 0;
    fetched   = last + 1;
    written   = last + 1;
    if (last + 1 < model.mbs.size()) begin
      pre_s1_mbx = 8'(model.mbs[last+1].x);
      pre_s1_mby = 8'(model.mbs[last+1].y);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    int cut_first;
    int cut_last;
    int after_first;
    int cut2_first;
    int cut2_last;
    model = new();

    // Narrowest width with every slice pattern
    model.add_picture(4, 4, SLICE_ONE, 50, 30);
    model.add_picture(4, 3, SLICE_EVERY, 50, 30);
    model.add_picture(4, 5, SLICE_MIDROW, 50, 30);
    model.add_picture(4, 6, SLICE_RANDOM, 50, 30);
    model.add_picture(4, 1, SLICE_ONE, 50, 30);
    // Odd width
    model.add_picture(5, 4, SLICE_RANDOM, 50, 30);
    model.add_picture(5, 3, SLICE_MIDROW, 50, 30);
    model.add_picture(5, 2, SLICE_EVERY, 50, 30);
    // Widest picture, all 256 slots
    model.add_picture(256, 3, SLICE_RANDOM, 30, 12);
    model.add_picture(256, 2, SLICE_MIDROW, 30, 12);
    // Back to narrow, so row 0 must ignore the wide picture's slots
    model.add_picture(4, 3, SLICE_ONE, 50, 30);
    model.add_picture(5, 2, SLICE_ONE, 50, 30);
    // MBs dropped after their fetch, so their neighbors lose them
    model.add_picture(4, 6, SLICE_ONE, 50, 30, 15);
    model.add_picture(5, 5, SLICE_RANDOM, 50, 30, 10);
    model.add_picture(256, 2, SLICE_ONE, 30, 12, 5);
    // Stage 1 ahead of stage 2, with the top, top-right and top-left MB still to write back
    model.add_picture_run(4, 3, 1, 3);
    model.add_picture_run(4, 3, 3, 4);
    model.add_picture_run(4, 3, 1, 4);
    // Slot 4 of a picture two back, same parity and row, must not stand in for a dropped MB
    model.add_picture(6, 1, SLICE_ONE, 50, 30);
    model.add_picture(4, 2, SLICE_ONE, 50, 30);
    model.add_picture(6, 2, SLICE_ONE, 50, 30, 0, 4, 0);
    // Slot 0 must not stand in for the top-right of column 255
    model.add_picture(256, 2, SLICE_ONE, 30, 12, 0, 0, 1);
    // Cut by a reset in a write-back, then by one in a fetch
    cut_first = model.mbs.size();
    model.add_picture(5, 20, SLICE_RANDOM, 50, 30);
    cut_last   = model.mbs.size() - 1;
    cut2_first = model.mbs.size();
    model.add_picture(256, 2, SLICE_ONE, 50, 30);
    cut2_last   = model.mbs.size() - 1;
    // New pictures from the first cycle after the reset
    after_first = model.mbs.size();
    model.add_picture(4, 4, SLICE_MIDROW, 50, 30);
    model.add_picture(6, 3, SLICE_ONE, 50, 30);
    total = model.mbs.size();
    model.mbs[after_first].late = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run(0, cut_first - 1);
    run_until_reset(cut_first, cut_last, $urandom_range(100, 600), 1'b0);
    run_until_reset(cut2_first, cut2_last, $urandom_range(100, 600), 1'b1);
    prompt = 1'b1;
    run(after_first, total - 1);
    if (first_after_reset != 1) fail("no fetch in the first cycle after reset");
    if (resets_mid_wb == 0 || resets_mid_fetch == 0) fail("resets missed the write-back or fetch");

    $display("tb_nbr: %0d MBs, %0d field checks, %0d top-right and %0d top-left uses", total,
             checks, topright_uses, topleft_uses);
    $display("tb_nbr: %0d write-backs met a fetch; reset hit %0d write-backs and %0d fetches",
             near_collisions, resets_mid_wb, resets_mid_fetch);
    foreach (fetch_first[w]) begin
      $display("tb_nbr: width %0d: %0d fetches done before the previous write-back, %0d MBs \
arrived after it", w,
               fetch_first[w], arrive_after[w]);
      if (fetch_first[w] == 0) fail($sformatf("width %0d never fetched before a write-back", w));
      if (arrive_after[w] == 0) fail($sformatf("width %0d never arrived after a write-back", w));
    end
    if (!fetch_first.exists(4) || !fetch_first.exists(5) || !fetch_first.exists(256)) begin
      fail("not all three widths ran");
    end
    if (near_collisions == 0) fail("no write-back met a fetch");
    $display("tb_nbr: %0d neighbors lost to dropped MBs, %0d corners read by the fetch",
             model.suppressed, corner_from_fetch);
    $display("tb_nbr: write-backs forwarded to a fetch that ran ahead: B %0d, C %0d, D %0d",
             forwards[0], forwards[1], forwards[2]);
    if (model.suppressed == 0 || corner_from_fetch == 0 || forwards[0] == 0 || forwards[1] == 0 ||
        forwards[2] == 0) begin
      fail("dropped MBs never mattered");
    end
    if (topright_uses == 0 || topleft_uses == 0) fail("corner or top-right never checked");

    $display("tb_nbr: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) $display("tb_nbr: PASS");
    else $fatal(1, "tb_nbr: FAIL with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_nbr: watchdog expired");
  end

endmodule
