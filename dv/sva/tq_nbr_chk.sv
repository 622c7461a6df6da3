// =============================================================================
// tq_nbr_chk.sv : bound assertions for the neighbor manager
// =============================================================================

module tq_nbr_chk #(
    parameter int CTX_W = 972
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pre_s1_start,
    input logic             pre_s1_slot,
    input logic [      1:0] nbr_fetch_done,
    input logic             cost_mb_start,
    input logic             cost_mb_start_next,
    input logic             pre_s2_slot_ws,
    input logic             cost_wb_valid,
    input logic             nbr_wb_busy,
    input logic [CTX_W-1:0] ctx,
    input logic             avail_b,
    input logic             avail_c,
    input logic             avail_d,
    input logic             fe_read_top,
    input logic             fe_read_topright,
    input logic             fe_read_topleft,
    input logic             fe_slot_q,
    input logic             fe_active_q,
    input logic [      1:0] fetch_pend_q,
    input logic             wb_read,
    input logic             wb_write,
    input logic             ram_free,
    input logic             line_en,
    input logic [      7:0] line_addr,
    input logic [      7:0] wb_x_q,
    input logic [      7:0] pre_s1_mbx,
    input logic [      7:0] pre_s1_mby,
    input logic [      8:0] pre_s1_width,
    input logic [      7:0] fe_x_q,
    input logic [      1:0] forward_c,
    input logic [      7:0] slot_mbx0,
    input logic [      7:0] slot_mbx1
);

  // low at the first edge after a reset, so $past never reaches into it
  logic past_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
    end else begin
      past_ok <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage-2 handshake
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cost_mb_start |-> !nbr_wb_busy)
  else $error("cost_mb_start while a write-back is busy");

  a_wb_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cost_wb_valid |-> !nbr_wb_busy)
  else $error("write-back while the previous one is busy");

  a_start_wb_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(cost_mb_start && cost_wb_valid))
  else $error("cost_mb_start and cost_wb_valid in one cycle");

  // The picture origin is decoded from the position of the cycle before the start
  a_s1_position_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_ok && pre_s1_start |-> $stable(pre_s1_mbx) && $stable(pre_s1_mby))
  else $error("stage-1 position changed in the cycle of its start");

  // The context is formed without a stage-1 start of the slot that stage 2 starts next
  a_start_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_mb_start_next |-> !(pre_s1_start && pre_s1_slot == pre_s2_slot_ws))
  else $error("stage-1 start in the slot that stage 2 starts next");

  // Context holds from one MB start to the next
  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) past_ok && !cost_mb_start |-> $stable(ctx))
  else $error("context changed between MB starts");

  // ---------------------------------------------------------------------------
  // Write-back sequence
  // ---------------------------------------------------------------------------
  a_wb_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wb_valid |=> nbr_wb_busy [* 2] ##1 !nbr_wb_busy)
  else $error("nbr_wb_busy does not cover the write-back");

  // The old slot is read for the corner before the new one is written
  a_wb_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_wb_valid |=> (wb_read && line_en && line_addr == wb_x_q)
      ##1 (wb_write && line_en && line_addr == wb_x_q))
  else $error("write-back did not read then write its slot");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) past_ok && wb_write |-> $past(
      wb_read
  ) && $past(
      line_addr
  ) == line_addr)
  else $error("slot overwritten before the corner was saved");

  // Fetch reads never meet a write-back access
  a_fetch_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_read_top || fe_read_topright || fe_read_topleft) |-> ram_free)
  else $error("fetch read while the write-back owns the stores");

  // ---------------------------------------------------------------------------
  // Right edge
  // ---------------------------------------------------------------------------
  // Column positions are 8 bits wide, so column 255 plus one reads as column 0. These state
  // the edge rules in integers, where nothing wraps.
  a_no_topright_last_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start && int'(pre_s1_mbx) + 1 >= int'(pre_s1_width) |-> !avail_c)
  else $error("top-right neighbor available at the last column");

  a_fetch_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_read_top || int'(line_addr) == int'(fe_x_q)) &&
      (!fe_read_topright || int'(line_addr) == int'(fe_x_q) + 1) &&
      (!fe_read_topleft || int'(line_addr) == int'(fe_x_q) - 1))
  else $error("fetch read outside the columns above the MB");

  a_forward_topright :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!forward_c[0] || int'(wb_x_q) == int'(slot_mbx0) + 1) &&
      (!forward_c[1] || int'(wb_x_q) == int'(slot_mbx1) + 1))
  else $error("write-back forwarded as top-right to an MB it is not above and right of");

  c_last_column_widest :
  cover property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start && pre_s1_width == 9'd256 && pre_s1_mbx == 8'd255 && pre_s1_mby != 8'd0);
  c_topright_widest :
  cover property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start && pre_s1_width == 9'd256 && pre_s1_mbx == 8'd254 && avail_c);

  // ---------------------------------------------------------------------------
  // Fetch completion
  // ---------------------------------------------------------------------------
  a_start_slot_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_s1_start |-> !fetch_pend_q[pre_s1_slot] && !(fe_active_q && fe_slot_q == pre_s1_slot))
  else $error("slot restarted while its fetch runs");

  logic [1:0] need_b;
  logic [1:0] need_c;
  logic [1:0] need_d;
  logic [1:0] seen_d;
  logic [1:0] seen_b;
  logic [1:0] seen_c;
  logic [1:0] started;
  logic [1:0] done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_b  <= '0;
      need_d  <= '0;
      seen_d  <= '0;
      need_c  <= '0;
      seen_b  <= '0;
      seen_c  <= '0;
      started <= '0;
      done_q  <= '0;
    end else begin
      done_q <= nbr_fetch_done;
      if (fe_read_top) seen_b[fe_slot_q] <= 1'b1;
      if (fe_read_topright) seen_c[fe_slot_q] <= 1'b1;
      if (fe_read_topleft) seen_d[fe_slot_q] <= 1'b1;
      if (pre_s1_start) begin
        need_b[pre_s1_slot]  <= avail_b;
        need_c[pre_s1_slot]  <= avail_c;
        need_d[pre_s1_slot]  <= avail_d;
        seen_d[pre_s1_slot]  <= 1'b0;
        seen_b[pre_s1_slot]  <= 1'b0;
        seen_c[pre_s1_slot]  <= 1'b0;
        started[pre_s1_slot] <= 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        if (nbr_fetch_done[s] && !done_q[s]) begin
          a_done_reads :
          assert (started[s] && (seen_b[s] || !need_b[s]) && (seen_c[s] || !need_c[s]) &&
                  (seen_d[s] || !need_d[s]))
          else $error("fetch of slot %0d done before its reads", s);
        end
      end
    end
  end

  a_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n) pre_s1_start |=> !nbr_fetch_done[$past(
      pre_s1_slot
  )])
  else $error("nbr_fetch_done did not clear on pre_s1_start");

  // The captured data of the last read arrives before the done flag
  a_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_read_topleft |=> !nbr_fetch_done[fe_slot_q])
  else $error("fetch done in the cycle its last read returns");

