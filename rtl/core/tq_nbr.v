// =============================================================================
// tq_nbr.v : neighbor line stores, left context and availability
// =============================================================================

module tq_nbr (
    input wire clk,
    input wire rst_n,

    // Stage-1 fetch
    input  wire       pre_s1_start,
    input  wire       pre_s1_slot,
    input  wire [7:0] pre_s1_mbx,
    input  wire [7:0] pre_s1_mby,
    input  wire       pre_s1_slice,
    input  wire [8:0] pre_s1_width,
    output wire [1:0] nbr_fetch_done,
    output wire [2:0] nbr_s1_avail,

    // Stage-2 context, slot and start of the next cycle
    input  wire         pre_s2_slot_ws,
    input  wire         cost_mb_start_next,
    output wire [  3:0] nbr_avail,
    output wire [127:0] nbr_top_y,
    output wire [ 31:0] nbr_topright_y,
    output wire [  7:0] nbr_topleft_y,
    output wire [127:0] nbr_left_y,
    output wire [ 63:0] nbr_top_cb,
    output wire [ 63:0] nbr_top_cr,
    output wire [ 63:0] nbr_left_cb,
    output wire [ 63:0] nbr_left_cr,
    output wire [  7:0] nbr_topleft_cb,
    output wire [  7:0] nbr_topleft_cr,
    output wire [  1:0] nbr_top_kind,
    output wire [  1:0] nbr_left_kind,
    output wire [  1:0] nbr_topright_kind,
    output wire [  1:0] nbr_topleft_kind,
    output wire [ 15:0] nbr_top_i4mode,
    output wire [ 15:0] nbr_left_i4mode,
    output wire [ 19:0] nbr_top_nz,
    output wire [ 19:0] nbr_left_nz,
    output wire [  9:0] nbr_top_nz_cb,
    output wire [  9:0] nbr_top_nz_cr,
    output wire [  9:0] nbr_left_nz_cb,
    output wire [  9:0] nbr_left_nz_cr,
    output wire [111:0] nbr_top_mv,
    output wire [111:0] nbr_left_mv,
    output wire [ 27:0] nbr_topright_mv,
    output wire [ 27:0] nbr_topleft_mv,

    // Write-back
    input  wire         cost_wb_valid,
    output wire         nbr_wb_busy,
    input  wire [127:0] pool_wb_bottom_y,
    input  wire [127:0] pool_wb_right_y,
    input  wire [ 63:0] pool_wb_bottom_cb,
    input  wire [ 63:0] pool_wb_bottom_cr,
    input  wire [ 63:0] pool_wb_right_cb,
    input  wire [ 63:0] pool_wb_right_cr,
    // Only the bottom row and right column of each array are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 63:0] cost_wb_i4mode,
    input  wire [ 79:0] cost_wb_nz,
    input  wire [ 19:0] cost_wb_nz_cb,
    input  wire [ 19:0] cost_wb_nz_cr,
    input  wire [447:0] cost_wb_mv,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] cost_wb_kind
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Field layout of one column-info slot and of the left context
  // ---------------------------------------------------------------------------
  localparam integer SLOTS = 2;
  localparam integer LINE_DEPTH = TQ_MAX_WIDTH_MB;
  localparam integer LINE_AW = 8;
  localparam integer I4ROW_W = 4 * TQ_I4MODE_W;  // 16
  localparam integer NZROW_W = 4 * TQ_NZ_BITS;  // 20
  localparam integer NZC_W = 2 * TQ_NZ_BITS;  // 10
  localparam integer MVROW_W = 4 * TQ_MVP_W;  // 112
  localparam integer CI_I4_LSB = 0;
  localparam integer CI_NZ_LSB = CI_I4_LSB + I4ROW_W;  // 16
  localparam integer CI_NZCB_LSB = CI_NZ_LSB + NZROW_W;  // 36
  localparam integer CI_NZCR_LSB = CI_NZCB_LSB + NZC_W;  // 46
  localparam integer CI_MV_LSB = CI_NZCR_LSB + NZC_W;  // 56
  localparam integer CI_KIND_LSB = CI_MV_LSB + MVROW_W;  // 168
  localparam integer DATA_W = CI_KIND_LSB + TQ_KIND_W;  // 170, the context part
  localparam integer ROW_TAG_W = 1 + TQ_MBY_W;  // {picture parity, mb_y}
  localparam integer CI_TAG_LSB = DATA_W;
  localparam integer CI_W = CI_TAG_LSB + ROW_TAG_W;  // 179
  localparam integer POS_TAG_W = ROW_TAG_W + TQ_MBX_W;  // {picture parity, mb_y, mb_x}
  localparam integer LUMA_W = TQ_BLK_W;  // 16 samples
  localparam integer CHROMA_W = TQ_BLK_W;  // Cb row in [63:0], Cr row in [127:64]
  localparam integer CROW_W = 64;
  localparam integer TR_W = 32;  // samples 0 to 3 of slot x+1
  localparam integer PIX = TQ_PIX_BITS;
  localparam integer SAMPLE_LAST = LUMA_W - PIX;  // 120
  localparam integer CB_LAST = CROW_W - PIX;  // 56
  localparam integer CR_LAST = CHROMA_W - PIX;  // 120
  localparam integer MV_LAST = CI_MV_LSB + 3 * TQ_MVP_W;  // block x = 3
  localparam integer CORNER_W = 3 * PIX + TQ_KIND_W + TQ_MVP_W;  // 54
  localparam integer GEOM_W = 4;  // {C, D, B, A}
  localparam integer WB_STATE_W = 2;
  localparam integer FE_STEP_W = 2;

  localparam [WB_STATE_W-1:0] WB_IDLE = 2'd0;
  localparam [WB_STATE_W-1:0] WB_READ = 2'd1;
  localparam [WB_STATE_W-1:0] WB_WRITE = 2'd2;

  localparam [FE_STEP_W-1:0] FE_TOP = 2'd0;
  localparam [FE_STEP_W-1:0] FE_TOPRIGHT = 2'd1;
  localparam [FE_STEP_W-1:0] FE_TOPLEFT = 2'd2;
  localparam [FE_STEP_W-1:0] FE_LAST = 2'd3;

  integer i;

  // ---------------------------------------------------------------------------
  // Slice tracking and availability by position
  // ---------------------------------------------------------------------------
  reg [TQ_MBX_W-1:0] first_x_q;
  reg [TQ_MBY_W-1:0] first_y_q;
  reg parity_q;

  // tq_pre holds the position from the cycle before pre_s1_start, so the picture origin is
  // decoded a cycle early to keep the compare off the stage-2 context
  reg s1_origin_q;

  always @(posedge clk) begin
    s1_origin_q <= (pre_s1_mbx == 8'd0) & (pre_s1_mby == 8'd0);
  end

  wire pic_start = pre_s1_start & s1_origin_q;
  wire parity = parity_q ^ pic_start;
  wire [TQ_MBX_W-1:0] first_x = pre_s1_slice ? pre_s1_mbx : first_x_q;
  wire [TQ_MBY_W-1:0] first_y = pre_s1_slice ? pre_s1_mby : first_y_q;
  wire [TQ_MBX_W-1:0] left_x = pre_s1_mbx - 8'd1;
  wire [TQ_MBX_W-1:0] right_x = pre_s1_mbx + 8'd1;
  wire [TQ_MBY_W-1:0] above_y = pre_s1_mby - 8'd1;
  wire has_left = (pre_s1_mbx != 8'd0);
  wire has_above = (pre_s1_mby != 8'd0);
  wire has_right = ({1'b0, pre_s1_mbx} + 9'd1) < pre_s1_width;

  // Raster compare against the slice's first MB, without forming addresses
  wire same_row_in = (pre_s1_mby > first_y);
  wire above_row_in = (above_y > first_y);
  wire above_row_eq = (above_y == first_y);
  wire same_row_eq = (pre_s1_mby == first_y);

  wire avail_a = has_left & (same_row_in | (same_row_eq & (left_x >= first_x)));
  wire avail_b = has_above & (above_row_in | (above_row_eq & (pre_s1_mbx >= first_x)));
  wire avail_c = has_above & has_right & (above_row_in | (above_row_eq & (right_x >= first_x)));
  wire avail_d = has_above & has_left & (above_row_in | (above_row_eq & (left_x >= first_x)));

  // By position and slice only, for the SPP ranking in stage 1
  assign nbr_s1_avail = {avail_d, avail_b, avail_a};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_x_q <= 8'd0;
      first_y_q <= 8'd0;
      parity_q  <= 1'b0;
    end else if (pre_s1_start) begin
      first_x_q <= first_x;
      first_y_q <= first_y;
      parity_q  <= parity;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-slot MB and fetch state
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] fetch_done_q;
  reg [SLOTS-1:0] fetch_pend_q;
  reg [GEOM_W-1:0] slot_geom_q[0:SLOTS-1];
  reg [TQ_MBX_W-1:0] slot_mbx_q[0:SLOTS-1];
  reg [ROW_TAG_W-1:0] slot_row_q[0:SLOTS-1];
  reg [ROW_TAG_W-1:0] slot_above_q[0:SLOTS-1];
  reg [POS_TAG_W-1:0] slot_left_q[0:SLOTS-1];
  reg [SLOTS-1:0] top_ok_q;
  reg [SLOTS-1:0] topright_ok_q;
  reg [SLOTS-1:0] topleft_ok_q;

  reg fe_active_q;
  reg fe_slot_q;
  reg [FE_STEP_W-1:0] fe_step_q;
  reg [GEOM_W-1:0] fe_geom_q;
  reg [TQ_MBX_W-1:0] fe_x_q;
  reg [LINE_AW-1:0] fe_addr_q;
  reg rd_top_q;
  reg rd_topright_q;
  reg rd_topleft_q;
  reg rd_slot_q;
  reg rd_written_q;

  // Slots written since the last picture of each parity started
  reg [LINE_DEPTH-1:0] written0_q;
  reg [LINE_DEPTH-1:0] written1_q;

  // Write-back state
  reg [WB_STATE_W-1:0] wb_state_q;
  reg [TQ_MBX_W-1:0] wb_x_q;
  reg [LUMA_W-1:0] wb_luma_q;
  reg [CHROMA_W-1:0] wb_chroma_q;
  reg [CI_W-1:0] wb_info_q;

  // Stage-2 MB
  reg s2_slot_q;
  reg mb_start_q;
  reg [TQ_MBX_W-1:0] s2_mbx_q;
  reg [ROW_TAG_W-1:0] s2_row_q;

  wire ram_free = (wb_state_q == WB_IDLE);
  wire wb_parity = wb_info_q[CI_W-1];
  wire fe_slot_next = fetch_pend_q[0] ? 1'b0 : 1'b1;
  wire fe_read_top = fe_active_q & ram_free & (fe_step_q == FE_TOP) & fe_geom_q[TQ_AV_TOP];
  wire fe_read_topright = fe_active_q & ram_free & (fe_step_q == FE_TOPRIGHT) &
      fe_geom_q[TQ_AV_TOPRIGHT];
  wire fe_read_topleft = fe_active_q & ram_free & (fe_step_q == FE_TOPLEFT) &
      fe_geom_q[TQ_AV_TOPLEFT];
  wire fe_finish = fe_active_q & (fe_step_q == FE_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_done_q  <= {SLOTS{1'b0}};
      fetch_pend_q  <= {SLOTS{1'b0}};
      fe_active_q   <= 1'b0;
      fe_slot_q     <= 1'b0;
      fe_step_q     <= FE_TOP;
      fe_geom_q     <= 4'd0;
      fe_x_q        <= 8'd0;
      fe_addr_q     <= 8'd0;
      rd_top_q      <= 1'b0;
      rd_topright_q <= 1'b0;
      rd_topleft_q  <= 1'b0;
      rd_slot_q     <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_geom_q[i]  <= 4'd0;
        slot_mbx_q[i]   <= 8'd0;
        slot_row_q[i]   <= {ROW_TAG_W{1'b0}};
        slot_above_q[i] <= {ROW_TAG_W{1'b0}};
        slot_left_q[i]  <= {POS_TAG_W{1'b0}};
      end
    end else begin
      rd_top_q      <= fe_read_top;
      rd_topright_q <= fe_read_topright;
      rd_topleft_q  <= fe_read_topleft;
      rd_slot_q     <= fe_slot_q;

      // Step through the three reads
      if (fe_active_q) begin
        if (fe_finish) begin
          fe_active_q             <= 1'b0;
          fetch_done_q[fe_slot_q] <= 1'b1;
        end else if (ram_free) begin
          fe_step_q <= fe_step_q + 2'd1;
          fe_addr_q <= (fe_step_q == FE_TOP) ? fe_x_q + 8'd1 : fe_x_q - 8'd1;
        end
      end else if (|fetch_pend_q) begin
        fe_active_q                <= 1'b1;
        fe_slot_q                  <= fe_slot_next;
        fe_step_q                  <= FE_TOP;
        fe_geom_q                  <= slot_geom_q[fe_slot_next];
        fe_x_q                     <= slot_mbx_q[fe_slot_next];
        fe_addr_q                  <= slot_mbx_q[fe_slot_next];
        fetch_pend_q[fe_slot_next] <= 1'b0;
      end

      // New MB in a slot
      if (pre_s1_start) begin
        fetch_done_q[pre_s1_slot] <= 1'b0;
        fetch_pend_q[pre_s1_slot] <= 1'b1;
        slot_geom_q[pre_s1_slot]  <= {avail_c, avail_d, avail_b, avail_a};
        slot_mbx_q[pre_s1_slot]   <= pre_s1_mbx;
        slot_row_q[pre_s1_slot]   <= {parity, pre_s1_mby};
        slot_above_q[pre_s1_slot] <= {parity, above_y};
        slot_left_q[pre_s1_slot]  <= {parity, pre_s1_mby, left_x};
      end
    end
  end

  assign nbr_fetch_done = fetch_done_q;

  // ---------------------------------------------------------------------------
  // Line stores
  // ---------------------------------------------------------------------------
  wire wb_read = (wb_state_q == WB_READ);
  wire wb_write = (wb_state_q == WB_WRITE);
  wire fe_read = fe_read_top | fe_read_topright | fe_read_topleft;
  wire [LINE_AW-1:0] line_addr = ram_free ? fe_addr_q : wb_x_q;
  wire line_en = wb_read | wb_write | fe_read;
  wire chroma_en = wb_read | wb_write | fe_read_top | fe_read_topleft;

  wire [LUMA_W-1:0] luma_rdata;
  wire [CHROMA_W-1:0] chroma_rdata;
  wire [CI_W-1:0] info_rdata;

  tq_ram_sp #(
      .DEPTH (LINE_DEPTH),
      .WIDTH (LUMA_W),
      .ADDR_W(LINE_AW)
  ) u_luma_line (
      .clk  (clk),
      .en   (line_en),
      .we   (wb_write),
      .addr (line_addr),
      .wdata(wb_luma_q),
      .rdata(luma_rdata)
  );

  tq_ram_sp #(
      .DEPTH (LINE_DEPTH),
      .WIDTH (CHROMA_W),
      .ADDR_W(LINE_AW)
  ) u_chroma_line (
      .clk  (clk),
      .en   (chroma_en),
      .we   (wb_write),
      .addr (line_addr),
      .wdata(wb_chroma_q),
      .rdata(chroma_rdata)
  );

  tq_ram_sp #(
      .DEPTH (LINE_DEPTH),
      .WIDTH (CI_W),
      .ADDR_W(LINE_AW)
  ) u_info_line (
      .clk  (clk),
      .en   (line_en),
      .we   (wb_write),
      .addr (line_addr),
      .wdata(wb_info_q),
      .rdata(info_rdata)
  );

  // A slot counts only if its own picture wrote it, which the stored row tag alone cannot tell
  // once a picture of the same parity has gone by. One vector per parity keeps the last MB of a
  // picture correct after the next picture has started.
  // The fetch reads and the write-back read look a slot up by their own address flops, so that
  // the write-back state does not select the address of the lookup.
  wire fetch_parity = slot_row_q[fe_slot_q][TQ_MBY_W];
  wire fetch_written = fetch_parity ? written1_q[fe_addr_q] : written0_q[fe_addr_q];

  // The write-back read takes the flag of the stage-2 MB looked up in the cycle before, when
  // the write-back starts from idle and wb_x_q and wb_info_q load from the stage-2 position.
  // No slot is written in that cycle, so only a picture start of its parity can change the
  // flag, and that clear is applied here. This keeps the 256-way lookup off wb_x_q.
  wire s2_parity = s2_row_q[ROW_TAG_W-1];
  wire s2_written = s2_parity ? written1_q[s2_mbx_q] : written0_q[s2_mbx_q];
  wire s2_cleared = pic_start & (parity == s2_parity);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written0_q   <= {LINE_DEPTH{1'b0}};
      written1_q   <= {LINE_DEPTH{1'b0}};
      rd_written_q <= 1'b0;
    end else begin
      rd_written_q <= fetch_written;
      if (pic_start & ~parity) begin
        written0_q <= {LINE_DEPTH{1'b0}};
      end
      if (pic_start & parity) begin
        written1_q <= {LINE_DEPTH{1'b0}};
      end
      if (wb_write & ~wb_parity) begin
        written0_q[wb_x_q] <= 1'b1;
      end
      if (wb_write & wb_parity) begin
        written1_q[wb_x_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch buffers
  // ---------------------------------------------------------------------------
  reg [LUMA_W-1:0] top_y_q[0:SLOTS-1];
  reg [CHROMA_W-1:0] top_c_q[0:SLOTS-1];
  reg [DATA_W-1:0] top_info_q[0:SLOTS-1];
  reg [TR_W-1:0] tr_y_q[0:SLOTS-1];
  reg [TQ_KIND_W-1:0] tr_kind_q[0:SLOTS-1];
  reg [TQ_MVP_W-1:0] tr_mv_q[0:SLOTS-1];
  reg [CORNER_W-1:0] tl_q[0:SLOTS-1];

  wire [ROW_TAG_W-1:0] rd_above = slot_above_q[rd_slot_q];
  wire rd_match = rd_written_q & (info_rdata[CI_TAG_LSB+:ROW_TAG_W] == rd_above);
  wire [CORNER_W-1:0] rd_corner = {
    luma_rdata[SAMPLE_LAST+:PIX],
    chroma_rdata[CB_LAST+:PIX],
    chroma_rdata[CR_LAST+:PIX],
    info_rdata[CI_KIND_LSB+:TQ_KIND_W],
    info_rdata[MV_LAST+:TQ_MVP_W]
  };

  // A slot whose fetch ran ahead of this write-back takes the new row directly. Stage 1 gets
  // ahead of stage 2 only when MBs in between were dropped.
  wire [POS_TAG_W-1:0] wb_pos = {wb_info_q[CI_TAG_LSB+:ROW_TAG_W], wb_x_q};
  wire [CORNER_W-1:0] wb_corner = {
    wb_luma_q[SAMPLE_LAST+:PIX],
    wb_chroma_q[CB_LAST+:PIX],
    wb_chroma_q[CR_LAST+:PIX],
    wb_info_q[CI_KIND_LSB+:TQ_KIND_W],
    wb_info_q[MV_LAST+:TQ_MVP_W]
  };
  wire [SLOTS-1:0] forward_b;
  wire [SLOTS-1:0] forward_c;
  wire [SLOTS-1:0] forward_d;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_forward
      assign forward_b[g] = wb_write & slot_geom_q[g][TQ_AV_TOP] &
          (wb_pos == {slot_above_q[g], slot_mbx_q[g]});
      assign forward_c[g] = wb_write & slot_geom_q[g][TQ_AV_TOPRIGHT] &
          (wb_pos == {slot_above_q[g], slot_mbx_q[g] + 8'd1});
      assign forward_d[g] = wb_write & slot_geom_q[g][TQ_AV_TOPLEFT] &
          (wb_pos == {slot_above_q[g], slot_left_q[g][TQ_MBX_W-1:0]});
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_top_q) begin
      top_y_q[rd_slot_q]    <= luma_rdata;
      top_c_q[rd_slot_q]    <= chroma_rdata;
      top_info_q[rd_slot_q] <= info_rdata[DATA_W-1:0];
    end
    if (rd_topright_q) begin
      tr_y_q[rd_slot_q]    <= luma_rdata[TR_W-1:0];
      tr_kind_q[rd_slot_q] <= info_rdata[CI_KIND_LSB+:TQ_KIND_W];
      tr_mv_q[rd_slot_q]   <= info_rdata[CI_MV_LSB+:TQ_MVP_W];
    end
    if (rd_topleft_q) begin
      tl_q[rd_slot_q] <= rd_corner;
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (forward_b[i]) begin
        top_y_q[i]    <= wb_luma_q;
        top_c_q[i]    <= wb_chroma_q;
        top_info_q[i] <= wb_info_q[DATA_W-1:0];
      end
      if (forward_c[i]) begin
        tr_y_q[i]    <= wb_luma_q[TR_W-1:0];
        tr_kind_q[i] <= wb_info_q[CI_KIND_LSB+:TQ_KIND_W];
        tr_mv_q[i]   <= wb_info_q[CI_MV_LSB+:TQ_MVP_W];
      end
      if (forward_d[i]) begin
        tl_q[i] <= wb_corner;
      end
    end
  end

  // A neighbor counts only when the row above holds its write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_ok_q      <= {SLOTS{1'b0}};
      topright_ok_q <= {SLOTS{1'b0}};
      topleft_ok_q  <= {SLOTS{1'b0}};
    end else begin
      top_ok_q      <= top_ok_q | forward_b;
      topright_ok_q <= topright_ok_q | forward_c;
      topleft_ok_q  <= topleft_ok_q | forward_d;
      if (rd_top_q) top_ok_q[rd_slot_q] <= rd_match;
      if (rd_topright_q) topright_ok_q[rd_slot_q] <= rd_match;
      if (rd_topleft_q) topleft_ok_q[rd_slot_q] <= rd_match;
      if (pre_s1_start) begin
        top_ok_q[pre_s1_slot]      <= 1'b0;
        topright_ok_q[pre_s1_slot] <= 1'b0;
        topleft_ok_q[pre_s1_slot]  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back, corner and left context
  // ---------------------------------------------------------------------------
  reg [CORNER_W-1:0] corner_q;
  reg [POS_TAG_W-1:0] corner_tag_q;
  reg corner_ok_q;
  reg corner_written_q;
  reg wb_written_q;

  reg [LUMA_W-1:0] left_y_q;
  reg [CROW_W-1:0] left_cb_q;
  reg [CROW_W-1:0] left_cr_q;
  reg [DATA_W-1:0] left_info_q;
  reg [POS_TAG_W-1:0] left_tag_q;
  reg left_ok_q;

  wire [DATA_W-1:0] wb_bottom_info = {
    cost_wb_kind,
    cost_wb_mv[12*TQ_MVP_W+:MVROW_W],
    cost_wb_nz_cr[2*TQ_NZ_BITS+:NZC_W],
    cost_wb_nz_cb[2*TQ_NZ_BITS+:NZC_W],
    cost_wb_nz[12*TQ_NZ_BITS+:NZROW_W],
    cost_wb_i4mode[12*TQ_I4MODE_W+:I4ROW_W]
  };

  wire [DATA_W-1:0] wb_right_info = {
    cost_wb_kind,
    cost_wb_mv[15*TQ_MVP_W+:TQ_MVP_W],
    cost_wb_mv[11*TQ_MVP_W+:TQ_MVP_W],
    cost_wb_mv[7*TQ_MVP_W+:TQ_MVP_W],
    cost_wb_mv[3*TQ_MVP_W+:TQ_MVP_W],
    cost_wb_nz_cr[3*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz_cr[1*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz_cb[3*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz_cb[1*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz[15*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz[11*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz[7*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_nz[3*TQ_NZ_BITS+:TQ_NZ_BITS],
    cost_wb_i4mode[15*TQ_I4MODE_W+:TQ_I4MODE_W],
    cost_wb_i4mode[11*TQ_I4MODE_W+:TQ_I4MODE_W],
    cost_wb_i4mode[7*TQ_I4MODE_W+:TQ_I4MODE_W],
    cost_wb_i4mode[3*TQ_I4MODE_W+:TQ_I4MODE_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_state_q       <= WB_IDLE;
      wb_x_q           <= 8'd0;
      s2_slot_q        <= 1'b0;
      mb_start_q       <= 1'b0;
      s2_mbx_q         <= 8'd0;
      s2_row_q         <= {ROW_TAG_W{1'b0}};
      left_tag_q       <= {POS_TAG_W{1'b0}};
      left_ok_q        <= 1'b0;
      corner_tag_q     <= {POS_TAG_W{1'b0}};
      corner_ok_q      <= 1'b0;
      corner_written_q <= 1'b0;
      wb_written_q     <= 1'b0;
    end else begin
      s2_slot_q  <= pre_s2_slot_ws;
      mb_start_q <= cost_mb_start_next;
      if (mb_start_q) begin
        s2_mbx_q <= slot_mbx_q[s2_slot_q];
        s2_row_q <= slot_row_q[s2_slot_q];
      end

      case (wb_state_q)
        WB_IDLE: begin
          if (cost_wb_valid) begin
            wb_state_q <= WB_READ;
            wb_x_q     <= s2_mbx_q;
          end
        end
        WB_READ: wb_state_q <= WB_WRITE;
        default: wb_state_q <= WB_IDLE;
      endcase

      wb_written_q <= s2_written & ~s2_cleared;
      if (wb_read) begin
        corner_written_q <= wb_written_q;
      end

      // Tags of the left and corner contexts, dropped when a picture of their parity starts
      if (cost_wb_valid) begin
        left_tag_q <= {s2_row_q, s2_mbx_q};
        left_ok_q  <= 1'b1;
      end else if (pic_start & (left_tag_q[POS_TAG_W-1] == parity)) begin
        left_ok_q <= 1'b0;
      end
      if (wb_write) begin
        corner_tag_q <= {info_rdata[CI_TAG_LSB+:ROW_TAG_W], wb_x_q};
        corner_ok_q  <= corner_written_q;
      end else if (pic_start & (corner_tag_q[POS_TAG_W-1] == parity)) begin
        corner_ok_q <= 1'b0;
      end
    end
  end

  assign nbr_wb_busy = (wb_state_q != WB_IDLE);

  always @(posedge clk) begin
    if (cost_wb_valid) begin
      wb_luma_q   <= pool_wb_bottom_y;
      wb_chroma_q <= {pool_wb_bottom_cr, pool_wb_bottom_cb};
      wb_info_q   <= {s2_row_q, wb_bottom_info};
      left_y_q    <= pool_wb_right_y;
      left_cb_q   <= pool_wb_right_cb;
      left_cr_q   <= pool_wb_right_cr;
      left_info_q <= wb_right_info;
    end

    // Old slot contents arrive in the write cycle
    if (wb_write) begin
      corner_q <= rd_corner;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage-2 context
  // ---------------------------------------------------------------------------
  // The context is registered from the state and slot of the next cycle, so that every
  // nbr_* output comes from a flop. Each next_* term repeats the update of its register, but
  // for the stage-1 start noted below.
  localparam integer CTX_W = 4 + 3 * LUMA_W + TR_W + 2 * CROW_W + 2 * DATA_W + TQ_KIND_W +
      TQ_MVP_W + CORNER_W;

  wire sel = pre_s2_slot_ws;
  wire rd_sel = (rd_slot_q == sel);
  wire pic_clear_left = pic_start & (left_tag_q[POS_TAG_W-1] == parity);
  wire pic_clear_corner = pic_start & (corner_tag_q[POS_TAG_W-1] == parity);

  // Slot position. A stage-1 start never falls in the cycle before a stage-2 start of the same
  // slot, because stage 2 takes only a filled slot. The slot fields are read without the
  // start's update, which keeps the position compares of stage 1 off the context flops.
  wire [GEOM_W-1:0] next_geom = slot_geom_q[sel];
  wire [ROW_TAG_W-1:0] next_above = slot_above_q[sel];
  wire [POS_TAG_W-1:0] next_left = slot_left_q[sel];

  // Top, top-right and top-left buffers
  wire next_top_ok = (rd_top_q & rd_sel) ? rd_match : (top_ok_q[sel] | forward_b[sel]);
  wire next_topright_ok = (rd_topright_q & rd_sel) ? rd_match :
      (topright_ok_q[sel] | forward_c[sel]);
  wire next_topleft_ok = (rd_topleft_q & rd_sel) ? rd_match : (topleft_ok_q[sel] | forward_d[sel]);

  wire [LUMA_W-1:0] next_top_y = forward_b[sel] ? wb_luma_q :
      (rd_top_q & rd_sel) ? luma_rdata : top_y_q[sel];
  wire [CHROMA_W-1:0] next_top_c = forward_b[sel] ? wb_chroma_q :
      (rd_top_q & rd_sel) ? chroma_rdata : top_c_q[sel];
  wire [DATA_W-1:0] next_top_info = forward_b[sel] ? wb_info_q[DATA_W-1:0] :
      (rd_top_q & rd_sel) ? info_rdata[DATA_W-1:0] : top_info_q[sel];
  wire [TR_W-1:0] next_tr_y = forward_c[sel] ? wb_luma_q[TR_W-1:0] :
      (rd_topright_q & rd_sel) ? luma_rdata[TR_W-1:0] : tr_y_q[sel];
  wire [TQ_KIND_W-1:0] next_tr_kind = forward_c[sel] ? wb_info_q[CI_KIND_LSB+:TQ_KIND_W] :
      (rd_topright_q & rd_sel) ? info_rdata[CI_KIND_LSB+:TQ_KIND_W] : tr_kind_q[sel];
  wire [TQ_MVP_W-1:0] next_tr_mv = forward_c[sel] ? wb_info_q[CI_MV_LSB+:TQ_MVP_W] :
      (rd_topright_q & rd_sel) ? info_rdata[CI_MV_LSB+:TQ_MVP_W] : tr_mv_q[sel];
  wire [CORNER_W-1:0] next_tl = forward_d[sel] ? wb_corner :
      (rd_topleft_q & rd_sel) ? rd_corner : tl_q[sel];

  // Left context
  wire [LUMA_W-1:0] next_left_y = cost_wb_valid ? pool_wb_right_y : left_y_q;
  wire [CROW_W-1:0] next_left_cb = cost_wb_valid ? pool_wb_right_cb : left_cb_q;
  wire [CROW_W-1:0] next_left_cr = cost_wb_valid ? pool_wb_right_cr : left_cr_q;
  wire [DATA_W-1:0] next_left_info = cost_wb_valid ? wb_right_info : left_info_q;
  wire [POS_TAG_W-1:0] next_left_tag = cost_wb_valid ? {s2_row_q, s2_mbx_q} : left_tag_q;
  wire next_left_ok = cost_wb_valid | (left_ok_q & ~pic_clear_left);

  // Corner of the previous write-back
  wire [CORNER_W-1:0] next_corner = wb_write ? rd_corner : corner_q;
  wire [POS_TAG_W-1:0] next_corner_tag = wb_write ?
      {info_rdata[CI_TAG_LSB+:ROW_TAG_W], wb_x_q} : corner_tag_q;
  wire next_corner_ok = wb_write ? corner_written_q : (corner_ok_q & ~pic_clear_corner);

  // The corner comes from the previous write-back, or from the fetch when that MB never wrote
  wire corner_hit = next_corner_ok & (next_corner_tag == {next_above, next_left[TQ_MBX_W-1:0]});
  wire live_a = next_geom[TQ_AV_LEFT] & next_left_ok & (next_left_tag == next_left);
  wire live_b = next_top_ok;
  wire live_c = next_topright_ok;
  wire live_d = next_geom[TQ_AV_TOPLEFT] & (corner_hit | next_topleft_ok);
  wire [CORNER_W-1:0] live_corner = corner_hit ? next_corner : next_tl;

  // Fields of unavailable neighbors read as zero
  wire [CTX_W-1:0] ctx_next = {
    live_c,
    live_d,
    live_b,
    live_a,
    next_top_y & {LUMA_W{live_b}},
    next_top_c & {CHROMA_W{live_b}},
    next_top_info & {DATA_W{live_b}},
    next_tr_y & {TR_W{live_c}},
    next_tr_kind & {TQ_KIND_W{live_c}},
    next_tr_mv & {TQ_MVP_W{live_c}},
    next_left_y & {LUMA_W{live_a}},
    next_left_cb & {CROW_W{live_a}},
    next_left_cr & {CROW_W{live_a}},
    next_left_info & {DATA_W{live_a}},
    live_corner & {CORNER_W{live_d}}
  };

  reg [CTX_W-1:0] ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= {CTX_W{1'b0}};
    end else if (cost_mb_start_next) begin
      ctx_q <= ctx_next;
    end
  end

  wire [ CTX_W-1:0] ctx = ctx_q;

  wire [LUMA_W-1:0] ctx_top_c;
  wire [DATA_W-1:0] ctx_top_info;
  wire [DATA_W-1:0] ctx_left_info;

  assign {
    nbr_avail,
    nbr_top_y,
    ctx_top_c,
    ctx_top_info,
    nbr_topright_y,
    nbr_topright_kind,
    nbr_topright_mv,
    nbr_left_y,
    nbr_left_cb,
    nbr_left_cr,
    ctx_left_info,
    nbr_topleft_y,
    nbr_topleft_cb,
    nbr_topleft_cr,
    nbr_topleft_kind,
    nbr_topleft_mv
  } = ctx;

  assign nbr_top_cb = ctx_top_c[CROW_W-1:0];
  assign nbr_top_cr = ctx_top_c[CHROMA_W-1:CROW_W];

  assign nbr_top_i4mode = ctx_top_info[CI_I4_LSB+:I4ROW_W];
  assign nbr_top_nz = ctx_top_info[CI_NZ_LSB+:NZROW_W];
  assign nbr_top_nz_cb = ctx_top_info[CI_NZCB_LSB+:NZC_W];
  assign nbr_top_nz_cr = ctx_top_info[CI_NZCR_LSB+:NZC_W];
  assign nbr_top_mv = ctx_top_info[CI_MV_LSB+:MVROW_W];
  assign nbr_top_kind = ctx_top_info[CI_KIND_LSB+:TQ_KIND_W];

  assign nbr_left_i4mode = ctx_left_info[CI_I4_LSB+:I4ROW_W];
  assign nbr_left_nz = ctx_left_info[CI_NZ_LSB+:NZROW_W];
  assign nbr_left_nz_cb = ctx_left_info[CI_NZCB_LSB+:NZC_W];
  assign nbr_left_nz_cr = ctx_left_info[CI_NZCR_LSB+:NZC_W];
  assign nbr_left_mv = ctx_left_info[CI_MV_LSB+:MVROW_W];
  assign nbr_left_kind = ctx_left_info[CI_KIND_LSB+:TQ_KIND_W];

endmodule
