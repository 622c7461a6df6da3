// =============================================================================
// tq_cost_i16.v : intra 16x16 mode sequencer and decision
// =============================================================================

module tq_cost_i16 (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          mb_setup,
    input  wire          luma_go,
    input  wire          i16_stop,
    input  wire [   7:0] i16_list,
    input  wire [   2:0] i16_count,
    input  wire [  15:0] mb_i16_bits,
    input  wire          avail_a,
    input  wire          avail_b,
    input  wire [  19:0] nbr_top_nz,
    input  wire [  19:0] nbr_left_nz,
    input  wire [  15:0] ws_lambda,
    input  wire [2719:0] ws_token,
    input  wire          pool_la_valid,
    input  wire [   2:0] pool_la_id,
    // unit results
    input  wire          dc_valid,
    input  wire          dc_slot,
    input  wire          rate_valid,
    input  wire [  15:0] rate_tag,
    input  wire [   4:0] rate_tc,
    input  wire [  15:0] rate_rest,
    input  wire [  15:0] rate_bits,
    input  wire [   1:0] ssd_slot_hot,
    input  wire [  25:0] ssd_sum,
    // issue
    output wire          i16_issue,
    output wire          i16_take,
    output wire          i16_iss_pass2,
    output wire          i16_iss_slot,
    output wire [   1:0] i16_iss_mode,
    output wire [   3:0] i16_iss_blk,
    output reg           i16_run,
    output reg           i16_issue_done,
    output wire          i16_done,
    output wire [   5:0] i16_lev_bufs,
    output wire [   5:0] i16_rec_bufs,
    // results
    output reg  [   7:0] i16_free,
    output reg  [  31:0] best16_cost,
    output reg  [   1:0] best16_mode,
    output reg  [   2:0] best16_buf,
    output wire [  79:0] best16_counts,
    output reg           final_valid_p4,
    output reg           final_slot_p4,
    output reg  [  31:0] final_cost_p4,
    output reg  [   3:0] fin_mode,
    output reg  [   1:0] i16_dc_done,
    output reg  [   1:0] dc_ctx
);

  `include "tq_defs.vh"
  `include "tq_stage2.vh"
  `include "tq_func.vh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam integer BLOCKS = 16;
  localparam integer NZ_W = TQ_NZ_BITS;
  localparam integer RATE_W = TQ_RATE_BITS;
  localparam integer COST_W = TQ_COST_BITS;
  localparam integer SSD_W = TQ_SSD_BITS;
  localparam integer LAMBDA_W = TQ_LAMBDA_BITS;
  localparam integer LR_FULL_W = TQ_LAMBDA_BITS + TQ_RATE_BITS;
  localparam integer LR_LEVELS = 6;
  localparam integer J_W = LR_FULL_W + 1;
  localparam integer J_LEVELS = 6;
  localparam [RATE_W-1:0] RATE_MAX = {RATE_W{1'b1}};

  // AC bits of 16 blocks, each below 2^13, never carry past this width
  localparam integer AC_SUM_W = TQ_RATE_BITS + 4;

  // ===========================================================================
  // I16 sequencer
  // ===========================================================================
  reg [2:0] i16_pass;
  reg [3:0] i16_blk;
  reg [2:0] i16_final_count;
  reg [2:0] i16_started;
  reg [3:0] i16_p1_seen;  // by mode index

  // Pass order with two slots: P1 m0, P1 m1, P2 m0, P1 m2, P2 m1, ...
  reg pass_is_p2;
  reg [1:0] pass_index;
  reg pass_at_last;
  wire pass_slot = pass_index[0];

  // per-slot state
  reg [2:0] i16_buf[0:1];
  reg [1:0] i16_mode[0:1];
  reg [4:0] i16_rate_count[0:1];
  reg [1:0] dc_ready;
  reg [NZ_W-1:0] i16_tc[0:1][0:BLOCKS-1];
  reg [RATE_W-1:0] i16_rest[0:1][0:BLOCKS-1];
  reg [RATE_W-1:0] i16_dc_bits[0:1];

  // finishing state, copied at the start of pass 2
  reg [2:0] fin_buf[0:1];
  reg [NZ_W-1:0] fin_tc[0:1][0:BLOCKS-1];
  reg fin_copy;
  reg fin_copy_slot;
  reg [1:0] fin_pending;
  reg [SSD_W-1:0] fin_ssd[0:1];
  reg [SSD_W-1:0] fin_ssd_sum[0:1];
  reg [SSD_W-1:0] fin_ssd_carry[0:1];
  reg [4:0] fin_ssd_count[0:1];
  reg [AC_SUM_W-1:0] fin_ac_bits[0:1];
  reg [4:0] fin_ac_count[0:1];
  reg [1:0] fin_ssd_full;
  reg [1:0] fin_ac_full;

  wire             i16_pass_ok = pass_is_p2 ?
      (dc_ready[pass_slot] && (i16_rate_count[pass_slot] == 5'd16)) :
      ((i16_blk != 4'd0) || pool_la_valid);
  // A stop starts no mode after the first, and the second pass of a mode never started is
  // skipped, one pass a cycle
  wire i16_skip = i16_run && (i16_blk == 4'd0) &&
      (pass_is_p2 ? !i16_p1_seen[pass_index] : (i16_stop && i16_pass != 3'd0));
  assign i16_issue = i16_run && i16_pass_ok && !i16_skip;
  assign i16_take  = i16_issue && !pass_is_p2 && (i16_blk == 4'd0);
  wire i16_p2_start = i16_issue && pass_is_p2 && (i16_blk == 4'd0);

  assign i16_done = i16_issue_done && (i16_final_count == i16_started) && !i16_run;

  // The pass is decoded from its next value into flops, to keep the mode
  // count off the issue logic. The count is set by mb_setup and the
  // sequencer starts two cycles or more later, so the decode is current
  // whenever the sequencer runs.
  function automatic [3:0] pass_decode;
    input [2:0] pass;
    input [2:0] count;
    reg [2:0] last;
    reg       is_p2;
    // indices stay below 4
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      last  = {count[1:0], 1'b0} - 3'd1;
      is_p2 = (pass == last) ? 1'b1 : (pass == 3'd0) ? 1'b0 : !pass[0];
      if (!is_p2) index = (pass + 3'd1) >> 1;
      else if (pass == last) index = count - 3'd1;
      else index = (pass >> 1) - 3'd1;
      pass_decode = {pass == last, is_p2, index[1:0]};
    end
  endfunction

  // Both outcomes of the pass step are decoded ahead, so the issue, which
  // waits on the pool, only selects between them.
  wire       pass_advance = !luma_go && (i16_issue ? (i16_blk == 4'd15) : i16_skip);
  wire [3:0] decode_hold = pass_decode(i16_pass, i16_count);
  wire [3:0] decode_step = pass_decode(i16_pass + 3'd1, i16_count);
  wire [3:0] decode_reset = pass_decode(3'd0, i16_count);
  wire [3:0] decode_next = mb_setup ? decode_reset : pass_advance ? decode_step : decode_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_is_p2   <= 1'b0;
      pass_index   <= 2'd0;
      pass_at_last <= 1'b0;
    end else begin
      pass_at_last <= decode_next[3];
      pass_is_p2   <= decode_next[2];
      pass_index   <= decode_next[1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i16_run        <= 1'b0;
      i16_pass       <= 3'd0;
      i16_blk        <= 4'd0;
      i16_issue_done <= 1'b0;
    end else if (mb_setup) begin
      i16_run        <= 1'b0;
      i16_pass       <= 3'd0;
      i16_blk        <= 4'd0;
      i16_issue_done <= 1'b0;
    end else if (luma_go) begin
      i16_run <= 1'b1;
    end else if (i16_issue) begin
      i16_blk <= i16_blk + 4'd1;
      if (i16_blk == 4'd15) begin
        i16_pass <= i16_pass + 3'd1;
        if (pass_at_last) begin
          i16_run        <= 1'b0;
          i16_issue_done <= 1'b1;
        end
      end
    end else if (i16_skip) begin
      i16_pass <= i16_pass + 3'd1;
      if (pass_at_last) begin
        i16_run        <= 1'b0;
        i16_issue_done <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i16_started <= 3'd0;
      i16_p1_seen <= 4'd0;
    end else if (mb_setup) begin
      i16_started <= 3'd0;
      i16_p1_seen <= 4'd0;
    end else if (i16_take) begin
      i16_started             <= i16_started + 3'd1;
      i16_p1_seen[pass_index] <= 1'b1;
    end
  end

  // AC token bits, one block a cycle beside the pass-2 issue
  reg ac_valid_p1;
  reg ac_slot_p1;
  reg [1:0] ac_ctx_p1;
  reg [NZ_W-1:0] ac_tc_p1;
  reg [RATE_W-1:0] ac_rest_p1;
  reg ac_valid_p2;
  reg ac_slot_p2;
  reg [7:0] ac_token_p2;
  reg [RATE_W-1:0] ac_rest_p2;
  reg ac_valid_p3;
  reg ac_slot_p3;
  reg [RATE_W-1:0] ac_bits_p3;

  wire ac_issue = i16_issue && pass_is_p2;
  wire [1:0] ac_x = i16_blk[1:0];
  wire [1:0] ac_y = i16_blk[3:2];
  wire ac_have_a = (ac_x != 2'd0) || avail_a;
  wire ac_have_b = (ac_y != 2'd0) || avail_b;
  wire [7:0] ac_token;

  tq_cost_token u_token (
      .in_cat    (TQ_CAT_LUMA_AC),
      .in_ctx    (ac_ctx_p1),
      .in_tc     (ac_tc_p1),
      .ws_token  (ws_token),
      .token_bits(ac_token)
  );

  // Neighbor counts of the block in the next cycle, read a cycle ahead to
  // keep the block select off the context class. The blocks of a pass issue
  // on consecutive cycles, so the next block is the one after this when this
  // one issues, and else block 0, which reads only the neighbor MB's counts.
  // A slot's counts hold still during its second pass.
  reg [NZ_W-1:0] ac_count_a;
  reg [NZ_W-1:0] ac_count_b;
  wire [3:0] ahead_blk = i16_blk + 4'd1;
  wire [1:0] ahead_x = ahead_blk[1:0];
  wire [1:0] ahead_y = ahead_blk[3:2];
  wire [NZ_W-1:0] ahead_a = (ahead_x != 2'd0) ? i16_tc[pass_slot][i16_blk] :
      nbr_left_nz[NZ_W*ahead_y+:NZ_W];
  wire [NZ_W-1:0] ahead_b = (ahead_y != 2'd0) ? i16_tc[pass_slot][ahead_blk-4'd4] :
      nbr_top_nz[NZ_W*ahead_x+:NZ_W];

  always @(posedge clk) begin
    ac_count_a <= i16_issue ? ahead_a : nbr_left_nz[0+:NZ_W];
    ac_count_b <= i16_issue ? ahead_b : nbr_top_nz[0+:NZ_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_valid_p1 <= 1'b0;
      ac_valid_p2 <= 1'b0;
      ac_valid_p3 <= 1'b0;
    end else begin
      ac_valid_p1 <= ac_issue;
      ac_valid_p2 <= ac_valid_p1;
      ac_valid_p3 <= ac_valid_p2;
    end
  end

  always @(posedge clk) begin
    ac_slot_p1 <= pass_slot;
    ac_ctx_p1 <= ctx_class(ac_have_a, ac_count_a, ac_have_b, ac_count_b);
    ac_tc_p1 <= i16_tc[pass_slot][i16_blk];
    ac_rest_p1 <= i16_rest[pass_slot][i16_blk];
    ac_slot_p2 <= ac_slot_p1;
    ac_token_p2 <= ac_token;
    ac_rest_p2 <= ac_rest_p1;
    ac_slot_p3 <= ac_slot_p2;
    ac_bits_p3 <= rate_add(ac_rest_p2, {8'd0, ac_token_p2});
  end

  // The count compares are registered beside the counts, to keep them off the
  // slot select of the rate sum
  wire [1:0] final_ready = fin_pending & i16_dc_done & fin_ssd_full & fin_ac_full;
  wire final_fire = |final_ready;
  wire final_slot = !final_ready[0];

  // Slot bookkeeping
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_ready      <= 2'b00;
      i16_dc_done   <= 2'b00;
      fin_copy      <= 1'b0;
      fin_copy_slot <= 1'b0;
      fin_pending   <= 2'b00;
      fin_ssd_full  <= 2'b00;
      fin_ac_full   <= 2'b00;
      for (b = 0; b < 2; b = b + 1) begin
        i16_rate_count[b] <= 5'd0;
        fin_ssd_count[b]  <= 5'd0;
        fin_ac_count[b]   <= 5'd0;
      end
    end else begin
      fin_copy      <= i16_p2_start;
      fin_copy_slot <= pass_slot;
      if (mb_setup) begin
        dc_ready    <= 2'b00;
        i16_dc_done <= 2'b00;
        fin_pending <= 2'b00;
      end
      if (i16_take) begin
        dc_ready[pass_slot]       <= 1'b0;
        i16_rate_count[pass_slot] <= 5'd0;
      end
      if (dc_valid) dc_ready[dc_slot] <= 1'b1;
      if (rate_valid && rate_tag[TQ_ITAG_I16] && !rate_tag[TQ_ITAG_DC]) begin
        i16_rate_count[rate_tag[TQ_ITAG_SLOT]] <= i16_rate_count[rate_tag[TQ_ITAG_SLOT]] + 5'd1;
      end
      if (rate_valid && rate_tag[TQ_ITAG_I16] && rate_tag[TQ_ITAG_DC]) begin
        i16_dc_done[rate_tag[TQ_ITAG_SLOT]] <= 1'b1;
      end
      if (i16_p2_start) begin
        fin_pending[pass_slot]   <= 1'b1;
        fin_ssd_count[pass_slot] <= 5'd0;
        fin_ac_count[pass_slot]  <= 5'd0;
        fin_ssd_full[pass_slot]  <= 1'b0;
        fin_ac_full[pass_slot]   <= 1'b0;
      end
      for (b = 0; b < 2; b = b + 1) begin
        if (ssd_slot_hot[b]) begin
          fin_ssd_count[b] <= fin_ssd_count[b] + 5'd1;
          fin_ssd_full[b]  <= (fin_ssd_count[b] == 5'd15);
        end
      end
      if (ac_valid_p3) begin
        fin_ac_count[ac_slot_p3] <= fin_ac_count[ac_slot_p3] + 5'd1;
        fin_ac_full[ac_slot_p3]  <= (fin_ac_count[ac_slot_p3] == 5'd15);
      end
      if (final_fire) begin
        fin_pending[final_slot] <= 1'b0;
        i16_dc_done[final_slot] <= 1'b0;
      end
    end
  end

  // SSD and AC bit totals, one adder per slot so that the slot bit only
  // enables. The SSD total is accumulated in carry-save form and resolved
  // into fin_ssd every cycle, which is safe because the J stage reads it no
  // sooner than three cycles after the slot's last SSD.
  localparam integer SSD_LEVELS = 5;
  localparam integer AC_SUM_LEVELS = 5;
  wire [SSD_W-1:0] fin_ssd_sum_next[0:1];
  wire [SSD_W-1:0] fin_ssd_carry_next[0:1];
  wire [SSD_W-1:0] fin_ssd_total[0:1];
  wire [AC_SUM_W-1:0] fin_ac_next[0:1];
  genvar k;

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_slot_add
      tq_csa_tree #(
          .ROWS  (3),
          .WIDTH (SSD_W),
          .LEVELS(1)
      ) u_ssd_csa (
          .rows ({ssd_sum, fin_ssd_carry[k], fin_ssd_sum[k]}),
          .sum  (fin_ssd_sum_next[k]),
          .carry(fin_ssd_carry_next[k])
      );

      tq_add_prefix #(
          .WIDTH (SSD_W),
          .LEVELS(SSD_LEVELS)
      ) u_ssd_add (
          .a  (fin_ssd_sum[k]),
          .b  (fin_ssd_carry[k]),
          .sum(fin_ssd_total[k])
      );

      tq_add_prefix #(
          .WIDTH (AC_SUM_W),
          .LEVELS(AC_SUM_LEVELS)
      ) u_ac_add (
          .a  (fin_ac_bits[k]),
          .b  ({{(AC_SUM_W - RATE_W) {1'b0}}, ac_bits_p3}),
          .sum(fin_ac_next[k])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (i16_take) begin
      i16_buf[pass_slot]  <= pool_la_id;
      i16_mode[pass_slot] <= i16_list[2*pass_index+:2];
    end
    if (rate_valid && rate_tag[TQ_ITAG_I16] && !rate_tag[TQ_ITAG_DC]) begin
      i16_tc[rate_tag[TQ_ITAG_SLOT]][rate_tag[TQ_ITAG_BLK_LSB+:TQ_ITAG_BLK_W]]   <= rate_tc;
      i16_rest[rate_tag[TQ_ITAG_SLOT]][rate_tag[TQ_ITAG_BLK_LSB+:TQ_ITAG_BLK_W]] <= rate_rest;
    end
    if (rate_valid && rate_tag[TQ_ITAG_I16] && rate_tag[TQ_ITAG_DC]) begin
      i16_dc_bits[rate_tag[TQ_ITAG_SLOT]] <= rate_bits;
    end
    if (i16_p2_start) begin
      fin_buf[pass_slot]       <= i16_buf[pass_slot];
      fin_mode[2*pass_slot+:2] <= i16_mode[pass_slot];
      fin_ssd_sum[pass_slot]   <= {SSD_W{1'b0}};
      fin_ssd_carry[pass_slot] <= {SSD_W{1'b0}};
      fin_ac_bits[pass_slot]   <= {AC_SUM_W{1'b0}};
    end
    // The counts are copied a cycle after the pass-2 start, to keep the issue
    // logic off their enables. The slot's counts hold through its second pass.
    if (fin_copy) begin
      for (b = 0; b < BLOCKS; b = b + 1) begin
        fin_tc[fin_copy_slot][b] <= i16_tc[fin_copy_slot][b];
      end
    end
    for (b = 0; b < 2; b = b + 1) begin
      if (ssd_slot_hot[b]) begin
        fin_ssd_sum[b]   <= fin_ssd_sum_next[b];
        fin_ssd_carry[b] <= fin_ssd_carry_next[b];
      end
      fin_ssd[b] <= fin_ssd_total[b];
    end
    if (ac_valid_p3) begin
      fin_ac_bits[ac_slot_p3] <= fin_ac_next[ac_slot_p3];
    end
  end

  // ---------------------------------------------------------------------------
  // I16 mode finish: rate, lambda-rate product, J and compare
  // ---------------------------------------------------------------------------
  reg final_valid_p1;
  reg final_slot_p1;
  reg [AC_SUM_W:0] rate_sum_p1;
  reg final_valid_p2;
  reg final_slot_p2;
  reg [RATE_W-1:0] rate_p2;
  reg [LAMBDA_W-1:0] lambda_p2;
  reg final_valid_p3;
  reg final_slot_p3;
  reg [SSD_W-1:0] ssd_p3;
  reg [LR_FULL_W-1:0] lr_sum_p3;
  reg [LR_FULL_W-1:0] lr_carry_p3;

  reg best16_have;
  reg [NZ_W-1:0] best16_tc[0:BLOCKS-1];

  wire final_better_p4 = !best16_have || (final_cost_p4 < best16_cost);

  // Rate of each slot's finishing mode: DC bits, AC bits and mode bits. The
  // slot is chosen after the adders, to keep its fan-out off the sum.
  localparam integer RATE_SUM_W = AC_SUM_W + 1;
  localparam integer RATE_SUM_LEVELS = 5;
  wire [RATE_SUM_W-1:0] rate_sum[0:1];

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_rate_add
      wire [3*RATE_SUM_W-1:0] rows = {
        {{(RATE_SUM_W - RATE_W) {1'b0}}, mb_i16_bits},
        {1'b0, fin_ac_bits[k]},
        {{(RATE_SUM_W - RATE_W) {1'b0}}, i16_dc_bits[k]}
      };
      wire [RATE_SUM_W-1:0] part_sum;
      wire [RATE_SUM_W-1:0] part_carry;

      tq_csa_tree #(
          .ROWS  (3),
          .WIDTH (RATE_SUM_W),
          .LEVELS(1)
      ) u_rate_csa (
          .rows (rows),
          .sum  (part_sum),
          .carry(part_carry)
      );

      tq_add_prefix #(
          .WIDTH (RATE_SUM_W),
          .LEVELS(RATE_SUM_LEVELS)
      ) u_rate_add (
          .a  (part_sum),
          .b  (part_carry),
          .sum(rate_sum[k])
      );
    end
  endgenerate

  // Lambda-rate product in carry-save form, one row per rate bit. Its carry
  // chain is the J adder of the next stage.
  wire [RATE_W*LR_FULL_W-1:0] lr_rows_p2;
  wire [LR_FULL_W-1:0] lr_sum_p2;
  wire [LR_FULL_W-1:0] lr_carry_p2;
  genvar r;

  generate
    for (r = 0; r < RATE_W; r = r + 1) begin : g_lr_row
      assign lr_rows_p2[r*LR_FULL_W+:LR_FULL_W] =
          rate_p2[r] ? ({{RATE_W{1'b0}}, lambda_p2} << r) : {LR_FULL_W{1'b0}};
    end
  endgenerate

  tq_csa_tree #(
      .ROWS  (RATE_W),
      .WIDTH (LR_FULL_W),
      .LEVELS(LR_LEVELS)
  ) u_lr_csa (
      .rows (lr_rows_p2),
      .sum  (lr_sum_p2),
      .carry(lr_carry_p2)
  );

  // J = SSD + (product >> 4), formed as (16 SSD + sum + carry) >> 4. The SSD
  // stays below 2^26 and the product below 2^32, so the total fits J_W bits
  // and J never reaches the saturation of cost_add.
  wire [3*J_W-1:0] j_rows_p3 = {
    {1'b0, lr_carry_p3},
    {1'b0, lr_sum_p3},
    {{(J_W - SSD_W - TQ_LR_SHIFT) {1'b0}}, ssd_p3, {TQ_LR_SHIFT{1'b0}}}
  };
  wire [J_W-1:0] j_sum_p3;
  wire [J_W-1:0] j_carry_p3;
  wire [J_W-1:0] j_total_p3;

  tq_csa_tree #(
      .ROWS  (3),
      .WIDTH (J_W),
      .LEVELS(1)
  ) u_j_csa (
      .rows (j_rows_p3),
      .sum  (j_sum_p3),
      .carry(j_carry_p3)
  );

  tq_add_prefix #(
      .WIDTH (J_W),
      .LEVELS(J_LEVELS)
  ) u_j_add (
      .a  (j_sum_p3),
      .b  (j_carry_p3),
      .sum(j_total_p3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_p1  <= 1'b0;
      final_valid_p2  <= 1'b0;
      final_valid_p3  <= 1'b0;
      final_valid_p4  <= 1'b0;
      best16_have     <= 1'b0;
      i16_final_count <= 3'd0;
      i16_free        <= 8'd0;
    end else begin
      final_valid_p1 <= final_fire;
      final_valid_p2 <= final_valid_p1;
      final_valid_p3 <= final_valid_p2;
      final_valid_p4 <= final_valid_p3;
      i16_free <= 8'd0;
      if (mb_setup) begin
        best16_have     <= 1'b0;
        i16_final_count <= 3'd0;
      end else if (final_valid_p4) begin
        i16_final_count <= i16_final_count + 3'd1;
        best16_have     <= 1'b1;
        if (final_better_p4) begin
          if (best16_have) i16_free <= 8'd1 << best16_buf;
        end else begin
          i16_free <= 8'd1 << fin_buf[final_slot_p4];
        end
      end
    end
  end

  always @(posedge clk) begin
    final_slot_p1 <= final_slot;
    rate_sum_p1 <= rate_sum[final_slot];
    final_slot_p2 <= final_slot_p1;
    rate_p2 <= (rate_sum_p1 > {5'd0, RATE_MAX}) ? RATE_MAX : rate_sum_p1[RATE_W-1:0];
    if (final_valid_p1) lambda_p2 <= ws_lambda;
    final_slot_p3 <= final_slot_p2;
    ssd_p3 <= fin_ssd[final_slot_p2];
    lr_sum_p3 <= lr_sum_p2;
    lr_carry_p3 <= lr_carry_p2;
    final_slot_p4 <= final_slot_p3;
    final_cost_p4 <= {{(COST_W - J_W + TQ_LR_SHIFT) {1'b0}}, j_total_p3[J_W-1:TQ_LR_SHIFT]};
    if (final_valid_p4 && final_better_p4) begin
      best16_cost <= final_cost_p4;
      best16_mode <= fin_mode[2*final_slot_p4+:2];
      best16_buf  <= fin_buf[final_slot_p4];
      for (b = 0; b < BLOCKS; b = b + 1) begin
        best16_tc[b] <= fin_tc[final_slot_p4][b];
      end
    end
  end


  // Context of the DC block from block 0's neighbors
  always @(posedge clk) begin
    if (mb_setup) begin
      dc_ctx <= ctx_class(avail_a, nbr_left_nz[0+:NZ_W], avail_b, nbr_top_nz[0+:NZ_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign i16_iss_pass2 = pass_is_p2;
  assign i16_iss_slot  = pass_slot;
  assign i16_iss_mode  = i16_list[2*pass_index+:2];
  assign i16_iss_blk   = i16_blk;
  assign i16_lev_bufs  = {i16_buf[1], i16_buf[0]};
  assign i16_rec_bufs  = {fin_buf[1], fin_buf[0]};

  genvar g;
  generate
    for (g = 0; g < BLOCKS; g = g + 1) begin : g_best_tc
      assign best16_counts[NZ_W*g+:NZ_W] = best16_tc[g];
    end
  endgenerate

  // Low product bits fall to the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{j_total_p3[TQ_LR_SHIFT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
