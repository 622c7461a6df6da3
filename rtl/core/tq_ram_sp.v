// =============================================================================
// tq_ram_sp.v : one-port RAM wrapper
// =============================================================================

module tq_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 128,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  // Storage
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read-first port, data one cycle after the request
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
