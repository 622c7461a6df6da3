// =============================================================================
// tq_transform_pass.v : 4-point transform over the rows or columns
// =============================================================================

module tq_transform_pass #(
    parameter integer IN_W    = 9,
    parameter integer OUT_W   = 12,
    parameter integer KIND    = 0,
    parameter integer COLUMNS = 0
) (
    input  wire [ 16*IN_W-1:0] x,
    output wire [16*OUT_W-1:0] y
);

  `include "tq_defs.vh"

  // line k is lanes 4k to 4k + 3, or k, k + 4, k + 8 and k + 12 for columns
  localparam integer STEP = (COLUMNS != 0) ? 4 : 1;

  genvar k;

  function automatic [OUT_W-1:0] widen;
    input [IN_W-1:0] value;
    begin
      widen = {{(OUT_W - IN_W) {value[IN_W-1]}}, value};
    end
  endfunction

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_line
      localparam integer FIRST = (COLUMNS != 0) ? k : 4 * k;
      wire signed [OUT_W-1:0] a = $signed(widen(x[(FIRST+0*STEP)*IN_W+:IN_W]));
      wire signed [OUT_W-1:0] b = $signed(widen(x[(FIRST+1*STEP)*IN_W+:IN_W]));
      wire signed [OUT_W-1:0] c = $signed(widen(x[(FIRST+2*STEP)*IN_W+:IN_W]));
      wire signed [OUT_W-1:0] d = $signed(widen(x[(FIRST+3*STEP)*IN_W+:IN_W]));
      wire signed [OUT_W-1:0] y0;
      wire signed [OUT_W-1:0] y1;
      wire signed [OUT_W-1:0] y2;
      wire signed [OUT_W-1:0] y3;

      if (KIND == TQ_XF_FORWARD) begin : g_forward
        wire signed [OUT_W-1:0] sum03 = a + d;
        wire signed [OUT_W-1:0] sum12 = b + c;
        wire signed [OUT_W-1:0] dif03 = a - d;
        wire signed [OUT_W-1:0] dif12 = b - c;

        assign y0 = sum03 + sum12;
        assign y1 = (dif03 <<< 1) + dif12;
        assign y2 = sum03 - sum12;
        assign y3 = dif03 - (dif12 <<< 1);
      end else if (KIND == TQ_XF_INVERSE) begin : g_inverse
        wire signed [OUT_W-1:0] e = a + c;
        wire signed [OUT_W-1:0] f = a - c;
        wire signed [OUT_W-1:0] g = (b >>> 1) - d;
        wire signed [OUT_W-1:0] h = b + (d >>> 1);

        assign y0 = e + h;
        assign y1 = f + g;
        assign y2 = f - g;
        assign y3 = e - h;
      end else begin : g_hadamard
        wire signed [OUT_W-1:0] s01 = a + b;
        wire signed [OUT_W-1:0] s23 = c + d;
        wire signed [OUT_W-1:0] d01 = a - b;
        wire signed [OUT_W-1:0] d23 = c - d;

        assign y0 = s01 + s23;
        assign y1 = s01 - s23;
        assign y2 = d01 - d23;
        assign y3 = d01 + d23;
      end

      assign y[(FIRST+0*STEP)*OUT_W+:OUT_W] = $unsigned(y0);
      assign y[(FIRST+1*STEP)*OUT_W+:OUT_W] = $unsigned(y1);
      assign y[(FIRST+2*STEP)*OUT_W+:OUT_W] = $unsigned(y2);
      assign y[(FIRST+3*STEP)*OUT_W+:OUT_W] = $unsigned(y3);
    end
  endgenerate

endmodule
