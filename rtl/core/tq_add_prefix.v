// =============================================================================
// tq_add_prefix.v : parallel-prefix adder
// =============================================================================

module tq_add_prefix #(
    parameter integer WIDTH  = 32,
    parameter integer LEVELS = 5
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    output wire [WIDTH-1:0] sum
);

  // Written out as a Kogge-Stone tree because synthesis at default effort
  // builds a ripple adder for these carry chains. LEVELS must cover WIDTH.
  genvar l;
  genvar j;

  // Carry generate and propagate per level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*WIDTH-1:0] carry_gen;
  wire [(LEVELS+1)*WIDTH-1:0] carry_prop;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carry_gen[0+:WIDTH]  = a & b;
  assign carry_prop[0+:WIDTH] = a ^ b;

  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      for (j = 0; j < WIDTH; j = j + 1) begin : g_bit
        localparam integer HERE = l * WIDTH + j;
        localparam integer NEXT = HERE + WIDTH;

        if (j >= (1 << l)) begin : g_merge
          assign carry_gen[NEXT]  = carry_gen[HERE] | (carry_prop[HERE] & carry_gen[HERE-(1<<l)]);
          assign carry_prop[NEXT] = carry_prop[HERE] & carry_prop[HERE-(1<<l)];
        end else begin : g_keep
          assign carry_gen[NEXT]  = carry_gen[HERE];
          assign carry_prop[NEXT] = carry_prop[HERE];
        end
      end
    end
  endgenerate

  // Sum
  assign sum = carry_prop[0+:WIDTH] ^ {carry_gen[LEVELS*WIDTH+:WIDTH-1], 1'b0};

endmodule
