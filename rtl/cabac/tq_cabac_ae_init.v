// =============================================================================
// tq_cabac_ae_init.v : context initialization, eight contexts a cycle
// =============================================================================

module tq_cabac_ae_init (
    clk,
    rst_n,
    start,
    start_col,
    start_qp,
    busy,
    init_we,
    init_group,
    init_states
);

  `include "tq_cabac_defs.vh"
  `include "tq_cabac_tables.vh"

  localparam integer LANES = 8;
  localparam integer GROUP_W = 6;
  localparam integer STATE_W = 7;
  localparam integer COEF_W = 8;
  localparam integer PROD_W = 15;
  localparam [GROUP_W-1:0] LAST_GROUP = 6'd34;  // 276 contexts in groups of eight
  // contexts 24 to 39 (groups 3 and 4) are never coded and have no flops
  localparam [GROUP_W-1:0] SKIP_FROM = 6'd2;
  localparam [GROUP_W-1:0] SKIP_TO = 6'd5;
  localparam integer GROUPS = 35;
  localparam [TQC_QP_W-1:0] QP_MAX = 6'd51;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [1:0] start_col;
  input wire [TQC_QP_W-1:0] start_qp;
  output wire busy;

  output wire init_we;
  output wire [GROUP_W-1:0] init_group;
  output wire [LANES*STATE_W-1:0] init_states;

  reg run;
  reg [GROUP_W-1:0] group;
  reg [GROUPS-1:0] group_hot;
  reg [3:0] col_hot;
  reg [LANES*2*COEF_W-1:0] table_mn_d;
  integer g;
  integer c;
  reg [8:0] table_ctx;
  reg [TQC_QP_W-1:0] qp;
  reg table_valid;
  reg [GROUP_W-1:0] table_group;
  reg [LANES*2*COEF_W-1:0] table_mn;
  reg prod_valid;
  reg [GROUP_W-1:0] prod_group;
  reg [LANES*PROD_W-1:0] prod_sum;
  reg [LANES*PROD_W-1:0] prod_carry;
  reg state_valid;
  reg [GROUP_W-1:0] state_group;
  reg [LANES*STATE_W-1:0] state_words;
  reg [LANES*STATE_W-1:0] lane_states;
  integer lane;

  reg [COEF_W-1:0] m;
  reg [COEF_W-1:0] n;
  reg signed [PROD_W-1:0] product;
  reg signed [PROD_W-1:0] sum;

  assign busy        = run || table_valid || prod_valid || state_valid;
  assign init_we     = state_valid;
  assign init_group  = state_group;
  assign init_states = state_words;

  // ---------------------------------------------------------------------------
  // Group counter and table read
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run         <= 1'b0;
      group       <= {GROUP_W{1'b0}};
      group_hot   <= {{(GROUPS - 1) {1'b0}}, 1'b1};
      col_hot     <= 4'b0001;
      qp          <= {TQC_QP_W{1'b0}};
      table_valid <= 1'b0;
      table_group <= {GROUP_W{1'b0}};
      prod_valid  <= 1'b0;
      prod_group  <= {GROUP_W{1'b0}};
      state_valid <= 1'b0;
      state_group <= {GROUP_W{1'b0}};
    end else begin
      table_valid <= run;
      table_group <= group;
      prod_valid  <= table_valid;
      prod_group  <= table_group;
      state_valid <= prod_valid;
      state_group <= prod_group;
      if (start) begin
        run   <= 1'b1;
        group <= {GROUP_W{1'b0}};
        group_hot <= {{(GROUPS - 1) {1'b0}}, 1'b1};
        col_hot <= 4'b0001 << start_col;
        qp    <= (start_qp > QP_MAX) ? QP_MAX : start_qp;
      end else if (run) begin
        run   <= group != LAST_GROUP;
        group <= (group == SKIP_FROM) ? SKIP_TO : group + 1'b1;
        group_hot <= group_hot[SKIP_FROM] ? ({{(GROUPS - 1) {1'b0}}, 1'b1} << SKIP_TO) :
            {group_hot[GROUPS-2:0], 1'b0};
      end
    end
  end

  // The table is read through one-hot group and column flags, so that each
  // entry is a constant gated by two flags rather than a deep decode of the
  // binary counter.
  always @(*) begin
    table_mn_d = {LANES * 2 * COEF_W{1'b0}};
    table_ctx  = 9'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (c = 0; c < 4; c = c + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          table_ctx = g[5:0] * LANES[8:0] + lane[8:0];
          if (group_hot[g] && col_hot[c]) begin
            table_mn_d[lane*2*COEF_W+:2*COEF_W] = table_mn_d[lane*2*COEF_W+:2*COEF_W] |
                tqc_init_mn(c[1:0], table_ctx);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (run) begin
      table_mn <= table_mn_d;
    end
  end

  // ---------------------------------------------------------------------------
  // preCtxState and the state of each lane
  // ---------------------------------------------------------------------------
  // m x SliceQPY + 16 x n is reduced to a sum and a carry word in carry-save
  // adders and registered, then added, shifted by four, clipped and turned
  // into a state, which is registered before the write. With 16 x n inside,
  // the shift gives (m x SliceQPY >> 4) + n exactly. The sign bit of m weighs
  // -128, so its partial product is complemented and the +1 sits in bit 0.
  function [2*PROD_W-1:0] csa;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] d;
    begin
      csa = {((a & b) | (a & d) | (b & d)) << 1, a ^ b ^ d};
    end
  endfunction

  reg [PROD_W-1:0] part      [0:8];
  reg [PROD_W-1:0] level1    [0:5];
  reg [PROD_W-1:0] level2    [0:3];
  reg [PROD_W-1:0] level3    [0:2];
  reg [PROD_W-1:0] qp_wide;
  reg [LANES*PROD_W-1:0] lane_sum;
  reg [LANES*PROD_W-1:0] lane_carry;
  integer bit_index;

  always @(*) begin
    qp_wide = {{(PROD_W - TQC_QP_W) {1'b0}}, qp};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      m = table_mn[lane*2*COEF_W+COEF_W+:COEF_W];
      n = table_mn[lane*2*COEF_W+:COEF_W];
      for (bit_index = 0; bit_index < COEF_W - 1; bit_index = bit_index + 1) begin
        part[bit_index] = m[bit_index] ? (qp_wide << bit_index) : {PROD_W{1'b0}};
      end
      part[7] = m[COEF_W-1] ? ~(qp_wide << (COEF_W - 1)) : {PROD_W{1'b0}};
      part[8] = {{(PROD_W - COEF_W - 4) {n[COEF_W-1]}}, n, 3'b000, m[COEF_W-1]};
      {level1[1], level1[0]} = csa(part[0], part[1], part[2]);
      {level1[3], level1[2]} = csa(part[3], part[4], part[5]);
      {level1[5], level1[4]} = csa(part[6], part[7], part[8]);
      {level2[1], level2[0]} = csa(level1[0], level1[1], level1[2]);
      {level2[3], level2[2]} = csa(level1[3], level1[4], level1[5]);
      {level3[1], level3[0]} = csa(level2[0], level2[1], level2[2]);
      level3[2] = level2[3];
      {lane_carry[lane*PROD_W+:PROD_W], lane_sum[lane*PROD_W+:PROD_W]} =
          csa(level3[0], level3[1], level3[2]);
    end
  end

  always @(posedge clk) begin
    if (table_valid) begin
      prod_sum   <= lane_sum;
      prod_carry <= lane_carry;
    end
  end

  always @(*) begin
    lane_states = {LANES * STATE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      product = prod_sum[lane*PROD_W+:PROD_W] + prod_carry[lane*PROD_W+:PROD_W];
      sum     = product >>> 4;
      if (sum < 1) sum = 1;
      if (sum > 126) sum = 126;
      if (sum <= 63) lane_states[lane*STATE_W+:STATE_W] = {1'b0, 6'd63 - sum[5:0]};
      else lane_states[lane*STATE_W+:STATE_W] = {1'b1, sum[5:0]};
    end
  end

  always @(posedge clk) begin
    if (prod_valid) begin
      state_words <= lane_states;
    end
  end

endmodule
