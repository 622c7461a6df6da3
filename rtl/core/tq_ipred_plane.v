// =============================================================================
// tq_ipred_plane.v : plane prediction terms of one component
// =============================================================================

module tq_ipred_plane #(
    parameter integer SIZE   = 16,
    parameter integer SCALE  = 5,
    parameter integer TERM_W = 17
) (
    input  wire                   clk,
    input  wire                   load_p1,
    input  wire                   load_p2,
    input  wire                   load_p3,
    input  wire                   load_p4,
    input  wire                   load_p5,
    input  wire [     SIZE*8-1:0] top,
    input  wire [     SIZE*8-1:0] left,
    input  wire [            7:0] topleft,
    output wire [SIZE*TERM_W-1:0] column_term,
    output wire [SIZE*TERM_W-1:0] row_base
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer HALF = SIZE / 2;
  localparam integer PAIRS = HALF / 2;
  localparam integer CENTER = HALF - 1;
  localparam integer DIFF_W = 9;
  localparam integer PAIR_W = 16;
  localparam integer GRAD_W = 16;
  localparam integer SCALED_W = 20;
  localparam integer SLOPE_W = 14;
  localparam integer CORNER_W = 10;
  localparam integer ROUND_SH = 6;

  localparam signed [SCALED_W-1:0] SCALE_K = SCALE[SCALED_W-1:0];
  localparam signed [SCALED_W-1:0] ROUND_K = 32;

  // ---------------------------------------------------------------------------
  // Edge samples, index -1 is the corner
  // ---------------------------------------------------------------------------
  function [7:0] sample_at;
    input [SIZE*8-1:0] line;
    input [7:0] corner;
    input integer index;
    begin
      if (index < 0) begin
        sample_at = corner;
      end else begin
        sample_at = line[8*index+:8];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: differences across the center and corner sum
  // ---------------------------------------------------------------------------
  reg signed [  DIFF_W-1:0] diff_h_p1 [0:HALF-1];
  reg signed [  DIFF_W-1:0] diff_v_p1 [0:HALF-1];
  reg        [CORNER_W-1:0] corner_p1;

  genvar k;
  generate
    for (k = 0; k < HALF; k = k + 1) begin : g_diff
      wire [7:0] top_far = sample_at(top, topleft, HALF + k);
      wire [7:0] top_near = sample_at(top, topleft, HALF - 2 - k);
      wire [7:0] left_far = sample_at(left, topleft, HALF + k);
      wire [7:0] left_near = sample_at(left, topleft, HALF - 2 - k);

      always @(posedge clk) begin
        if (load_p1) begin
          diff_h_p1[k] <= $signed({1'b0, top_far} - {1'b0, top_near});
          diff_v_p1[k] <= $signed({1'b0, left_far} - {1'b0, left_near});
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load_p1) begin
      corner_p1 <= {2'b00, top[8*(SIZE-1)+:8]} + {2'b00, left[8*(SIZE-1)+:8]} + 10'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: weighted pairs
  // ---------------------------------------------------------------------------
  reg signed [  PAIR_W-1:0] pair_h_p2 [0:PAIRS-1];
  reg signed [  PAIR_W-1:0] pair_v_p2 [0:PAIRS-1];
  reg        [CORNER_W-1:0] corner_p2;

  generate
    for (k = 0; k < PAIRS; k = k + 1) begin : g_pair
      localparam signed [PAIR_W-1:0] WEIGHT_LO = 2 * k + 1;
      localparam signed [PAIR_W-1:0] WEIGHT_HI = 2 * k + 2;

      always @(posedge clk) begin
        if (load_p2) begin
          pair_h_p2[k] <= diff_h_p1[2*k] * WEIGHT_LO + diff_h_p1[2*k+1] * WEIGHT_HI;
          pair_v_p2[k] <= diff_v_p1[2*k] * WEIGHT_LO + diff_v_p1[2*k+1] * WEIGHT_HI;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load_p2) begin
      corner_p2 <= corner_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: gradients H and V
  // ---------------------------------------------------------------------------
  reg signed [  GRAD_W-1:0] grad_h_p3;
  reg signed [  GRAD_W-1:0] grad_v_p3;
  reg        [CORNER_W-1:0] corner_p3;

  reg signed [  GRAD_W-1:0] grad_h;
  reg signed [  GRAD_W-1:0] grad_v;

  integer                   p;
  always @* begin
    grad_h = {GRAD_W{1'b0}};
    grad_v = {GRAD_W{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      grad_h = grad_h + pair_h_p2[p];
      grad_v = grad_v + pair_v_p2[p];
    end
  end

  always @(posedge clk) begin
    if (load_p3) begin
      grad_h_p3 <= grad_h;
      grad_v_p3 <= grad_v;
      corner_p3 <= corner_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: slopes b and c
  // ---------------------------------------------------------------------------
  reg signed  [ SLOPE_W-1:0] slope_b_p4;
  reg signed  [ SLOPE_W-1:0] slope_c_p4;
  reg         [CORNER_W-1:0] corner_p4;

  // The rounding shift drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled_h = grad_h_p3 * SCALE_K + ROUND_K;
  wire signed [SCALED_W-1:0] scaled_v = grad_v_p3 * SCALE_K + ROUND_K;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (load_p4) begin
      slope_b_p4 <= $signed(scaled_h[ROUND_SH+:SLOPE_W]);
      slope_c_p4 <= $signed(scaled_v[ROUND_SH+:SLOPE_W]);
      corner_p4  <= corner_p3;
    end
  end

  // The lower half of the rows reads its own copy of c to halve the fan-out.
  // The copy skips a load that meets a new load_p1, which restarts the setup
  // before any load_p5, so the rows never see the difference and synthesis
  // keeps the two flops apart.
  reg signed [SLOPE_W-1:0] slope_c_lower_p4;

  always @(posedge clk) begin
    if (load_p4 & ~load_p1) begin
      slope_c_lower_p4 <= $signed(scaled_v[ROUND_SH+:SLOPE_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: column terms b(x-CENTER) and row bases a+16+c(y-CENTER)
  // ---------------------------------------------------------------------------
  reg [SIZE*TERM_W-1:0] column_term_p5;
  reg [SIZE*TERM_W-1:0] row_base_p5;

  wire signed [TERM_W-1:0] offset_a = $signed(
      {{(TERM_W - CORNER_W - 4) {1'b0}}, corner_p4, 4'b0000}
  );
  wire signed [TERM_W-1:0] slope_b = {{(TERM_W - SLOPE_W) {slope_b_p4[SLOPE_W-1]}}, slope_b_p4};
  wire signed [TERM_W-1:0] slope_c = {{(TERM_W - SLOPE_W) {slope_c_p4[SLOPE_W-1]}}, slope_c_p4};
  wire signed [TERM_W-1:0] slope_c_lower = {
    {(TERM_W - SLOPE_W) {slope_c_lower_p4[SLOPE_W-1]}}, slope_c_lower_p4
  };

  // b(x-CENTER) and c(y-CENTER) are summed as up to two signed powers of two
  // of the slope (7 = 8 - 1), so that no constant multiplier sits between the
  // slopes and the terms
  function integer high_digit;
    input integer magnitude;
    begin
      if (magnitude >= 6) begin
        high_digit = 8;
      end else if (magnitude >= 3) begin
        high_digit = 4;
      end else begin
        high_digit = magnitude;
      end
    end
  endfunction

  function integer digit_shift;
    input integer magnitude;
    begin
      if (magnitude >= 8) begin
        digit_shift = 3;
      end else if (magnitude >= 4) begin
        digit_shift = 2;
      end else if (magnitude >= 2) begin
        digit_shift = 1;
      end else begin
        digit_shift = 0;
      end
    end
  endfunction

  // A negative digit gives the complement, and its +1 goes into the offset
  function [TERM_W-1:0] digit_term;
    input [TERM_W-1:0] slope;
    input integer digit;
    begin
      if (digit > 0) begin
        digit_term = slope << digit_shift(digit);
      end else if (digit < 0) begin
        digit_term = ~(slope << digit_shift(-digit));
      end else begin
        digit_term = {TERM_W{1'b0}};
      end
    end
  endfunction

  function integer ceil_log2;
    input integer value;
    begin
      ceil_log2 = 0;
      while ((1 << ceil_log2) < value) begin
        ceil_log2 = ceil_log2 + 1;
      end
    end
  endfunction

  localparam integer TERM_LEVELS = ceil_log2(TERM_W);

  generate
    for (k = 0; k < SIZE; k = k + 1) begin : g_term
      localparam integer OFFSET = k - CENTER;
      localparam integer MAGNITUDE = (OFFSET < 0) ? -OFFSET : OFFSET;
      localparam integer HIGH = (OFFSET < 0) ? -high_digit(MAGNITUDE) : high_digit(MAGNITUDE);
      localparam integer LOW = OFFSET - HIGH;
      localparam [1:0] NEGATED = ((HIGH < 0) ? 2'd1 : 2'd0) + ((LOW < 0) ? 2'd1 : 2'd0);
      localparam [TERM_W-1:0] CARRY_IN = {{(TERM_W - 2) {1'b0}}, NEGATED};

      wire [TERM_W-1:0] column_sum;
      wire [TERM_W-1:0] column_carry;
      wire [TERM_W-1:0] column_total;
      wire [TERM_W-1:0] row_slope = (k >= HALF) ? slope_c_lower : slope_c;
      wire [TERM_W-1:0] row_sum;
      wire [TERM_W-1:0] row_carry;
      wire [TERM_W-1:0] row_total;

      tq_csa_tree #(
          .ROWS  (3),
          .WIDTH (TERM_W),
          .LEVELS(1)
      ) u_column_terms (
          .rows ({digit_term(slope_b, LOW), digit_term(slope_b, HIGH), CARRY_IN}),
          .sum  (column_sum),
          .carry(column_carry)
      );

      tq_add_prefix #(
          .WIDTH (TERM_W),
          .LEVELS(TERM_LEVELS)
      ) u_column_total (
          .a  (column_sum),
          .b  (column_carry),
          .sum(column_total)
      );

      // The offset's low four bits are zero, so the carry-ins fit there
      tq_csa_tree #(
          .ROWS  (3),
          .WIDTH (TERM_W),
          .LEVELS(1)
      ) u_row_terms (
          .rows ({digit_term(row_slope, LOW), digit_term(row_slope, HIGH), offset_a | CARRY_IN}),
          .sum  (row_sum),
          .carry(row_carry)
      );

      tq_add_prefix #(
          .WIDTH (TERM_W),
          .LEVELS(TERM_LEVELS)
      ) u_row_total (
          .a  (row_sum),
          .b  (row_carry),
          .sum(row_total)
      );

      always @(posedge clk) begin
        if (load_p5) begin
          column_term_p5[TERM_W*k+:TERM_W] <= column_total;
          row_base_p5[TERM_W*k+:TERM_W]    <= row_total;
        end
      end
    end
  endgenerate

  assign column_term = column_term_p5;
  assign row_base    = row_base_p5;

endmodule
