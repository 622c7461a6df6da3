// =============================================================================
// tq_cost_token.v : token-bit lookup by category, context and count
// =============================================================================

module tq_cost_token (
    in_cat,
    in_ctx,
    in_tc,
    ws_token,
    token_bits
);

  `include "tq_defs.vh"

  localparam integer ENTRY_BITS = 8;

  localparam integer INDEX_BITS = 10;
  localparam integer INDEX_ENTRIES = 1 << INDEX_BITS;
  localparam integer PAD_BITS = (INDEX_ENTRIES - TQ_TOKEN_ENTRIES) * ENTRY_BITS;

  input wire [TQ_CAT_W-1:0] in_cat;
  input wire [1:0] in_ctx;
  input wire [TQ_NZ_BITS-1:0] in_tc;
  input wire [TQ_TOKEN_ENTRIES*ENTRY_BITS-1:0] ws_token;
  output wire [ENTRY_BITS-1:0] token_bits;

  wire [INDEX_BITS-1:0] row = {5'd0, in_cat, in_ctx};
  wire [INDEX_BITS-1:0] index = (row << 4) + row + {5'd0, in_tc};

  // Indices past the table, categories above 4 among them, read as zero
  wire [INDEX_ENTRIES*ENTRY_BITS-1:0] token_table = {{PAD_BITS{1'b0}}, ws_token};

  assign token_bits = token_table[ENTRY_BITS*index+:ENTRY_BITS];

endmodule
