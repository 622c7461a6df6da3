// =============================================================================
// tq_inter_mvp.v : median MV predictor and MVD bits
// =============================================================================

module tq_inter_mvp (
    clk,
    rst_n,
    mvp_start,
    mvp_shape,
    mvp_mvs,
    nbr_avail,
    nbr_top_kind,
    nbr_left_kind,
    nbr_topright_kind,
    nbr_topleft_kind,
    nbr_top_mv,
    nbr_left_mv,
    nbr_topright_mv,
    nbr_topleft_mv,
    mvp_done,
    mvp_mvd,
    mvp_bits
);

  `include "tq_defs.vh"

  localparam integer PARTS = 4;
  localparam integer MVD_PAIR_W = 2 * TQ_MVD_W;
  localparam integer MVD_BITS_W = 10;
  localparam integer SRC_W = 4;
  localparam integer PART_W = 2;

  // neighbor sources of one partition corner
  localparam [SRC_W-1:0] SRC_LEFT0 = 4'd0;  // left MB, block rows 0 to 3
  localparam [SRC_W-1:0] SRC_LEFT1 = 4'd1;
  localparam [SRC_W-1:0] SRC_LEFT2 = 4'd2;
  localparam [SRC_W-1:0] SRC_TOP0 = 4'd4;  // top MB, block columns 0 to 3
  localparam [SRC_W-1:0] SRC_TOP1 = 4'd5;
  localparam [SRC_W-1:0] SRC_TOP2 = 4'd6;
  localparam [SRC_W-1:0] SRC_TR = 4'd8;
  localparam [SRC_W-1:0] SRC_TL = 4'd9;
  localparam [SRC_W-1:0] SRC_PART0 = 4'd10;  // earlier partitions of the candidate
  localparam [SRC_W-1:0] SRC_PART1 = 4'd11;
  localparam [SRC_W-1:0] SRC_PART2 = 4'd12;
  localparam [SRC_W-1:0] SRC_NONE = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire mvp_start;
  input wire [1:0] mvp_shape;
  input wire [PARTS*TQ_MVP_W-1:0] mvp_mvs;
  input wire [3:0] nbr_avail;
  input wire [TQ_KIND_W-1:0] nbr_top_kind;
  input wire [TQ_KIND_W-1:0] nbr_left_kind;
  input wire [TQ_KIND_W-1:0] nbr_topright_kind;
  input wire [TQ_KIND_W-1:0] nbr_topleft_kind;
  input wire [4*TQ_MVP_W-1:0] nbr_top_mv;
  input wire [4*TQ_MVP_W-1:0] nbr_left_mv;
  input wire [TQ_MVP_W-1:0] nbr_topright_mv;
  input wire [TQ_MVP_W-1:0] nbr_topleft_mv;
  output reg mvp_done;
  output reg [PARTS*MVD_PAIR_W-1:0] mvp_mvd;
  output reg [MVD_BITS_W-1:0] mvp_bits;

  // candidate MVs, held for the partition walk
  reg [PARTS*TQ_MVP_W-1:0] mvs;

  always @(posedge clk) begin
    if (mvp_start) begin
      mvs <= mvp_mvs;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbor resolution
  // ---------------------------------------------------------------------------
  // {available, refIdx 0, mv}, indexed by source
  wire [TQ_MVP_W+1:0] src_tab[0:15];
  wire left_ref = nbr_avail[TQ_AV_LEFT] && (nbr_left_kind == TQ_NK_INTER);
  wire top_ref = nbr_avail[TQ_AV_TOP] && (nbr_top_kind == TQ_NK_INTER);
  wire topright_ref = nbr_avail[TQ_AV_TOPRIGHT] && (nbr_topright_kind == TQ_NK_INTER);
  wire topleft_ref = nbr_avail[TQ_AV_TOPLEFT] && (nbr_topleft_kind == TQ_NK_INTER);

  // intra and unavailable neighbors predict from a zero MV
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_edge
      assign src_tab[SRC_LEFT0+g] = {
        nbr_avail[TQ_AV_LEFT],
        left_ref,
        left_ref ? nbr_left_mv[TQ_MVP_W*g+:TQ_MVP_W] : {TQ_MVP_W{1'b0}}
      };
      assign src_tab[SRC_TOP0+g] = {
        nbr_avail[TQ_AV_TOP], top_ref, top_ref ? nbr_top_mv[TQ_MVP_W*g+:TQ_MVP_W] : {TQ_MVP_W{1'b0}}
      };
    end
    for (g = 0; g < 3; g = g + 1) begin : g_part
      assign src_tab[SRC_PART0+g] = {2'b11, mvs[TQ_MVP_W*g+:TQ_MVP_W]};
    end
  endgenerate

  assign src_tab[SRC_TR] = {
    nbr_avail[TQ_AV_TOPRIGHT], topright_ref, topright_ref ? nbr_topright_mv : {TQ_MVP_W{1'b0}}
  };
  assign src_tab[SRC_TL] = {
    nbr_avail[TQ_AV_TOPLEFT], topleft_ref, topleft_ref ? nbr_topleft_mv : {TQ_MVP_W{1'b0}}
  };
  assign src_tab[13] = {(TQ_MVP_W + 2) {1'b0}};
  assign src_tab[14] = {(TQ_MVP_W + 2) {1'b0}};
  assign src_tab[SRC_NONE] = {(TQ_MVP_W + 2) {1'b0}};

  // One-hot {c, b, a} of the median. Every pairwise compare is made on the
  // inputs at once, so no compare waits on a min or max mux.
  function [2:0] median_pick;
    input signed [TQ_MV_W-1:0] a;
    input signed [TQ_MV_W-1:0] b;
    input signed [TQ_MV_W-1:0] c;
    reg a_lt_b;
    reg c_below;
    reg c_above;
    begin
      a_lt_b = (a < b);
      c_below = a_lt_b ? (c < a) : (c < b);
      c_above = a_lt_b ? (b < c) : (a < c);
      median_pick = {
        !c_below && !c_above,
        (c_below && !a_lt_b) || (!c_below && c_above && a_lt_b),
        (c_below && a_lt_b) || (!c_below && c_above && !a_lt_b)
      };
    end
  endfunction

  // 4 x (2 floor(log2(k + 1)) + 1) quarter bits, from the sign and from mag,
  // which is v, or ~v = |v| - 1 below zero. So k >= 2^i is read from
  // mag >= 2^i or, below zero, its low i bits all ones, and no negate is
  // built. Those tests form a thermometer of floor(log2(k)).
  function [7:0] mvd_cost;
    input neg;
    input [TQ_MVD_W-1:0] mag;
    reg [TQ_MVD_W:0] reach;
    reg low_ones;
    reg [3:0] log2_k;
    integer i;
    begin
      low_ones = 1'b1;
      reach = {(TQ_MVD_W + 1) {1'b0}};
      for (i = 0; i < TQ_MVD_W; i = i + 1) begin
        reach[i] = ((mag >> i) != {TQ_MVD_W{1'b0}}) || (neg && low_ones);
        low_ones = low_ones && mag[i];
      end
      log2_k[3] = reach[7];
      log2_k[2] = (reach[3] && !reach[7]) || (reach[11] && !reach[15]);
      log2_k[1] = (reach[1] && !reach[3]) || (reach[5] && !reach[7]) ||
          (reach[9] && !reach[11]) || (reach[13] && !reach[15]);
      log2_k[0] = (reach[0] && !reach[1]) || (reach[2] && !reach[3]) ||
          (reach[4] && !reach[5]) || (reach[6] && !reach[7]) || (reach[8] && !reach[9]) ||
          (reach[10] && !reach[11]) || (reach[12] && !reach[13]) || (reach[14] && !reach[15]);
      mvd_cost = {1'b0, log2_k, 3'b100};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Partition walk
  // ---------------------------------------------------------------------------
  reg              busy;
  reg [PART_W-1:0] part;
  reg [PART_W-1:0] last_part;
  reg [       1:0] shape;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      part      <= {PART_W{1'b0}};
      last_part <= {PART_W{1'b0}};
      shape     <= 2'd0;
    end else if (mvp_start) begin
      busy  <= 1'b1;
      part  <= {PART_W{1'b0}};
      shape <= mvp_shape;
      case (mvp_shape)
        TQ_SHAPE_16X16: last_part <= 2'd0;
        TQ_SHAPE_8X8:   last_part <= 2'd3;
        default:        last_part <= 2'd1;
      endcase
    end else if (busy) begin
      part <= part + 1'b1;
      if (part == last_part) begin
        busy <= 1'b0;
      end
    end
  end

  // corners A, B, C, D of the partition
  reg [SRC_W-1:0] src_a;
  reg [SRC_W-1:0] src_b;
  reg [SRC_W-1:0] src_c;
  reg [SRC_W-1:0] src_d;

  always @(*) begin
    src_a = SRC_LEFT0;
    src_b = SRC_TOP0;
    src_c = SRC_TR;
    src_d = SRC_TL;
    case ({
      shape, part
    })
      {
        TQ_SHAPE_16X8, 2'd1
      } : begin
        src_a = SRC_LEFT2;
        src_b = SRC_PART0;
        src_c = SRC_NONE;
        src_d = SRC_LEFT1;
      end
      {
        TQ_SHAPE_8X16, 2'd0
      }, {
        TQ_SHAPE_8X8, 2'd0
      } : begin
        src_c = SRC_TOP2;
      end
      {
        TQ_SHAPE_8X16, 2'd1
      }, {
        TQ_SHAPE_8X8, 2'd1
      } : begin
        src_a = SRC_PART0;
        src_b = SRC_TOP2;
        src_d = SRC_TOP1;
      end
      {
        TQ_SHAPE_8X8, 2'd2
      } : begin
        src_a = SRC_LEFT2;
        src_b = SRC_PART0;
        src_c = SRC_PART1;
        src_d = SRC_LEFT1;
      end
      {
        TQ_SHAPE_8X8, 2'd3
      } : begin
        src_a = SRC_PART2;
        src_b = SRC_PART1;
        src_c = SRC_NONE;
        src_d = SRC_PART0;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Neighbor selection
  // ---------------------------------------------------------------------------
  reg [TQ_MVP_W+1:0] neighbor_a;
  reg [TQ_MVP_W+1:0] neighbor_b;
  reg [TQ_MVP_W+1:0] neighbor_c;
  reg [SRC_W-1:0] src_c_used;
  reg only_a;

  // Availability is looked up apart from the MVs, so each neighbor is read
  // through one wide mux. When only A is available, B and C would copy it and
  // every rule would give A, so the flag alone goes on to the median stage.
  always @(*) begin
    // an unavailable C falls back to D
    src_c_used = src_tab[src_c][TQ_MVP_W+1] ? src_c : src_d;

    neighbor_a = src_tab[src_a];
    neighbor_b = src_tab[src_b];
    neighbor_c = src_tab[src_c_used];

    only_a = 1'b0;
    if (!neighbor_b[TQ_MVP_W+1] && !neighbor_c[TQ_MVP_W+1] && neighbor_a[TQ_MVP_W+1]) begin
      only_a = 1'b1;
    end
  end

  // The resolved neighbors are registered before the medians to keep the
  // path from the neighbor context within the clock.
  reg res_v_p2;
  reg res_last_p2;
  reg [PART_W-1:0] res_part_p2;
  reg [1:0] res_shape_p2;
  reg [TQ_MVP_W+1:0] res_a_p2;
  reg [TQ_MVP_W+1:0] res_b_p2;
  reg [TQ_MVP_W+1:0] res_c_p2;
  reg res_only_a_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_v_p2    <= 1'b0;
      res_last_p2 <= 1'b0;
    end else begin
      res_v_p2    <= busy && !mvp_start;
      res_last_p2 <= busy && (part == last_part);
    end
  end

  always @(posedge clk) begin
    res_part_p2   <= part;
    res_shape_p2  <= shape;
    res_a_p2      <= neighbor_a;
    res_b_p2      <= neighbor_b;
    res_c_p2      <= neighbor_c;
    res_only_a_p2 <= only_a;
  end

  // ---------------------------------------------------------------------------
  // Median and directional rules
  // ---------------------------------------------------------------------------
  localparam [1:0] PICK_MEDIAN = 2'd0;
  localparam [1:0] PICK_A = 2'd1;
  localparam [1:0] PICK_B = 2'd2;
  localparam [1:0] PICK_C = 2'd3;

  reg [1:0] mvp_pick;
  reg [1:0] ref_count;

  always @(*) begin
    ref_count = {1'b0, res_a_p2[TQ_MVP_W]} + {1'b0, res_b_p2[TQ_MVP_W]} +
        {1'b0, res_c_p2[TQ_MVP_W]};

    mvp_pick = PICK_MEDIAN;
    if (ref_count == 2'd1) begin
      if (res_a_p2[TQ_MVP_W]) mvp_pick = PICK_A;
      if (res_b_p2[TQ_MVP_W]) mvp_pick = PICK_B;
      if (res_c_p2[TQ_MVP_W]) mvp_pick = PICK_C;
    end

    // directional rules of 16x8 and 8x16
    case ({
      res_shape_p2, res_part_p2
    })
      {TQ_SHAPE_16X8, 2'd0} : if (res_b_p2[TQ_MVP_W]) mvp_pick = PICK_B;
      {TQ_SHAPE_16X8, 2'd1} : if (res_a_p2[TQ_MVP_W]) mvp_pick = PICK_A;
      {TQ_SHAPE_8X16, 2'd0} : if (res_a_p2[TQ_MVP_W]) mvp_pick = PICK_A;
      {TQ_SHAPE_8X16, 2'd1} : if (res_c_p2[TQ_MVP_W]) mvp_pick = PICK_C;
      default: ;
    endcase

    // only A available, copied to B and C
    if (res_only_a_p2) mvp_pick = PICK_A;
  end

  // The rules only need the reference flags, so they settle while the
  // medians compare, and each component is one AND-OR of A, B and C.
  wire [2:0] rule_take = {mvp_pick == PICK_C, mvp_pick == PICK_B, mvp_pick == PICK_A};
  wire [2:0] take_x = (mvp_pick == PICK_MEDIAN) ? median_pick(
      res_a_p2[TQ_MV_W-1:0], res_b_p2[TQ_MV_W-1:0], res_c_p2[TQ_MV_W-1:0]
  ) : rule_take;
  wire [2:0] take_y = (mvp_pick == PICK_MEDIAN) ? median_pick(
      res_a_p2[TQ_MVP_W-1:TQ_MV_W], res_b_p2[TQ_MVP_W-1:TQ_MV_W], res_c_p2[TQ_MVP_W-1:TQ_MV_W]
  ) : rule_take;
  wire [TQ_MVP_W-1:0] mvp_comb = {
    ({TQ_MV_W{take_y[0]}} & res_a_p2[TQ_MVP_W-1:TQ_MV_W]) |
        ({TQ_MV_W{take_y[1]}} & res_b_p2[TQ_MVP_W-1:TQ_MV_W]) |
        ({TQ_MV_W{take_y[2]}} & res_c_p2[TQ_MVP_W-1:TQ_MV_W]),
    ({TQ_MV_W{take_x[0]}} & res_a_p2[TQ_MV_W-1:0]) |
        ({TQ_MV_W{take_x[1]}} & res_b_p2[TQ_MV_W-1:0]) |
        ({TQ_MV_W{take_x[2]}} & res_c_p2[TQ_MV_W-1:0])
  };

  // ---------------------------------------------------------------------------
  // MVD and its bits
  // ---------------------------------------------------------------------------
  reg pred_v_p2;
  reg pred_last_p2;
  reg [PART_W-1:0] pred_part_p2;
  reg [TQ_MVP_W-1:0] pred_mvp_p2;
  reg mvd_v_p2;
  reg mvd_last_p2;
  reg [PART_W-1:0] mvd_part_p2;
  reg [MVD_PAIR_W-1:0] mvd_p2;
  reg [MVD_PAIR_W-1:0] mvd_mag_p2;

  wire [TQ_MVP_W-1:0] part_mv = mvs[TQ_MVP_W*pred_part_p2+:TQ_MVP_W];
  wire signed [TQ_MVD_W-1:0] mvd_x = $signed(
      {part_mv[TQ_MV_W-1], part_mv[TQ_MV_W-1:0]}
  ) - $signed(
      {pred_mvp_p2[TQ_MV_W-1], pred_mvp_p2[TQ_MV_W-1:0]}
  );
  wire signed [TQ_MVD_W-1:0] mvd_y = $signed(
      {part_mv[TQ_MVP_W-1], part_mv[TQ_MVP_W-1:TQ_MV_W]}
  ) - $signed(
      {pred_mvp_p2[TQ_MVP_W-1], pred_mvp_p2[TQ_MVP_W-1:TQ_MV_W]}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_v_p2    <= 1'b0;
      pred_last_p2 <= 1'b0;
      mvd_v_p2     <= 1'b0;
      mvd_last_p2  <= 1'b0;
      mvp_done     <= 1'b0;
    end else begin
      pred_v_p2    <= res_v_p2;
      pred_last_p2 <= res_last_p2;
      mvd_v_p2     <= pred_v_p2;
      mvd_last_p2  <= pred_v_p2 && pred_last_p2;
      mvp_done     <= mvd_v_p2 && mvd_last_p2;
    end
  end

  always @(posedge clk) begin
    pred_part_p2 <= res_part_p2;
    pred_mvp_p2  <= mvp_comb;
    mvd_part_p2  <= pred_part_p2;
    mvd_p2       <= {mvd_y, mvd_x};
    mvd_mag_p2   <= {mvd_y ^ {TQ_MVD_W{mvd_y[TQ_MVD_W-1]}}, mvd_x ^ {TQ_MVD_W{mvd_x[TQ_MVD_W-1]}}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mvp_mvd  <= {PARTS * MVD_PAIR_W{1'b0}};
      mvp_bits <= {MVD_BITS_W{1'b0}};
    end else if (mvp_start) begin
      mvp_mvd  <= {PARTS * MVD_PAIR_W{1'b0}};
      mvp_bits <= {MVD_BITS_W{1'b0}};
    end else if (mvd_v_p2) begin
      mvp_mvd[MVD_PAIR_W*mvd_part_p2+:MVD_PAIR_W] <= mvd_p2;
      mvp_bits <= mvp_bits + {2'b00, mvd_cost(
          mvd_p2[TQ_MVD_W-1], mvd_mag_p2[TQ_MVD_W-1:0]
      )} + {2'b00, mvd_cost(
          mvd_p2[MVD_PAIR_W-1], mvd_mag_p2[MVD_PAIR_W-1:TQ_MVD_W]
      )};
    end
  end

endmodule
