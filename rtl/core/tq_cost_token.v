// =============================================================================
// tq_cost_token.v : token-bit lookup by category, context and count
// =============================================================================

module tq_cost_token (
    input  wire [   2:0] in_cat,
    input  wire [   1:0] in_ctx,
    input  wire [   4:0] in_tc,
    input  wire [2719:0] ws_token,
    output wire [   7:0] token_bits
);

  `include "tq_defs.vh"

  localparam integer ENTRY_BITS = 8;

  localparam integer INDEX_BITS = 10;
  localparam [INDEX_BITS-1:0] ENTRIES = TQ_TOKEN_ENTRIES[INDEX_BITS-1:0];

  wire [INDEX_BITS-1:0] row = {5'd0, in_cat, in_ctx};
  wire [INDEX_BITS-1:0] index = (row << 4) + row + {5'd0, in_tc};

  // Categories above 4 have no entries and read as zero
  wire                  in_range = (index < ENTRIES);

  assign token_bits = in_range ? ws_token[ENTRY_BITS*index+:ENTRY_BITS] : {ENTRY_BITS{1'b0}};

endmodule
