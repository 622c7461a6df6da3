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

  function signed [TQ_MV_W-1:0] median3;
    input signed [TQ_MV_W-1:0] a;
    input signed [TQ_MV_W-1:0] b;
    input signed [TQ_MV_W-1:0] c;
    reg signed [TQ_MV_W-1:0] lo;
    reg signed [TQ_MV_W-1:0] hi;
    begin
      lo = (a < b) ? a : b;
      hi = (a < b) ? b : a;
      median3 = (c < lo) ? lo : (c > hi) ? hi : c;
    end
  endfunction

  // 4 x (2 floor(log2(k + 1)) + 1) quarter bits
  function [7:0] mvd_cost;
    input [TQ_MVD_W-1:0] v;
    reg [TQ_MVD_W-1:0] neg;
    reg [TQ_MVD_W:0] k;
    reg [3:0] log2_k;
    integer i;
    begin
      neg = ~v + 1'b1;
      if (!v[TQ_MVD_W-1] && (v != {TQ_MVD_W{1'b0}})) begin
        k = {v, 1'b0};
      end else begin
        k = {neg, 1'b0} + 1'b1;
      end
      log2_k = 4'd0;
      for (i = 1; i <= TQ_MVD_W; i = i + 1) begin
        if (k[i]) log2_k = i[3:0];
      end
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

  always @(*) begin
    neighbor_a = src_tab[src_a];
    neighbor_b = src_tab[src_b];
    neighbor_c = src_tab[src_c];

    // an unavailable C falls back to D
    if (!neighbor_c[TQ_MVP_W+1]) begin
      neighbor_c = src_tab[src_d];
    end

    // only A available: B and C copy it
    if (!neighbor_b[TQ_MVP_W+1] && !neighbor_c[TQ_MVP_W+1] && neighbor_a[TQ_MVP_W+1]) begin
      neighbor_b = neighbor_a;
      neighbor_c = neighbor_a;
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
    res_part_p2  <= part;
    res_shape_p2 <= shape;
    res_a_p2     <= neighbor_a;
    res_b_p2     <= neighbor_b;
    res_c_p2     <= neighbor_c;
  end

  // ---------------------------------------------------------------------------
  // Median and directional rules
  // ---------------------------------------------------------------------------
  reg [TQ_MVP_W-1:0] mvp_comb;
  reg [         1:0] ref_count;

  always @(*) begin
    ref_count = {1'b0, res_a_p2[TQ_MVP_W]} + {1'b0, res_b_p2[TQ_MVP_W]} +
        {1'b0, res_c_p2[TQ_MVP_W]};

    mvp_comb = {
      median3(
        res_a_p2[TQ_MVP_W-1:TQ_MV_W], res_b_p2[TQ_MVP_W-1:TQ_MV_W], res_c_p2[TQ_MVP_W-1:TQ_MV_W]
      ),
      median3(res_a_p2[TQ_MV_W-1:0], res_b_p2[TQ_MV_W-1:0], res_c_p2[TQ_MV_W-1:0])
    };
    if (ref_count == 2'd1) begin
      if (res_a_p2[TQ_MVP_W]) mvp_comb = res_a_p2[TQ_MVP_W-1:0];
      if (res_b_p2[TQ_MVP_W]) mvp_comb = res_b_p2[TQ_MVP_W-1:0];
      if (res_c_p2[TQ_MVP_W]) mvp_comb = res_c_p2[TQ_MVP_W-1:0];
    end

    // directional rules of 16x8 and 8x16
    case ({
      res_shape_p2, res_part_p2
    })
      {TQ_SHAPE_16X8, 2'd0} : if (res_b_p2[TQ_MVP_W]) mvp_comb = res_b_p2[TQ_MVP_W-1:0];
      {TQ_SHAPE_16X8, 2'd1} : if (res_a_p2[TQ_MVP_W]) mvp_comb = res_a_p2[TQ_MVP_W-1:0];
      {TQ_SHAPE_8X16, 2'd0} : if (res_a_p2[TQ_MVP_W]) mvp_comb = res_a_p2[TQ_MVP_W-1:0];
      {TQ_SHAPE_8X16, 2'd1} : if (res_c_p2[TQ_MVP_W]) mvp_comb = res_c_p2[TQ_MVP_W-1:0];
      default: ;
    endcase
  end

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
          mvd_p2[TQ_MVD_W-1:0]
      )} + {2'b00, mvd_cost(
          mvd_p2[MVD_PAIR_W-1:TQ_MVD_W]
      )};
    end
  end

endmodule
