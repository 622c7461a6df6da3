// =============================================================================
// tq_cost_ssd.v : squared error sum of one 4x4 block
// =============================================================================

module tq_cost_ssd #(
    parameter integer SUM_BITS = 26
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_diff,
    ssd_valid,
    ssd_tag,
    ssd_sum
);

  `include "tq_defs.vh"

  localparam integer TAG_W = 16;
  localparam integer DIFF_W = TQ_PIX_BITS + 1;
  localparam integer SQ_BITS = 16;
  localparam integer PIXELS = 16;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [PIXELS*DIFF_W-1:0] in_diff;
  output reg ssd_valid;
  output reg [TAG_W-1:0] ssd_tag;
  output reg [SUM_BITS-1:0] ssd_sum;

  genvar i;
  genvar j;

  // ---------------------------------------------------------------------------
  // Stage 1: squared errors
  // ---------------------------------------------------------------------------
  reg [PIXELS*SQ_BITS-1:0] square_p1;
  reg valid_p1;
  reg [TAG_W-1:0] tag_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      tag_p1 <= in_tag;
    end
  end

  generate
    for (i = 0; i < PIXELS; i = i + 1) begin : g_square
      wire signed [DIFF_W-1:0] diff = $signed(in_diff[DIFF_W*i+:DIFF_W]);
      // the square of a 9-bit difference fits 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*DIFF_W-1:0] square = diff * diff;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (in_valid) begin
          square_p1[SQ_BITS*i+:SQ_BITS] <= square[SQ_BITS-1:0];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: carry-save tree and one final adder
  // ---------------------------------------------------------------------------
  localparam integer ROWS = PIXELS;
  localparam integer WIDTH = SUM_BITS;
  localparam integer CSA_LEVELS = 6;  // 16 rows to 2

  wire [ROWS*WIDTH-1:0] tree;
  wire [WIDTH-1:0] csa_sum;
  wire [WIDTH-1:0] csa_carry;

  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_term
      assign tree[j*WIDTH+:WIDTH] = {{(WIDTH - SQ_BITS) {1'b0}}, square_p1[SQ_BITS*j+:SQ_BITS]};
    end
  endgenerate

  tq_csa_tree #(
      .ROWS  (ROWS),
      .WIDTH (WIDTH),
      .LEVELS(CSA_LEVELS)
  ) u_csa (
      .rows (tree),
      .sum  (csa_sum),
      .carry(csa_carry)
  );

  // final adder
  localparam integer ADD_W = SUM_BITS;
  localparam integer ADD_LEVELS = 5;
  wire [ADD_W-1:0] add_a = csa_sum;
  wire [ADD_W-1:0] add_b = csa_carry;

  wire [ADD_W-1:0] add_sum;

  tq_add_prefix #(
      .WIDTH (ADD_W),
      .LEVELS(ADD_LEVELS)
  ) u_add (
      .a  (add_a),
      .b  (add_b),
      .sum(add_sum)
  );

  wire [SUM_BITS-1:0] sum_next = add_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssd_valid <= 1'b0;
    end else begin
      ssd_valid <= valid_p1;
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      ssd_sum <= sum_next;
      ssd_tag <= tag_p1;
    end
  end

endmodule
