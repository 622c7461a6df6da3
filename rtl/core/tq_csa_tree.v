// =============================================================================
// tq_csa_tree.v : carry-save reduction of rows to two
// =============================================================================

module tq_csa_tree #(
    parameter integer ROWS   = 16,
    parameter integer WIDTH  = 32,
    parameter integer LEVELS = 6
) (
    input  wire [ROWS*WIDTH-1:0] rows,
    output wire [     WIDTH-1:0] sum,
    output wire [     WIDTH-1:0] carry
);

  // LEVELS must bring ROWS down to two
  genvar j;
  genvar l;

  // rows left after some 3:2 levels
  function integer csa_rows;
    input integer rows_in;
    input integer levels;
    integer level;
    begin
      csa_rows = rows_in;
      for (level = 0; level < levels; level = level + 1) begin
        csa_rows = 2 * (csa_rows / 3) + csa_rows % 3;
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*ROWS*WIDTH-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tree[0+:ROWS*WIDTH] = rows;

  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_csa_level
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

  assign sum   = tree[LEVELS*ROWS*WIDTH+:WIDTH];
  assign carry = tree[(LEVELS*ROWS+1)*WIDTH+:WIDTH];

endmodule
