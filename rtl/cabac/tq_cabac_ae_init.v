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
  localparam [TQC_QP_W-1:0] QP_MAX = 6'd51;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [1:0] start_col;
  input wire [TQC_QP_W-1:0] start_qp;
  output wire busy;

  output wire init_we;
  output wire [GROUP_W-1:0] init_group;
  output reg [LANES*STATE_W-1:0] init_states;

  reg run;
  reg [GROUP_W-1:0] group;
  reg [1:0] col;
  reg [TQC_QP_W-1:0] qp;
  reg table_valid;
  reg [GROUP_W-1:0] table_group;
  reg [LANES*2*COEF_W-1:0] table_mn;
  integer lane;

  reg signed [COEF_W-1:0] m;
  reg signed [COEF_W-1:0] n;
  reg signed [PROD_W-1:0] product;
  reg signed [PROD_W-1:0] sum;

  assign busy       = run || table_valid;
  assign init_we    = table_valid;
  assign init_group = table_group;

  // ---------------------------------------------------------------------------
  // Group counter and table read
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run         <= 1'b0;
      group       <= {GROUP_W{1'b0}};
      col         <= 2'd0;
      qp          <= {TQC_QP_W{1'b0}};
      table_valid <= 1'b0;
      table_group <= {GROUP_W{1'b0}};
    end else begin
      table_valid <= run;
      table_group <= group;
      if (start) begin
        run   <= 1'b1;
        group <= {GROUP_W{1'b0}};
        col   <= start_col;
        qp    <= (start_qp > QP_MAX) ? QP_MAX : start_qp;
      end else if (run) begin
        run   <= group != LAST_GROUP;
        group <= group + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (run) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        table_mn[lane*2*COEF_W+:2*COEF_W] <= tqc_init_mn(col, {group, lane[2:0]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // preCtxState and the state of each lane
  // ---------------------------------------------------------------------------
  always @(*) begin
    init_states = {LANES * STATE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      m       = table_mn[lane*2*COEF_W+COEF_W+:COEF_W];
      n       = table_mn[lane*2*COEF_W+:COEF_W];
      product = m * $signed({1'b0, qp});
      sum     = (product >>> 4) + $signed({{(PROD_W - COEF_W) {n[COEF_W-1]}}, n});
      if (sum < 1) sum = 1;
      if (sum > 126) sum = 126;
      if (sum <= 63) init_states[lane*STATE_W+:STATE_W] = {1'b0, 6'd63 - sum[5:0]};
      else init_states[lane*STATE_W+:STATE_W] = {1'b1, sum[5:0]};
    end
  end

endmodule
