// =============================================================================
// tb_ipred.sv : unit testbench of the intra predictor
// =============================================================================

module tb_ipred;
  import tq_model_pkg::*;

  localparam int PRED_LAT = 1;
  localparam int READY_TIMEOUT = 64;
  localparam int MBS = 240;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         cost_mb_start;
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
  wire          ipred_ready;
  logic         cost_ipl_valid;
  logic         cost_ipl_i16;
  logic [  3:0] cost_ipl_mode;
  logic [  3:0] cost_ipl_blk;
  wire          ipred_l_valid;
  wire  [127:0] ipred_l_pred;
  logic         cost_ip_commit;
  logic [  3:0] cost_ip_commit_blk;
  logic [127:0] cost_ip_commit_rec;
  logic         inter_ipc_valid;
  logic [  1:0] inter_ipc_mode;
  logic [  2:0] inter_ipc_blk;
  wire          ipred_c_valid;
  wire  [127:0] ipred_c_pred;

  tq_ipred dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cost_mb_start     (cost_mb_start),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_topright_y    (nbr_topright_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_top_cb        (nbr_top_cb),
      .nbr_top_cr        (nbr_top_cr),
      .nbr_left_cb       (nbr_left_cb),
      .nbr_left_cr       (nbr_left_cr),
      .nbr_topleft_cb    (nbr_topleft_cb),
      .nbr_topleft_cr    (nbr_topleft_cr),
      .ipred_ready       (ipred_ready),
      .cost_ipl_valid    (cost_ipl_valid),
      .cost_ipl_i16      (cost_ipl_i16),
      .cost_ipl_mode     (cost_ipl_mode),
      .cost_ipl_blk      (cost_ipl_blk),
      .ipred_l_valid     (ipred_l_valid),
      .ipred_l_pred      (ipred_l_pred),
      .cost_ip_commit    (cost_ip_commit),
      .cost_ip_commit_blk(cost_ip_commit_blk),
      .cost_ip_commit_rec(cost_ip_commit_rec),
      .inter_ipc_valid   (inter_ipc_valid),
      .inter_ipc_mode    (inter_ipc_mode),
      .inter_ipc_blk     (inter_ipc_blk),
      .ipred_c_valid     (ipred_c_valid),
      .ipred_c_pred      (ipred_c_pred)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Context and expectations
  // ---------------------------------------------------------------------------
  int mb_top[20];
  int mb_left[16];
  int mb_topleft;
  int mb_av;
  int c_top[2][8];
  int c_left[2][8];
  int c_topleft[2];
  int rec[256];

  typedef struct {
    longint     due;
    string      name;
    bit [127:0] pred;
  } pred_item_t;

  pred_item_t luma_queue[$];
  pred_item_t chroma_queue[$];

  typedef struct {
    bit commit;
    bit i16;
    int mode;
    int blk;
  } luma_op_t;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int combos_seen[16];
  int plane_extreme = 0;
  int resets = 0;
  bit rst_n_released_now = 1'b0;

  function automatic void fail(string text);
    failed++;
    $error("cycle %0d %s", cycle, text);
  endfunction

  function automatic bit [127:0] pack_block(int value[16]);
    bit [127:0] packed_value;
    for (int i = 0; i < 16; i++) packed_value[8*i+:8] = value[i][7:0];
    return packed_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Context generation
  // ---------------------------------------------------------------------------
  // style 0 random, 1 top 255 left 0, 2 top 0 left 255, 3 alternating 0/255
  // edges, 4 steep ramps in opposite directions
  function automatic int edge_sample(int style, bit is_top, int index);
    case (style)
      1: return is_top ? 255 : 0;
      2: return is_top ? 0 : 255;
      3: return ((index % 2) == (is_top ? 0 : 1)) ? 255 : 0;
      4: return is_top ? clip(0, 255, 16 * index) : clip(0, 255, 255 - 16 * index);
      default: return $urandom_range(0, 255);
    endcase
  endfunction

  function automatic void new_context(int av, int style);
    for (int i = 0; i < 20; i++) mb_top[i] = edge_sample(style, 1'b1, i);
    for (int i = 0; i < 16; i++) mb_left[i] = edge_sample(style, 1'b0, i);
    mb_topleft = (style == 0) ? $urandom_range(0, 255) : (style == 2 || style == 4) ? 255 : 0;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 8; i++) begin
        c_top[c][i] = edge_sample(style, 1'b1, (c == 0) ? i : 7 - i);
        c_left[c][i] = edge_sample(style, 1'b0, (c == 0) ? i : 7 - i);
      end
      c_topleft[c] = (style == 0) ? $urandom_range(0, 255) : 255 * c;
    end
    mb_av = av;
    for (int i = 0; i < 256; i++) rec[i] = 0;
  endfunction

  task automatic drive_context();
    nbr_avail = 4'(mb_av);
    for (int i = 0; i < 16; i++) begin
      nbr_top_y[8*i+:8] = 8'(mb_top[i]);
      nbr_left_y[8*i+:8] = 8'(mb_left[i]);
    end
    for (int i = 0; i < 4; i++) nbr_topright_y[8*i+:8] = 8'(mb_top[16+i]);
    nbr_topleft_y = 8'(mb_topleft);
    for (int i = 0; i < 8; i++) begin
      nbr_top_cb[8*i+:8] = 8'(c_top[0][i]);
      nbr_top_cr[8*i+:8] = 8'(c_top[1][i]);
      nbr_left_cb[8*i+:8] = 8'(c_left[0][i]);
      nbr_left_cr[8*i+:8] = 8'(c_left[1][i]);
    end
    nbr_topleft_cb = 8'(c_topleft[0]);
    nbr_topleft_cr = 8'(c_topleft[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Expected predictions
  // ---------------------------------------------------------------------------
  function automatic bit [127:0] expect_luma(bit i16, int mode, int blk);
    int pred[16];
    if (i16) begin
      int top[16];
      int pred16[256];
      for (int i = 0; i < 16; i++) top[i] = mb_top[i];
      pred_i16(mode, top, mb_left, mb_topleft, mb_av, pred16);
      take_block(pred16, 16, BLK_RASTER[blk], pred);
    end else begin
      int top[8], left[4], topleft, av;
      i4_neighbors(mb_top, mb_left, mb_topleft, mb_av, rec, blk, top, left, topleft, av);
      pred_i4(mode, top, left, topleft, av, pred);
    end
    return pack_block(pred);
  endfunction

  function automatic bit [127:0] expect_chroma(int mode, int blk);
    int pred64[64];
    int plane[256];
    int pred[16];
    int comp = blk / 4;
    pred_chroma(mode, c_top[comp], c_left[comp], c_topleft[comp], mb_av, pred64);
    for (int i = 0; i < 256; i++) plane[i] = (i < 64) ? pred64[i] : 0;
    take_block(plane, 8, blk % 4, pred);
    return pack_block(pred);
  endfunction

  function automatic bit i4_available(int mode, int blk);
    int top[8], left[4], topleft, av;
    i4_neighbors(mb_top, mb_left, mb_topleft, mb_av, rec, blk, top, left, topleft, av);
    return i4_mode_ok(mode, av);
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, one call per cycle
  // ---------------------------------------------------------------------------
  task automatic check_port(string port, bit valid, bit [127:0] data, ref pred_item_t queue[$]);
    if (valid) begin
      if (queue.size() == 0) fail($sformatf("unexpected %s valid", port));
      else begin
        pred_item_t item = queue.pop_front();
        if (item.due != cycle) fail($sformatf("%s %s at latency %0d", port, item.name,
                                              cycle - item.due + PRED_LAT));
        if (data === item.pred) passed++;
        else fail($sformatf("%s %s: seen %h, expected %h", port, item.name, data, item.pred));
      end
    end else if (queue.size() != 0 && queue[0].due <= cycle) begin
      fail($sformatf("%s %s missing", port, queue[0].name));
      void'(queue.pop_front());
    end
  endtask

  task automatic next_cycle();
    // outputs are checked and inputs driven on the falling edge
    @(posedge clk);
    cycle++;
    @(negedge clk);
    check_port("luma", ipred_l_valid, ipred_l_pred, luma_queue);
    check_port("chroma", ipred_c_valid, ipred_c_pred, chroma_queue);
    cost_mb_start = 1'b0;
    cost_ipl_valid = 1'b0;
    cost_ipl_i16 = 1'($urandom);
    cost_ipl_mode = 4'($urandom);
    cost_ipl_blk = 4'($urandom);
    cost_ip_commit = 1'b0;
    cost_ip_commit_blk = 4'($urandom);
    cost_ip_commit_rec = {4{32'($urandom)}};
    inter_ipc_valid = 1'b0;
    inter_ipc_mode = 2'($urandom);
    inter_ipc_blk = 3'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // One MB
  // ---------------------------------------------------------------------------
  // Reset in mid-MB: outputs and ipred_ready stay low while it is asserted
  // and pending predictions are lost. The caller starts the next MB in the
  // first cycle after the release.
  task automatic reset_now();
    rst_n = 1'b0;
    cost_mb_start = 1'b0;
    cost_ipl_valid = 1'b0;
    cost_ip_commit = 1'b0;
    inter_ipc_valid = 1'b0;
    luma_queue.delete();
    chroma_queue.delete();
    repeat (3) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      if (ipred_l_valid !== 1'b0 || ipred_c_valid !== 1'b0 || ipred_ready !== 1'b0)
        fail("output high in reset");
      else passed++;
    end
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic run_mb(int av, int style, int busy_percent, int reset_after = -1);
    luma_op_t i16_ops[$];
    int i16_modes[$];
    int chroma_ops[$];
    int chroma_modes[$];
    int blk = 0;
    int i4_modes[$];
    bit commit_due = 1'b0;
    int waited = 0;
    bit i16_done = 1'b0;

    new_context(av, style);
    if (!rst_n_released_now) next_cycle();
    rst_n_released_now = 1'b0;
    drive_context();
    cost_mb_start = 1'b1;
    do begin
      next_cycle();
      waited++;
      if (waited > READY_TIMEOUT) begin
        fail("ipred_ready missing");
        return;
      end
    end while (!ipred_ready);

    // luma 16x16 requests first, the modes in random order and the blocks of a
    // mode in raster order, as the sequencers issue them
    for (int mode = 0; mode < 4; mode++)
      if (i16_mode_ok(mode, mb_av)) i16_modes.insert($urandom_range(0, i16_modes.size()), mode);
    foreach (i16_modes[m])
      for (int r = 0; r < 16; r++)
        for (int b = 0; b < 16; b++)
          if (BLK_RASTER[b] == r) begin
            luma_op_t op;
            op.commit = 1'b0;
            op.i16 = 1'b1;
            op.mode = i16_modes[m];
            op.blk = b;
            i16_ops.push_back(op);
          end
    // chroma jobs likewise, blocks 0 to 7 of one mode each
    for (int mode = 0; mode < 4; mode++)
      if (chroma_mode_ok(mode, mb_av))
        chroma_modes.insert($urandom_range(0, chroma_modes.size()), mode);
    foreach (chroma_modes[m]) for (int b = 0; b < 8; b++) chroma_ops.push_back(8 * chroma_modes[m] + b);

    while (blk < 16 || chroma_ops.size() != 0 || i16_ops.size() != 0) begin
      bit luma_busy;
      bit chroma_busy;
      if (reset_after-- == 0) begin
        reset_now();
        rst_n_released_now = 1'b1;
        return;
      end
      luma_busy = $urandom_range(0, 99) < busy_percent;
      chroma_busy = $urandom_range(0, 99) < busy_percent;

      if (luma_busy && i16_ops.size() != 0) begin
        luma_op_t op = i16_ops.pop_front();
        pred_item_t item;
        cost_ipl_valid = 1'b1;
        cost_ipl_i16 = 1'b1;
        cost_ipl_mode = 4'(op.mode);
        cost_ipl_blk = 4'(op.blk);
        item.due = cycle + PRED_LAT;
        item.name = $sformatf("I16 mode %0d blk %0d av %h", op.mode, op.blk, mb_av);
        item.pred = expect_luma(1'b1, op.mode, op.blk);
        luma_queue.push_back(item);
      end else if (luma_busy && blk < 16) begin
        if (commit_due) begin
          int value[16];
          int raster = BLK_RASTER[blk];
          for (int i = 0; i < 16; i++) value[i] = $urandom_range(0, 255);
          cost_ip_commit = 1'b1;
          cost_ip_commit_blk = 4'(blk);
          cost_ip_commit_rec = pack_block(value);
          put_block(rec, 16, raster, value);
          commit_due = 1'b0;
          blk++;
        end else begin
          pred_item_t item;
          int mode;
          if (i4_modes.size() == 0)
            for (int m = 0; m < 9; m++)
              if (i4_available(m, blk)) i4_modes.insert($urandom_range(0, i4_modes.size()), m);
          mode = i4_modes.pop_front();
          cost_ipl_valid = 1'b1;
          cost_ipl_i16 = 1'b0;
          cost_ipl_mode = 4'(mode);
          cost_ipl_blk = 4'(blk);
          item.due = cycle + PRED_LAT;
          item.name = $sformatf("I4 mode %0d blk %0d av %h", mode, blk, mb_av);
          item.pred = expect_luma(1'b0, mode, blk);
          luma_queue.push_back(item);
          if (i4_modes.size() == 0) commit_due = 1'b1;
        end
      end

      if (chroma_busy && chroma_ops.size() != 0) begin
        int op = chroma_ops.pop_front();
        pred_item_t item;
        inter_ipc_valid = 1'b1;
        inter_ipc_mode = 2'(op / 8);
        inter_ipc_blk = 3'(op % 8);
        item.due = cycle + PRED_LAT;
        item.name = $sformatf("chroma mode %0d blk %0d av %h", op / 8, op % 8, mb_av);
        item.pred = expect_chroma(op / 8, op % 8);
        chroma_queue.push_back(item);
      end
      next_cycle();
    end
    next_cycle();
    combos_seen[av]++;
    if (style != 0 && av == 'hF) plane_extreme++;
  endtask

  initial begin
    cost_mb_start = 1'b0;
    cost_ipl_valid = 1'b0;
    cost_ip_commit = 1'b0;
    inter_ipc_valid = 1'b0;
    new_context(0, 0);
    drive_context();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    next_cycle();

    // every availability combination, requests every cycle
    for (int av = 0; av < 16; av++) run_mb(av, 0, 100);
    // extreme edges for plane, with all neighbors and with parts missing
    for (int style = 1; style < 5; style++) begin
      run_mb('hF, style, 100);
      run_mb('h7, style, 100);
      run_mb($urandom_range(0, 15), style, 70);
    end
    // resets inside MBs, each followed by an MB start in the first cycle
    for (int n = 0; n < 6; n++) begin
      run_mb($urandom_range(0, 15), 0, 100, $urandom_range(0, 120));
      run_mb($urandom_range(0, 15), 0, 100);
    end
    // random traffic with gaps
    for (int n = 0; n < MBS; n++) run_mb($urandom_range(0, 15), $urandom_range(0, 9) < 8 ? 0 : $urandom_range(1, 4),
                                         $urandom_range(0, 1) ? 100 : 60);
    repeat (4) next_cycle();

    for (int av = 0; av < 16; av++)
      if (combos_seen[av] == 0) fail($sformatf("availability %h never run", av));
    if (plane_extreme == 0) fail("no extreme plane context run");
    $display("resets in traffic %0d, extreme plane MBs %0d", resets, plane_extreme);
    if (resets == 0) fail("no reset in traffic");
    if (luma_queue.size() != 0 || chroma_queue.size() != 0) fail("predictions left over at the end");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ipred failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ipred watchdog expired after %0d cycles", WATCHDOG);
  end
endmodule
