// =============================================================================
// tq_ipred.v : luma and chroma intra predictor
// =============================================================================

module tq_ipred (
    clk,
    rst_n,
    cost_mb_start,
    nbr_avail,
    nbr_top_y,
    nbr_topright_y,
    nbr_topleft_y,
    nbr_left_y,
    nbr_top_cb,
    nbr_top_cr,
    nbr_left_cb,
    nbr_left_cr,
    nbr_topleft_cb,
    nbr_topleft_cr,
    ipred_ready,
    cost_ipl_valid,
    cost_ipl_i16,
    cost_ipl_mode,
    cost_ipl_blk,
    ipred_l_valid,
    ipred_l_pred,
    cost_ip_commit,
    cost_ip_commit_blk,
    cost_ip_commit_rec,
    inter_ipc_valid,
    inter_ipc_mode,
    inter_ipc_blk,
    ipred_c_valid,
    ipred_c_pred
);

  // The shared definitions are included whole, so most of them go unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer TERM_W = 17;
  localparam integer TERM_LEVELS = 5;
  localparam integer SETUP_N = 5;
  localparam integer LUMA_SIZE = 16;
  localparam integer CHROMA_SIZE = 8;
  localparam integer CROW_W = CHROMA_SIZE * TQ_PIX_BITS;
  localparam integer LUMA_SCALE = 5;
  localparam integer CHROMA_SCALE = 34;

  input wire clk;
  input wire rst_n;

  // context
  input wire cost_mb_start;
  input wire [3:0] nbr_avail;
  input wire [TQ_BLK_W-1:0] nbr_top_y;
  input wire [4*TQ_PIX_BITS-1:0] nbr_topright_y;
  input wire [TQ_PIX_BITS-1:0] nbr_topleft_y;
  input wire [TQ_BLK_W-1:0] nbr_left_y;
  input wire [CROW_W-1:0] nbr_top_cb;
  input wire [CROW_W-1:0] nbr_top_cr;
  input wire [CROW_W-1:0] nbr_left_cb;
  input wire [CROW_W-1:0] nbr_left_cr;
  input wire [TQ_PIX_BITS-1:0] nbr_topleft_cb;
  input wire [TQ_PIX_BITS-1:0] nbr_topleft_cr;
  output reg ipred_ready;

  // luma requests
  input wire cost_ipl_valid;
  input wire cost_ipl_i16;
  input wire [TQ_I4MODE_W-1:0] cost_ipl_mode;
  // The blocks arrive in a fixed order, which the predictor counts itself, so
  // the block indices here and of the commits are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] cost_ipl_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg ipred_l_valid;
  output reg [TQ_BLK_W-1:0] ipred_l_pred;

  // committed I4 blocks
  input wire cost_ip_commit;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] cost_ip_commit_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TQ_BLK_W-1:0] cost_ip_commit_rec;

  // chroma requests
  input wire inter_ipc_valid;
  input wire [1:0] inter_ipc_mode;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] inter_ipc_blk;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg ipred_c_valid;
  output reg [TQ_BLK_W-1:0] ipred_c_pred;

  // ---------------------------------------------------------------------------
  // Per-MB setup pipeline
  // ---------------------------------------------------------------------------
  // A new cost_mb_start restarts the pipeline, so a setup still in flight for
  // the previous MB never raises ipred_ready. Its late loads are harmless
  // because the new setup overwrites every stage in order.
  reg [SETUP_N-1:0] setup_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid <= {SETUP_N{1'b0}};
      ipred_ready <= 1'b0;
    end else if (cost_mb_start) begin
      setup_valid <= {{(SETUP_N - 1) {1'b0}}, 1'b1};
      ipred_ready <= 1'b0;
    end else begin
      setup_valid <= {setup_valid[SETUP_N-2:0], 1'b0};
      if (setup_valid[SETUP_N-2]) begin
        ipred_ready <= 1'b1;
      end
    end
  end

  wire load_p1 = cost_mb_start;
  wire load_p2 = setup_valid[0];
  wire load_p3 = setup_valid[1];
  wire load_p4 = setup_valid[2];
  wire load_p5 = setup_valid[3];

  // The plane terms load in the cycle before ipred_ready rises, so a request in
  // that first ready cycle, always block 0, reads them from their own flops
  reg  terms_direct;

  // The chroma copy also drops on an MB start in the load cycle, after which
  // no request can come before the next setup. That difference keeps synthesis
  // from joining the two flops, and halves the fan-out of each.
  reg  chroma_direct;

  // The chroma row terms have a copy of their own, cleared by ipred_ready, which is low in
  // every load cycle. It differs from chroma_direct only after an MB start in the load cycle,
  // so synthesis keeps it apart and each copy drives 68 selects.
  reg  chroma_row_direct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terms_direct      <= 1'b0;
      chroma_direct     <= 1'b0;
      chroma_row_direct <= 1'b0;
    end else begin
      terms_direct      <= load_p5;
      chroma_direct     <= load_p5 & ~cost_mb_start;
      chroma_row_direct <= load_p5 & ~ipred_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // DC values and plane terms
  // ---------------------------------------------------------------------------
  wire [                   7:0] dc_y;
  wire [                  63:0] dc_c;
  wire [  LUMA_SIZE*TERM_W-1:0] column_y;
  wire [  LUMA_SIZE*TERM_W-1:0] row_y;
  wire [CHROMA_SIZE*TERM_W-1:0] column_cb;
  wire [CHROMA_SIZE*TERM_W-1:0] row_cb;
  wire [CHROMA_SIZE*TERM_W-1:0] column_cr;
  wire [CHROMA_SIZE*TERM_W-1:0] row_cr;

  tq_ipred_dc u_dc (
      .clk    (clk),
      .load_p1(load_p1),
      .load_p2(load_p2),
      .load_p3(load_p3),
      .avail  (nbr_avail),
      .top_y  (nbr_top_y),
      .left_y (nbr_left_y),
      .top_cb (nbr_top_cb),
      .top_cr (nbr_top_cr),
      .left_cb(nbr_left_cb),
      .left_cr(nbr_left_cr),
      .dc_y   (dc_y),
      .dc_c   (dc_c)
  );

  tq_ipred_plane #(
      .SIZE  (LUMA_SIZE),
      .SCALE (LUMA_SCALE),
      .TERM_W(TERM_W)
  ) u_plane_y (
      .clk        (clk),
      .load_p1    (load_p1),
      .load_p2    (load_p2),
      .load_p3    (load_p3),
      .load_p4    (load_p4),
      .load_p5    (load_p5),
      .top        (nbr_top_y),
      .left       (nbr_left_y),
      .topleft    (nbr_topleft_y),
      .column_term(column_y),
      .row_base   (row_y)
  );

  tq_ipred_plane #(
      .SIZE  (CHROMA_SIZE),
      .SCALE (CHROMA_SCALE),
      .TERM_W(TERM_W)
  ) u_plane_cb (
      .clk        (clk),
      .load_p1    (load_p1),
      .load_p2    (load_p2),
      .load_p3    (load_p3),
      .load_p4    (load_p4),
      .load_p5    (load_p5),
      .top        (nbr_top_cb),
      .left       (nbr_left_cb),
      .topleft    (nbr_topleft_cb),
      .column_term(column_cb),
      .row_base   (row_cb)
  );

  tq_ipred_plane #(
      .SIZE  (CHROMA_SIZE),
      .SCALE (CHROMA_SCALE),
      .TERM_W(TERM_W)
  ) u_plane_cr (
      .clk        (clk),
      .load_p1    (load_p1),
      .load_p2    (load_p2),
      .load_p3    (load_p3),
      .load_p4    (load_p4),
      .load_p5    (load_p5),
      .top        (nbr_top_cr),
      .left       (nbr_left_cr),
      .topleft    (nbr_topleft_cr),
      .column_term(column_cr),
      .row_base   (row_cr)
  );

  // ---------------------------------------------------------------------------
  // Plane sample: (row base + column term) >> 5, clipped to 0..255
  // ---------------------------------------------------------------------------
  function [7:0] plane_clip;
    // The low bits of the sum drop in the shift
    /* verilator lint_off UNUSEDSIGNAL */
    input [TERM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (total[TERM_W-1]) begin
        plane_clip = 8'd0;
      end else if (|total[TERM_W-2:13]) begin
        plane_clip = 8'd255;
      end else begin
        plane_clip = total[12:5];
      end
    end
  endfunction

  // Four consecutive terms starting at column or row 4 x index, by a one-hot
  // index
  function [4*TERM_W-1:0] pick_hot;
    input [LUMA_SIZE*TERM_W-1:0] terms;
    input [3:0] hot;
    integer group;
    begin
      pick_hot = {4 * TERM_W{1'b0}};
      for (group = 0; group < 4; group = group + 1) begin
        pick_hot = pick_hot | (terms[group*4*TERM_W+:4*TERM_W] & {4 * TERM_W{hot[group]}});
      end
    end
  endfunction

  // Four samples starting at 4 x index, by a one-hot index
  function [31:0] pick_line_hot;
    input [TQ_BLK_W-1:0] line;
    input [3:0] hot;
    integer group;
    begin
      pick_line_hot = 32'd0;
      for (group = 0; group < 4; group = group + 1) begin
        pick_line_hot = pick_line_hot | (line[group*32+:32] & {32{hot[group]}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Luma 4x4
  // ---------------------------------------------------------------------------
  wire [TQ_BLK_W-1:0] i4_pred;

  tq_ipred_i4 u_i4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mb_start  (cost_mb_start),
      .commit    (cost_ip_commit),
      .commit_rec(cost_ip_commit_rec),
      .avail     (nbr_avail),
      .top_y     (nbr_top_y),
      .topright_y(nbr_topright_y),
      .topleft_y (nbr_topleft_y),
      .left_y    (nbr_left_y),
      .mode      (cost_ipl_mode),
      .pred      (i4_pred)
  );

  // ---------------------------------------------------------------------------
  // Luma 16x16, one 4x4 block of it
  // ---------------------------------------------------------------------------
  // The I16 requests of a mode come in raster order, 16 blocks each, so the
  // samples and plane terms of the next block are selected a cycle ahead
  reg  [3:0] i16_raster;
  wire       i16_request = cost_ipl_valid & cost_ipl_i16;
  wire [3:0] i16_after = i16_raster + 4'd1;
  wire [3:0] i16_ahead = i16_request ? i16_after : i16_raster;
  wire [1:0] stay_x = i16_raster[1:0];
  wire [1:0] step_x = i16_after[1:0];

  // The plane terms are picked by one-hot copies of the count, with the row
  // after a step kept ready, so that no increment or decode drives those
  // wide selects
  reg  [3:0] i16_column_hot;
  reg  [3:0] i16_row_hot;
  reg  [3:0] i16_row_step_hot;
  wire [3:0] i16_column_step_hot = {i16_column_hot[2:0], i16_column_hot[3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i16_raster       <= 4'd0;
      i16_column_hot   <= 4'b0001;
      i16_row_hot      <= 4'b0001;
      i16_row_step_hot <= 4'b0001;
    end else if (cost_mb_start) begin
      i16_raster       <= 4'd0;
      i16_column_hot   <= 4'b0001;
      i16_row_hot      <= 4'b0001;
      i16_row_step_hot <= 4'b0001;
    end else begin
      i16_raster <= i16_ahead;
      if (i16_request) begin
        i16_column_hot <= i16_column_step_hot;
        i16_row_hot <= i16_row_step_hot;
        i16_row_step_hot <= i16_column_hot[2] ?
            {i16_row_step_hot[2:0], i16_row_step_hot[3]} : i16_row_step_hot;
      end
    end
  end

  reg [31:0] luma_top_q;
  reg [31:0] luma_left_q;
  reg [4*TERM_W-1:0] luma_column_q;
  reg [4*TERM_W-1:0] luma_row_q;

  wire [4*TERM_W-1:0] column_stay = pick_hot(column_y, i16_column_hot);
  wire [4*TERM_W-1:0] column_step = pick_hot(column_y, i16_column_step_hot);
  wire [4*TERM_W-1:0] row_stay = pick_hot(row_y, i16_row_hot);
  wire [4*TERM_W-1:0] row_step = pick_hot(row_y, i16_row_step_hot);

  // The left samples follow the one-hot row flops. Selected from the count,
  // synthesis folded the request into the row's carry and put it ahead of
  // the 32 wide selects.
  wire [31:0] left_stay = pick_line_hot(nbr_left_y, i16_row_hot);
  wire [31:0] left_step = pick_line_hot(nbr_left_y, i16_row_step_hot);

  // Both candidates are selected by the count alone, and the request picks
  // one of them last, to keep its fan-out off the selects
  always @(posedge clk) begin
    luma_top_q <= i16_request ? nbr_top_y[{step_x, 5'd0}+:32] : nbr_top_y[{stay_x, 5'd0}+:32];
    luma_left_q <= i16_request ? left_step : left_stay;
    luma_column_q <= i16_request ? column_step : column_stay;
    luma_row_q <= i16_request ? row_step : row_stay;
  end

  wire [ 4*TERM_W-1:0] luma_column = terms_direct ? column_y[0+:4*TERM_W] : luma_column_q;
  wire [ 4*TERM_W-1:0] luma_row = terms_direct ? row_y[0+:4*TERM_W] : luma_row_q;

  wire [16*TERM_W-1:0] luma_plane;

  genvar px;
  genvar py;
  generate
    for (py = 0; py < 4; py = py + 1) begin : g_luma_plane_row
      for (px = 0; px < 4; px = px + 1) begin : g_luma_plane_col
        tq_add_prefix #(
            .WIDTH (TERM_W),
            .LEVELS(TERM_LEVELS)
        ) u_sum (
            .a  (luma_row[TERM_W*py+:TERM_W]),
            .b  (luma_column[TERM_W*px+:TERM_W]),
            .sum(luma_plane[TERM_W*(4*py+px)+:TERM_W])
        );
      end
    end
  endgenerate

  reg     [TQ_BLK_W-1:0] i16_pred;

  integer                i;
  integer                j;
  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      for (i = 0; i < 4; i = i + 1) begin
        case (cost_ipl_mode[1:0])
          TQ_I16_V:  i16_pred[8*(4*j+i)+:8] = luma_top_q[8*i+:8];
          TQ_I16_H:  i16_pred[8*(4*j+i)+:8] = luma_left_q[8*j+:8];
          TQ_I16_DC: i16_pred[8*(4*j+i)+:8] = dc_y;
          // plane
          default:   i16_pred[8*(4*j+i)+:8] = plane_clip(luma_plane[TERM_W*(4*j+i)+:TERM_W]);
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Luma output
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ipred_l_valid <= 1'b0;
    end else begin
      ipred_l_valid <= cost_ipl_valid;
    end
  end

  // The block loads in every cycle and counts only with ipred_l_valid. A load
  // enable would put the fan-out of the request flop in front of all 128 bits.
  always @(posedge clk) begin
    ipred_l_pred <= cost_ipl_i16 ? i16_pred : i4_pred;
  end

  // ---------------------------------------------------------------------------
  // Chroma, one 4x4 block of Cb or Cr
  // ---------------------------------------------------------------------------
  // A chroma job requests blocks 0 to 7 in order, so the next block is
  // selected a cycle ahead, as for I16. The next block has a count flop of
  // its own. With both selects driven from one count, synthesis moved the
  // request in front of them as a single select of 208 bits.
  reg [2:0] chroma_blk;
  reg [2:0] chroma_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chroma_blk  <= 3'd0;
      chroma_next <= 3'd1;
    end else if (cost_mb_start) begin
      chroma_blk  <= 3'd0;
      chroma_next <= 3'd1;
    end else if (inter_ipc_valid) begin
      chroma_blk  <= chroma_next;
      chroma_next <= chroma_next + 3'd1;
    end
  end

  // Samples, plane terms and DC of one chroma block
  function [2*32+2*4*TERM_W+8-1:0] chroma_terms;
    input [2:0] blk;
    input [63:0] top_cb;
    input [63:0] top_cr;
    input [63:0] left_cb;
    input [63:0] left_cr;
    input [8*TERM_W-1:0] terms_column_cb;
    input [8*TERM_W-1:0] terms_column_cr;
    input [8*TERM_W-1:0] terms_row_cb;
    input [8*TERM_W-1:0] terms_row_cr;
    input [63:0] dc;
    reg [63:0] top_line;
    reg [63:0] left_line;
    reg [8*TERM_W-1:0] column_line;
    reg [8*TERM_W-1:0] row_line;
    begin
      top_line = blk[2] ? top_cr : top_cb;
      left_line = blk[2] ? left_cr : left_cb;
      column_line = blk[2] ? terms_column_cr : terms_column_cb;
      row_line = blk[2] ? terms_row_cr : terms_row_cb;
      chroma_terms = {
        top_line[{blk[0], 5'd0}+:32],
        left_line[{blk[1], 5'd0}+:32],
        column_line[{blk[0], 2'd0}*TERM_W+:4*TERM_W],
        row_line[{blk[1], 2'd0}*TERM_W+:4*TERM_W],
        dc[{blk, 3'd0}+:8]
      };
    end
  endfunction

  wire [2*32+2*4*TERM_W+8-1:0] chroma_stay = chroma_terms(
      chroma_blk,
      nbr_top_cb,
      nbr_top_cr,
      nbr_left_cb,
      nbr_left_cr,
      column_cb,
      column_cr,
      row_cb,
      row_cr,
      dc_c
  );
  wire [2*32+2*4*TERM_W+8-1:0] chroma_step = chroma_terms(
      chroma_next,
      nbr_top_cb,
      nbr_top_cr,
      nbr_left_cb,
      nbr_left_cr,
      column_cb,
      column_cr,
      row_cb,
      row_cr,
      dc_c
  );

  reg [31:0] chroma_top_q;
  reg [31:0] chroma_left_q;
  reg [4*TERM_W-1:0] chroma_column_q;
  reg [4*TERM_W-1:0] chroma_row_q;
  reg [7:0] chroma_dc_q;

  // As for I16, the request picks between the two selects last
  always @(posedge clk) begin
    {chroma_top_q, chroma_left_q, chroma_column_q, chroma_row_q, chroma_dc_q} <=
        inter_ipc_valid ? chroma_step : chroma_stay;
  end

  wire [ 4*TERM_W-1:0] chroma_column = chroma_direct ? column_cb[0+:4*TERM_W] : chroma_column_q;
  wire [ 4*TERM_W-1:0] chroma_row = chroma_row_direct ? row_cb[0+:4*TERM_W] : chroma_row_q;

  wire [16*TERM_W-1:0] chroma_plane;

  generate
    for (py = 0; py < 4; py = py + 1) begin : g_chroma_plane_row
      for (px = 0; px < 4; px = px + 1) begin : g_chroma_plane_col
        tq_add_prefix #(
            .WIDTH (TERM_W),
            .LEVELS(TERM_LEVELS)
        ) u_sum (
            .a  (chroma_row[TERM_W*py+:TERM_W]),
            .b  (chroma_column[TERM_W*px+:TERM_W]),
            .sum(chroma_plane[TERM_W*(4*py+px)+:TERM_W])
        );
      end
    end
  endgenerate

  reg [TQ_BLK_W-1:0] chroma_pred;

  integer cx;
  integer cy;
  always @* begin
    for (cy = 0; cy < 4; cy = cy + 1) begin
      for (cx = 0; cx < 4; cx = cx + 1) begin
        case (inter_ipc_mode)
          TQ_CH_DC: chroma_pred[8*(4*cy+cx)+:8] = chroma_dc_q;
          TQ_CH_H: chroma_pred[8*(4*cy+cx)+:8] = chroma_left_q[8*cy+:8];
          TQ_CH_V: chroma_pred[8*(4*cy+cx)+:8] = chroma_top_q[8*cx+:8];
          // plane
          default: chroma_pred[8*(4*cy+cx)+:8] = plane_clip(chroma_plane[TERM_W*(4*cy+cx)+:TERM_W]);
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chroma output
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ipred_c_valid <= 1'b0;
    end else begin
      ipred_c_valid <= inter_ipc_valid;
    end
  end

  always @(posedge clk) begin
    if (inter_ipc_valid) begin
      ipred_c_pred <= chroma_pred;
    end
  end

endmodule
