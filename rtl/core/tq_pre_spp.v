// =============================================================================
// tq_pre_spp.v : similar-predicted-pixel ranking of the I4 modes
// =============================================================================

module tq_pre_spp (
    input wire clk,
    input wire rst_n,

    // MB start and slot life
    input wire       pre_s1_start,
    input wire       pre_s1_slot,
    input wire [2:0] nbr_s1_avail,
    input wire [1:0] slot_clear,

    // Source buffer
    input  wire         row_done,
    input  wire [  1:0] row_index,
    input  wire         row_slot,
    output wire         spp_rd_slot,
    output wire [  3:0] spp_rd_blk,
    input  wire [127:0] spp_rd_data,
    output wire [  1:0] spp_done,

    // Ranking read port
    input  wire        rd_slot,
    input  wire [ 3:0] cost_spp_blk,
    output wire [ 3:0] pre_spp_m1,
    output wire [ 3:0] pre_spp_m2,
    output wire        pre_spp_has2,
    output wire [10:0] pre_spp_c1,
    output wire [10:0] pre_spp_c2
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer SLOTS = 2;
  localparam integer BLOCKS = 16;
  localparam integer BLK_IDX_W = 4;
  localparam integer MODES = 9;
  localparam integer TERMS = 6;
  localparam integer PAIRS = TERMS / 2;
  localparam integer PIX = TQ_PIX_BITS;
  localparam integer PAIR_W = PIX + 1;
  localparam integer COST_W = 11;
  localparam integer AV_W = 3;
  localparam integer ENTRY_W = 2 * TQ_I4MODE_W + 1 + 2 * COST_W;
  localparam [7:0] NO_TERM = 8'hFF;
  localparam [BLK_IDX_W-1:0] LAST_BLK = 4'd15;

  // Pixel pairs of the SPP costs, {first, second} as raster indices of the
  // block (a = 0, d = 3, m = 12, p = 15). Modes 3 and 4 have five terms.
  function [7:0] term_pixels;
    input integer mode;
    input integer term;
    reg [47:0] row;
    begin
      case (mode)
        0: row = {8'h0C, 8'h1D, 8'h2E, 8'h3F, 8'h4C, 8'h3B};  // am bn co dp em dl
        1: row = {8'h03, 8'h47, 8'h8B, 8'hCF, 8'h13, 8'hCE};  // ad eh il mp bd mo
        2: row = {8'h0F, 8'h3C, 8'h5F, 8'h6C, 8'h4B, 8'h78};  // ap dm fp gm el hi
        3: row = {8'h3C, 8'h28, 8'h7D, 8'h93, 8'h6C, NO_TERM};  // dm ci hn jd gm
        4: row = {8'h0F, 8'h1B, 8'h4E, 8'h5F, 8'h0A, NO_TERM};  // ap bl eo fp ak
        5: row = {8'h09, 8'h4D, 8'h1A, 8'h5E, 8'h2B, 8'h6F};  // aj en bk fo cl gp
        6: row = {8'h06, 8'h17, 8'h4A, 8'h5B, 8'h8E, 8'h9F};  // ag bh ek fl io jp
        7: row = {8'h18, 8'h5C, 8'h29, 8'h6D, 8'h3A, 8'h7D};  // bi fm cj gn dk hn
        default: row = {8'h35, 8'h24, 8'h79, 8'h68, 8'hBD, 8'hAC};  // df ce hj gi ln km
      endcase
      term_pixels = row[8*(TERMS-1-term)+:8];
    end
  endfunction

  integer i;
  integer j;
  genvar g_mode;
  genvar g_pair;
  genvar g_row;
  genvar g_col;

  // ---------------------------------------------------------------------------
  // Availability of each slot's MB
  // ---------------------------------------------------------------------------
  reg [AV_W-1:0] slot_avail_q[0:SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_avail_q[i] <= {AV_W{1'b0}};
      end
    end else if (pre_s1_start) begin
      slot_avail_q[pre_s1_slot] <= nbr_s1_avail;
    end
  end

  // ---------------------------------------------------------------------------
  // Block issue, four blocks per luma row
  // ---------------------------------------------------------------------------
  reg issue_active_q;
  reg issue_slot_q;
  reg [BLK_IDX_W-1:0] issue_blk_q;

  wire issue_valid = issue_active_q & ~slot_clear[issue_slot_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_slot_q   <= 1'b0;
      issue_blk_q    <= {BLK_IDX_W{1'b0}};
    end else if (row_done) begin
      issue_active_q <= 1'b1;
      issue_slot_q   <= row_slot;
      issue_blk_q    <= {row_index, 2'b00};
    end else if (issue_active_q) begin
      issue_active_q <= issue_valid & (issue_blk_q[1:0] != 2'd3);
      issue_blk_q    <= issue_blk_q + 4'd1;
    end
  end

  assign spp_rd_slot = issue_slot_q;
  assign spp_rd_blk  = issue_blk_q;

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  // A slot that restarts, drains or is released drops its blocks in flight
  reg valid_p1;
  reg valid_p2;
  reg valid_p3;
  reg valid_p4;
  reg valid_p5;
  reg slot_p1;
  reg slot_p2;
  reg slot_p3;
  reg slot_p4;
  reg slot_p5;
  reg [BLK_IDX_W-1:0] blk_p1;
  reg [BLK_IDX_W-1:0] blk_p2;
  reg [BLK_IDX_W-1:0] blk_p3;
  reg [BLK_IDX_W-1:0] blk_p4;
  reg [BLK_IDX_W-1:0] blk_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      slot_p1  <= 1'b0;
      slot_p2  <= 1'b0;
      slot_p3  <= 1'b0;
      slot_p4  <= 1'b0;
      slot_p5  <= 1'b0;
      blk_p1   <= {BLK_IDX_W{1'b0}};
      blk_p2   <= {BLK_IDX_W{1'b0}};
      blk_p3   <= {BLK_IDX_W{1'b0}};
      blk_p4   <= {BLK_IDX_W{1'b0}};
      blk_p5   <= {BLK_IDX_W{1'b0}};
    end else begin
      valid_p1 <= issue_valid;
      valid_p2 <= valid_p1 & ~slot_clear[slot_p1];
      valid_p3 <= valid_p2 & ~slot_clear[slot_p2];
      valid_p4 <= valid_p3 & ~slot_clear[slot_p3];
      valid_p5 <= valid_p4 & ~slot_clear[slot_p4];
      slot_p1  <= issue_slot_q;
      slot_p2  <= slot_p1;
      slot_p3  <= slot_p2;
      slot_p4  <= slot_p3;
      slot_p5  <= slot_p4;
      blk_p1   <= issue_blk_q;
      blk_p2   <= blk_p1;
      blk_p3   <= blk_p2;
      blk_p4   <= blk_p3;
      blk_p5   <= blk_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: block register and mode availability
  // ---------------------------------------------------------------------------
  // Blocks of the same MB count as available, so only the MB edges look at
  // the neighbors A (left), B (top) and D (top-left).
  wire [AV_W-1:0] issue_avail = slot_avail_q[issue_slot_q];
  wire issue_first_col = (issue_blk_q[1:0] == 2'd0);
  wire issue_first_row = (issue_blk_q[3:2] == 2'd0);
  wire issue_left = ~issue_first_col | issue_avail[TQ_AV_LEFT];
  wire issue_top = ~issue_first_row | issue_avail[TQ_AV_TOP];
  wire issue_corner = issue_first_row ? (issue_first_col ? issue_avail[TQ_AV_TOPLEFT] :
      issue_avail[TQ_AV_TOP]) : (issue_first_col ? issue_avail[TQ_AV_LEFT] : 1'b1);
  wire issue_all = issue_left & issue_top & issue_corner;

  reg [TQ_BLK_W-1:0] block_p1;
  reg [MODES-1:0] mode_ok_p1;

  always @(posedge clk) begin
    if (issue_valid) begin
      block_p1              <= spp_rd_data;
      mode_ok_p1[TQ_I4_V]   <= issue_top;
      mode_ok_p1[TQ_I4_H]   <= issue_left;
      mode_ok_p1[TQ_I4_DC]  <= 1'b1;
      mode_ok_p1[TQ_I4_DDL] <= issue_top;
      mode_ok_p1[TQ_I4_DDR] <= issue_all;
      mode_ok_p1[TQ_I4_VR]  <= issue_all;
      mode_ok_p1[TQ_I4_HD]  <= issue_all;
      mode_ok_p1[TQ_I4_VL]  <= issue_top;
      mode_ok_p1[TQ_I4_HU]  <= issue_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: absolute differences, summed in pairs
  // ---------------------------------------------------------------------------
  wire [MODES*PAIRS*PAIR_W-1:0] pair_sum;
  reg [MODES*PAIRS*PAIR_W-1:0] pair_p2;
  reg [MODES-1:0] mode_ok_p2;

  generate
    for (g_mode = 0; g_mode < MODES; g_mode = g_mode + 1) begin : g_spp_mode
      for (g_pair = 0; g_pair < PAIRS; g_pair = g_pair + 1) begin : g_spp_pair
        localparam [7:0] FIRST = term_pixels(g_mode, 2 * g_pair);
        localparam [7:0] SECOND = term_pixels(g_mode, 2 * g_pair + 1);
        wire [PIX-1:0] first_a = block_p1[PIX*FIRST[7:4]+:PIX];
        wire [PIX-1:0] first_b = block_p1[PIX*FIRST[3:0]+:PIX];
        wire [PIX-1:0] first_diff = (first_a > first_b) ? first_a - first_b : first_b - first_a;
        wire [PIX-1:0] second_diff;

        if (SECOND == NO_TERM) begin : g_single
          assign second_diff = {PIX{1'b0}};
        end else begin : g_double
          wire [PIX-1:0] second_a = block_p1[PIX*SECOND[7:4]+:PIX];
          wire [PIX-1:0] second_b = block_p1[PIX*SECOND[3:0]+:PIX];
          assign second_diff = (second_a > second_b) ? second_a - second_b : second_b - second_a;
        end

        assign pair_sum[(g_mode*PAIRS+g_pair)*PAIR_W+:PAIR_W] = {1'b0, first_diff} +
            {1'b0, second_diff};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_p1) begin
      pair_p2    <= pair_sum;
      mode_ok_p2 <= mode_ok_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: costs
  // ---------------------------------------------------------------------------
  reg [COST_W-1:0] cost_p3[0:MODES-1];
  reg [MODES-1:0] mode_ok_p3;

  always @(posedge clk) begin
    if (valid_p2) begin
      for (i = 0; i < MODES; i = i + 1) begin
        cost_p3[i] <= {2'b00, pair_p2[(i*PAIRS)*PAIR_W+:PAIR_W]} +
            {2'b00, pair_p2[(i*PAIRS+1)*PAIR_W+:PAIR_W]} +
            {2'b00, pair_p2[(i*PAIRS+2)*PAIR_W+:PAIR_W]};
      end
      mode_ok_p3 <= mode_ok_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: pairwise order
  // ---------------------------------------------------------------------------
  // Mode i goes ahead of mode j when it is available and j is not, or when
  // both agree and its cost is lower, the lower mode taking a tie. The order is
  // total, so a mode's rank is the number of modes ahead of it.
  wire [MODES*MODES-1:0] ahead;
  reg [MODES*MODES-1:0] ahead_p4;
  reg [COST_W-1:0] cost_p4[0:MODES-1];
  reg [MODES-1:0] mode_ok_p4;

  // bit MODES * i + j set means mode i is ahead of mode j
  generate
    for (g_row = 0; g_row < MODES; g_row = g_row + 1) begin : g_order_row
      for (g_col = 0; g_col < MODES; g_col = g_col + 1) begin : g_order_col
        if (g_row < g_col) begin : g_compare
          assign ahead[MODES*g_row+g_col] = (mode_ok_p3[g_row] & ~mode_ok_p3[g_col]) |
              ((mode_ok_p3[g_row] == mode_ok_p3[g_col]) & (cost_p3[g_row] <= cost_p3[g_col]));
        end else if (g_row > g_col) begin : g_mirror
          assign ahead[MODES*g_row+g_col] = ~ahead[MODES*g_col+g_row];
        end else begin : g_self
          assign ahead[MODES*g_row+g_col] = 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_p3) begin
      ahead_p4 <= ahead;
      for (i = 0; i < MODES; i = i + 1) begin
        cost_p4[i] <= cost_p3[i];
      end
      mode_ok_p4 <= mode_ok_p3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first and second place
  // ---------------------------------------------------------------------------
  reg [3:0] behind[0:MODES-1];
  reg [MODES-1:0] first_place;
  reg [MODES-1:0] second_place;
  reg [MODES-1:0] first_p5;
  reg [MODES-1:0] second_p5;
  reg [COST_W-1:0] cost_p5[0:MODES-1];
  reg second_ok_p5;

  always @(*) begin
    for (i = 0; i < MODES; i = i + 1) begin
      behind[i] = 4'd0;
      for (j = 0; j < MODES; j = j + 1) begin
        behind[i] = behind[i] + {3'd0, ahead_p4[MODES*j+i]};
      end
      first_place[i]  = (behind[i] == 4'd0);
      second_place[i] = (behind[i] == 4'd1);
    end
  end

  always @(posedge clk) begin
    if (valid_p4) begin
      first_p5     <= first_place;
      second_p5    <= second_place;
      second_ok_p5 <= |(second_place & mode_ok_p4);
      for (i = 0; i < MODES; i = i + 1) begin
        cost_p5[i] <= cost_p4[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: encode and store per slot and block
  // ---------------------------------------------------------------------------
  reg [TQ_I4MODE_W-1:0] first_mode;
  reg [TQ_I4MODE_W-1:0] second_mode;
  reg [COST_W-1:0] first_cost;
  reg [COST_W-1:0] second_cost;

  always @(*) begin
    first_mode  = {TQ_I4MODE_W{1'b0}};
    second_mode = {TQ_I4MODE_W{1'b0}};
    first_cost  = {COST_W{1'b0}};
    second_cost = {COST_W{1'b0}};
    for (i = 0; i < MODES; i = i + 1) begin
      first_mode  = first_mode | (i[TQ_I4MODE_W-1:0] & {TQ_I4MODE_W{first_p5[i]}});
      second_mode = second_mode | (i[TQ_I4MODE_W-1:0] & {TQ_I4MODE_W{second_p5[i]}});
      first_cost  = first_cost | (cost_p5[i] & {COST_W{first_p5[i]}});
      second_cost = second_cost | (cost_p5[i] & {COST_W{second_p5[i]}});
    end
    // no second mode when only DC is available
    if (!second_ok_p5) begin
      second_mode = {TQ_I4MODE_W{1'b0}};
      second_cost = {COST_W{1'b0}};
    end
  end

  reg [ENTRY_W-1:0] entry_q[0:SLOTS*BLOCKS-1];
  reg [SLOTS-1:0] done_q;

  // A block still in flight when its slot clears may write its entry, which
  // the next MB of the slot rewrites before it is done
  wire store = valid_p5;

  // The entry to write is decoded a stage early, so that no address decode
  // drives the write enables of the 32 entries
  localparam integer ENTRY_IDX_W = 1 + BLK_IDX_W;

  wire store_p4 = valid_p4 & ~slot_clear[slot_p4];
  reg [SLOTS*BLOCKS-1:0] store_entry_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_entry_p5 <= {(SLOTS * BLOCKS) {1'b0}};
    end else begin
      for (i = 0; i < SLOTS * BLOCKS; i = i + 1) begin
        store_entry_p5[i] <= store_p4 & ({slot_p4, blk_p4} == i[ENTRY_IDX_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS * BLOCKS; i = i + 1) begin
      if (store_entry_p5[i]) begin
        entry_q[i] <= {first_mode, second_mode, second_ok_p5, first_cost, second_cost};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (slot_clear[i]) begin
          done_q[i] <= 1'b0;
        end else if (store & (slot_p5 == i[0]) & (blk_p5 == LAST_BLK)) begin
          done_q[i] <= 1'b1;
        end
      end
    end
  end

  assign spp_done = done_q;

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] entry_rd = entry_q[{rd_slot, cost_spp_blk}];

  assign {pre_spp_m1, pre_spp_m2, pre_spp_has2, pre_spp_c1, pre_spp_c2} = entry_rd;

endmodule
