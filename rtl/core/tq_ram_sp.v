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

`ifdef TQ_RAM_MACROS

  // ---------------------------------------------------------------------------
  // ASAP7 macro mapping
  // ---------------------------------------------------------------------------
  localparam integer BIG_DEPTH = 2048;
  localparam integer BIG_WIDTH = 39;
  localparam integer BIG_AW = 11;
  localparam integer BIG_BANKS = DEPTH / BIG_DEPTH;
  localparam integer BIG_SEL_W = (BIG_BANKS > 1) ? ADDR_W - BIG_AW : 1;
  localparam integer ROW_DEPTH = 256;
  localparam integer ROW_AW = 8;
  localparam integer ROW_TILE = 128;
  localparam integer ROW_FULL = WIDTH / ROW_TILE;
  localparam integer ROW_REST = WIDTH - ROW_FULL * ROW_TILE;
  localparam integer SLOT_DEPTH = 128;
  localparam integer SLOT_AW = 7;
  localparam integer SLOT_TILE = 64;
  localparam integer SLOT_TILES = (WIDTH + SLOT_TILE - 1) / SLOT_TILE;
  localparam integer FLOP_BITS = 4096;

  localparam integer USE_BIG = (DEPTH == BIG_BANKS * BIG_DEPTH) && (BIG_BANKS > 0) &&
      (WIDTH <= BIG_WIDTH);
  localparam integer USE_ROW = (DEPTH == ROW_DEPTH) && !USE_BIG;
  localparam integer USE_SLOT = (DEPTH > 64) && (DEPTH <= SLOT_DEPTH) && !USE_BIG && !USE_ROW;
  localparam integer USE_FLOPS = (DEPTH * WIDTH <= FLOP_BITS) && !USE_BIG && !USE_ROW && !USE_SLOT;
  localparam integer ROW_REST_TILE = (ROW_REST == 0) ? 0 : (ROW_REST <= 32) ? 32 :
      (ROW_REST <= 64) ? 64 : ROW_TILE;
  localparam integer PAD_W = USE_BIG ? BIG_WIDTH : USE_ROW ? ROW_FULL * ROW_TILE + ROW_REST_TILE :
      USE_SLOT ? SLOT_TILES * SLOT_TILE : WIDTH;

  wire [PAD_W-1:0] pad_wdata;
  wire [PAD_W-1:0] pad_rdata;
  wire [WIDTH-1:0] macro_rdata = pad_rdata[WIDTH-1:0];
  reg              read_q;
  reg  [WIDTH-1:0] hold_q;

  // Unused macro data bits are written as zero
  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_nopad
      assign pad_wdata = wdata;
    end
  endgenerate

  generate
    if (USE_BIG) begin : g_big
      // Table RAM: 2048-word banks, selected by the top address bits
      wire [BIG_SEL_W-1:0] sel;
      reg  [BIG_SEL_W-1:0] sel_q;
      wire [BIG_WIDTH-1:0] bank_rdata[0:BIG_BANKS-1];
      genvar b;

      if (BIG_BANKS > 1) begin : g_sel
        assign sel = addr[ADDR_W-1:BIG_AW];
      end else begin : g_one
        assign sel = 1'b0;
      end

      for (b = 0; b < BIG_BANKS; b = b + 1) begin : g_bank
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en & (sel == b)),
            .we_in  (we),
            .addr_in(addr[BIG_AW-1:0]),
            .wd_in  (pad_wdata),
            .rd_out (bank_rdata[b])
        );
      end

      always @(posedge clk) begin
        if (en & ~we) begin
          sel_q <= sel;
        end
      end

      assign pad_rdata = bank_rdata[sel_q];

    end else if (USE_ROW) begin : g_row
      // Line buffers: 128-bit tiles, the remainder in a 64- or 32-bit tile
      genvar t;

      for (t = 0; t < ROW_FULL; t = t + 1) begin : g_tile
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr[ROW_AW-1:0]),
            .wd_in  (pad_wdata[t*ROW_TILE+:ROW_TILE]),
            .rd_out (pad_rdata[t*ROW_TILE+:ROW_TILE])
        );
      end

      if (ROW_REST_TILE == 32) begin : g_rest32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr[ROW_AW-1:0]),
            .wd_in  (pad_wdata[ROW_FULL*ROW_TILE+:32]),
            .rd_out (pad_rdata[ROW_FULL*ROW_TILE+:32])
        );
      end else if (ROW_REST_TILE == 64) begin : g_rest64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr[ROW_AW-1:0]),
            .wd_in  (pad_wdata[ROW_FULL*ROW_TILE+:64]),
            .rd_out (pad_rdata[ROW_FULL*ROW_TILE+:64])
        );
      end else if (ROW_REST_TILE == ROW_TILE) begin : g_rest128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr[ROW_AW-1:0]),
            .wd_in  (pad_wdata[ROW_FULL*ROW_TILE+:ROW_TILE]),
            .rd_out (pad_rdata[ROW_FULL*ROW_TILE+:ROW_TILE])
        );
      end

    end else if (USE_SLOT) begin : g_slot
      // Candidate slots: 64-bit tiles side by side
      wire [SLOT_AW-1:0] slot_addr;
      genvar t;

      if (SLOT_AW > ADDR_W) begin : g_addr
        assign slot_addr = {{(SLOT_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_full
        assign slot_addr = addr[SLOT_AW-1:0];
      end

      for (t = 0; t < SLOT_TILES; t = t + 1) begin : g_tile
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(slot_addr),
            .wd_in  (pad_wdata[t*SLOT_TILE+:SLOT_TILE]),
            .rd_out (pad_rdata[t*SLOT_TILE+:SLOT_TILE])
        );
      end

    end else if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] word_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            word_q <= mem[addr];
          end
        end
      end

      assign pad_rdata = word_q;

    end else begin : g_no_macro
      // A shape without a macro must stop the build rather than turn into flops
      tq_ram_sp_shape_has_no_macro u_error ();
    end
  endgenerate

  // The macros drive unknown data on cycles without a read, so the last read word is held
  // here, as the behavioural array holds it. read_q has no reset because it is loaded every cycle.
  always @(posedge clk) begin
    read_q <= en & ~we;
    if (read_q) begin
      hold_q <= macro_rdata;
    end
  end

  always @(*) begin
    rdata = read_q ? macro_rdata : hold_q;
  end

`else

  // Storage spans the whole address space, as the macros do, so that no read
  // of a depth short of a power of two passes the end of the array.
  localparam integer WORDS = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:WORDS-1];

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

`endif

endmodule
