// =============================================================================
// tq_ipred_chk.sv : intra predictor protocol and neighbor checker
// =============================================================================

module tq_ipred_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cost_mb_start,
    input logic [  3:0] nbr_avail,
    input logic         ipred_ready,
    input logic         cost_ipl_valid,
    input logic         cost_ipl_i16,
    input logic [  3:0] cost_ipl_mode,
    input logic [  3:0] cost_ipl_blk,
    input logic         ipred_l_valid,
    input logic [127:0] ipred_l_pred,
    input logic         cost_ip_commit,
    input logic [  3:0] cost_ip_commit_blk,
    input logic         inter_ipc_valid,
    input logic [  1:0] inter_ipc_mode,
    input logic [  2:0] inter_ipc_blk,
    input logic         ipred_c_valid,
    input logic [127:0] ipred_c_pred
);

  `include "tq_defs.vh"

  localparam int SETUP_CYCLES = 5;

  // ---------------------------------------------------------------------------
  // Shadow of the MB's committed blocks and the last I4 request
  // ---------------------------------------------------------------------------
  logic [15:0] committed;
  logic        i4_seen;
  logic [ 3:0] i4_last_blk;
  logic        mb_open;
  int          since_start;
  logic        past_ok;
  logic [ 3:0] i16_next;
  logic [ 2:0] chroma_next;

  // low at the first edge after a reset, so $past never reaches into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
    end else begin
      past_ok <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed   <= '0;
      i4_seen     <= 1'b0;
      i4_last_blk <= '0;
      mb_open     <= 1'b0;
      since_start <= 0;
      i16_next    <= '0;
      chroma_next <= '0;
    end else if (cost_mb_start) begin
      committed   <= '0;
      i4_seen     <= 1'b0;
      mb_open     <= 1'b1;
      since_start <= 1;
      i16_next    <= '0;
      chroma_next <= '0;
    end else begin
      if (cost_ipl_valid && cost_ipl_i16) begin
        i16_next <= i16_next + 4'd1;
      end
      if (inter_ipc_valid) begin
        chroma_next <= chroma_next + 3'd1;
      end
      if (cost_ip_commit) begin
        committed[cost_ip_commit_blk] <= 1'b1;
      end
      if (cost_ipl_valid && !cost_ipl_i16) begin
        i4_seen     <= 1'b1;
        i4_last_blk <= cost_ipl_blk;
      end
      if (since_start < SETUP_CYCLES) begin
        since_start <= since_start + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbor availability of a luma 4x4 block
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] blk_at(input int x, input int y);
    int index;
    index = (y / 2) * 8 + (x / 2) * 4 + (y % 2) * 2 + (x % 2);
    return index[3:0];
  endfunction

  function automatic logic i4_mode_ok(input logic [3:0] blk, input logic [3:0] mode,
                                      input logic [15:0] done, input logic [3:0] avail);
    int   x;
    int   y;
    logic has_top;
    logic has_left;
    logic has_corner;
    logic has_topright_block;
    x        = int'({blk[2], blk[0]});
    y        = int'({blk[3], blk[1]});
    has_top  = (y == 0) ? avail[TQ_AV_TOP] : done[blk_at(x, y-1)];
    has_left = (x == 0) ? avail[TQ_AV_LEFT] : done[blk_at(x-1, y)];
    if (x == 0 && y == 0) has_corner = avail[TQ_AV_TOPLEFT];
    else if (x == 0) has_corner = avail[TQ_AV_LEFT];
    else if (y == 0) has_corner = avail[TQ_AV_TOP];
    else has_corner = done[blk_at(x-1, y-1)];
    // top-right samples inside the MB are read when that block came earlier
    has_topright_block = (y == 0) || (x == 3) || (blk_at(x + 1, y - 1) > blk) ||
        done[blk_at(x+1, y-1)];
    case (mode)
      TQ_I4_V:                       return has_top;
      TQ_I4_H, TQ_I4_HU:             return has_left;
      TQ_I4_DC:                      return 1'b1;
      TQ_I4_DDL, TQ_I4_VL:           return has_top && has_topright_block;
      TQ_I4_DDR, TQ_I4_VR, TQ_I4_HD: return has_top && has_left && has_corner;
      default:                       return 1'b0;
    endcase
  endfunction

  function automatic logic mb_mode_ok(input logic [1:0] mode, input logic chroma,
                                      input logic [3:0] avail);
    logic [1:0] vertical;
    logic [1:0] horizontal;
    logic [1:0] dc;
    vertical   = chroma ? TQ_CH_V : TQ_I16_V;
    horizontal = chroma ? TQ_CH_H : TQ_I16_H;
    dc         = chroma ? TQ_CH_DC : TQ_I16_DC;
    if (mode == dc) return 1'b1;
    if (mode == vertical) return avail[TQ_AV_TOP];
    if (mode == horizontal) return avail[TQ_AV_LEFT];
    return avail[TQ_AV_TOP] && avail[TQ_AV_LEFT] && avail[TQ_AV_TOPLEFT];
  endfunction

  wire [15:0] earlier_blocks = (16'd1 << cost_ipl_blk) - 16'd1;

  // ---------------------------------------------------------------------------
  // Requests only inside a ready MB
  // ---------------------------------------------------------------------------
  a_luma_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid |-> mb_open && ipred_ready && !cost_mb_start);

  a_chroma_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    inter_ipc_valid |-> mb_open && ipred_ready && !cost_mb_start);

  a_commit_inside_mb :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ip_commit |-> mb_open && !cost_mb_start);

  // ---------------------------------------------------------------------------
  // Prediction reads only reconstructed neighbors
  // ---------------------------------------------------------------------------
  a_i4_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid && !cost_ipl_i16 |-> (committed & earlier_blocks) == earlier_blocks);

  // The I4 taps are formed ahead for the first block of the MB not yet committed
  a_i4_open_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid && !cost_ipl_i16 |-> !committed[cost_ipl_blk]);

  // The stored samples of the following block are gathered in the cycle before a commit
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_ok && cost_ip_commit |-> !$past(cost_ip_commit) && !$past(cost_mb_start));

  a_i4_mode_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid && !cost_ipl_i16 |-> i4_mode_ok(
      cost_ipl_blk, cost_ipl_mode, committed, nbr_avail
  ));

  a_i16_mode_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid && cost_ipl_i16 |->
      cost_ipl_mode[3:2] == 2'b00 && mb_mode_ok(
      cost_ipl_mode[1:0], 1'b0, nbr_avail
  ));

  // The predictor counts I16 and chroma blocks itself: raster order, 16 to a
  // mode, and blocks 0 to 7 to a chroma job
  a_i16_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ipl_valid && cost_ipl_i16 |->
      cost_ipl_blk == blk_at(int'(i16_next[1:0]), int'(i16_next[3:2])));

  a_chroma_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    inter_ipc_valid |-> inter_ipc_blk == chroma_next);

  a_chroma_mode_available :
  assert property (@(posedge clk) disable iff (!rst_n) inter_ipc_valid |-> mb_mode_ok(
      inter_ipc_mode, 1'b1, nbr_avail
  ));

  a_commit_requested_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    cost_ip_commit |->
    i4_seen && cost_ip_commit_blk == i4_last_blk && !committed[cost_ip_commit_blk]);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_ready_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    mb_open && !cost_mb_start |-> ipred_ready == (since_start >= SETUP_CYCLES));

  a_ready_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !mb_open |-> !ipred_ready);

  a_luma_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_ok |-> ipred_l_valid == $past(cost_ipl_valid));

  a_chroma_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_ok |-> ipred_c_valid == $past(inter_ipc_valid));

  a_luma_known :
  assert property (@(posedge clk) disable iff (!rst_n) ipred_l_valid |-> !$isunknown(ipred_l_pred));

  a_chroma_known :
  assert property (@(posedge clk) disable iff (!rst_n) ipred_c_valid |-> !$isunknown(ipred_c_pred));

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cost_mb_start, cost_ipl_valid, cost_ip_commit, inter_ipc_valid}
  ) && (cost_ipl_valid -> !$isunknown(
      {cost_ipl_i16, cost_ipl_mode, cost_ipl_blk}
  )) && (cost_ip_commit -> !$isunknown(
      cost_ip_commit_blk
  )) && (inter_ipc_valid -> !$isunknown(
      {inter_ipc_mode, inter_ipc_blk}
  )));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_i4_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    cost_ip_commit ##1 cost_ipl_valid && !cost_ipl_i16 && cost_ipl_blk == i4_last_blk + 4'd1);

  c_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) cost_ipl_valid && inter_ipc_valid);

endmodule

bind tq_ipred tq_ipred_chk u_tq_ipred_chk (.*);