endmodule

bind tq_nbr tq_nbr_chk #(
    .CTX_W(CTX_W)
) u_tq_nbr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pre_s1_start      (pre_s1_start),
    .pre_s1_slot       (pre_s1_slot),
    .nbr_fetch_done    (nbr_fetch_done),
    .cost_mb_start     (mb_start_q),
    .cost_mb_start_next(cost_mb_start_next),
    .pre_s2_slot_ws    (pre_s2_slot_ws),
    .cost_wb_valid     (cost_wb_valid),
    .nbr_wb_busy       (nbr_wb_busy),
    .ctx               (ctx),
    .avail_b           (avail_b),
    .avail_c           (avail_c),
    .avail_d           (avail_d),
    .fe_read_top       (fe_read_top),
    .fe_read_topright  (fe_read_topright),
    .fe_read_topleft   (fe_read_topleft),
    .fe_slot_q         (fe_slot_q),
    .fe_active_q       (fe_active_q),
    .fetch_pend_q      (fetch_pend_q),
    .wb_read           (wb_read),
    .wb_write          (wb_write),
    .ram_free          (ram_free),
    .line_en           (line_en),
    .line_addr         (line_addr),
    .wb_x_q            (wb_x_q),
    .pre_s1_mbx        (pre_s1_mbx),
    .pre_s1_mby        (pre_s1_mby),
    .pre_s1_width      (pre_s1_width),
    .fe_x_q            (fe_x_q),
    .forward_c         (forward_c),
    .slot_mbx0         (slot_mbx_q[0]),
    .slot_mbx1         (slot_mbx_q[1])
);
