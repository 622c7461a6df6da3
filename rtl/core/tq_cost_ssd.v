// =============================================================================
// tq_cost_ssd.v : squared error sum of one 4x4 block
// =============================================================================

module tq_cost_ssd #(
    parameter integer SUM_BITS = 26
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire [        15:0] in_tag,
    input  wire [       127:0] in_rec,
    input  wire [       127:0] in_src,
    output reg                 ssd_valid,
    output reg  [        15:0] ssd_tag,
    output reg  [SUM_BITS-1:0] ssd_sum
);

  `include "tq_defs.vh"

  localparam integer SQ_BITS = 16;
  localparam integer PIXELS = 16;

  // -------------------------------------------------------------------------
  // Stage 1: squared errors
  // -------------------------------------------------------------------------
  reg        [PIXELS*SQ_BITS-1:0] square_p1;
  reg                             valid_p1;
  reg        [              15:0] tag_p1;

  reg        [PIXELS*SQ_BITS-1:0] square_next;
  reg signed [               8:0] diff;
  integer                         i;

  always @(*) begin
    square_next = {PIXELS * SQ_BITS{1'b0}};
    for (i = 0; i < PIXELS; i = i + 1) begin
      diff = $signed({1'b0, in_rec[8*i+:8]}) - $signed({1'b0, in_src[8*i+:8]});
      square_next[SQ_BITS*i+:SQ_BITS] = diff * diff;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      square_p1 <= square_next;
      tag_p1    <= in_tag;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: carry-save tree and one final adder
  // -------------------------------------------------------------------------
  // Each 3:2 layer keeps sum and carry words apart, so only the last add
  // propagates a carry across the word.
  reg [SUM_BITS-1:0] row      [0:PIXELS-1];
  reg [SUM_BITS-1:0] row_next [0:PIXELS-1];
  reg [SUM_BITS-1:0] sum_next;
  integer rows, next_rows, j;

  always @(*) begin
    for (j = 0; j < PIXELS; j = j + 1) begin
      row[j]      = {{(SUM_BITS - SQ_BITS) {1'b0}}, square_p1[SQ_BITS*j+:SQ_BITS]};
      row_next[j] = {SUM_BITS{1'b0}};
    end
    rows = PIXELS;
    while (rows > 2) begin
      next_rows = 0;
      for (j = 0; j + 2 < rows; j = j + 3) begin
        row_next[next_rows] = row[j] ^ row[j+1] ^ row[j+2];
        row_next[next_rows+1] = ((row[j] & row[j+1]) | (row[j] & row[j+2]) |
                                 (row[j+1] & row[j+2])) << 1;
        next_rows = next_rows + 2;
      end
      for (; j < rows; j = j + 1) begin
        row_next[next_rows] = row[j];
        next_rows           = next_rows + 1;
      end
      for (j = 0; j < PIXELS; j = j + 1) begin
        row[j] = (j < next_rows) ? row_next[j] : {SUM_BITS{1'b0}};
      end
      rows = next_rows;
    end
    sum_next = row[0] + row[1];
  end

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
