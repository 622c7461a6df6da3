// =============================================================================
// tq_ipred_dc.v : per-MB edge sums and DC values
// =============================================================================

module tq_ipred_dc (
    clk,
    load_p1,
    load_p2,
    load_p3,
    avail,
    top_y,
    left_y,
    top_cb,
    top_cr,
    left_cb,
    left_cr,
    dc_y,
    dc_c
);

  // The shared definitions are included whole, so most of them go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer SUM4_W = 10;
  localparam integer SUM16_W = 12;
  localparam integer DC4_W = 11;
  localparam integer DC16_W = 13;
  localparam integer GROUPS_Y = 4;
  localparam integer GROUPS_C = 2;
  localparam integer CHROMA_BLOCKS = 8;
  localparam integer CROW_W = 8 * TQ_PIX_BITS;

  // A missing edge counts as 128 per sample, so the rounded mean gives 128
  localparam [DC4_W-1:0] MISSING4 = 11'd512;
  localparam [DC16_W-1:0] MISSING16 = 13'd2048;
  localparam [DC4_W-1:0] ROUND4 = 11'd4;
  localparam [DC16_W-1:0] ROUND16 = 13'd16;

  input wire clk;
  input wire load_p1;
  input wire load_p2;
  input wire load_p3;
  input wire [3:0] avail;
  input wire [TQ_BLK_W-1:0] top_y;
  input wire [TQ_BLK_W-1:0] left_y;
  input wire [CROW_W-1:0] top_cb;
  input wire [CROW_W-1:0] top_cr;
  input wire [CROW_W-1:0] left_cb;
  input wire [CROW_W-1:0] left_cr;
  output wire [TQ_PIX_BITS-1:0] dc_y;
  output wire [CROW_W-1:0] dc_c;

  wire avail_left = avail[TQ_AV_LEFT];
  wire avail_top = avail[TQ_AV_TOP];

  function [SUM4_W-1:0] sum4;
    input [31:0] samples;
    begin
      sum4 = {2'b00, samples[7:0]} + {2'b00, samples[15:8]} +
             {2'b00, samples[23:16]} + {2'b00, samples[31:24]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: sums of four edge samples
  // ---------------------------------------------------------------------------
  reg [GROUPS_Y*SUM4_W-1:0] top_y_p1;
  reg [GROUPS_Y*SUM4_W-1:0] left_y_p1;
  reg [GROUPS_C*SUM4_W-1:0] top_cb_p1;
  reg [GROUPS_C*SUM4_W-1:0] left_cb_p1;
  reg [GROUPS_C*SUM4_W-1:0] top_cr_p1;
  reg [GROUPS_C*SUM4_W-1:0] left_cr_p1;

  genvar g;
  generate
    for (g = 0; g < GROUPS_Y; g = g + 1) begin : g_luma_sum
      always @(posedge clk) begin
        if (load_p1) begin
          top_y_p1[SUM4_W*g+:SUM4_W]  <= sum4(top_y[32*g+:32]);
          left_y_p1[SUM4_W*g+:SUM4_W] <= sum4(left_y[32*g+:32]);
        end
      end
    end

    for (g = 0; g < GROUPS_C; g = g + 1) begin : g_chroma_sum
      always @(posedge clk) begin
        if (load_p1) begin
          top_cb_p1[SUM4_W*g+:SUM4_W]  <= sum4(top_cb[32*g+:32]);
          left_cb_p1[SUM4_W*g+:SUM4_W] <= sum4(left_cb[32*g+:32]);
          top_cr_p1[SUM4_W*g+:SUM4_W]  <= sum4(top_cr[32*g+:32]);
          left_cr_p1[SUM4_W*g+:SUM4_W] <= sum4(left_cr[32*g+:32]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: luma edge totals and chroma DC
  // ---------------------------------------------------------------------------
  reg [SUM16_W-1:0] top16_p2;
  reg [SUM16_W-1:0] left16_p2;
  reg [8*CHROMA_BLOCKS-1:0] dc_c_p2;

  function [SUM16_W-1:0] total4;
    input [GROUPS_Y*SUM4_W-1:0] sums;
    begin
      total4 = {2'b00, sums[0+:SUM4_W]} + {2'b00, sums[SUM4_W+:SUM4_W]} +
               {2'b00, sums[2*SUM4_W+:SUM4_W]} + {2'b00, sums[3*SUM4_W+:SUM4_W]};
    end
  endfunction

  // Chroma DC per 4x4 block, with the standard's edge preference
  function [7:0] chroma_dc;
    input [SUM4_W-1:0] top_sum;
    input [SUM4_W-1:0] left_sum;
    input prefer_top;
    input prefer_left;
    input has_top;
    input has_left;
    reg [DC4_W-1:0] top_term;
    reg [DC4_W-1:0] left_term;
    reg [DC4_W-1:0] first;
    reg [DC4_W-1:0] second;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [DC4_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      top_term  = {1'b0, top_sum};
      left_term = {1'b0, left_sum};
      if (has_top && has_left && !prefer_top && !prefer_left) begin
        first  = top_term;
        second = left_term;
      end else if (has_top && (prefer_top || !has_left)) begin
        first  = top_term;
        second = top_term;
      end else if (has_left) begin
        first  = left_term;
        second = left_term;
      end else begin
        first  = MISSING4;
        second = MISSING4;
      end
      total     = first + second + ROUND4;
      chroma_dc = total[DC4_W-1:3];
    end
  endfunction

  genvar b;
  generate
    for (b = 0; b < CHROMA_BLOCKS; b = b + 1) begin : g_chroma_dc
      localparam integer COLUMN = b % 2;
      localparam integer ROW = (b / 2) % 2;
      localparam [0:0] PREFER_TOP = (COLUMN == 1) && (ROW == 0);
      localparam [0:0] PREFER_LEFT = (COLUMN == 0) && (ROW == 1);

      wire [SUM4_W-1:0] top_sum = (b < CHROMA_BLOCKS / 2) ? top_cb_p1[SUM4_W*COLUMN+:SUM4_W] :
                                                            top_cr_p1[SUM4_W*COLUMN+:SUM4_W];
      wire [SUM4_W-1:0] left_sum = (b < CHROMA_BLOCKS / 2) ? left_cb_p1[SUM4_W*ROW+:SUM4_W] :
                                                             left_cr_p1[SUM4_W*ROW+:SUM4_W];

      always @(posedge clk) begin
        if (load_p2) begin
          dc_c_p2[8*b+:8] <=
              chroma_dc(top_sum, left_sum, PREFER_TOP, PREFER_LEFT, avail_top, avail_left);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load_p2) begin
      top16_p2  <= total4(top_y_p1);
      left16_p2 <= total4(left_y_p1);
    end
  end

  assign dc_c = dc_c_p2;

  // ---------------------------------------------------------------------------
  // Stage 3: luma 16x16 DC
  // ---------------------------------------------------------------------------
  reg  [       7:0] dc_y_p3;

  wire [DC16_W-1:0] top16 = {1'b0, top16_p2};
  wire [DC16_W-1:0] left16 = {1'b0, left16_p2};
  wire [DC16_W-1:0] first16 = avail_top ? top16 : (avail_left ? left16 : MISSING16);
  wire [DC16_W-1:0] second16 = avail_left ? left16 : (avail_top ? top16 : MISSING16);
  // The low bits of the rounded sum drop in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DC16_W-1:0] total16 = first16 + second16 + ROUND16;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (load_p3) begin
      dc_y_p3 <= total16[DC16_W-1:5];
    end
  end

  assign dc_y = dc_y_p3;

endmodule
