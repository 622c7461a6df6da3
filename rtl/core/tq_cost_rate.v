// =============================================================================
// tq_cost_rate.v : coefficient bits of one block
// =============================================================================

module tq_cost_rate (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_cat,
    in_lev,
    in_ctx_valid,
    in_ctx,
    ws_token,
    ws_level,
    ws_last,
    rate_valid,
    rate_tag,
    rate_tc,
    rate_last,
    rate_rest,
    rate_bits
);

  `include "tq_defs.vh"

  localparam integer TAG_W = 16;
  localparam integer COEFS = 16;
  localparam integer MAG_BITS = 16;
  localparam integer ENTRY_BITS = 8;
  localparam integer EXP_BITS = 4;
  localparam integer LEVBITS_BITS = 10;
  localparam [MAG_BITS-1:0] ESCAPE_MAG = 16'd15;
  localparam [MAG_BITS-1:0] ESCAPE_BIAS = 16'd14;
  localparam integer CHROMA_DC_COEFS = 4;
  localparam integer GROUPS = 4;
  localparam integer GROUP_BITS = 12;
  localparam integer ROW_ENTRIES = 128;  // every 7-bit {cat, position} index

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [TQ_CAT_W-1:0] in_cat;
  input wire [TQ_BLKLEV_W-1:0] in_lev;
  input wire in_ctx_valid;
  input wire [1:0] in_ctx;
  input wire [TQ_TOKEN_ENTRIES*ENTRY_BITS-1:0] ws_token;
  input wire [TQ_LEVEL_ENTRIES*ENTRY_BITS-1:0] ws_level;
  input wire [TQ_LAST_ENTRIES*ENTRY_BITS-1:0] ws_last;
  output reg rate_valid;
  output reg [TAG_W-1:0] rate_tag;
  output reg [TQ_NZ_BITS-1:0] rate_tc;
  output reg [3:0] rate_last;
  output reg [TQ_RATE_BITS-1:0] rate_rest;
  output reg [TQ_RATE_BITS-1:0] rate_bits;

  // Tables padded to the index range, so categories above 4 read as zero
  wire [ROW_ENTRIES*ENTRY_BITS-1:0] level_table = {
    {(ROW_ENTRIES - TQ_LEVEL_ENTRIES) * ENTRY_BITS{1'b0}}, ws_level
  };
  wire [ROW_ENTRIES*ENTRY_BITS-1:0] last_table = {
    {(ROW_ENTRIES - TQ_LAST_ENTRIES) * ENTRY_BITS{1'b0}}, ws_last
  };

  // Zigzag scan to raster
  function automatic [3:0] zigzag;
    input [3:0] scan;
    begin
      case (scan)
        4'd0:    zigzag = 4'd0;
        4'd1:    zigzag = 4'd1;
        4'd2:    zigzag = 4'd4;
        4'd3:    zigzag = 4'd8;
        4'd4:    zigzag = 4'd5;
        4'd5:    zigzag = 4'd2;
        4'd6:    zigzag = 4'd3;
        4'd7:    zigzag = 4'd6;
        4'd8:    zigzag = 4'd9;
        4'd9:    zigzag = 4'd12;
        4'd10:   zigzag = 4'd13;
        4'd11:   zigzag = 4'd10;
        4'd12:   zigzag = 4'd7;
        4'd13:   zigzag = 4'd11;
        4'd14:   zigzag = 4'd14;
        default: zigzag = 4'd15;
      endcase
    end
  endfunction

  // Highest set bit, 0 when empty
  function automatic [EXP_BITS-1:0] top_bit;
    input [MAG_BITS-1:0] word;
    integer b;
    begin
      top_bit = {EXP_BITS{1'b0}};
      for (b = 0; b < MAG_BITS; b = b + 1) begin
        if (word[b]) top_bit = b[EXP_BITS-1:0];
      end
    end
  endfunction

  // Exponent of an escape, top_bit(word - 14), without the subtraction. Only a
  // borrow out of the low four bits can lower the top bit of the high part, and
  // it does so when that part is a power of two. High part 1 with a low part
  // under 6 and high part 0 are the cases left.
  function automatic [EXP_BITS-1:0] escape_exponent;
    input [MAG_BITS-1:0] word;
    reg     [MAG_BITS-5:0] high;
    reg     [EXP_BITS-1:0] high_top;
    reg                    high_many;
    reg                    low_over;
    integer                b;
    begin
      high      = word[MAG_BITS-1:4];
      high_top  = top_bit({4'd0, high});
      high_many = 1'b0;
      for (b = 1; b < MAG_BITS - 4; b = b + 1) begin
        high_many = high_many | (high[b] & (|(high & ~({(MAG_BITS - 4) {1'b1}} << b))));
      end
      low_over = (word[3:0] >= ESCAPE_BIAS[3:0]);
      if (high == {(MAG_BITS - 4) {1'b0}}) begin
        escape_exponent = low_over ? 4'd0 : 4'd15;
      end else if (high_many || low_over) begin
        escape_exponent = high_top + 4'd4;
      end else if (high_top != 4'd0) begin
        escape_exponent = high_top + 4'd3;
      end else if (word[3:0] < 4'd2) begin
        escape_exponent = 4'd1;
      end else if (word[3:0] < 4'd6) begin
        escape_exponent = 4'd2;
      end else begin
        escape_exponent = 4'd3;
      end
    end
  endfunction

  // Magnitude of a level. A bit of the negation flips exactly when a lower bit
  // is set, which keeps the carry chain of -level off the input path.
  function automatic [MAG_BITS-1:0] magnitude;
    input [MAG_BITS-1:0] word;
    reg [MAG_BITS-1:0] below;
    integer b;
    begin
      for (b = 0; b < MAG_BITS; b = b + 1) begin
        below = word & ~({MAG_BITS{1'b1}} << b);
        magnitude[b] = word[b] ^ (word[MAG_BITS-1] & (|below));
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Stage 1: scan order and magnitudes
  // -------------------------------------------------------------------------
  reg     [COEFS*MAG_BITS-1:0] mag_p1;
  reg     [               2:0] cat_p1;
  reg                          ctx_valid_p1;
  reg     [               1:0] ctx_p1;
  reg     [         TAG_W-1:0] tag_p1;
  reg                          valid_p1;

  reg     [COEFS*MAG_BITS-1:0] mag_next;
  reg     [      MAG_BITS-1:0] level;
  reg                          keep;
  integer                      s;

  always @(*) begin
    mag_next = {COEFS * MAG_BITS{1'b0}};
    for (s = 0; s < COEFS; s = s + 1) begin
      if (in_cat == TQ_CAT_CHROMA_DC) begin
        level = in_lev[MAG_BITS*(s%CHROMA_DC_COEFS)+:MAG_BITS];
        keep  = (s < CHROMA_DC_COEFS);
      end else begin
        level = in_lev[MAG_BITS*zigzag(s[3:0])+:MAG_BITS];
        keep  = !((s == 0) && ((in_cat == TQ_CAT_LUMA_AC) || (in_cat == TQ_CAT_CHROMA_AC)));
      end
      if (keep) begin
        mag_next[MAG_BITS*s+:MAG_BITS] = magnitude(level);
      end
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
      mag_p1       <= mag_next;
      cat_p1       <= in_cat;
      ctx_valid_p1 <= in_ctx_valid;
      ctx_p1       <= in_ctx;
      tag_p1       <= in_tag;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: count, last position, table bits and escape exponents
  // -------------------------------------------------------------------------
  reg  [           COEFS-1:0] nz_p2;
  reg  [           COEFS-1:0] escape_p2;
  reg  [COEFS*ENTRY_BITS-1:0] small_bits_p2;
  reg  [  COEFS*EXP_BITS-1:0] exponent_p2;
  reg  [      ENTRY_BITS-1:0] escape_base_p2;
  reg  [                 4:0] tc_p2;
  reg  [                 3:0] last_p2;
  reg  [                 2:0] cat_p2;
  reg                         ctx_valid_p2;
  reg  [                 1:0] ctx_p2;
  reg  [                15:0] tag_p2;
  reg                         valid_p2;

  reg  [           COEFS-1:0] nz_next;
  reg  [           COEFS-1:0] escape_next;
  reg  [COEFS*ENTRY_BITS-1:0] small_bits_next;
  reg  [  COEFS*EXP_BITS-1:0] exponent_next;
  reg  [                 4:0] tc_next;
  reg  [                 3:0] last_next;
  reg  [        MAG_BITS-1:0] mag;
  reg  [                 6:0] level_row;
  reg  [                 6:0] level_index;
  wire [                 6:0] escape_index = {cat_p1, 4'd15};

  always @(*) begin
    nz_next         = {COEFS{1'b0}};
    escape_next     = {COEFS{1'b0}};
    small_bits_next = {COEFS * ENTRY_BITS{1'b0}};
    exponent_next   = {COEFS * EXP_BITS{1'b0}};
    tc_next         = 5'd0;
    last_next       = 4'd0;
    level_row       = {cat_p1, 4'd0};
    for (s = 0; s < COEFS; s = s + 1) begin
      mag = mag_p1[MAG_BITS*s+:MAG_BITS];
      nz_next[s] = (mag != {MAG_BITS{1'b0}});
      escape_next[s] = (mag >= ESCAPE_MAG);
      level_index = level_row | {3'd0, mag[3:0]};
      small_bits_next[ENTRY_BITS*s+:ENTRY_BITS] = level_table[ENTRY_BITS*level_index+:ENTRY_BITS];
      exponent_next[EXP_BITS*s+:EXP_BITS] = escape_exponent(mag);
      tc_next = tc_next + {4'd0, nz_next[s]};
      if (nz_next[s]) last_next = s[3:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      nz_p2          <= nz_next;
      escape_p2      <= escape_next;
      small_bits_p2  <= small_bits_next;
      exponent_p2    <= exponent_next;
      escape_base_p2 <= level_table[ENTRY_BITS*escape_index+:ENTRY_BITS];
      tc_p2          <= tc_next;
      last_p2        <= last_next;
      cat_p2         <= cat_p1;
      ctx_valid_p2   <= ctx_valid_p1;
      ctx_p2         <= ctx_p1;
      tag_p2         <= tag_p1;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: level bits, group sums, last and token bits
  // -------------------------------------------------------------------------
  reg     [ GROUPS*GROUP_BITS-1:0] group_p3;
  reg     [        ENTRY_BITS-1:0] last_bits_p3;
  reg     [        ENTRY_BITS-1:0] token_p3;
  reg     [                   4:0] tc_p3;
  reg     [                   3:0] last_p3;
  reg     [                  15:0] tag_p3;
  reg                              valid_p3;

  reg     [COEFS*LEVBITS_BITS-1:0] levbits;
  reg     [ GROUPS*GROUP_BITS-1:0] group_next;
  reg     [      LEVBITS_BITS-1:0] escape_bits;
  wire    [                   6:0] last_index = {cat_p2, last_p2};
  wire    [        ENTRY_BITS-1:0] token_bits;
  integer                          g;

  tq_cost_token u_token (
      .in_cat    (cat_p2),
      .in_ctx    (ctx_p2),
      .in_tc     (tc_p2),
      .ws_token  (ws_token),
      .token_bits(token_bits)
  );

  always @(*) begin
    levbits    = {COEFS * LEVBITS_BITS{1'b0}};
    group_next = {GROUPS * GROUP_BITS{1'b0}};
    for (s = 0; s < COEFS; s = s + 1) begin
      // 4 x (2e + 1) is {e, 3'b100}
      escape_bits = {2'd0, escape_base_p2} + {3'd0, exponent_p2[EXP_BITS*s+:EXP_BITS], 3'b100};
      if (nz_p2[s]) begin
        levbits[LEVBITS_BITS*s+:LEVBITS_BITS] = escape_p2[s] ? escape_bits :
            {2'd0, small_bits_p2[ENTRY_BITS*s+:ENTRY_BITS]};
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_next[GROUP_BITS*g+:GROUP_BITS] =
          {2'd0, levbits[LEVBITS_BITS*(4*g)+:LEVBITS_BITS]} +
          {2'd0, levbits[LEVBITS_BITS*(4*g+1)+:LEVBITS_BITS]} +
          {2'd0, levbits[LEVBITS_BITS*(4*g+2)+:LEVBITS_BITS]} +
          {2'd0, levbits[LEVBITS_BITS*(4*g+3)+:LEVBITS_BITS]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
    end
  end

  always @(posedge clk) begin
    if (valid_p2) begin
      group_p3 <= group_next;
      last_bits_p3 <= (tc_p2 == 5'd0) ? {ENTRY_BITS{1'b0}} :
          last_table[ENTRY_BITS*last_index+:ENTRY_BITS];
      token_p3 <= ctx_valid_p2 ? token_bits : {ENTRY_BITS{1'b0}};
      tc_p3 <= tc_p2;
      last_p3 <= last_p2;
      tag_p3 <= tag_p2;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: sums
  // -------------------------------------------------------------------------
  // The largest rest is 255 + 16 x 379 and the largest rate adds 255 to it,
  // so neither sum can reach the 16-bit saturation point.
  wire [15:0] group_sum = {4'd0, group_p3[0+:GROUP_BITS]} +
                          {4'd0, group_p3[GROUP_BITS+:GROUP_BITS]} +
                          {4'd0, group_p3[2*GROUP_BITS+:GROUP_BITS]} +
                          {4'd0, group_p3[3*GROUP_BITS+:GROUP_BITS]};
  wire [15:0] rest_next = group_sum + {8'd0, last_bits_p3};
  wire [15:0] bits_next = group_sum + {8'd0, last_bits_p3} + {8'd0, token_p3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid <= 1'b0;
    end else begin
      rate_valid <= valid_p3;
    end
  end

  always @(posedge clk) begin
    if (valid_p3) begin
      rate_tag  <= tag_p3;
      rate_tc   <= tc_p3;
      rate_last <= last_p3;
      rate_rest <= rest_next;
      rate_bits <= bits_next;
    end
  end

endmodule
