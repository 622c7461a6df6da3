// =============================================================================
// tq_cost_ctrl.v : stage-2 MB control and cycle count
// =============================================================================

module tq_cost_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        pre_s2_valid,
    input  wire        pre_s2_abort,
    input  wire        nbr_wb_busy,
    input  wire        ipred_ready,
    input  wire        i16_done,
    input  wire        i4_done,
    input  wire        inter_done,
    input  wire        out_h_ready,
    input  wire [ 3:0] nbr_avail,
    input  wire [15:0] ws_lambda,
    input  wire [31:0] ws_modebits0,
    input  wire        ws_policy,
    input  wire [31:0] ws_thr2,
    output reg  [ 3:0] mb_state,
    output wire        mb_setup,
    output wire        st_add,
    output wire        st_intra,
    output wire        st_choose,
    output wire        st_pick,
    output reg         luma_go,
    output reg         mb_abort,
    output wire        abort_now,
    output wire        drop_now,
    output reg         cost_mb_start,
    output wire        cost_mb_start_next,
    output reg         cost_mb_pick,
    output reg         cost_mb_drop,
    output reg         cost_wb_valid,
    output reg         cost_h_valid,
    output reg         cost_s2_release,
    output reg         cost_s2_drop,
    output reg         cost_perf_done,
    output wire [15:0] cost_perf_cycles,
    output reg  [ 7:0] i16_list,
    output reg  [ 2:0] i16_count,
    output reg  [31:0] lr_mb_i4,
    output reg  [15:0] mb_i16_bits,
    output reg         mb_pruned,
    output reg         mb_early,
    output reg         mb_nbr_exit
);

  `include "tq_defs.vh"

  localparam integer I16_MODES = 4;
  localparam integer COST_W = TQ_COST_BITS;
  localparam integer LAMBDA_W = TQ_LAMBDA_BITS;
  localparam integer TYPE_W = 8;
  localparam integer LR_MB_W = LAMBDA_W + TYPE_W;
  localparam integer LR_LEVELS = 4;
  localparam integer LR_ADD_LEVELS = 5;
  localparam integer MBI16_LSB = 24;
  localparam integer MBI4_LSB = 16;
  localparam integer THR2_EARLY = 0;
  localparam integer THR2_NBR_EXIT = 1;

  // MB states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_START = 4'd1;
  localparam [3:0] ST_READY = 4'd2;
  localparam [3:0] ST_LUMA = 4'd3;
  localparam [3:0] ST_WAIT = 4'd4;
  localparam [3:0] ST_ADD = 4'd5;
  localparam [3:0] ST_INTRA = 4'd6;
  localparam [3:0] ST_CHOOSE = 4'd7;
  localparam [3:0] ST_PICK = 4'd8;
  localparam [3:0] ST_WB = 4'd9;
  localparam [3:0] ST_HAND = 4'd10;
  localparam [3:0] ST_RELEASE = 4'd11;
  localparam [3:0] ST_GAP = 4'd12;

  reg inter_seen;

  // An aborted MB starts no further I16 mode, I4 block or inter candidate, lets the jobs in
  // flight finish, is decided as usual to free the losing buffers, and then returns its
  // winners instead of writing back and handing off.
  assign abort_now = mb_abort || pre_s2_abort;

  // cost_mb_start one cycle ahead, for the registered neighbor context
  assign cost_mb_start_next = (mb_state == ST_IDLE) && pre_s2_valid && !pre_s2_abort &&
      !nbr_wb_busy;
  assign drop_now = abort_now && (mb_state == ST_PICK || mb_state == ST_WB || mb_state == ST_HAND);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_state        <= ST_IDLE;
      cost_mb_start   <= 1'b0;
      luma_go         <= 1'b0;
      cost_s2_release <= 1'b0;
      cost_s2_drop    <= 1'b0;
      cost_mb_drop    <= 1'b0;
      mb_abort        <= 1'b0;
      cost_wb_valid   <= 1'b0;
      cost_h_valid    <= 1'b0;
      cost_mb_pick    <= 1'b0;
      cost_perf_done  <= 1'b0;
      inter_seen      <= 1'b0;
    end else begin
      cost_mb_start   <= 1'b0;
      luma_go         <= 1'b0;
      cost_s2_release <= 1'b0;
      cost_s2_drop    <= 1'b0;
      cost_mb_drop    <= 1'b0;
      cost_wb_valid   <= 1'b0;
      cost_mb_pick    <= 1'b0;
      cost_perf_done  <= 1'b0;
      if (mb_state != ST_IDLE && mb_state != ST_START && inter_done) begin
        inter_seen <= 1'b1;
      end
      if (mb_state != ST_IDLE && pre_s2_abort) begin
        mb_abort <= 1'b1;
      end
      case (mb_state)
        ST_IDLE: begin
          // an MB aborted before it started leaves without touching the units
          if (pre_s2_valid && pre_s2_abort) begin
            cost_s2_release <= 1'b1;
            cost_s2_drop    <= 1'b1;
            mb_state        <= ST_RELEASE;
          end else if (cost_mb_start_next) begin
            cost_mb_start <= 1'b1;
            inter_seen    <= 1'b0;
            mb_abort      <= 1'b0;
            mb_state      <= ST_START;
          end
        end
        ST_START:   mb_state <= ST_READY;
        ST_READY: begin
          if (ipred_ready) begin
            luma_go  <= 1'b1;
            mb_state <= ST_LUMA;
          end
        end
        ST_LUMA: begin
          if (i16_done && i4_done) mb_state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (inter_seen || inter_done) mb_state <= ST_ADD;
        end
        ST_ADD:     mb_state <= ST_INTRA;
        ST_INTRA:   mb_state <= ST_CHOOSE;
        ST_CHOOSE: begin
          cost_mb_pick   <= 1'b1;
          cost_perf_done <= !abort_now;
          mb_state       <= ST_PICK;
        end
        ST_PICK: begin
          if (drop_now) begin
            cost_mb_drop    <= 1'b1;
            cost_s2_release <= 1'b1;
            cost_s2_drop    <= 1'b1;
            mb_state        <= ST_RELEASE;
          end else begin
            cost_wb_valid <= 1'b1;
            mb_state      <= ST_WB;
          end
        end
        // An abort after the write-back leaves the written context behind. No MB of the
        // picture reads it, and the next picture starts in row 0.
        ST_WB: begin
          if (drop_now) begin
            cost_mb_drop    <= 1'b1;
            cost_s2_release <= 1'b1;
            cost_s2_drop    <= 1'b1;
            mb_state        <= ST_RELEASE;
          end else begin
            cost_h_valid <= 1'b1;
            mb_state     <= ST_HAND;
          end
        end
        ST_HAND: begin
          if (drop_now) begin
            cost_h_valid    <= 1'b0;
            cost_mb_drop    <= 1'b1;
            cost_s2_release <= 1'b1;
            cost_s2_drop    <= 1'b1;
            mb_state        <= ST_RELEASE;
          end else if (out_h_ready) begin
            cost_h_valid    <= 1'b0;
            cost_s2_release <= 1'b1;
            mb_state        <= ST_RELEASE;
          end
        end
        // The slot ring sees the release at this edge, so pre_s2_valid is
        // looked at again only one cycle later.
        ST_RELEASE: mb_state <= ST_GAP;
        default:    mb_state <= ST_IDLE;
      endcase
    end
  end

  // Stage-2 cycle count
  // The count is kept as two bytes with registered carry and saturation flags, so that no
  // 16-bit carry or compare sits in front of the count flops.
  localparam integer HALF_W = 8;
  localparam [HALF_W-1:0] HALF_BEFORE_FULL = 8'hFE;

  reg [HALF_W-1:0] perf_low_q;
  reg [HALF_W-1:0] perf_high_q;
  reg perf_low_full_q;
  reg perf_high_full_q;
  reg perf_saturated_q;

  wire perf_counting = mb_state != ST_IDLE && mb_state != ST_PICK && mb_state != ST_WB &&
      mb_state != ST_HAND && mb_state != ST_RELEASE && mb_state != ST_GAP;
  wire perf_step = perf_counting && !perf_saturated_q;
  wire perf_low_last = (perf_low_q == HALF_BEFORE_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_low_q       <= {HALF_W{1'b0}};
      perf_high_q      <= {HALF_W{1'b0}};
      perf_low_full_q  <= 1'b0;
      perf_high_full_q <= 1'b0;
      perf_saturated_q <= 1'b0;
    end else if (cost_mb_start) begin
      perf_low_q       <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      perf_high_q      <= {HALF_W{1'b0}};
      perf_low_full_q  <= 1'b0;
      perf_high_full_q <= 1'b0;
      perf_saturated_q <= 1'b0;
    end else if (perf_step) begin
      perf_low_q       <= perf_low_q + 8'd1;
      perf_low_full_q  <= perf_low_last;
      perf_saturated_q <= perf_low_last && perf_high_full_q;
      if (perf_low_full_q) begin
        perf_high_q      <= perf_high_q + 8'd1;
        perf_high_full_q <= (perf_high_q == HALF_BEFORE_FULL);
      end
    end
  end

  assign cost_perf_cycles = {perf_high_q, perf_low_q};

  // ===========================================================================
  // Per-MB setup
  // ===========================================================================
  wire                   avail_a = nbr_avail[TQ_AV_LEFT];
  wire                   avail_b = nbr_avail[TQ_AV_TOP];
  wire                   avail_d = nbr_avail[TQ_AV_TOPLEFT];

  wire    [         3:0] i16_avail = {avail_a && avail_b && avail_d, 1'b1, avail_a, avail_b};
  reg     [LAMBDA_W-1:0] mb_lambda;
  reg     [  TYPE_W-1:0] mb_i4_type_bits;

  reg     [         7:0] list_next;
  reg     [         2:0] list_fill;
  integer                m;

  // Available I16 modes, packed in ascending order
  always @(*) begin
    list_next = {4{TQ_I16_DC}};
    list_fill = 3'd0;
    for (m = 0; m < I16_MODES; m = m + 1) begin
      if (i16_avail[m]) begin
        list_next[2*list_fill[1:0]+:2] = m[1:0];
        list_fill = list_fill + 3'd1;
      end
    end
  end

  // I16 mode list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i16_list  <= {4{TQ_I16_DC}};
      i16_count <= 3'd0;
    end else if (mb_setup) begin
      i16_list  <= list_next;
      i16_count <= list_fill;
    end
  end

  // The I4 mb_type product, in carry-save form in the stage after the setup
  // and summed in the next. lr_mb_i4 is read only once the I16 modes are done.
  wire [TYPE_W*LR_MB_W-1:0] lr_rows;
  wire [       LR_MB_W-1:0] lr_sum;
  wire [       LR_MB_W-1:0] lr_carry;
  wire [       LR_MB_W-1:0] lr_total;
  reg  [       LR_MB_W-1:0] lr_sum_q;
  reg  [       LR_MB_W-1:0] lr_carry_q;
  genvar r;

  generate
    for (r = 0; r < TYPE_W; r = r + 1) begin : g_lr_row
      assign lr_rows[r*LR_MB_W+:LR_MB_W] =
          mb_i4_type_bits[r] ? ({{TYPE_W{1'b0}}, mb_lambda} << r) : {LR_MB_W{1'b0}};
    end
  endgenerate

  tq_csa_tree #(
      .ROWS  (TYPE_W),
      .WIDTH (LR_MB_W),
      .LEVELS(LR_LEVELS)
  ) u_lr_csa (
      .rows (lr_rows),
      .sum  (lr_sum),
      .carry(lr_carry)
  );

  tq_add_prefix #(
      .WIDTH (LR_MB_W),
      .LEVELS(LR_ADD_LEVELS)
  ) u_lr_add (
      .a  (lr_sum_q),
      .b  (lr_carry_q),
      .sum(lr_total)
  );

  always @(posedge clk) begin
    if (mb_setup) begin
      mb_lambda       <= ws_lambda;
      mb_i4_type_bits <= ws_modebits0[MBI4_LSB+:TYPE_W];
      mb_i16_bits     <= {8'd0, ws_modebits0[MBI16_LSB+:8]};
    end
    lr_sum_q   <= lr_sum;
    lr_carry_q <= lr_carry;
    lr_mb_i4   <= {{(COST_W - LR_MB_W + TQ_LR_SHIFT) {1'b0}}, lr_total[LR_MB_W-1:TQ_LR_SHIFT]};
  end

  // MB policy, whose exits apply only in the pruned policy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_pruned   <= 1'b0;
      mb_early    <= 1'b0;
      mb_nbr_exit <= 1'b0;
    end else if (mb_setup) begin
      mb_pruned   <= ws_policy;
      mb_early    <= ws_policy && ws_thr2[THR2_EARLY];
      mb_nbr_exit <= ws_policy && ws_thr2[THR2_NBR_EXIT];
    end
  end

  // Product bits below the shift, the I4 mode-bit fields and the THR2 bits
  // above the two enables are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^{lr_total[TQ_LR_SHIFT-1:0], ws_modebits0[MBI4_LSB-1:0], ws_thr2[31:2]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign mb_setup  = (mb_state == ST_START);
  assign st_add    = (mb_state == ST_ADD);
  assign st_intra  = (mb_state == ST_INTRA);
  assign st_choose = (mb_state == ST_CHOOSE);
  assign st_pick   = (mb_state == ST_PICK);

endmodule
