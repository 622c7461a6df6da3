// =============================================================================
// tq_ram_sp.v : free-running RAM model for the formal proofs
// =============================================================================

// The read data is left undriven, so the proof tool treats it as a fresh
// value every cycle. The properties only hold control state, which must not
// depend on table or buffer contents.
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
    output wire [ WIDTH-1:0] rdata
);

endmodule
