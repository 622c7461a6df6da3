// =============================================================================
// tq_gls_macros.v : RAM macro models for gate-level runs
// =============================================================================

// -----------------------------------------------------------------------------
// One-port array
// -----------------------------------------------------------------------------
// Read data is defined only in the cycle after a read and is x otherwise, as
// the RAM wrapper assumes. A write with an unknown enable or address spoils
// every word, so that a netlist fault shows as x on the read side.
module tq_gls_ram #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem     [0:DEPTH-1];
  integer             i;

  always @(posedge clk) begin
    rd_out <= {WIDTH{1'bx}};
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || we_in !== 1'b0 && (we_in !== 1'b1 || ^addr_in === 1'bx)) begin
        if (we_in !== 1'b0) begin
          for (i = 0; i < DEPTH; i = i + 1) begin
            mem[i] <= {WIDTH{1'bx}};
          end
        end
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else if (^addr_in !== 1'bx) begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Macro shapes of the ASAP7 platform
// -----------------------------------------------------------------------------
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);
  tq_gls_ram #(
      .DEPTH (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x128 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);
  tq_gls_ram #(
      .DEPTH (256),
      .WIDTH (128),
      .ADDR_W(8)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  tq_gls_ram #(
      .DEPTH (256),
      .WIDTH (64),
      .ADDR_W(8)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);
  tq_gls_ram #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  tq_gls_ram #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_array (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
