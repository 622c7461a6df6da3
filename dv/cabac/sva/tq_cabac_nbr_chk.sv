// =============================================================================
// tq_cabac_nbr_chk.sv : assertions bound to the neighbor unit
// =============================================================================

module tq_cabac_nbr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        in_top_rd_valid,
    input logic        se_mb_start,
    input logic [ 2:0] in_mb_type,
    input logic [ 5:0] in_mb_cbp,
    input logic        in_mb_slice_type,
    input logic        in_mb_slice_first,
    input logic [ 7:0] in_mb_x,
    input logic [ 7:0] in_mb_y,
    input logic [ 7:0] in_mb_first_x,
    input logic [ 7:0] in_mb_first_y,
    input logic        nbr_ctx_valid,
    input logic        nbr_skip,
    input logic [ 1:0] nbr_skip_ctx,
    input logic [ 1:0] nbr_mbtype_ctx,
    input logic [ 1:0] nbr_chroma_ctx,
    input logic [ 1:0] nbr_cbp_a,
    input logic [ 1:0] nbr_cbp_b,
    input logic [ 1:0] nbr_cbpc_a,
    input logic [ 1:0] nbr_cbpc_b,
    input logic [23:0] nbr_mvd_a,
    input logic [23:0] nbr_mvd_b,
    input logic        nbr_qpd_prev,
    input logic        valid_p1,
    input logic        top_write,
    input logic        top_read,
    input logic        rd_pend_q,
    input logic        wr_pend_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Start and context timing
  // ---------------------------------------------------------------------------
  a_ctx_in_time :
  assert property (se_mb_start |-> ##[1:4] nbr_ctx_valid)
  else $error("no nbr_ctx_valid within four cycles of se_mb_start");

  a_ctx_after_start :
  assert property (nbr_ctx_valid |-> $past(se_mb_start, 2))
  else $error("nbr_ctx_valid without its se_mb_start");

  a_start_spacing :
  assert property (se_mb_start |=> !se_mb_start ##1 !se_mb_start)
  else $error("se_mb_start again before the context of the last one");

  // ---------------------------------------------------------------------------
  // Top store port
  // ---------------------------------------------------------------------------
  a_top_one_access :
  assert property (!(top_write && top_read))
  else $error("top store read and write in one cycle");

  a_top_write_served :
  assert property (wr_pend_q |-> top_write)
  else $error("top store write waited");

  a_top_read_served :
  assert property (rd_pend_q && !top_read |=> top_read)
  else $error("top store read waited more than a cycle");

  a_top_read_not_lost :
  assert property (in_top_rd_valid |-> !rd_pend_q || top_read)
  else $error("top store read asked while the last one still waits");

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_skip_p16 :
  assert property (nbr_ctx_valid && nbr_skip |-> in_mb_slice_type && (in_mb_type == 3'd0) &&
                   (in_mb_cbp == 6'd0))
  else $error("skip decided for an MB that is not a P_16x16 with no residual");

  // The first MB of a slice sees neither neighbor, whatever the stores hold.
  a_slice_start_masked :
  assert property (nbr_ctx_valid && in_mb_slice_first |-> (nbr_skip_ctx == 2'd0) &&
                   (nbr_mbtype_ctx == 2'd0) && (nbr_chroma_ctx == 2'd0) && (nbr_cbp_a == 2'd0) &&
                   (nbr_cbp_b == 2'd0) && (nbr_cbpc_a == 2'd0) && (nbr_cbpc_b == 2'd0) &&
                   (nbr_mvd_a == 24'd0) && (nbr_mvd_b == 24'd0) && !nbr_qpd_prev)
  else $error("neighbor context at a slice start");

  a_left_edge_masked :
  assert property (nbr_ctx_valid && (in_mb_x == 8'd0) |-> (nbr_cbp_a == 2'd0) &&
                   (nbr_cbpc_a == 2'd0) && (nbr_mvd_a == 24'd0))
  else $error("left context at the left picture edge");

  a_top_edge_masked :
  assert property (nbr_ctx_valid && (in_mb_y == 8'd0) |-> (nbr_cbp_b == 2'd0) &&
                   (nbr_cbpc_b == 2'd0) && (nbr_mvd_b == 24'd0))
  else $error("top context at the top picture edge");

  // In the row below a slice's first row, the MBs left of its first column see
  // no top neighbor. A slice from column 255 of a 256-MB row is the widest case.
  a_top_before_slice :
  assert property (nbr_ctx_valid && ((in_mb_y == in_mb_first_y) ||
                                     (({1'b0, in_mb_y} == {1'b0, in_mb_first_y} + 9'd1) &&
                                      (in_mb_x < in_mb_first_x))) |->
                   (nbr_cbp_b == 2'd0) && (nbr_cbpc_b == 2'd0) && (nbr_mvd_b == 24'd0))
  else $error("top context of (%0d,%0d) ahead of its slice", in_mb_x, in_mb_y);

  a_p1_from_start :
  assert property (valid_p1 |-> $past(se_mb_start))
  else $error("neighbor stage 1 without a start");

  c_skip :
  cover property (nbr_ctx_valid && nbr_skip);
  c_skip_ctx_two :
  cover property (nbr_ctx_valid && (nbr_skip_ctx == 2'd2));
  c_read_waits :
  cover property (rd_pend_q && top_write);

endmodule

bind tq_cabac_nbr tq_cabac_nbr_chk u_tq_cabac_nbr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_top_rd_valid  (in_top_rd_valid),
    .se_mb_start      (se_mb_start),
    .in_mb_type       (in_mb_type),
    .in_mb_cbp        (in_mb_cbp),
    .in_mb_slice_type (in_mb_slice_type),
    .in_mb_slice_first(in_mb_slice_first),
    .in_mb_x          (in_mb_x),
    .in_mb_y          (in_mb_y),
    .in_mb_first_x    (in_mb_first_x),
    .in_mb_first_y    (in_mb_first_y),
    .nbr_ctx_valid    (nbr_ctx_valid),
    .nbr_skip         (nbr_skip),
    .nbr_skip_ctx     (nbr_skip_ctx),
    .nbr_mbtype_ctx   (nbr_mbtype_ctx),
    .nbr_chroma_ctx   (nbr_chroma_ctx),
    .nbr_cbp_a        (nbr_cbp_a),
    .nbr_cbp_b        (nbr_cbp_b),
    .nbr_cbpc_a       (nbr_cbpc_a),
    .nbr_cbpc_b       (nbr_cbpc_b),
    .nbr_mvd_a        (nbr_mvd_a),
    .nbr_mvd_b        (nbr_mvd_b),
    .nbr_qpd_prev     (nbr_qpd_prev),
    .valid_p1         (valid_p1),
    .top_write        (top_write),
    .top_read         (top_read),
    .rd_pend_q        (rd_pend_q),
    .wr_pend_q        (wr_pend_q)
);
