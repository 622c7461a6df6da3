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
    in_rec,
    in_src,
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
  input wire [TQ_BLK_W-1:0] in_rec;
  input wire [TQ_BLK_W-1:0] in_src;
  output reg ssd_valid;
  output reg [TAG_W-1:0] ssd_tag;
  output reg [SUM_BITS-1:0] ssd_sum;

  genvar i;
  genvar j;
  genvar l;

  // rows left after some 3:2 levels
  function integer csa_rows;
    input integer rows;
    input integer levels;
    integer level;
    begin
      csa_rows = rows;
      for (level = 0; level < levels; level = level + 1) begin
        csa_rows = 2 * (csa_rows / 3) + csa_rows % 3;
      end
    end
  endfunction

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
      wire signed [DIFF_W-1:0] diff = $signed(
          {1'b0, in_rec[TQ_PIX_BITS*i+:TQ_PIX_BITS]}
      ) - $signed(
          {1'b0, in_src[TQ_PIX_BITS*i+:TQ_PIX_BITS]}
      );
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire [(CSA_LEVELS+1)*ROWS*WIDTH-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_term
      assign tree[j*WIDTH+:WIDTH] = {{(WIDTH - SQ_BITS) {1'b0}}, square_p1[SQ_BITS*j+:SQ_BITS]};
    end

    for (l = 0; l < CSA_LEVELS; l = l + 1) begin : g_csa_level
      for (j = 0; j < ROWS; j = j + 1) begin : g_csa_row
        localparam integer IN_ROWS = csa_rows(ROWS, l);
        localparam integer GROUPS = IN_ROWS / 3;
        localparam integer OUT_ROWS = csa_rows(ROWS, l + 1);
        localparam integer BASE = l * ROWS;
        wire [WIDTH-1:0] out_row;

        if (j < 2 * GROUPS) begin : g_csa
          wire [WIDTH-1:0] a = tree[(BASE+3*(j/2))*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = tree[(BASE+3*(j/2)+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = tree[(BASE+3*(j/2)+2)*WIDTH+:WIDTH];

          if (j % 2 == 0) begin : g_sum
            assign out_row = a ^ b ^ c;
          end else begin : g_carry
            // the carry out of the top bit is dropped, as in the modular sum
            /* verilator lint_off UNUSEDSIGNAL */
            wire [WIDTH-1:0] major = (a & b) | (a & c) | (b & c);
            /* verilator lint_on UNUSEDSIGNAL */

            assign out_row = {major[WIDTH-2:0], 1'b0};
          end
        end else if (j < OUT_ROWS) begin : g_pass
          assign out_row = tree[(BASE+3*GROUPS+j-2*GROUPS)*WIDTH+:WIDTH];
        end else begin : g_zero
          assign out_row = {WIDTH{1'b0}};
        end

        assign tree[(BASE+ROWS+j)*WIDTH+:WIDTH] = out_row;
      end
    end
  endgenerate

  // final adder
  localparam integer ADD_W = SUM_BITS;
  localparam integer ADD_LEVELS = 5;
  wire [ADD_W-1:0] add_a = tree[CSA_LEVELS*ROWS*WIDTH+:WIDTH];
  wire [ADD_W-1:0] add_b = tree[(CSA_LEVELS*ROWS+1)*WIDTH+:WIDTH];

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
