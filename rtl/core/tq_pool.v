// =============================================================================
// tq_pool.v : level and reconstruction buffers
// =============================================================================

module tq_pool (
    input  wire         clk,
    input  wire         rst_n,
    // allocation
    output wire         pool_la_valid,
    output wire [  2:0] pool_la_id,
    input  wire         cost_la_take,
    output wire         pool_lb_valid,
    output wire [  2:0] pool_lb_id,
    input  wire         inter_lb_take,
    output wire         pool_cb_valid,
    output wire [  2:0] pool_cb_id,
    input  wire         inter_cb_take,
    // release
    input  wire [  7:0] cost_lfree,
    input  wire [  7:0] inter_lfree,
    input  wire [  7:0] inter_cfree,
    input  wire [  7:0] out_lfree,
    input  wire [  7:0] out_cfree,
    // luma writes from the intra sequencer
    input  wire         cost_pw_lev_en,
    input  wire [  2:0] cost_pw_lev_buf,
    input  wire [  3:0] cost_pw_lev_blk,
    input  wire [255:0] cost_pw_lev,
    input  wire         cost_pw_rec_en,
    input  wire [  2:0] cost_pw_rec_buf,
    input  wire [  3:0] cost_pw_rec_blk,
    input  wire [127:0] cost_pw_rec,
    input  wire         cost_pw_dc_en,
    input  wire [  2:0] cost_pw_dc_buf,
    input  wire [255:0] cost_pw_dc,
    // writes from the inter path
    input  wire         inter_pw_lev_en,
    input  wire         inter_pw_lev_chroma,
    input  wire [  2:0] inter_pw_lev_buf,
    input  wire [  3:0] inter_pw_lev_blk,
    input  wire [255:0] inter_pw_lev,
    input  wire         inter_pw_rec_en,
    input  wire         inter_pw_rec_chroma,
    input  wire [  2:0] inter_pw_rec_buf,
    input  wire [  3:0] inter_pw_rec_blk,
    input  wire [127:0] inter_pw_rec,
    input  wire         inter_pw_dc_en,
    input  wire         inter_pw_dc_comp,
    input  wire [  2:0] inter_pw_dc_buf,
    input  wire [ 63:0] inter_pw_dc,
    // stage-3 reads
    input  wire [  2:0] out_rd_lbuf,
    input  wire [  3:0] out_rd_lblk,
    output wire [255:0] pool_rd_llev,
    input  wire [  2:0] out_rd_cbuf,
    input  wire [  2:0] out_rd_cblk,
    output wire [255:0] pool_rd_clev,
    output wire [255:0] pool_rd_ldc,
    output wire [127:0] pool_rd_cdc,
    input  wire [  2:0] out_px_lbuf,
    input  wire [  3:0] out_px_row,
    output wire [127:0] pool_px_lrow,
    input  wire [  2:0] out_px_cbuf,
    input  wire [  2:0] out_px_crow,
    output wire [127:0] pool_px_crow,
    // write-back views
    input  wire [  2:0] cost_wb_lbuf,
    input  wire [  2:0] cost_wb_cbuf,
    output wire [127:0] pool_wb_bottom_y,
    output wire [127:0] pool_wb_right_y,
    output wire [ 63:0] pool_wb_bottom_cb,
    output wire [ 63:0] pool_wb_bottom_cr,
    output wire [ 63:0] pool_wb_right_cb,
    output wire [ 63:0] pool_wb_right_cr
);

  `include "tq_defs.vh"

  localparam integer BUFFERS = 8;
  localparam integer LUMA_BLOCKS = 16;
  localparam integer CHROMA_BLOCKS = 8;
  localparam integer ROW_BITS = 32;  // one 4-pixel row of a block
  localparam integer CDC_BITS = 64;  // four DC levels of one component

  // Lowest and highest set bit of a mask
  function automatic [2:0] lowest;
    input [BUFFERS-1:0] mask;
    integer b;
    begin
      lowest = 3'd0;
      for (b = BUFFERS - 1; b >= 0; b = b - 1) begin
        if (mask[b]) lowest = b[2:0];
      end
    end
  endfunction

  function automatic [2:0] highest;
    input [BUFFERS-1:0] mask;
    integer b;
    begin
      highest = 3'd0;
      for (b = 0; b < BUFFERS; b = b + 1) begin
        if (mask[b]) highest = b[2:0];
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Free masks
  // -------------------------------------------------------------------------
  reg  [BUFFERS-1:0] lfree_q;
  reg  [BUFFERS-1:0] cfree_q;

  wire [        2:0] la_id = lowest(lfree_q);
  wire [        2:0] lb_id = highest(lfree_q);
  wire [        2:0] cb_id = lowest(cfree_q);

  // Both luma ports offer a buffer only while two are free, so the two
  // owners can never take the same one.
  assign pool_la_valid = |lfree_q && (la_id != lb_id);
  assign pool_la_id    = la_id;
  assign pool_lb_valid = |lfree_q && (la_id != lb_id);
  assign pool_lb_id    = lb_id;
  assign pool_cb_valid = |cfree_q;
  assign pool_cb_id    = cb_id;

  wire [BUFFERS-1:0] la_taken = (cost_la_take && pool_la_valid) ? (8'd1 << la_id) : 8'd0;
  wire [BUFFERS-1:0] lb_taken = (inter_lb_take && pool_lb_valid) ? (8'd1 << lb_id) : 8'd0;
  wire [BUFFERS-1:0] cb_taken = (inter_cb_take && pool_cb_valid) ? (8'd1 << cb_id) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfree_q <= {BUFFERS{1'b1}};
      cfree_q <= {BUFFERS{1'b1}};
    end else begin
      lfree_q <= (lfree_q & ~la_taken & ~lb_taken) | cost_lfree | inter_lfree | out_lfree;
      cfree_q <= (cfree_q & ~cb_taken) | inter_cfree | out_cfree;
    end
  end

  // -------------------------------------------------------------------------
  // Luma buffers
  // -------------------------------------------------------------------------
  wire [255:0] llev_of     [0:BUFFERS-1];
  wire [255:0] ldc_of      [0:BUFFERS-1];
  wire [127:0] lrow_of     [0:BUFFERS-1];
  wire [127:0] wb_bottom_of[0:BUFFERS-1];
  wire [127:0] wb_right_of [0:BUFFERS-1];

  genvar n;
  generate
    for (n = 0; n < BUFFERS; n = n + 1) begin : g_luma
      reg [255:0] lev[0:LUMA_BLOCKS-1];
      reg [127:0] rec[0:LUMA_BLOCKS-1];
      reg [255:0] dc;

      wire cost_lev = cost_pw_lev_en && (cost_pw_lev_buf == n);
      wire inter_lev = inter_pw_lev_en && !inter_pw_lev_chroma && (inter_pw_lev_buf == n);
      wire cost_rec = cost_pw_rec_en && (cost_pw_rec_buf == n);
      wire inter_rec = inter_pw_rec_en && !inter_pw_rec_chroma && (inter_pw_rec_buf == n);

      always @(posedge clk) begin
        if (cost_lev) begin
          lev[cost_pw_lev_blk] <= cost_pw_lev;
        end else if (inter_lev) begin
          lev[inter_pw_lev_blk] <= inter_pw_lev;
        end
        if (cost_rec) begin
          rec[cost_pw_rec_blk] <= cost_pw_rec;
        end else if (inter_rec) begin
          rec[inter_pw_rec_blk] <= inter_pw_rec;
        end
        if (cost_pw_dc_en && (cost_pw_dc_buf == n)) begin
          dc <= cost_pw_dc;
        end
      end

      // Reads
      wire [1:0] row_in_block = out_px_row[1:0];
      wire [3:0] first_block = {out_px_row[3:2], 2'b00};

      assign llev_of[n] = lev[out_rd_lblk];
      assign ldc_of[n] = dc;
      assign lrow_of[n] = {
        rec[first_block|4'd3][ROW_BITS*row_in_block+:ROW_BITS],
        rec[first_block|4'd2][ROW_BITS*row_in_block+:ROW_BITS],
        rec[first_block|4'd1][ROW_BITS*row_in_block+:ROW_BITS],
        rec[first_block][ROW_BITS*row_in_block+:ROW_BITS]
      };
      assign wb_bottom_of[n] = {rec[15][127:96], rec[14][127:96], rec[13][127:96], rec[12][127:96]};
      assign wb_right_of[n] = {
        rec[15][127:120],
        rec[15][95:88],
        rec[15][63:56],
        rec[15][31:24],
        rec[11][127:120],
        rec[11][95:88],
        rec[11][63:56],
        rec[11][31:24],
        rec[7][127:120],
        rec[7][95:88],
        rec[7][63:56],
        rec[7][31:24],
        rec[3][127:120],
        rec[3][95:88],
        rec[3][63:56],
        rec[3][31:24]
      };
    end
  endgenerate

  assign pool_rd_llev     = llev_of[out_rd_lbuf];
  assign pool_rd_ldc      = ldc_of[out_rd_lbuf];
  assign pool_px_lrow     = lrow_of[out_px_lbuf];
  assign pool_wb_bottom_y = wb_bottom_of[cost_wb_lbuf];
  assign pool_wb_right_y  = wb_right_of[cost_wb_lbuf];

  // -------------------------------------------------------------------------
  // Chroma buffers
  // -------------------------------------------------------------------------
  // Blocks 0-3 are Cb and 4-7 Cr, each in raster order.
  wire [255:0] clev_of        [0:BUFFERS-1];
  wire [127:0] cdc_of         [0:BUFFERS-1];
  wire [127:0] crow_of        [0:BUFFERS-1];
  wire [ 63:0] wb_bottom_cb_of[0:BUFFERS-1];
  wire [ 63:0] wb_bottom_cr_of[0:BUFFERS-1];
  wire [ 63:0] wb_right_cb_of [0:BUFFERS-1];
  wire [ 63:0] wb_right_cr_of [0:BUFFERS-1];

  generate
    for (n = 0; n < BUFFERS; n = n + 1) begin : g_chroma
      reg [255:0] lev[0:CHROMA_BLOCKS-1];
      reg [127:0] rec[0:CHROMA_BLOCKS-1];
      reg [127:0] dc;

      wire lev_write = inter_pw_lev_en && inter_pw_lev_chroma && (inter_pw_lev_buf == n);
      wire rec_write = inter_pw_rec_en && inter_pw_rec_chroma && (inter_pw_rec_buf == n);
      wire dc_write = inter_pw_dc_en && (inter_pw_dc_buf == n);

      always @(posedge clk) begin
        if (lev_write) begin
          lev[inter_pw_lev_blk[2:0]] <= inter_pw_lev;
        end
        if (rec_write) begin
          rec[inter_pw_rec_blk[2:0]] <= inter_pw_rec;
        end
        if (dc_write) begin
          dc[CDC_BITS*inter_pw_dc_comp+:CDC_BITS] <= inter_pw_dc;
        end
      end

      // Row pair 2i, 2i+1 of a component lies in one block row
      wire [2:0] left_block = {out_px_crow[2], out_px_crow[1], 1'b0};
      wire [1:0] upper_row = {out_px_crow[0], 1'b0};
      wire [1:0] lower_row = {out_px_crow[0], 1'b1};

      assign clev_of[n] = lev[out_rd_cblk];
      assign cdc_of[n] = dc;
      assign crow_of[n] = {
        rec[left_block|3'd1][ROW_BITS*lower_row+:ROW_BITS],
        rec[left_block][ROW_BITS*lower_row+:ROW_BITS],
        rec[left_block|3'd1][ROW_BITS*upper_row+:ROW_BITS],
        rec[left_block][ROW_BITS*upper_row+:ROW_BITS]
      };
      assign wb_bottom_cb_of[n] = {rec[3][127:96], rec[2][127:96]};
      assign wb_bottom_cr_of[n] = {rec[7][127:96], rec[6][127:96]};
      assign wb_right_cb_of[n] = {
        rec[3][127:120],
        rec[3][95:88],
        rec[3][63:56],
        rec[3][31:24],
        rec[1][127:120],
        rec[1][95:88],
        rec[1][63:56],
        rec[1][31:24]
      };
      assign wb_right_cr_of[n] = {
        rec[7][127:120],
        rec[7][95:88],
        rec[7][63:56],
        rec[7][31:24],
        rec[5][127:120],
        rec[5][95:88],
        rec[5][63:56],
        rec[5][31:24]
      };
    end
  endgenerate

  assign pool_rd_clev      = clev_of[out_rd_cbuf];
  assign pool_rd_cdc       = cdc_of[out_rd_cbuf];
  assign pool_px_crow      = crow_of[out_px_cbuf];
  assign pool_wb_bottom_cb = wb_bottom_cb_of[cost_wb_cbuf];
  assign pool_wb_bottom_cr = wb_bottom_cr_of[cost_wb_cbuf];
  assign pool_wb_right_cb  = wb_right_cb_of[cost_wb_cbuf];
  assign pool_wb_right_cr  = wb_right_cr_of[cost_wb_cbuf];

endmodule
