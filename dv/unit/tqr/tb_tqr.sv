// =============================================================================
// tb_tqr.sv : unit testbench of the TQR loop
// =============================================================================

module tb_tqr;
  import tq_model_pkg::*;

  localparam int LEV_LAT = 5;
  localparam int REC_LAT = 10;
  localparam int DC_TIMEOUT = 200;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         in_valid;
  logic [ 15:0] in_tag;
  logic         in_pass2;
  logic [  1:0] in_dcmode;
  logic         in_slot;
  logic [  3:0] in_blk;
  logic [127:0] in_pred;
  logic [127:0] in_src;
  logic [255:0] in_mf;
  logic [255:0] in_ls;
  logic [  5:0] in_qp;
  logic [  7:0] in_round;
  wire          lev_valid;
  wire  [ 15:0] lev_tag;
  wire          lev_pass2;
  wire  [255:0] lev;
  wire          rec_valid;
  wire  [ 15:0] rec_tag;
  wire  [127:0] rec;
  wire  [143:0] rec_diff;
  wire          dc_valid;
  wire          dc_slot;
  wire          dc_comp;
  wire  [ 15:0] dc_tag;
  wire  [255:0] dc_lev;

  tq_tqr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_pass2 (in_pass2),
      .in_dcmode(in_dcmode),
      .in_slot  (in_slot),
      .in_blk   (in_blk),
      .in_pred  (in_pred),
      .in_src   (in_src),
      .in_mf    (in_mf),
      .in_ls    (in_ls),
      .in_qp    (in_qp),
      .in_round (in_round),
      .lev_valid(lev_valid),
      .lev_tag  (lev_tag),
      .lev_pass2(lev_pass2),
      .lev      (lev),
      .rec_valid(rec_valid),
      .rec_tag  (rec_tag),
      .rec      (rec),
      .rec_diff (rec_diff),
      .dc_valid (dc_valid),
      .dc_slot  (dc_slot),
      .dc_comp  (dc_comp),
      .dc_tag   (dc_tag),
      .dc_lev   (dc_lev)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     due;
    bit [15:0]  tag;
    bit         pass2;
    bit [255:0] lev;
    bit [127:0] rec;
    bit [143:0] diff;
  } out_item_t;

  typedef struct {
    bit         pending;
    longint     since;
    bit [15:0]  tag;
    bit [255:0] lev;
  } dc_item_t;

  out_item_t lev_queue[$];
  out_item_t rec_queue[$];
  dc_item_t  dc_expect[2][2];  // [slot][component]

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  // stimulus coverage
  int interleaved = 0;
  int luma_groups = 0;
  int chroma_groups = 0;
  int qp_zero = 0;
  int qp_max = 0;
  int extreme_blocks = 0;
  int back_to_back = 0;
  int early_pass2 = 0;
  int resets = 0;
  longint last_send = -2;

  function automatic void check_bits(string name, bit [255:0] seen, bit [255:0] expected);
    if (seen === expected) passed++;
    else begin
      failed++;
      $error("cycle %0d %s: seen %h, expected %h", cycle, name, seen, expected);
    end
  endfunction

  function automatic void fail(string text);
    failed++;
    $error("cycle %0d %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Groups of two-pass blocks
  // ---------------------------------------------------------------------------
  // One DC job in one slot: luma (16 blocks) or chroma (Cb 0-3, Cr 4-7).
  // Quantizer inputs are drawn per component.
  class tqr_group;
    int slot;
    int dcmode;
    int count;
    int src[16][16];
    int pred[16][16];
    int mf[2][16];
    int ls[2][16];
    int qp[2];
    int round[2];
    int order[16];
    int order2[16];
    int sent1;
    int sent2;
    bit dc_done[2];
    longint dc_cycle[2];
    int dc_value[16];
    int tag_base;
  endclass

  tqr_group groups[2];
  bit group_live[2];
  tq_bank_cfg cfg;
  int next_tag = 0;

  function automatic void random_block(output int src[16], output int pred[16]);
    int style = $urandom_range(0, 9);
    for (int i = 0; i < 16; i++) begin
      case (style)
        0: begin src[i] = 255; pred[i] = 0; end
        1: begin src[i] = 0; pred[i] = 255; end
        2: begin
          src[i] = ((i + i / 4) % 2 == 0) ? 255 : 0;
          pred[i] = 255 - src[i];
        end
        3: begin
          src[i] = $urandom_range(0, 255);
          pred[i] = src[i];
        end
        4: begin
          src[i] = $urandom_range(100, 140);
          pred[i] = $urandom_range(100, 140);
        end
        default: begin
          src[i] = $urandom_range(0, 255);
          pred[i] = $urandom_range(0, 255);
        end
      endcase
    end
  endfunction

  function automatic void random_params(output int mf[16], output int ls[16], output int qp,
                                       output int round);
    int pick = $urandom_range(0, 9);
    int list = $urandom_range(0, 5);
    if (pick == 0) qp = 0;
    else if (pick == 1) qp = 51;
    else qp = $urandom_range(0, 51);
    round = $urandom_range(0, 255);
    if ($urandom_range(0, 7) == 0) begin
      // any table value firmware could load
      for (int i = 0; i < 16; i++) begin
        mf[i] = $urandom_range(0, 65535);
        ls[i] = $urandom_range(0, 255) * $urandom_range(0, 255);
      end
    end else begin
      for (int i = 0; i < 16; i++) begin
        mf[i] = cfg.mf[list][qp%6][i];
        ls[i] = cfg.ls(list, qp, i);
      end
    end
  endfunction

  function automatic bit [127:0] pack_pixels(int value[16]);
    bit [127:0] packed_value;
    for (int i = 0; i < 16; i++) packed_value[8*i+:8] = value[i][7:0];
    return packed_value;
  endfunction

  function automatic bit [255:0] pack_levels(int value[16]);
    bit [255:0] packed_value;
    for (int i = 0; i < 16; i++) packed_value[16*i+:16] = value[i][15:0];
    return packed_value;
  endfunction

  function automatic void shuffle(ref int order[16], input int count);
    for (int k = count - 1; k > 0; k--) begin
      int j = $urandom_range(0, k);
      int swap = order[k];
      order[k] = order[j];
      order[j] = swap;
    end
  endfunction

  function automatic tqr_group new_group(int slot, int dcmode);
    tqr_group g = new();
    g.slot = slot;
    g.dcmode = dcmode;
    g.count = (dcmode == 1) ? 16 : 8;
    for (int b = 0; b < g.count; b++) random_block(g.src[b], g.pred[b]);
    random_params(g.mf[0], g.ls[0], g.qp[0], g.round[0]);
    if (dcmode == 2) random_params(g.mf[1], g.ls[1], g.qp[1], g.round[1]);
    for (int b = 0; b < 16; b++) begin
      g.order[b] = b;
      g.order2[b] = b;
    end
    // Block order is free inside each pass, and chroma components may mix.
    if ($urandom_range(0, 3) == 0) shuffle(g.order, g.count);
    if ($urandom_range(0, 3) == 0) shuffle(g.order2, g.count);
    g.sent1 = 0;
    g.sent2 = 0;
    g.dc_done = '{1'b0, 1'b0};
    return g;
  endfunction

  // Expected DC path result of one collector.
  function automatic void expect_dc(tqr_group g, int comp, bit [15:0] tag);
    bit [255:0] packed_value = 0;
    int first = (g.dcmode == 1) ? 0 : 4 * comp;
    if (g.dcmode == 1) begin
      int c[16], z[16], dc[16];
      for (int b = 0; b < 16; b++) c[b] = block_dc(g.src[b], g.pred[b]);
      luma_dc(c, g.mf[0][0], g.ls[0][0], g.qp[0], g.round[0], z, dc);
      for (int b = 0; b < 16; b++) begin
        packed_value[16*b+:16] = z[b][15:0];
        g.dc_value[b] = dc[b];
      end
    end else begin
      int c[4], z[4], dc[4];
      for (int b = 0; b < 4; b++) c[b] = block_dc(g.src[first+b], g.pred[first+b]);
      chroma_dc(c, g.mf[comp][0], g.ls[comp][0], g.qp[comp], g.round[comp], z, dc);
      for (int b = 0; b < 4; b++) begin
        packed_value[16*b+:16] = z[b][15:0];
        g.dc_value[first+b] = dc[b];
      end
    end
    if (dc_expect[g.slot][comp].pending) fail("DC expectation overwritten");
    dc_expect[g.slot][comp].pending = 1'b1;
    dc_expect[g.slot][comp].since = cycle;
    dc_expect[g.slot][comp].tag = tag;
    dc_expect[g.slot][comp].lev = packed_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    in_valid  = 1'b0;
    in_tag    = 16'($urandom);
    in_pass2  = 1'($urandom);
    in_dcmode = 2'($urandom);
    in_slot   = 1'($urandom);
    in_blk    = 4'($urandom);
    in_pred   = {4{32'($urandom)}};
    in_src    = {4{32'($urandom)}};
    in_mf     = {8{32'($urandom)}};
    in_ls     = {8{32'($urandom)}};
    in_qp     = 6'($urandom);
    in_round  = 8'($urandom);
  endtask

  task automatic send(int src[16], int pred[16], int mf[16], int ls[16], int qp, int round,
                      int dcmode, int slot, int blk, bit pass2, int dc_value);
    out_item_t item;
    int lev_model[16], rec_model[16];
    bit [15:0] tag = 16'(next_tag);
    int pred_used[16];
    next_tag++;
    pred_used = pred;
    if (qp == 0) qp_zero++;
    if (qp == 51) qp_max++;
    if (src[0] - pred[0] == 255 || src[0] - pred[0] == -255) extreme_blocks++;
    if (last_send == cycle - 1) back_to_back++;
    last_send = cycle;

    in_valid  = 1'b1;
    in_tag    = tag;
    in_pass2  = pass2;
    in_dcmode = 2'(dcmode);
    in_slot   = 1'(slot);
    in_blk    = 4'(blk);
    in_src    = pack_pixels(src);
    in_mf     = pack_levels(mf);
    in_ls     = pack_levels(ls);
    in_qp     = 6'(qp);
    in_round  = 8'(round);
    // pass 2 takes the stored prediction, so the port carries noise then
    if (pass2) in_pred = {4{32'($urandom)}};
    else in_pred = pack_pixels(pred);

    tqr_block(src, pred_used, mf, ls, qp, round, dcmode != 0, dc_value, lev_model, rec_model);
    item.tag = tag;
    item.pass2 = pass2;
    item.lev = pack_levels(lev_model);
    item.rec = pack_pixels(rec_model);
    for (int i = 0; i < 16; i++) item.diff[9*i+:9] = 9'(rec_model[i] - src[i]);
    item.due = cycle + LEV_LAT;
    lev_queue.push_back(item);
    if (dcmode == 0 || pass2) begin
      item.due = cycle + REC_LAT;
      rec_queue.push_back(item);
    end
  endtask

  task automatic send_single();
    int src[16], pred[16], mf[16], ls[16], qp, round;
    random_block(src, pred);
    random_params(mf, ls, qp, round);
    send(src, pred, mf, ls, qp, round, 0, $urandom_range(0, 1), $urandom_range(0, 15), 1'b0, 0);
  endtask

  // Whether the next pass-2 block of a group may go now, which is from the
  // cycle after its collector's dc_valid.
  function automatic bit pass2_ready(tqr_group g);
    int comp;
    if (g.sent2 >= g.count) return 1'b0;
    comp = (g.dcmode == 2 && g.order2[g.sent2] >= 4) ? 1 : 0;
    return g.dc_done[comp] && cycle > g.dc_cycle[comp];
  endfunction

  function automatic bit group_can_send(tqr_group g);
    return g.sent1 < g.count || pass2_ready(g);
  endfunction

  task automatic send_group_block(tqr_group g);
    int b, comp;
    tqr_group other = groups[1-g.slot];
    if (g.sent1 < g.count && group_live[1-g.slot] && other.sent1 == other.count) interleaved++;
    if (g.sent1 == 0) begin
      if (g.dcmode == 1) luma_groups++;
      else chroma_groups++;
    end
    if (g.sent1 < g.count && !(pass2_ready(g) && $urandom_range(0, 1) == 0)) begin
      b = g.order[g.sent1];
      comp = (g.dcmode == 2 && b >= 4) ? 1 : 0;
      send(g.src[b], g.pred[b], g.mf[comp], g.ls[comp], g.qp[comp], g.round[comp], g.dcmode,
           g.slot, b, 1'b0, 0);
      g.sent1++;
      // collector full after the last block of a component
      if (g.dcmode == 1 && g.sent1 == 16) expect_dc(g, 0, 16'(next_tag - 1));
      if (g.dcmode == 2) begin
        int seen_comp = 0;
        for (int k = 0; k < g.sent1; k++) if ((g.order[k] >= 4) == (comp == 1)) seen_comp++;
        if (seen_comp == 4) expect_dc(g, comp, 16'(next_tag - 1));
      end
    end else begin
      b = g.order2[g.sent2];
      comp = (g.dcmode == 2 && b >= 4) ? 1 : 0;
      if (g.sent1 < g.count) early_pass2++;
      send(g.src[b], g.pred[b], g.mf[comp], g.ls[comp], g.qp[comp], g.round[comp], g.dcmode,
           g.slot, b, 1'b1, g.dc_value[b]);
      g.sent2++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output checks, one call per cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    if (lev_valid) begin
      if (lev_queue.size() == 0) fail("unexpected lev_valid");
      else begin
        out_item_t item = lev_queue.pop_front();
        if (item.due != cycle) fail($sformatf("lev of tag %0d at latency %0d", item.tag,
                                              cycle - item.due + LEV_LAT));
        check_bits($sformatf("lev_tag of tag %0d", item.tag), lev_tag, item.tag);
        check_bits($sformatf("lev_pass2 of tag %0d", item.tag), lev_pass2, item.pass2);
        check_bits($sformatf("lev of tag %0d", item.tag), lev, item.lev);
      end
    end else if (lev_queue.size() != 0 && lev_queue[0].due <= cycle) begin
      fail($sformatf("lev of tag %0d missing", lev_queue[0].tag));
      void'(lev_queue.pop_front());
    end

    if (rec_valid) begin
      if (rec_queue.size() == 0) fail("unexpected rec_valid");
      else begin
        out_item_t item = rec_queue.pop_front();
        if (item.due != cycle) fail($sformatf("rec of tag %0d at latency %0d", item.tag,
                                              cycle - item.due + REC_LAT));
        check_bits($sformatf("rec_tag of tag %0d", item.tag), rec_tag, item.tag);
        check_bits($sformatf("rec of tag %0d", item.tag), rec, item.rec);
        check_bits($sformatf("rec_diff of tag %0d", item.tag), rec_diff, item.diff);
      end
    end else if (rec_queue.size() != 0 && rec_queue[0].due <= cycle) begin
      fail($sformatf("rec of tag %0d missing", rec_queue[0].tag));
      void'(rec_queue.pop_front());
    end

    if (dc_valid) begin
      int slot = dc_slot;
      int comp = dc_comp;
      if (!dc_expect[slot][comp].pending)
        fail($sformatf("unexpected dc_valid slot %0d comp %0d", slot, comp));
      else begin
        check_bits($sformatf("dc_tag slot %0d comp %0d", slot, comp), dc_tag,
                   dc_expect[slot][comp].tag);
        if (groups[slot].dcmode == 2)
          check_bits($sformatf("chroma dc_lev slot %0d comp %0d", slot, comp),
                     {192'd0, dc_lev[63:0]}, dc_expect[slot][comp].lev);
        else
          check_bits($sformatf("luma dc_lev slot %0d", slot), dc_lev, dc_expect[slot][comp].lev);
        dc_expect[slot][comp].pending = 1'b0;
        groups[slot].dc_done[comp] = 1'b1;
        groups[slot].dc_cycle[comp] = cycle;
      end
    end
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 2; c++)
        if (dc_expect[s][c].pending && cycle - dc_expect[s][c].since > DC_TIMEOUT) begin
          fail($sformatf("dc_valid of slot %0d comp %0d missing", s, c));
          dc_expect[s][c].pending = 1'b0;
          groups[s].dc_done[c] = 1'b1;
          groups[s].dc_cycle[c] = cycle;
        end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Each cycle sends at most one block: a single-pass block or the next
  // block of a live group. idle_percent sets the share of empty cycles.
  task automatic run_traffic(int cycles, int idle_percent, int group_percent, int dcmode_mix);
    for (int n = 0; n < cycles; n++) begin
      int choice[$];
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
      idle_inputs();

      // open groups in free slots
      for (int s = 0; s < 2; s++)
        if (!group_live[s] && $urandom_range(0, 99) < group_percent) begin
          int dcmode = (dcmode_mix == 0) ? $urandom_range(1, 2) : dcmode_mix;
          groups[s] = new_group(s, dcmode);
          group_live[s] = 1'b1;
        end

      if ($urandom_range(0, 99) < idle_percent) continue;
      for (int s = 0; s < 2; s++) if (group_live[s] && group_can_send(groups[s])) choice.push_back(s);
      if ($urandom_range(0, 3) == 0 || choice.size() == 0) begin
        if (group_percent < 100 || choice.size() == 0) send_single();
      end else begin
        int s = choice[$urandom_range(0, choice.size() - 1)];
        send_group_block(groups[s]);
        if (groups[s].sent2 == groups[s].count) group_live[s] = 1'b0;
      end
    end
  endtask

  // Reset in mid-traffic: outputs stay low while it is asserted, pending
  // results are lost, and a block sent in the first cycle after the release
  // is taken normally.
  task automatic reset_in_traffic();
    @(posedge clk);
    cycle++;
    @(negedge clk);
    check_outputs();
    rst_n = 1'b0;
    idle_inputs();
    lev_queue.delete();
    rec_queue.delete();
    for (int s = 0; s < 2; s++) begin
      group_live[s] = 1'b0;
      for (int c = 0; c < 2; c++) dc_expect[s][c].pending = 1'b0;
    end
    repeat (3) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      if (lev_valid !== 1'b0 || rec_valid !== 1'b0 || dc_valid !== 1'b0) fail("output valid in reset");
      else passed++;
      idle_inputs();
    end
    rst_n = 1'b1;
    send_single();
    resets++;
  endtask

  task automatic drain();
    for (int n = 0; n < REC_LAT + 4 + DC_TIMEOUT; n++) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
      idle_inputs();
      // finish open groups
      for (int s = 0; s < 2; s++)
        if (group_live[s] && group_can_send(groups[s])) begin
          send_group_block(groups[s]);
          if (groups[s].sent2 == groups[s].count) group_live[s] = 1'b0;
          break;
        end
    end
  endtask

  initial begin
    int variant;
    if (!$value$plusargs("VARIANT=%d", variant)) variant = 2 + $urandom_range(0, 1000);
    cfg = new();
    cfg.load_defaults(variant);
    group_live = '{1'b0, 1'b0};
    for (int s = 0; s < 2; s++) begin
      groups[s] = new_group(s, 1);
      for (int c = 0; c < 2; c++) dc_expect[s][c].pending = 1'b0;
    end
    idle_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // single pass back to back
    run_traffic(400, 0, 0, 0);
    // luma DC groups only, then chroma only, then mixed with idle cycles
    run_traffic(1500, 0, 100, 1);
    drain();
    run_traffic(1500, 0, 100, 2);
    drain();
    cfg.load_defaults(0);
    run_traffic(3000, 10, 60, 0);
    drain();
    cfg.load_defaults(1);
    run_traffic(3000, 0, 100, 0);
    drain();
    // resets with groups and single blocks in flight
    for (int n = 0; n < 6; n++) begin
      run_traffic($urandom_range(5, 60), 0, 100, 0);
      reset_in_traffic();
    end
    run_traffic(1000, 0, 100, 0);
    drain();

    if (lev_queue.size() != 0 || rec_queue.size() != 0) fail("outputs left over at the end");
    $display("luma groups %0d, chroma groups %0d, interleaved pass-1 blocks %0d, early pass 2 %0d",
             luma_groups, chroma_groups, interleaved, early_pass2);
    $display("QP 0 blocks %0d, QP 51 blocks %0d, extreme residuals %0d, back-to-back %0d",
             qp_zero, qp_max, extreme_blocks, back_to_back);
    $display("resets in traffic %0d", resets);
    if (luma_groups == 0 || chroma_groups == 0 || interleaved == 0 || qp_zero == 0
        || qp_max == 0 || extreme_blocks == 0 || back_to_back == 0 || resets == 0)
      fail("stimulus coverage incomplete");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tqr failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tqr watchdog expired after %0d cycles", WATCHDOG);
  end
endmodule
