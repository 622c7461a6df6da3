// =============================================================================
// tq_tqr_store.v : prediction store, DC collectors and DC results
// =============================================================================

module tq_tqr_store (
    clk,
    rst_n,
    pred_wr_en,
    pred_wr_slot,
    pred_wr_blk,
    pred_wr_data,
    pred_rd_slot,
    pred_rd_blk,
    pred_rd_data,
    col_next_slot,
    col_next_en,
    col_next_blk,
    col_lead_slot,
    col_en,
    col_chroma,
    col_slot,
    col_blk,
    col_w0,
    col_full,
    col_lanes,
    dc_wr_en,
    dc_wr_chroma,
    dc_wr_slot,
    dc_wr_comp,
    dc_wr_data,
    dc_rd_slot,
    dc_rd_blk,
    dc_rd_data
);

  `include "tq_defs.vh"

  localparam integer N = 16;
  localparam integer ENTRIES = 2 * N;
  localparam integer DC_W = 13;
  localparam integer CHROMA_ENTRIES = 8;
  localparam [N-1:0] GROUP_LUMA = 16'hFFFF;
  localparam [N-1:0] GROUP_CB = 16'h000F;
  localparam [N-1:0] GROUP_CR = 16'h00F0;

  input wire clk;
  input wire rst_n;

  // prediction store
  input wire pred_wr_en;
  input wire pred_wr_slot;
  input wire [3:0] pred_wr_blk;
  input wire [TQ_BLK_W-1:0] pred_wr_data;
  input wire pred_rd_slot;
  input wire [3:0] pred_rd_blk;
  output wire [TQ_BLK_W-1:0] pred_rd_data;

  // DC collectors
  input wire col_next_slot;
  input wire col_next_en;
  input wire [3:0] col_next_blk;
  input wire col_lead_slot;
  input wire col_en;
  input wire col_chroma;
  input wire col_slot;
  input wire [3:0] col_blk;
  input wire [DC_W-1:0] col_w0;
  output wire col_full;
  output wire [N*DC_W-1:0] col_lanes;

  // dequantized DC results
  input wire dc_wr_en;
  input wire dc_wr_chroma;
  input wire dc_wr_slot;
  input wire dc_wr_comp;
  input wire [TQ_BLKLEV_W-1:0] dc_wr_data;
  input wire dc_rd_slot;
  input wire [3:0] dc_rd_blk;
  output wire [TQ_LEV_BITS-1:0] dc_rd_data;

  integer e;
  genvar i;

  // ---------------------------------------------------------------------------
  // Prediction store
  // ---------------------------------------------------------------------------
  reg [TQ_BLK_W-1:0] pred_mem[0:ENTRIES-1];

  always @(posedge clk) begin
    if (pred_wr_en) begin
      pred_mem[{pred_wr_slot, pred_wr_blk}] <= pred_wr_data;
    end
  end

  assign pred_rd_data = pred_mem[{pred_rd_slot, pred_rd_blk}];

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
  // The write enables, the bypass hits and the lane select of a block are
  // decoded in the cycle before it collects, from the next block's fields.
  // This keeps the stage-3 block index off their fan-out.
  reg [DC_W-1:0] col_mem[0:ENTRIES-1];
  reg [ENTRIES-1:0] col_write_p3;
  reg [N-1:0] col_hit_p3;
  reg [N-1:0] col_lane_p3;
  wire [4:0] next_entry = {col_next_slot, col_next_blk};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_write_p3 <= {ENTRIES{1'b0}};
      col_hit_p3   <= {N{1'b0}};
    end else begin
      col_write_p3 <= col_next_en ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << next_entry) :
                                    {ENTRIES{1'b0}};
      col_hit_p3   <= (col_next_en && (col_next_slot == col_lead_slot)) ?
                      ({{(N - 1) {1'b0}}, 1'b1} << col_next_blk) : {N{1'b0}};
    end
  end

  always @(posedge clk) begin
    col_lane_p3 <= {{(N - 1) {1'b0}}, 1'b1} << col_next_blk;
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (col_write_p3[e]) begin
        col_mem[e] <= col_w0;
      end
    end
  end

  // The lanes of the next block's slot are read a cycle early, which keeps
  // the slot select off the DC path. A write in that cycle is bypassed into
  // the copy, and the completing block bypasses its own write.
  reg [N*DC_W-1:0] lanes_p3;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_lane
      localparam [3:0] LANE = i;

      always @(posedge clk) begin
        lanes_p3[i*DC_W+:DC_W] <= col_hit_p3[i] ? col_w0 : col_mem[{col_next_slot, LANE}];
      end

      assign col_lanes[i*DC_W+:DC_W] = col_lane_p3[i] ? col_w0 : lanes_p3[i*DC_W+:DC_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DC results
  // ---------------------------------------------------------------------------
  // A result is held in flops for a cycle, with its entry enables decoded and
  // the chroma values moved to their entries, and is written from there.
  // This keeps the decode and the store's write fan-out off the DC scaling.
  reg [TQ_LEV_BITS-1:0] dc_mem[0:ENTRIES-1];
  reg [ENTRIES-1:0] dc_write_q;
  reg [TQ_BLKLEV_W-1:0] dc_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_write_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        dc_write_q[e] <= dc_wr_en && (e[4] == dc_wr_slot) &&
                         (!dc_wr_chroma || (e[2] == dc_wr_comp && !e[3]));
      end
    end
  end

  // chroma entries 4 to 7 take values 0 to 3
  always @(posedge clk) begin
    for (e = 0; e < N; e = e + 1) begin
      if (e >= 4 && e < CHROMA_ENTRIES) begin
        dc_data_q[e*TQ_LEV_BITS+:TQ_LEV_BITS] <= dc_wr_chroma ?
            dc_wr_data[(e-4)*TQ_LEV_BITS+:TQ_LEV_BITS] : dc_wr_data[e*TQ_LEV_BITS+:TQ_LEV_BITS];
      end else begin
        dc_data_q[e*TQ_LEV_BITS+:TQ_LEV_BITS] <= dc_wr_data[e*TQ_LEV_BITS+:TQ_LEV_BITS];
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (dc_write_q[e]) begin
        dc_mem[e] <= dc_data_q[(e%N)*TQ_LEV_BITS+:TQ_LEV_BITS];
      end
    end
  end

  assign dc_rd_data = dc_mem[{dc_rd_slot, dc_rd_blk}];

endmodule
