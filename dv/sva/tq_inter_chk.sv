// =============================================================================
// tq_inter_chk.sv : bound assertions for the inter path
// =============================================================================

module tq_inter_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cost_mb_start,
    input logic        cost_mb_pick,
    input logic        cost_mb_intra,
    input logic        cost_mb_drop,
    input logic        ipred_ready,
    input logic [ 2:0] pre_s2_ncand,
    input logic [ 3:0] nbr_avail,
    input logic        inter_ipc_valid,
    input logic [ 1:0] inter_ipc_mode,
    input logic [ 2:0] inter_ipc_blk,
    input logic        inter_cand_rd,
    input logic [ 1:0] inter_cand_idx,
    input logic [ 4:0] inter_cand_beat,
    input logic        pool_lb_valid,
    input logic [ 2:0] pool_lb_id,
    input logic        inter_lb_take,
    input logic        pool_cb_valid,
    input logic [ 2:0] pool_cb_id,
    input logic        inter_cb_take,
    input logic [ 7:0] inter_lfree,
    input logic [ 7:0] inter_cfree,
    input logic        inter_pw_lev_en,
    input logic        inter_pw_lev_chroma,
    input logic [ 2:0] inter_pw_lev_buf,
    input logic        inter_pw_rec_en,
    input logic        inter_pw_rec_chroma,
    input logic [ 2:0] inter_pw_rec_buf,
    input logic        inter_pw_dc_en,
    input logic [ 2:0] inter_pw_dc_buf,
    input logic        inter_done,
    input logic [31:0] inter_c_cost,
    input logic [ 1:0] inter_c_mode,
    input logic [ 2:0] inter_c_buf,
    input logic        inter_p_valid,
    input logic [31:0] inter_p_cost,
    input logic [ 2:0] inter_p_type,
    input logic [ 1:0] inter_p_cidx,
    input logic [ 2:0] inter_p_lbuf,
    input logic [ 2:0] inter_p_cbuf
);

  // ---------------------------------------------------------------------------
  // Chroma requests
  // ---------------------------------------------------------------------------
  // DC needs nothing, H the left MB, V the top MB, plane left, top and corner
  logic [3:0] mode_avail;
  assign mode_avail = {
    nbr_avail[0] && nbr_avail[1] && nbr_avail[2], nbr_avail[1], nbr_avail[0], 1'b1
  };

  a_chroma_mode_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_ipc_valid |-> mode_avail[inter_ipc_mode])
  else $error("chroma mode %0d requested but not available", inter_ipc_mode);

  // plane parameters are ready before any chroma request of the MB
  logic ready_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_seen <= 1'b0;
    else if (cost_mb_start) ready_seen <= 1'b0;
    else if (ipred_ready) ready_seen <= 1'b1;
  end

  a_chroma_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) inter_ipc_valid |-> ready_seen)
  else $error("chroma request before ipred_ready");

  a_cand_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_cand_rd |-> inter_cand_beat < 5'd24 && {1'b0, inter_cand_idx} < pre_s2_ncand)
  else $error("candidate read outside the bound candidates");

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  logic [7:0] own_l;
  logic [7:0] own_c;
  logic       pick_q;
  logic [7:0] keep_l;
  logic [7:0] keep_c;
  logic       drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_l  <= '0;
      own_c  <= '0;
      pick_q <= 1'b0;
      keep_l <= '0;
      keep_c <= '0;
      drop_q <= 1'b0;
    end else begin
      pick_q <= cost_mb_pick;
      drop_q <= cost_mb_drop;
      if (cost_mb_pick) begin
        keep_l <= cost_mb_intra ? 8'h00 : (8'h01 << inter_p_lbuf);
        keep_c <= cost_mb_intra ? (8'h01 << inter_c_buf) : (8'h01 << inter_p_cbuf);
      end
      // winners pass to stage 3 one cycle after the pick, with the losers freed
      if (pick_q) begin
        own_l <= (own_l & ~inter_lfree & ~keep_l) | (inter_lb_take ? (8'h01 << pool_lb_id) : 8'h00);
        own_c <= (own_c & ~inter_cfree & ~keep_c) | (inter_cb_take ? (8'h01 << pool_cb_id) : 8'h00);
      end else begin
        own_l <= (own_l & ~inter_lfree) | (inter_lb_take ? (8'h01 << pool_lb_id) : 8'h00);
        own_c <= (own_c & ~inter_cfree) | (inter_cb_take ? (8'h01 << pool_cb_id) : 8'h00);
      end
    end
  end

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inter_lb_take |-> pool_lb_valid) and (inter_cb_take |-> pool_cb_valid))
  else $error("buffer taken while the pool offers none");

  a_take_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inter_lb_take |-> !own_l[pool_lb_id]) and (inter_cb_take |-> !own_c[pool_cb_id]))
  else $error("buffer taken twice");

  // the winners handed on come back when the MB is dropped after its decision
  wire [7:0] back_l = drop_q ? keep_l : 8'h00;
  wire [7:0] back_c = drop_q ? keep_c : 8'h00;

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((inter_lfree & ~own_l & ~back_l) == 8'h00) && ((inter_cfree & ~own_c & ~back_c) == 8'h00))
  else $error("freed a buffer that the inter path does not own");

  a_drop_returns_winners :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_q |-> ((inter_lfree & keep_l) == keep_l) && ((inter_cfree & keep_c) == keep_c))
  else $error("winners of a dropped MB not returned");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inter_pw_lev_en |-> (inter_pw_lev_chroma ? own_c[inter_pw_lev_buf] : own_l[inter_pw_lev_buf]))
      and (inter_pw_rec_en |->
           (inter_pw_rec_chroma ? own_c[inter_pw_rec_buf] : own_l[inter_pw_rec_buf]))
      and (inter_pw_dc_en |-> own_c[inter_pw_dc_buf]))
  else $error("pool write to a buffer that the inter path does not own");

  // after the pick, only the winners handed to stage 3 were still held
  a_pick_frees_losers :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_q |-> ((own_l & ~inter_lfree) == keep_l) && ((own_c & ~inter_cfree) == keep_c))
  else $error("buffers left owned after the MB decision");

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_done && !cost_mb_pick && !cost_mb_start |=> inter_done)
  else $error("inter_done fell before the MB decision");

  a_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n) inter_done && !cost_mb_start |=> $stable(
      inter_c_cost
  ) && $stable(
      inter_c_mode
  ) && $stable(
      inter_c_buf
  ) && $stable(
      inter_p_valid
  ) && $stable(
      inter_p_cost
  ) && $stable(
      inter_p_type
  ) && $stable(
      inter_p_cidx
  ))
  else $error("results changed while inter_done");

  a_no_cand_no_inter :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_done && pre_s2_ncand == 3'd0 |-> !inter_p_valid)
  else $error("inter result without candidates");

  a_type_range :
  assert property (@(posedge clk) disable iff (!rst_n) inter_p_valid |-> inter_p_type <= 3'd3)
  else $error("inter mb_type out of range");

  c_plane :
  cover property (@(posedge clk) disable iff (!rst_n) inter_ipc_valid && inter_ipc_mode == 2'd3);
  c_inter_win :
  cover property (@(posedge clk) disable iff (!rst_n) cost_mb_pick && !cost_mb_intra);

endmodule

bind tq_inter tq_inter_chk u_tq_inter_chk (.*);

// -----------------------------------------------------------------------------
// Finalize step and early J compares
// -----------------------------------------------------------------------------
module tq_inter_fin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] fin_st,
    input logic [ 5:0] fin_step,
    input logic        fin_release,
    input logic [31:0] fin_j_p2,
    input logic [ 1:0] job_shape,
    input logic        inter_p_valid,
    input logic [31:0] inter_p_cost,
    input logic [ 2:0] inter_p_type,
    input logic        p_below_p2,
    input logic        c_best_v,
    input logic [31:0] inter_c_cost,
    input logic        c_below_p2,
    input logic        rate_init,
    input logic        rate_step,
    input logic [17:0] fin_rate_acc,
    input logic [17:0] step_rate,
    input logic [15:0] fin_rate_p2
);

  localparam logic [3:0] FIN_INIT = 4'd1;
  localparam logic [3:0] FIN_TOKEN = 4'd2;
  localparam logic [3:0] FIN_MUL = 4'd6;

  logic step_ok;
  assign step_ok = $onehot0(fin_step) && ((fin_st != FIN_TOKEN) || $onehot(fin_step));

  a_step_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) step_ok)
  else $error("finalize step %b is not one-hot", fin_step);

  // the compares made in the SUM stage give the pick of a direct compare of J
  a_pick_inter :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_release && inter_p_valid |-> p_below_p2 == ((fin_j_p2 < inter_p_cost) ||
      ((fin_j_p2 == inter_p_cost) && ({1'b0, job_shape} < inter_p_type))))
  else $error("early candidate compare differs from J %0d against %0d", fin_j_p2, inter_p_cost);

  a_pick_chroma :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_release && c_best_v |-> c_below_p2 == (fin_j_p2 < inter_c_cost))
  else $error("early chroma compare differs from J %0d against %0d", fin_j_p2, inter_c_cost);

  // rate strobes registered a cycle ahead of the states they stand for
  a_rate_init :
  assert property (@(posedge clk) disable iff (!rst_n) rate_init == (fin_st == FIN_INIT))
  else $error("rate load strobe %b in finalize state %0d", rate_init, fin_st);

  // adds: the mode bits one cycle after INIT, the DC bits two, each step sum
  // three cycles after its TOKEN cycle
  logic [1:0] init_hist;
  logic [2:0] token_hist;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_hist  <= 2'b00;
      token_hist <= 3'b000;
    end else begin
      init_hist  <= {init_hist[0], fin_st == FIN_INIT};
      token_hist <= {token_hist[1:0], fin_st == FIN_TOKEN};
    end
  end

  a_rate_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_step == (token_hist[2] || init_hist[0] || init_hist[1]))
  else $error("rate add strobe %b out of step with the token pipeline", rate_step);

  // the unclamped rate never wraps, and the multiplier reads its clamp
  a_rate_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rate_step |-> step_rate >= fin_rate_acc)
  else $error("job rate wrapped: %0d after %0d", step_rate, fin_rate_acc);

  a_rate_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_st == FIN_MUL |-> fin_rate_p2 == ((fin_rate_acc > 18'd65535) ? 16'hffff :
      fin_rate_acc[15:0]))
  else $error("rate operand %0d is not the clamp of %0d", fin_rate_p2, fin_rate_acc);

endmodule

bind tq_inter_fin tq_inter_fin_chk u_tq_inter_fin_chk (.*);

// -----------------------------------------------------------------------------
// MV predictor picks
// -----------------------------------------------------------------------------
module tq_inter_mvp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       res_v_p2,
    input logic [2:0] take_x,
    input logic [2:0] take_y
);

  logic picks_ok;
  assign picks_ok = $onehot(take_x) && $onehot(take_y);

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) res_v_p2 |-> picks_ok)
  else $error("predictor picks %b and %b are not one-hot", take_x, take_y);

endmodule

bind tq_inter_mvp tq_inter_mvp_chk u_tq_inter_mvp_chk (.*);
