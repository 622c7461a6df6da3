// =============================================================================
// tb_cabac_se_res.sv : unit testbench of the residual block bins
// =============================================================================

module tb_cabac_se_res;

  import tq_cabac_model_pkg::*;

  localparam int NBLK = 27;
  localparam int MBS_DEFAULT = 400;

  // ---------------------------------------------------------------------------
  // DUT and record buffer model
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic         res_clear = 1'b0;
  logic         res_arm = 1'b0;
  logic         res_prime = 1'b0;
  logic         res_go = 1'b0;
  logic         res_adv = 1'b0;
  logic [  1:0] mb_slot = '0;
  logic         mb_i16 = 1'b0;
  logic [  5:0] mb_cbp = '0;
  logic [431:0] mb_sig = '0;
  logic [107:0] mb_lastpos = '0;
  logic [ 26:0] mb_cbf = '0;
  logic [ 10:0] nbr_cbf_a = '0;
  logic [ 10:0] nbr_cbf_b = '0;
  logic [127:0] rd_data;
  logic         res_rd_valid;
  logic [  1:0] res_rd_slot;
  logic [  5:0] res_rd_beat;
  logic         res_rd_busy;
  logic         res_bin_valid;
  logic         res_bin_val;
  logic [  1:0] res_bin_mode;
  logic [  8:0] res_bin_ctx;
  logic         res_bin_last;

  tq_cabac_se_res dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .res_clear    (res_clear),
      .res_arm      (res_arm),
      .res_prime    (res_prime),
      .res_go       (res_go),
      .res_adv      (res_adv),
      .mb_slot      (mb_slot),
      .mb_i16       (mb_i16),
      .mb_cbp       (mb_cbp),
      .mb_sig       (mb_sig),
      .mb_lastpos   (mb_lastpos),
      .mb_cbf       (mb_cbf),
      .nbr_cbf_a    (nbr_cbf_a),
      .nbr_cbf_b    (nbr_cbf_b),
      .rd_data      (rd_data),
      .res_rd_valid (res_rd_valid),
      .res_rd_slot  (res_rd_slot),
      .res_rd_beat  (res_rd_beat),
      .res_rd_busy  (res_rd_busy),
      .res_bin_valid(res_bin_valid),
      .res_bin_val  (res_bin_val),
      .res_bin_mode (res_bin_mode),
      .res_bin_ctx  (res_bin_ctx),
      .res_bin_last (res_bin_last)
  );

  logic [127:0] rbuf[256];

  always @(posedge clk) begin
    if (res_rd_valid) rd_data <= rbuf[{res_rd_slot, res_rd_beat}];
    else rd_data <= {4{$urandom()}};
  end

  // ---------------------------------------------------------------------------
  // Stimulus state of one MB
  // ---------------------------------------------------------------------------
  int level[NBLK][16];  // record order: zigzag position, chroma DC c0..c3
  bit present[NBLK];
  bit coded[NBLK];
  bit [63:0] allowed_reads;  // beats of the armed slot that may be read
  int passed = 0;
  int failed = 0;
  int bubbles = 0;
  int reads = 0;
  int bad_reads = 0;
  bit full_speed;
  bit counting;

  function automatic int blk_cat(int b);
    if (b == 0) return 0;
    if (b <= 16) return mb_i16 ? 1 : 2;
    if (b <= 18) return 3;
    return 4;
  endfunction

  function automatic int first_pos(int b);
    int c = blk_cat(b);
    return (c == 1 || c == 4) ? 1 : 0;
  endfunction

  function automatic int npos(int b);
    return (blk_cat(b) == 3) ? 4 : 16;
  endfunction

  // one level value, weighted toward small values, limits and the suffix edge
  function automatic int pick_level();
    int r = $urandom_range(0, 99);
    int mag;
    if (r < 45) mag = 1;
    else if (r < 65) mag = $urandom_range(2, 4);
    else if (r < 78) mag = $urandom_range(5, 20);
    else if (r < 86) mag = $urandom_range(13, 17);
    else if (r < 92) mag = $urandom_range(21, 2000);
    else if (r < 96) mag = $urandom_range(2001, 32767);
    else mag = 32767;
    if ($urandom_range(0, 1)) begin
      if (mag == 32767 && $urandom_range(0, 3) == 0) return -32768;
      return -mag;
    end
    return mag;
  endfunction

  task automatic fill_block(int b);
    int style = $urandom_range(0, 9);
    int lo = first_pos(b);
    int n = npos(b);
    for (int p = 0; p < 16; p++) level[b][p] = 0;
    case (style)
      0, 1: ;  // all zero
      2: level[b][lo] = pick_level();  // first position only
      3: level[b][n-1] = pick_level();  // last position only
      4: begin
        level[b][lo]  = pick_level();
        level[b][n-1] = pick_level();
      end
      5, 6: for (int p = lo; p < n; p++) if ($urandom_range(0, 99) < 15) level[b][p] = pick_level();
      7, 8: for (int p = lo; p < n; p++) if ($urandom_range(0, 99) < 90) level[b][p] = pick_level();
      default: begin
        for (int p = lo; p < n; p++) level[b][p] = ($urandom_range(0, 1) ? 32767 : -32768);
      end
    endcase
  endtask

  // coded_block_flag ctxIdxInc of the standard from block coordinates
  function automatic int luma_idx(int x, int y);
    return 8 * (y / 2) + 4 * (x / 2) + 2 * (y % 2) + (x % 2);
  endfunction

  function automatic int cbf_inc(int b);
    int a, t;
    if (b == 0) return nbr_cbf_a[0] + 2 * nbr_cbf_b[0];
    if (b == 17) return nbr_cbf_a[5] + 2 * nbr_cbf_b[5];
    if (b == 18) return nbr_cbf_a[6] + 2 * nbr_cbf_b[6];
    if (b <= 16) begin
      int x, y, idx;
      idx = b - 1;
      x   = 2 * ((idx >> 2) & 1) + (idx & 1);
      y   = 2 * ((idx >> 3) & 1) + ((idx >> 1) & 1);
      a   = (x == 0) ? nbr_cbf_a[1+y] : coded[1+luma_idx(x-1, y)];
      t   = (y == 0) ? nbr_cbf_b[1+x] : coded[1+luma_idx(x, y-1)];
      return a + 2 * t;
    end else begin
      int comp, kx, ky, base, nb;
      comp = (b >= 23);
      base = comp ? 23 : 19;
      nb = comp ? 9 : 7;
      kx = (b - base) % 2;
      ky = (b - base) / 2;
      a = (kx == 0) ? nbr_cbf_a[nb+ky] : coded[base+2*ky+kx-1];
      t = (ky == 0) ? nbr_cbf_b[nb+kx] : coded[base+2*(ky-1)+kx];
      return a + 2 * t;
    end
  endfunction

  task automatic build_mb();
    int chroma;
    mb_slot = $urandom_range(0, 3);
    mb_i16  = $urandom_range(0, 2) == 0;
    chroma  = $urandom_range(0, 2);
    mb_cbp  = {chroma[1:0], 4'($urandom_range(0, 15))};
    if (mb_i16 && mb_cbp[3:0] != 0) mb_cbp[3:0] = 4'hf;
    if (!mb_i16 && mb_cbp == 0) mb_cbp[$urandom_range(0, 3)] = 1'b1;
    nbr_cbf_a = 11'($urandom());
    nbr_cbf_b = 11'($urandom());

    for (int b = 0; b < NBLK; b++) begin
      fill_block(b);
      if (b == 0) present[b] = mb_i16;
      else if (b <= 16) present[b] = mb_cbp[(b-1)/4];
      else if (b <= 18) present[b] = chroma != 0;
      else present[b] = chroma == 2;
    end

    // record beats, with garbage at beats that hold no block
    for (int w = 0; w < 64; w++) rbuf[64*mb_slot+w] = {4{$urandom()}};
    for (int p = 0; p < 16; p++) begin
      rbuf[64*mb_slot+5+p/8][16*(p%8)+:16] = 16'(level[0][p]);
      for (int b = 1; b <= 16; b++) rbuf[64*mb_slot+7+2*(b-1)+p/8][16*(p%8)+:16] = 16'(level[b][p]);
      for (int b = 19; b <= 26; b++)
      rbuf[64*mb_slot+40+2*(b-19)+p/8][16*(p%8)+:16] = 16'(level[b][p]);
    end
    for (int p = 0; p < 4; p++) begin
      rbuf[64*mb_slot+39][16*p+:16]    = 16'(level[17][p]);
      rbuf[64*mb_slot+39][64+16*p+:16] = 16'(level[18][p]);
    end

    // summaries as the record input forms them
    allowed_reads = '0;
    for (int b = 0; b < NBLK; b++) begin
      bit [15:0] m = '0;
      int last = 0;
      for (int p = first_pos(b); p < npos(b); p++) begin
        if (level[b][p] != 0) begin
          m[p] = 1'b1;
          last = p;
        end
      end
      mb_sig[16*b+:16] = m;
      mb_lastpos[4*b+:4] = 4'(last);
      coded[b] = present[b] && (m != 0);
      mb_cbf[b] = coded[b];
      if (coded[b]) begin
        if (b == 0) allowed_reads[6:5] = 2'b11;
        else if (b <= 16) allowed_reads[7+2*(b-1)+:2] = 2'b11;
        else if (b <= 18) allowed_reads[39] = 1'b1;
        else allowed_reads[40+2*(b-19)+:2] = 2'b11;
      end
    end
  endtask

  task automatic expected_bins(ref tqc_bin_t q[$]);
    int list[16];
    for (int b = 0; b < NBLK; b++) begin
      if (!present[b]) continue;
      for (int i = 0; i < 16; i++) list[i] = 0;
      if (blk_cat(b) == 1 || blk_cat(b) == 4) begin
        for (int i = 0; i < 15; i++) list[i] = level[b][i+1];
        tqc_residual::block(blk_cat(b), list, 15, 1'b1, cbf_inc(b), q);
      end else if (blk_cat(b) == 3) begin
        for (int i = 0; i < 4; i++) list[i] = level[b][i];
        tqc_residual::block(3, list, 4, 1'b1, cbf_inc(b), q);
      end else begin
        for (int i = 0; i < 16; i++) list[i] = level[b][i];
        tqc_residual::block(blk_cat(b), list, 16, 1'b1, cbf_inc(b), q);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  tqc_bin_t got[$];
  bit got_last;

  always @(posedge clk) begin
    if (rst_n && res_bin_valid && res_adv) begin
      tqc_bin_t bin;
      bin.val  = res_bin_val;
      bin.mode = res_bin_mode;
      bin.ctx  = res_bin_ctx;
      got.push_back(bin);
      if (res_bin_last) got_last = 1'b1;
    end
    if (rst_n && counting && full_speed && res_go && !got_last && !res_bin_valid) bubbles++;
    if (rst_n && res_rd_valid && counting) begin
      reads++;
      if (res_rd_slot != mb_slot || !allowed_reads[res_rd_beat]) begin
        bad_reads++;
        $error("read of slot %0d beat %0d not needed", res_rd_slot, res_rd_beat);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One MB through arm, prime and go
  // ---------------------------------------------------------------------------
  task automatic run_mb(bit abort_it);
    tqc_bin_t exp[$];
    int cycles = 0;
    int go_at = $urandom_range(3, 12);
    int cut_at = $urandom_range(1, 40);
    bit ok = 1'b1;

    build_mb();
    expected_bins(exp);
    got.delete();
    got_last   = 1'b0;
    full_speed = $urandom_range(0, 1);

    @(negedge clk);
    res_arm  = 1'b1;
    counting = 1'b1;
    @(negedge clk);
    res_arm   = 1'b0;
    res_prime = 1'b1;
    @(negedge clk);
    res_prime = 1'b0;
    while (!got_last) begin
      res_go  = cycles >= go_at;
      res_adv = full_speed ? 1'b1 : ($urandom_range(0, 3) != 0);
      @(negedge clk);
      cycles++;
      if (abort_it && cycles == cut_at) break;
      if (cycles > 20000) begin
        $error("no last bin after %0d cycles", cycles);
        ok = 1'b0;
        break;
      end
    end
    res_go  = 1'b0;
    res_adv = 1'b0;

    if (abort_it) begin
      res_clear = 1'b1;
      @(negedge clk);
      res_clear = 1'b0;
      counting  = 1'b0;
      repeat (2) @(negedge clk);
      return;
    end
    counting = 1'b0;

    if (got.size() != exp.size()) ok = 1'b0;
    for (int i = 0; i < got.size() && i < exp.size(); i++) begin
      if (got[i] !== exp[i]) begin
        if (ok || failed < 5) begin
          $display("bin %0d: expected val %0d mode %0d ctx %0d, got val %0d mode %0d ctx %0d", i,
                   exp[i].val, exp[i].mode, exp[i].ctx, got[i].val, got[i].mode, got[i].ctx);
        end
        ok = 1'b0;
        break;
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("MB mismatch: i16 %0d cbp %0h, %0d bins expected, %0d seen", mb_i16, mb_cbp,
             exp.size(), got.size());
    end
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  initial begin
    int mbs;
    if (!$value$plusargs("mbs=%d", mbs)) mbs = MBS_DEFAULT;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < mbs; n++) begin
      run_mb($urandom_range(0, 19) == 0);
    end
    if (bubbles != 0) begin
      $error("%0d cycles without a bin at full speed", bubbles);
      failed++;
    end
    if (bad_reads != 0) failed++;
    $display("tb_cabac_se_res: %0d reads, %0d bubbles", reads, bubbles);
    $display("tb_cabac_se_res: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
