// =============================================================================
// tq_tqr_store.v : prediction store, DC collectors and DC results
// =============================================================================

module tq_tqr_store (
    input  wire         clk,
    input  wire         rst_n,
    // prediction store
    input  wire         pw_en,
    input  wire         pw_slot,
    input  wire [  3:0] pw_blk,
    input  wire [127:0] pw_pred,
    input  wire         pr_slot,
    input  wire [  3:0] pr_blk,
    output wire [127:0] pr_pred,
    // DC collectors
    input  wire         col_en,
    input  wire         col_chroma,
    input  wire         col_slot,
    input  wire [  3:0] col_blk,
    input  wire [ 12:0] col_w0,
    output wire         col_full,
    output wire [207:0] col_lanes,
    // dequantized DC results
    input  wire         dw_en,
    input  wire         dw_chroma,
    input  wire         dw_slot,
    input  wire         dw_comp,
    input  wire [255:0] dw_val,
    input  wire         dr_slot,
    input  wire [  3:0] dr_blk,
    output wire [ 15:0] dr_val
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer ENTRIES = 2 * N;
  localparam integer DC_W = 13;
  localparam integer CHROMA_ENTRIES = 8;
  localparam [N-1:0] GROUP_LUMA = 16'hFFFF;
  localparam [N-1:0] GROUP_CB = 16'h000F;
  localparam [N-1:0] GROUP_CR = 16'h00F0;

  integer e;
  genvar i;

  // ---------------------------------------------------------------------------
  // Prediction store
  // ---------------------------------------------------------------------------
  reg [TQ_BLK_W-1:0] pred_mem[0:ENTRIES-1];

  always @(posedge clk) begin
    if (pw_en) begin
      pred_mem[{pw_slot, pw_blk}] <= pw_pred;
    end
  end

  assign pr_pred = pred_mem[{pr_slot, pr_blk}];

  // ---------------------------------------------------------------------------
  // Collector fill masks
  // ---------------------------------------------------------------------------
  // A mask clears when its group completes. The sequencer keeps the group out
  // of pass 1 until its pass 2 is done, so the values stay put for the DC path.
  reg  [N-1:0] fill_s0;
  reg  [N-1:0] fill_s1;
  wire [N-1:0] fill_now = (col_slot ? fill_s1 : fill_s0) | (16'd1 << col_blk);
  wire [N-1:0] group = !col_chroma ? GROUP_LUMA : col_blk[2] ? GROUP_CR : GROUP_CB;
  wire         group_done = (fill_now & group) == group;
  wire [N-1:0] fill_next = group_done ? (fill_now & ~group) : fill_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_s0 <= {N{1'b0}};
      fill_s1 <= {N{1'b0}};
    end else if (col_en) begin
      if (col_slot) begin
        fill_s1 <= fill_next;
      end else begin
        fill_s0 <= fill_next;
      end
    end
  end

  assign col_full = col_en && group_done;

  // ---------------------------------------------------------------------------
  // Collector values
  // ---------------------------------------------------------------------------
  reg [DC_W-1:0] col_mem[0:ENTRIES-1];

  always @(posedge clk) begin
    if (col_en) begin
      col_mem[{col_slot, col_blk}] <= col_w0;
    end
  end

  // the completing block bypasses its own write
  generate
    for (i = 0; i < N; i = i + 1) begin : g_lane
      localparam [3:0] LANE = i;

      assign col_lanes[i*DC_W+:DC_W] = (col_blk == LANE) ? col_w0 : col_mem[{col_slot, LANE}];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DC results
  // ---------------------------------------------------------------------------
  reg [TQ_LEV_BITS-1:0] dc_mem[0:ENTRIES-1];

  always @(posedge clk) begin
    if (dw_en) begin
      for (e = 0; e < N; e = e + 1) begin
        if (!dw_chroma) begin
          dc_mem[{dw_slot, e[3:0]}] <= dw_val[e*TQ_LEV_BITS+:TQ_LEV_BITS];
        end else if (e[2] == dw_comp && e < CHROMA_ENTRIES) begin
          dc_mem[{dw_slot, e[3:0]}] <= dw_val[(e%4)*TQ_LEV_BITS+:TQ_LEV_BITS];
        end
      end
    end
  end

  assign dr_val = dc_mem[{dr_slot, dr_blk}];

endmodule
