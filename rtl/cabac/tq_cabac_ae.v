// =============================================================================
// tq_cabac_ae.v : CABAC binary arithmetic coder
// =============================================================================

module tq_cabac_ae (
    clk,
    rst_n,
    se_tok_valid,
    se_tok_kind,
    se_tok_data,
    ae_se_ready,
    ae_tok_valid,
    ae_tok_kind,
    ae_tok_data,
    nal_ae_ready
);

  `include "tq_cabac_defs.vh"

  localparam integer LANES = 8;
  localparam integer GROUP_W = 6;
  localparam integer STATE_W = 7;
  localparam integer LPS_W = 8;
  localparam integer QUARTERS = 4;
  localparam integer ITEM_KIND_W = 3;
  localparam integer SKID_W = 2;
  localparam [SKID_W-1:0] SKID_DEPTH = 2'd2;
  localparam integer TOKEN_W = TQC_TOK_KIND_W + TQC_TOK_W;

  input wire clk;
  input wire rst_n;

  // sequencer
  input wire se_tok_valid;
  input wire [TQC_TOK_KIND_W-1:0] se_tok_kind;
  input wire [TQC_TOK_W-1:0] se_tok_data;
  output reg ae_se_ready;

  // packer
  output wire ae_tok_valid;
  output wire [TQC_TOK_KIND_W-1:0] ae_tok_kind;
  output wire [TQC_TOK_W-1:0] ae_tok_data;
  input wire nal_ae_ready;

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  reg head_valid;
  reg [TOKEN_W-1:0] skid[0:1];
  reg [SKID_W-1:0] skid_count;
  reg [SKID_W-1:0] skid_count_next;
  wire accept = se_tok_valid && ae_se_ready;
  wire a_fire;

  always @(*) begin
    skid_count_next = skid_count + {{(SKID_W - 1) {1'b0}}, accept} -
        {{(SKID_W - 1) {1'b0}}, a_fire};
  end

  // The port takes nothing from a SLICE until the end of its initialization,
  // so that a bin is taken no earlier than the cycle before it can be coded.
  reg  init_hold;
  reg  init_started;
  wire init_busy;
  wire slice_accept = accept && se_tok_kind == TQC_SE_SLICE;
  wire init_start = a_fire && skid[0][TQC_TOK_W+:TQC_TOK_KIND_W] == TQC_SE_SLICE;
  wire init_hold_next = slice_accept || (init_hold && !(init_started && !init_busy));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ae_se_ready  <= 1'b0;
      skid_count   <= {SKID_W{1'b0}};
      head_valid   <= 1'b0;
      init_hold    <= 1'b0;
      init_started <= 1'b0;
    end else begin
      ae_se_ready  <= skid_count_next < SKID_DEPTH && !init_hold_next;
      skid_count   <= skid_count_next;
      head_valid   <= skid_count_next != {SKID_W{1'b0}};
      init_hold    <= init_hold_next;
      init_started <= init_start || (init_started && init_busy);
    end
  end

  always @(posedge clk) begin
    if (a_fire) begin
      skid[0] <= (accept && skid_count == 2'd1) ? {se_tok_kind, se_tok_data} : skid[1];
    end else if (accept && skid_count == 2'd0) begin
      skid[0] <= {se_tok_kind, se_tok_data};
    end
    if (accept && skid_count_next == 2'd2) skid[1] <= {se_tok_kind, se_tok_data};
  end

  // ---------------------------------------------------------------------------
  // Stage A: context read and update, initialization
  // ---------------------------------------------------------------------------
  wire [TQC_TOK_KIND_W-1:0] head_kind = skid[0][TQC_TOK_W+:TQC_TOK_KIND_W];
  wire [TQC_TOK_W-1:0] head_data = skid[0][TQC_TOK_W-1:0];
  wire head_bin = head_kind == TQC_SE_BIN;
  wire head_slice = head_kind == TQC_SE_SLICE;
  wire head_regular = head_bin && head_data[TQC_BIN_MODE_LSB+:2] == TQC_MODE_REGULAR;

  wire en;
  wire range_ready;
  wire init_we;
  wire [GROUP_W-1:0] init_group;
  wire [LANES*STATE_W-1:0] init_states;

  // Bins and the next SLICE wait for the initialization to finish.
  wire init_block = init_busy && (head_bin || head_slice);
  wire a_valid = head_valid && !init_block;
  assign a_fire = a_valid && en && range_ready;

  wire slice_p = head_data[TQC_SL_TYPE_BIT];
  wire [1:0] slice_col = slice_p ? head_data[TQC_SL_IDC_LSB+:2] + 2'd1 : 2'd0;

  wire rd_lps;
  wire [QUARTERS*LPS_W-1:0] rd_lps_ranges;

  tq_cabac_ae_init u_init (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (a_fire && head_slice),
      .start_col  (slice_col),
      .start_qp   (head_data[TQC_SL_QP_LSB+:TQC_QP_W]),
      .busy       (init_busy),
      .init_we    (init_we),
      .init_group (init_group),
      .init_states(init_states)
  );

  tq_cabac_ae_ctx u_ctx (
      .clk          (clk),
      .rd_ctx       (head_data[TQC_BIN_CTX_LSB+:TQC_CTX_W]),
      .rd_val       (head_data[TQC_BIN_VAL_BIT]),
      .upd_we       (a_fire && head_regular),
      .init_we      (init_we),
      .init_group   (init_group),
      .init_states  (init_states),
      .rd_lps       (rd_lps),
      .rd_lps_ranges(rd_lps_ranges)
  );

  // ---------------------------------------------------------------------------
  // Stage B: range and low
  // ---------------------------------------------------------------------------
  wire item_valid;
  wire [ITEM_KIND_W-1:0] item_kind;
  wire [TQC_TOK_W-1:0] item_data;

  tq_cabac_ae_range u_range (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .ready        (range_ready),
      .in_valid     (a_valid),
      .in_kind      (head_kind),
      .in_data      (head_data),
      .in_lps       (rd_lps),
      .in_lps_ranges(rd_lps_ranges),
      .out_valid    (item_valid),
      .out_kind     (item_kind),
      .out_data     (item_data)
  );

  // ---------------------------------------------------------------------------
  // Stages C and D: bytes, carries, tokens
  // ---------------------------------------------------------------------------
  tq_cabac_ae_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .en          (en),
      .in_valid    (item_valid),
      .in_kind     (item_kind),
      .in_data     (item_data),
      .ae_tok_valid(ae_tok_valid),
      .ae_tok_kind (ae_tok_kind),
      .ae_tok_data (ae_tok_data),
      .nal_ae_ready(nal_ae_ready)
  );

endmodule
