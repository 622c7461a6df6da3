// =============================================================================
// tq_inter_issue.v : candidate fetch and second-loop issue arbiter
// =============================================================================

module tq_inter_issue (
    clk,
    rst_n,
    job_go,
    next_ctx,
    next_inter,
    next_idx,
    ctx_inter,
    pre_cand_data,
    dc_valid,
    dc_slot,
    dc_comp,
    inter_cand_rd,
    inter_cand_idx,
    inter_cand_beat,
    inter_ipc_valid,
    inter_ipc_mode,
    inter_ipc_blk,
    issue_active,
    sel_p1,
    sel_p2,
    sel_ctx,
    sel_inter,
    sel_chroma,
    sel_comp_cr,
    sel_blk,
    sel_pred
);

  `include "tq_defs.vh"

  localparam integer BEAT_W = 5;
  localparam integer ROW_W = 128;
  localparam integer GRPS = 8;  // four luma row groups, four chroma half groups
  localparam integer GRP_W = 3;
  localparam integer CHROMA_BEAT0 = 16;  // first chroma beat of a candidate

  input wire clk;
  input wire rst_n;

  // job start
  input wire job_go;
  input wire next_ctx;
  input wire next_inter;
  input wire [1:0] next_idx;
  input wire [1:0] ctx_inter;

  // candidate rows and DC completion
  input wire [TQ_CAND_W-1:0] pre_cand_data;
  input wire dc_valid;
  input wire dc_slot;
  input wire dc_comp;

  // candidate read and chroma predictor request
  output wire inter_cand_rd;
  output wire [1:0] inter_cand_idx;
  output wire [BEAT_W-1:0] inter_cand_beat;
  output wire inter_ipc_valid;
  output wire [1:0] inter_ipc_mode;
  output wire [2:0] inter_ipc_blk;

  // selected operation
  output reg issue_active;
  output wire sel_p1;
  output wire sel_p2;
  output reg sel_ctx;
  output reg sel_inter;
  output reg sel_chroma;
  output reg sel_comp_cr;
  output reg [3:0] sel_blk;
  output reg [TQ_BLK_W-1:0] sel_pred;

  // ---------------------------------------------------------------------------
  // Candidate prediction fetch
  // ---------------------------------------------------------------------------
  // Rows of a candidate are read in order into two row-group buffers: four
  // luma rows give four blocks, two chroma beats give two blocks.
  reg issue_ctx;
  reg issue_inter;
  reg [1:0] issue_idx;
  reg [2:0] issue_count;  // chroma-mode P1 block

  reg fetch_active;
  reg [GRP_W-1:0] fetch_group;
  reg [1:0] fetch_row;
  reg fetch_buf;
  reg fetch_done;  // every group read
  reg read_valid_p1;
  reg read_buf_p1;
  reg [1:0] read_row_p1;
  reg read_last_p1;

  reg [ROW_W-1:0] group_row[0:1][0:3];
  reg [1:0] group_full;
  reg [1:0] group_fill;
  reg [GRP_W-1:0] group_id[0:1];
  reg [1:0] group_block[0:1];
  reg issue_buf;

  wire [1:0] fetch_last_row = fetch_group[2] ? 2'd1 : 2'd3;
  // A group may start filling the buffer whose last block issues this cycle,
  // because its first row is written two cycles later.
  wire issue_frees;
  wire fetch_free = !group_fill[fetch_buf] &&
      (!group_full[fetch_buf] || (issue_frees && (issue_buf == fetch_buf)));
  wire fetch_start = issue_active && issue_inter && !fetch_active && !fetch_done && fetch_free;

  assign inter_cand_rd = fetch_active;
  assign inter_cand_idx = issue_idx;
  assign inter_cand_beat = fetch_group[2] ?
      (CHROMA_BEAT0[BEAT_W-1:0] + {2'b00, fetch_group[1:0], 1'b0} + {3'b000, fetch_row}) :
      {1'b0, fetch_group[1:0], fetch_row};

  // ---------------------------------------------------------------------------
  // Issue arbiter
  // ---------------------------------------------------------------------------
  // Pass 2 of a slot goes first, so the collector frees early; pass 1 of the
  // issuing job fills the remaining cycles.
  reg [2:0] pass2_left[0:3];  // {ctx, comp}
  integer c;

  wire [3:0] pass2_want;
  reg [1:0] pass2_pick;
  reg [2:0] pass2_blk;

  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_p2
      assign pass2_want[gi] = (pass2_left[gi] != 3'd0);
    end
  endgenerate

  always @(*) begin
    pass2_pick = pass2_want[0] ? 2'd0 : pass2_want[1] ? 2'd1 : pass2_want[2] ? 2'd2 : 2'd3;
    pass2_blk  = {pass2_pick[0], 2'b00} + (3'd4 - pass2_left[pass2_pick]);
  end

  // pass 2 of a component after its DC
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < 4; c = c + 1) begin
        pass2_left[c] <= 3'd0;
      end
    end else begin
      if (dc_valid) begin
        pass2_left[{dc_slot, dc_comp}] <= 3'd4;
      end
      if (sel_p2) begin
        pass2_left[pass2_pick] <= pass2_left[pass2_pick] - 1'b1;
      end
    end
  end

  assign sel_p2 = |pass2_want;
  wire p1_ready = issue_active && (issue_inter ? group_full[issue_buf] : 1'b1);
  assign sel_p1 = !sel_p2 && p1_ready;

  // block of the group buffer being issued
  wire [GRP_W-1:0] cur_group = group_id[issue_buf];
  wire [1:0] cur_block = group_block[issue_buf];
  wire cur_chroma = cur_group[2];
  wire [1:0] cur_last_block = cur_chroma ? 2'd1 : 2'd3;
  reg [TQ_BLK_W-1:0] buf_pred[0:1];
  integer y;
  integer k;

  // Each buffer picks its own block first, so issue_buf selects only the
  // two finished blocks and not every row of both buffers.
  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      for (y = 0; y < 4; y = y + 1) begin
        if (group_id[k][2]) begin
          buf_pred[k][32*y+:32] = group_row[k][y>>1][64*(y&1)+32*group_block[k][0]+:32];
        end else begin
          buf_pred[k][32*y+:32] = group_row[k][y][32*group_block[k]+:32];
        end
      end
    end
    sel_pred = buf_pred[issue_buf];
  end

  // chroma block number of a chroma group: {comp, by, bx}
  wire [2:0] cur_chroma_blk = {cur_group[1:0], cur_block[0]};
  wire [3:0] cur_luma_blk = {cur_group[1:0], cur_block};
  assign issue_frees = sel_p1 && issue_inter && (cur_block == cur_last_block);
  wire issue_p1_last = issue_inter ?
      (cur_group == (GRPS[GRP_W-1:0] - 1'b1)) && (cur_block == cur_last_block) :
      (issue_count == 3'd7);

  // A chroma job reads no group buffer, so its request is formed without
  // p1_ready to keep issue_buf off the predictor's load enable.
  assign inter_ipc_valid = !sel_p2 && issue_active && !issue_inter;
  assign inter_ipc_mode  = issue_idx;
  assign inter_ipc_blk   = issue_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active   <= 1'b0;
      issue_ctx      <= 1'b0;
      issue_inter    <= 1'b0;
      issue_idx      <= 2'd0;
      issue_count    <= 3'd0;
      issue_buf      <= 1'b0;
      fetch_active   <= 1'b0;
      fetch_group    <= {GRP_W{1'b0}};
      fetch_row      <= 2'd0;
      fetch_buf      <= 1'b0;
      fetch_done     <= 1'b0;
      read_valid_p1  <= 1'b0;
      read_buf_p1    <= 1'b0;
      read_row_p1    <= 2'd0;
      read_last_p1   <= 1'b0;
      group_full     <= 2'b00;
      group_fill     <= 2'b00;
      group_block[0] <= 2'd0;
      group_block[1] <= 2'd0;
      group_id[0]    <= {GRP_W{1'b0}};
      group_id[1]    <= {GRP_W{1'b0}};
    end else begin
      // read return
      read_valid_p1 <= fetch_active;
      read_buf_p1   <= fetch_buf;
      read_row_p1   <= fetch_row;
      read_last_p1  <= fetch_active && (fetch_row == fetch_last_row);
      if (read_valid_p1 && read_last_p1) begin
        group_full[read_buf_p1] <= 1'b1;
        group_fill[read_buf_p1] <= 1'b0;
      end

      // pass-1 issue
      if (job_go) begin
        issue_active <= 1'b1;
        issue_ctx <= next_ctx;
        issue_inter <= next_inter;
        issue_idx <= next_idx;
        issue_count <= 3'd0;
        issue_buf <= 1'b0;
      end else if (sel_p1) begin
        if (issue_inter) begin
          group_block[issue_buf] <= cur_block + 1'b1;
          if (cur_block == cur_last_block) begin
            group_full[issue_buf] <= 1'b0;
            issue_buf <= ~issue_buf;
          end
        end else begin
          issue_count <= issue_count + 1'b1;
        end
        if (issue_p1_last) begin
          issue_active <= 1'b0;
        end
      end

      // group reads
      if (job_go) begin
        fetch_active <= 1'b0;
        fetch_group <= {GRP_W{1'b0}};
        fetch_row <= 2'd0;
        fetch_buf <= 1'b0;
        fetch_done <= !next_inter;
      end else if (fetch_start) begin
        fetch_active <= 1'b1;
        fetch_row <= 2'd0;
        group_fill[fetch_buf] <= 1'b1;
        group_id[fetch_buf] <= fetch_group;
        group_block[fetch_buf] <= 2'd0;
      end else if (fetch_active) begin
        fetch_row <= fetch_row + 1'b1;
        if (fetch_row == fetch_last_row) begin
          fetch_active <= 1'b0;
          fetch_buf <= ~fetch_buf;
          fetch_group <= fetch_group + 1'b1;
          if (fetch_group == (GRPS[GRP_W-1:0] - 1'b1)) begin
            fetch_done <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_valid_p1) begin
      group_row[read_buf_p1][read_row_p1] <= pre_cand_data;
    end
  end

  // selected operation
  always @(*) begin
    if (sel_p2) begin
      sel_ctx     = pass2_pick[1];
      sel_inter   = ctx_inter[pass2_pick[1]];
      sel_chroma  = 1'b1;
      sel_comp_cr = pass2_pick[0];
      sel_blk     = {1'b0, pass2_blk};
    end else if (issue_inter && !cur_chroma) begin
      sel_ctx     = issue_ctx;
      sel_inter   = 1'b1;
      sel_chroma  = 1'b0;
      sel_comp_cr = 1'b0;
      sel_blk     = cur_luma_blk;
    end else if (issue_inter) begin
      sel_ctx     = issue_ctx;
      sel_inter   = 1'b1;
      sel_chroma  = 1'b1;
      sel_comp_cr = cur_chroma_blk[2];
      sel_blk     = {1'b0, cur_chroma_blk};
    end else begin
      sel_ctx     = issue_ctx;
      sel_inter   = 1'b0;
      sel_chroma  = 1'b1;
      sel_comp_cr = issue_count[2];
      sel_blk     = {1'b0, issue_count};
    end
  end

endmodule
