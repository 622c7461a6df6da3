// =============================================================================
// tq_cost_chk.sv : decision, ordering and handoff checks of tq_cost
// =============================================================================

module tq_cost_chk (
    input logic         clk,
    input logic         rst_n,
    // ports
    input logic         cost_mb_start,
    input logic         cost_mb_start_next,
    input logic [ 15:0] cost_perf_cycles,
    input logic         cost_ipl_valid,
    input logic         cost_ipl_i16,
    input logic [  3:0] cost_ipl_mode,
    input logic [  3:0] cost_ipl_blk,
    input logic         cost_ip_commit,
    input logic [  3:0] cost_ip_commit_blk,
    input logic [  3:0] nbr_avail,
    input logic [ 15:0] ws_lambda,
    input logic [ 31:0] ws_modebits0,
    input logic [ 31:0] inter_c_cost,
    input logic         inter_p_valid,
    input logic [ 31:0] inter_p_cost,
    input logic [  2:0] inter_p_type,
    input logic         cost_mb_pick,
    input logic         cost_wb_valid,
    input logic         cost_h_valid,
    input logic         cost_s2_drop,
    input logic         cost_mb_drop,
    input logic         cost_mb_abort,
    input logic         pre_s2_abort,
    input logic         mb_abort,
    input logic         drop_now,
    input logic         out_h_ready,
    input logic [  1:0] cost_h_qid,
    input logic [127:0] cost_h_hdr,
    input logic [127:0] cost_h_modes,
    input logic [127:0] cost_h_nz,
    input logic [127:0] cost_h_mv,
    input logic [127:0] cost_h_mvd,
    input logic         cost_h_i16,
    input logic [  2:0] cost_h_lbuf,
    input logic [  2:0] cost_h_cbuf,
    input logic         cost_s2_release,
    // internal
    input logic [  3:0] mb_state,
    input logic         j_valid,
    input logic [  3:0] j_mode,
    input logic [ 31:0] j_cost,
    input logic [  3:0] best4_mode,
    input logic [ 31:0] best4_cost,
    input logic         f4_valid,
    input logic         f4_slot,
    input logic [ 31:0] f4_cost,
    input logic [  3:0] fin_mode,
    input logic [ 31:0] best16_cost,
    input logic [  1:0] best16_mode,
    input logic [  2:0] i16_count,
    input logic [ 31:0] mb_cost_i4,
    input logic [ 31:0] mb_cost_i16,
    input logic [ 31:0] win_cost,
    input logic [  2:0] win_type,
    input logic         mb_valid,
    input logic [  3:0] mb_mode,
    input logic         ssd_valid,
    input logic [ 15:0] ssd_tag,
    input logic [  1:0] ssd_slot_hot,
    input logic         rate_valid,
    input logic [ 15:0] rate_tag,
    input logic [  1:0] i16_dc_done,
    input logic         lev_i16_p1,
    input logic         rec_valid,
    input logic [ 15:0] rec_tag,
    input logic         commit_pending,
    // pruned policy
    input logic         mb_pruned,
    input logic         mb_early,
    input logic         list_valid,
    input logic         list_req,
    input logic         i16_issue,
    input logic [  3:0] i16_iss_blk,
    input logic [  3:0] list_blk,
    input logic         i4_cut,
    input logic         i4_finished,
    input logic         issue_satd_p1,
    input logic         satd_done,
    input logic [  1:0] satd_best
);

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_LUMA = 4'd3;
  localparam logic [3:0] ST_ADD = 4'd5;
  localparam logic [3:0] ST_INTRA = 4'd6;
  localparam logic [3:0] ST_PICK = 4'd8;
  localparam logic [3:0] ST_HAND = 4'd10;
  localparam logic [2:0] MB_I4 = 3'd4;
  localparam logic [2:0] MB_I16 = 3'd5;
  localparam int TAG_I16 = 8;
  localparam int TAG_SLOT = 9;
  localparam int TAG_DC = 11;

  function automatic logic [31:0] sat_add(logic [31:0] a, logic [31:0] b);
    logic [32:0] s = {1'b0, a} + {1'b0, b};
    return s[32] ? 32'hFFFF_FFFF : s[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Context of the MB
  // ---------------------------------------------------------------------------
  logic [3:0] avail_q;
  logic have_a, have_b, have_d;
  assign have_a = avail_q[0];
  assign have_b = avail_q[1];
  assign have_d = avail_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) avail_q <= 4'd0;
    else if (cost_mb_start) avail_q <= nbr_avail;
  end

  // ---------------------------------------------------------------------------
  // Only available modes are requested, in both policies and in the SATD pass
  // ---------------------------------------------------------------------------
  function automatic logic i4_mode_ok(logic [3:0] blk, logic [3:0] mode, logic a, logic b, logic d);
    logic [1:0] x = {blk[2], blk[0]};
    logic [1:0] y = {blk[3], blk[1]};
    logic left = (x != 0) || a;
    logic top = (y != 0) || b;
    logic corner = (x != 0 && y != 0) || (x == 0 && y != 0 && a) || (x != 0 && y == 0 && b) ||
        (x == 0 && y == 0 && d);
    case (mode)
      4'd0, 4'd3, 4'd7: return top;
      4'd1, 4'd8: return left;
      4'd2: return 1'b1;
      4'd4, 4'd5, 4'd6: return top && left && corner;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic i16_mode_ok(logic [3:0] mode, logic a, logic b, logic d);
    case (mode)
      4'd0: return b;
      4'd1: return a;
      4'd2: return 1'b1;
      4'd3: return a && b && d;
      default: return 1'b0;
    endcase
  endfunction

  a_i4_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ipl_valid && !cost_ipl_i16) |->
      i4_mode_ok(
      cost_ipl_blk, cost_ipl_mode, have_a, have_b, have_d
  ));
  a_i16_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ipl_valid && cost_ipl_i16) |-> i16_mode_ok(
      cost_ipl_mode, have_a, have_b, have_d
  ));

  // ---------------------------------------------------------------------------
  // Block order: a block's modes only after the previous block's commit
  // ---------------------------------------------------------------------------
  int unsigned commits;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commits <= 0;
    else if (cost_mb_start) commits <= 0;
    else if (cost_ip_commit) commits <= commits + 1;
  end

  a_i4_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ipl_valid && !cost_ipl_i16) |-> (commits == cost_ipl_blk) && !cost_ip_commit);
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_ip_commit |-> (commits == cost_ip_commit_blk));

  // ---------------------------------------------------------------------------
  // I4 decision: lowest J, lowest mode on a tie, over every requested mode
  // ---------------------------------------------------------------------------
  logic        [31:0] blk_min;
  logic        [ 3:0] blk_min_mode;
  logic               blk_any;
  int unsigned        blk_evals;
  int unsigned        blk_requests;
  logic        [31:0] i4_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_any      <= 1'b0;
      blk_evals    <= 0;
      blk_requests <= 0;
      i4_sum       <= '0;
    end else begin
      if (cost_mb_start) i4_sum <= '0;
      if (cost_ipl_valid && !cost_ipl_i16) blk_requests <= blk_requests + 1;
      if (j_valid) begin
        blk_evals <= blk_evals + 1;
        if (!blk_any || j_cost < blk_min || (j_cost == blk_min && j_mode < blk_min_mode)) begin
          blk_min      <= j_cost;
          blk_min_mode <= j_mode;
        end
        blk_any <= 1'b1;
      end
      if (cost_ip_commit) begin
        a_i4_winner :
        assert (blk_any && best4_mode == blk_min_mode && best4_cost == blk_min)
        else
          $error(
              "I4 block %0d: committed mode %0d cost %0d, lowest is mode %0d cost %0d",
              cost_ip_commit_blk,
              best4_mode,
              best4_cost,
              blk_min_mode,
              blk_min
          );
        a_i4_all_evaluated :
        assert (blk_evals == blk_requests)
        else
          $error(
              "I4 block %0d: %0d modes requested, %0d evaluated",
              cost_ip_commit_blk,
              blk_requests,
              blk_evals
          );
        i4_sum       <= sat_add(i4_sum, blk_min);
        blk_any      <= 1'b0;
        blk_evals    <= 0;
        blk_requests <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // I16 decision
  // ---------------------------------------------------------------------------
  logic [31:0] i16_min;
  logic [1:0] i16_min_mode;
  int unsigned i16_evals;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i16_evals <= 0;
    end else if (cost_mb_start) begin
      i16_evals <= 0;
    end else if (f4_valid) begin
      i16_evals <= i16_evals + 1;
      if (i16_evals == 0 || f4_cost < i16_min ||
          (f4_cost == i16_min && fin_mode[2*f4_slot+:2] < i16_min_mode)) begin
        i16_min      <= f4_cost;
        i16_min_mode <= fin_mode[2*f4_slot+:2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MB decision
  // ---------------------------------------------------------------------------
  wire [31:0] lr_mb_i4 = 32'((ws_lambda * ws_modebits0[23:16]) >> 4);

  always_ff @(posedge clk) begin
    if (rst_n && mb_state == ST_INTRA) begin
      a_i16_winner :
      assert ((i16_evals == (mb_pruned ? 3'd1 : i16_count) || mb_abort) && i16_evals != 0 && sat_add(
          i16_min, inter_c_cost
      ) == mb_cost_i16 && best16_mode == i16_min_mode && best16_cost == i16_min)
      else
        $error(
            "I16: %0d of %0d modes, best mode %0d cost %0d, lowest is mode %0d cost %0d",
            i16_evals,
            i16_count,
            best16_mode,
            best16_cost,
            i16_min_mode,
            i16_min
        );
      // an aborted MB or early termination stops the I4 chain before block 16
      a_i4_total :
      assert ((commits == 16 || mb_abort || i4_cut) && mb_cost_i4 == sat_add(
          sat_add(i4_sum, lr_mb_i4), inter_c_cost
      ))
      else
        $error(
            "I_NxN cost %0d after %0d commits, expected %0d",
            mb_cost_i4,
            commits,
            sat_add(
                sat_add(i4_sum, lr_mb_i4), inter_c_cost
            )
        );
    end
  end

  logic [31:0] exp_cost;
  logic [ 2:0] exp_type;

  always_comb begin
    exp_cost = mb_cost_i16;
    exp_type = 3'd5;
    if (!i4_cut && mb_cost_i4 <= exp_cost) begin
      exp_cost = mb_cost_i4;
      exp_type = 3'd4;
    end
    if (inter_p_valid && (inter_p_cost < exp_cost ||
                          (inter_p_cost == exp_cost && inter_p_type < exp_type))) begin
      exp_cost = inter_p_cost;
      exp_type = inter_p_type;
    end
  end

  a_mb_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mb_state == ST_PICK) |-> (win_type == exp_type) && (win_cost == exp_cost));

  a_header_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_h_valid |-> (cost_h_hdr[103:72] == win_cost) && (cost_h_hdr[38:36] == win_type));

  // ---------------------------------------------------------------------------
  // One pick, one write-back and one handoff per MB
  // ---------------------------------------------------------------------------
  logic started, picked, written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      picked  <= 1'b0;
      written <= 1'b0;
    end else begin
      if (cost_mb_start) begin
        started <= 1'b1;
        picked  <= 1'b0;
        written <= 1'b0;
      end
      if (cost_mb_pick) picked <= 1'b1;
      if (cost_wb_valid) written <= 1'b1;
      if (cost_s2_release) started <= 1'b0;
    end
  end

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) cost_mb_start |-> !started);
  a_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n) cost_mb_pick |-> started && !picked);
  a_wb_once :
  assert property (@(posedge clk) disable iff (!rst_n) cost_wb_valid |-> picked && !written);
  // An aborted MB is released without a handoff, after its decision or before its start
  a_handoff_after_wb :
  assert property (@(posedge clk) disable iff (!rst_n) cost_h_valid |-> written);
  a_release_after_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) cost_s2_release |-> $past(
      cost_h_valid && out_h_ready
  ) || cost_s2_drop);
  a_drop_released :
  assert property (@(posedge clk) disable iff (!rst_n) cost_s2_drop |-> cost_s2_release);
  a_drop_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_mb_drop |-> cost_s2_drop && started && picked);
  a_drop_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) cost_s2_drop |-> $past(cost_mb_abort));
  a_wb_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) cost_wb_valid |-> $past(!cost_mb_abort));

  // The handoff holds until taken, or until an abort withdraws it
  a_handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_h_valid && !out_h_ready) |=> (cost_h_valid && $stable(
      {cost_h_qid, cost_h_hdr, cost_h_modes, cost_h_nz, cost_h_mv, cost_h_mvd, cost_h_i16,
       cost_h_lbuf, cost_h_cbuf}
  )) || cost_s2_drop);

  // A withdrawn handoff must never be taken in the same cycle, or stage 3 would send and
  // free the buffers of an MB that stage 2 also drops
  a_drop_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cost_h_valid && out_h_ready && drop_now));

  a_abort_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mb_state != ST_IDLE) && pre_s2_abort |=> mb_abort || (mb_state == ST_IDLE));

  // ---------------------------------------------------------------------------
  // Pipeline hazards
  // ---------------------------------------------------------------------------
  // Every I4 mode's lambda-rate product is ready before its SSD
  logic [8:0] lr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_ready <= '0;
    end else begin
      if (cost_ip_commit) lr_ready <= '0;
      if (mb_valid) lr_ready[mb_mode] <= 1'b1;
    end
  end

  a_lr_before_ssd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ssd_valid && !ssd_tag[TAG_I16]) |-> lr_ready[ssd_tag[3:0]]);

  // The I16 slot strobes that follow the SSD stages name the SSD's own slot
  a_ssd_slot_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssd_slot_hot == ({2{ssd_valid && ssd_tag[TAG_I16]}} & {ssd_tag[TAG_SLOT], !ssd_tag[TAG_SLOT]}))
  else $error("SSD slot strobes %b for tag %h", $sampled(ssd_slot_hot), $sampled(ssd_tag));

  // A slot's DC rate is consumed before the next one lands
  a_dc_rate_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rate_valid && rate_tag[TAG_I16] && rate_tag[TAG_DC]) |-> !i16_dc_done[rate_tag[TAG_SLOT]]);

  // I16 and I4 pool writes never share a cycle
  a_pool_lev_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(lev_i16_p1 && commit_pending));
  a_pool_rec_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rec_valid && rec_tag[TAG_I16] && commit_pending));

  // ---------------------------------------------------------------------------
  // Pruned policy
  // ---------------------------------------------------------------------------
  // SATD pass: every available I16 mode once, then RD of the least-SATD mode only
  logic [3:0] satd_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      satd_seen <= '0;
    end else begin
      if (cost_mb_start) satd_seen <= '0;
      if (cost_ipl_valid && cost_ipl_i16 && issue_satd_p1) begin
        a_satd_once :
        assert (!satd_seen[cost_ipl_mode[1:0]] || cost_ipl_blk != 4'd0)
        else $error("SATD pass issues I16 mode %0d twice", cost_ipl_mode);
        satd_seen[cost_ipl_mode[1:0]] <= 1'b1;
      end
      if (satd_done && mb_pruned) begin
        a_satd_all :
        assert (satd_seen == {have_a && have_b && have_d, 1'b1, have_a, have_b})
        else $error("SATD of modes %b, available %b", satd_seen,
                    {have_a && have_b && have_d, 1'b1, have_a, have_b});
      end
    end
  end

  a_satd_full_policy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ipl_valid && issue_satd_p1) |-> mb_pruned && cost_ipl_i16);
  a_i16_rd_satd_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ipl_valid && cost_ipl_i16 && mb_pruned && !issue_satd_p1) |->
      cost_ipl_mode == {2'd0, satd_best});

  // tq_cost_i4 takes two cycles from the finished chain to its cost
  a_i4_cost_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      mb_state == ST_ADD |-> $past(i4_finished, 2))
  else $error("MB costs added before the I4 cost was formed");

  // tq_cost_mb registers the I16 plus chroma sum a cycle ahead of the add
  a_i16_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mb_state == ST_ADD |-> $stable(best16_cost) && $stable(inter_c_cost))
  else $error("I16 or chroma cost moved in the cycle before the MB add");

  // tq_cost_prune prepares a list over three stages from a settled block
  // number, and selects the winner's terms for an odd block without looking at
  // the commit
  a_list_blk_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req |-> $stable(list_blk) && $past($stable(list_blk)) && $past($stable(list_blk), 2))
  else $error("list of block %0d requested while its number moved", $sampled(list_blk));
  a_list_odd_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req && list_blk[0] |-> commit_pending)
  else $error("list of odd block %0d requested without a commit", $sampled(list_blk));

  // tq_cost_i16 reads the AC neighbor counts a cycle ahead, for the block
  // after the one issued or else for block 0
  a_i16_blocks_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      i16_issue && i16_iss_blk != 4'd0 |-> $past(i16_issue))
  else $error("I16 block %0d issued after an idle cycle", $sampled(i16_iss_blk));

  // The next block's list is formed at most 2 cycles after a decision
  a_list_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ip_commit && mb_pruned) |-> ##[1:2] list_valid);
  a_list_pruned_only :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> mb_pruned);

  // Early termination exactly when LR(mb_i4) + sum of J passes the I16 luma cost
  a_cut_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(i4_cut) |-> mb_early && sat_add(i4_sum, lr_mb_i4) > best16_cost);
  a_cut_when_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_ip_commit && mb_early && !mb_abort && !pre_s2_abort &&
       sat_add(sat_add(i4_sum, blk_min), lr_mb_i4) > best16_cost) |-> ##3 i4_cut);
  a_cut_stops_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      i4_cut |-> i4_finished && !(cost_ipl_valid && !cost_ipl_i16));

  // A chain stopped early leaves I_16x16 as the intra choice
  a_cut_intra_i16 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mb_state == ST_PICK && i4_cut) |-> win_type != MB_I4);
  a_cut_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_h_valid && i4_cut && cost_h_hdr[38:36] == MB_I16) |->
      cost_h_i16 && cost_h_modes == '0);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_inter_wins :
  cover property (@(posedge clk) (mb_state == ST_PICK) && win_type < 3'd4);
  c_i4_wins :
  cover property (@(posedge clk) (mb_state == ST_PICK) && win_type == 3'd4);
  c_i16_wins :
  cover property (@(posedge clk) (mb_state == ST_PICK) && win_type == 3'd5);
  c_idle_after_release :
  cover property (@(posedge clk) cost_s2_release ##[1:4] (mb_state == ST_IDLE));
  c_abort_in_luma :
  cover property (@(posedge clk) (mb_state == ST_LUMA) && pre_s2_abort);
  c_abort_withdraws_handoff :
  cover property (@(posedge clk) (mb_state == ST_HAND) && cost_s2_drop);
  c_abort_after_pick :
  cover property (@(posedge clk) cost_mb_drop);
  c_abort_before_start :
  cover property (@(posedge clk) cost_s2_drop && !cost_mb_drop);
  c_cut_early :
  cover property (@(posedge clk) $rose(i4_cut) && commits < 16);
  c_cut_after_last :
  cover property (@(posedge clk) $rose(i4_cut) && commits == 16);
  c_pruned_i4_wins :
  cover property (@(posedge clk) (mb_state == ST_PICK) && mb_pruned && win_type == MB_I4);

  // Stage-2 cycle count against a plain saturating counter
  localparam logic [3:0] ST_WB = 4'd9;
  localparam logic [3:0] ST_RELEASE = 4'd11;
  localparam logic [3:0] ST_GAP = 4'd12;
  logic [15:0] ref_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cycles <= '0;
    end else if (cost_mb_start) begin
      ref_cycles <= 16'd1;
    end else if (!(mb_state inside {ST_IDLE, ST_PICK, ST_WB, ST_HAND, ST_RELEASE, ST_GAP}) &&
                 ref_cycles != 16'hFFFF) begin
      ref_cycles <= ref_cycles + 16'd1;
    end
  end

  a_perf_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) cost_perf_cycles == ref_cycles)
  else $error("stage-2 cycle count %0d, expected %0d", cost_perf_cycles, ref_cycles);

  // tq_nbr registers its context on the early start
  a_start_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cost_mb_start == $past(
      cost_mb_start_next
  ))
  else $error("cost_mb_start does not follow cost_mb_start_next");

endmodule

bind tq_cost tq_cost_chk u_tq_cost_chk (.*);
