// =============================================================================
// tq_cabac_regs_chk.sv : assertions bound to the CABAC register file
// =============================================================================

module tq_cabac_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       irq,
    input logic       psel,
    input logic       penable,
    input logic       pwrite,
    input logic       pready,
    input logic       pslverr,
    input logic       decide_q,
    input logic       hit_push,
    input logic       write_ok,
    input logic       write_ok_q,
    input logic       wr_abort_q,
    input logic       regs_abort_valid,
    input logic       in_bind_valid,
    input logic       regs_bind_done,
    input logic [1:0] regs_bind_result
);

  `include "tq_cabac_defs.vh"

  localparam int REG_WAITS = 2;
  localparam int PUSH_WAITS = 20;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reset guards
  // ---------------------------------------------------------------------------
  logic past_ok;
  logic in_reset;
  bit   started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
    end else begin
      past_ok <= 1'b1;
    end
  end

  assign in_reset = !rst_n && started;

  // ---------------------------------------------------------------------------
  // APB protocol
  // ---------------------------------------------------------------------------
  logic access;
  logic setup_seen;
  logic push_access;
  int   wait_count;

  assign access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= 0;
    end else if (access && !pready) begin
      wait_count <= wait_count + 1;
    end else begin
      wait_count <= 0;
    end
  end

  // Transfers set up in reset only have to complete.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen  <= 1'b0;
      push_access <= 1'b0;
    end else begin
      if (psel && !penable) begin
        setup_seen <= 1'b1;
      end else if (pready || !psel) begin
        setup_seen <= 1'b0;
      end
      if (decide_q) begin
        push_access <= write_ok && hit_push;
      end else if (pready) begin
        push_access <= 1'b0;
      end
    end
  end

  a_ready_in_access :
  assert property (pready |-> access);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_ready_one_cycle :
  assert property (pready |=> !pready);
  a_register_waits :
  assert property (access && !pready && wait_count == REG_WAITS - 1 && setup_seen &&
                   !push_access && !(decide_q && write_ok && hit_push) |=> pready)
  else $error("register access past %0d wait states", REG_WAITS);
  a_no_early_ready :
  assert property (access && !pready && wait_count < REG_WAITS - 1 |=> !pready);
  a_push_waits :
  assert property (access && !pready |-> wait_count < PUSH_WAITS)
  else $error("PUSH past %0d wait states", PUSH_WAITS);
  a_push_no_error :
  assert property (pready && push_access |-> !pslverr);

  a_ready_low_in_reset :
  assert property (disable iff (1'b0) in_reset |-> !pready);
  a_irq_low_in_reset :
  assert property (disable iff (1'b0) in_reset |-> !irq);

  // ---------------------------------------------------------------------------
  // Abort and binding
  // ---------------------------------------------------------------------------
  a_abort_after_write :
  assert property (past_ok && regs_abort_valid |-> $past(
      pready && pwrite && write_ok_q && wr_abort_q
  ));
  a_abort_taken :
  assert property (pready && pwrite && write_ok_q && wr_abort_q |=> regs_abort_valid);
  a_bind_done_pulse :
  assert property (regs_bind_done |=> !regs_bind_done);
  a_bind_done_requested :
  assert property (past_ok && regs_bind_done |-> $past(in_bind_valid));

  c_bind_aborted :
  cover property (regs_bind_done && regs_bind_result == TQC_BIND_ABORTED);
  c_bind_no_entry :
  cover property (regs_bind_done && regs_bind_result == TQC_BIND_NO_ENTRY);
  c_bind_mismatch :
  cover property (regs_bind_done && regs_bind_result == TQC_BIND_MISMATCH);

endmodule

bind tq_cabac_regs tq_cabac_regs_chk u_tq_cabac_regs_chk (.*);

// -----------------------------------------------------------------------------
// Slice queues
// -----------------------------------------------------------------------------
module tq_cabac_regs_queue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] state_q         [0:31],
    input logic [ 2:0] count_q         [ 0:7],
    input logic [ 7:0] order_q         [ 0:7],
    input logic        copy_active_q,
    input logic        copy_write,
    input logic [ 2:0] push_stream_q,
    input logic [ 1:0] push_slot_q,
    input logic        push_commit,
    input logic        push_append,
    input logic        push_start,
    input logic        nal_hdr_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the line number does not matter here
    input logic [ 7:0] nal_hdr_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        nal_rel_valid,
    input logic [ 4:0] nal_rel_entry,
    input logic        bind_take,
    input logic [ 4:0] head_entry,
    input logic        wait_q,
    input logic        regs_bind_done,
    input logic [ 1:0] regs_bind_result,
    input logic        in_bind_valid,
    input logic        regs_abort_valid,
    input logic        in_close_valid,
    input logic [31:0] queue_level,
    input logic [ 3:0] ent_tag_q       [0:31],
    input logic [ 7:0] ent_x_q         [0:31],
    input logic [ 7:0] ent_y_q         [0:31],
    input logic [ 3:0] push_tag,
    input logic [ 2:0] in_close_stream,
    input logic [ 3:0] in_close_tag,
    input logic [ 2:0] abort_stream_q,
    input logic [ 3:0] abort_tag_q,
    input logic [ 2:0] in_bind_stream,
    input logic [ 3:0] in_bind_tag,
    input logic [ 7:0] in_bind_x,
    input logic [ 7:0] in_bind_y,
    input logic        in_bind_first,
    input logic [ 4:0] regs_bind_entry
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_QUEUED = 2'd1;
  localparam logic [1:0] ST_TAKEN = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [4:0] push_entry;

  assign push_entry = {push_stream_q, push_slot_q};

  // ---------------------------------------------------------------------------
  // Counts and states
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < 8; s++) begin : g_stream
    logic [2:0] queued;
    logic [2:0] listed;

    always_comb begin
      queued = 3'd0;
      for (int k = 0; k < 4; k++) begin
        queued = queued + {2'd0, state_q[4*s+k] == ST_QUEUED};
      end
    end

    // every listed slot is queued, so the list and the states agree
    always_comb begin
      listed = 3'd0;
      for (int k = 0; k < 4; k++) begin
        if (k < count_q[s] && state_q[4*s+order_q[s][2*k+:2]] == ST_QUEUED) begin
          listed = listed + 3'd1;
        end
      end
    end

    a_count_range :
    assert property (count_q[s] <= 3'd4);
    a_count_matches :
    assert property (count_q[s] == queued);
    a_list_queued :
    assert property (listed == count_q[s]);
  end

  // previous states kept here, since $past of an unpacked element does not
  // build in every simulator
  logic [1:0] state_prev_q[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 32; e++) begin
        state_prev_q[e] <= ST_FREE;
      end
    end else begin
      for (int e = 0; e < 32; e++) begin
        state_prev_q[e] <= state_q[e];
      end
    end
  end

  for (genvar e = 0; e < 32; e++) begin : g_entry
    a_state_legal :
    assert property (state_q[e] != 2'd3);
    a_queued_after_free :
    assert property (state_q[e] == ST_QUEUED && state_prev_q[e] != ST_QUEUED |->
                     state_prev_q[e] == ST_FREE);
    a_taken_after_queued :
    assert property (state_q[e] == ST_TAKEN && state_prev_q[e] != ST_TAKEN |->
                     state_prev_q[e] == ST_QUEUED);
  end

  // ---------------------------------------------------------------------------
  // Push, release and header reads
  // ---------------------------------------------------------------------------
  a_copy_into_free :
  assert property (copy_active_q |-> state_q[push_entry] == ST_FREE)
  else $error("push copy into entry %0d in state %0d", push_entry, state_q[push_entry]);
  a_append_into_free :
  assert property (push_append |-> state_q[push_entry] == ST_FREE);
  a_commit_after_copy :
  assert property (push_commit |-> !copy_active_q);
  a_no_start_while_copy :
  assert property (push_start |-> !copy_active_q);
  a_release_taken :
  assert property (nal_rel_valid |-> state_q[nal_rel_entry] == ST_TAKEN)
  else $error("release of entry %0d in state %0d", nal_rel_entry, state_q[nal_rel_entry]);
  a_read_first :
  assert property (nal_hdr_rd_valid |-> !copy_write);
  a_read_taken :
  assert property (nal_hdr_rd_valid |-> state_q[nal_hdr_rd_addr[7:3]] == ST_TAKEN);

  // ---------------------------------------------------------------------------
  // Binding
  // ---------------------------------------------------------------------------
  a_take_queued :
  assert property (bind_take |-> state_q[head_entry] == ST_QUEUED);
  a_take_answers_ok :
  assert property (bind_take |=> regs_bind_done && regs_bind_result == 2'd0);
  a_wait_needs_request :
  assert property (wait_q |-> $past(in_bind_valid));

  // ---------------------------------------------------------------------------
  // Reference model of entry states and queue order
  // ---------------------------------------------------------------------------
  // The formal proof of the queues checks the same model. older_q[e][k] is
  // set when entry k of the stream of e was queued before e. An entry is
  // discarded when it and every older queued entry carry the tag of a close or
  // abort of the cycle.
  logic [ 1:0] model_state        [32];
  logic [ 3:0] model_tag          [32];
  logic [ 3:0] older_q            [32];
  logic [ 7:0] model_closed_valid;
  logic [ 3:0] model_closed_tag   [ 8];
  logic [ 1:0] model_next         [32];
  logic [31:0] model_queued;
  logic [31:0] model_tag_hit;
  logic [31:0] model_discard;
  logic [31:0] model_oldest;
  logic        model_push;
  logic        model_push_closed;

  assign model_push_closed = (model_closed_valid[push_stream_q] &&
      model_closed_tag[push_stream_q] == push_tag) ||
      (in_close_valid && in_close_stream == push_stream_q && in_close_tag == push_tag) ||
      (regs_abort_valid && abort_stream_q == push_stream_q && abort_tag_q == push_tag);
  assign model_push = push_commit && !model_push_closed;

  always_comb begin
    for (int e = 0; e < 32; e++) begin
      model_queued[e] = model_state[e] == ST_QUEUED;
      model_tag_hit[e] = (in_close_valid && in_close_stream == 3'(e / 4) &&
          in_close_tag == model_tag[e]) ||
          (regs_abort_valid && abort_stream_q == 3'(e / 4) && abort_tag_q == model_tag[e]);
    end
    for (int e = 0; e < 32; e++) begin
      model_discard[e] = model_queued[e] && model_tag_hit[e];
      model_oldest[e]  = model_queued[e];
      for (int k = 0; k < 4; k++) begin
        if (older_q[e][k] && model_queued[(e/4)*4+k]) begin
          model_oldest[e] = 1'b0;
          if (!model_tag_hit[(e/4)*4+k]) model_discard[e] = 1'b0;
        end
      end
    end
    for (int e = 0; e < 32; e++) begin
      model_next[e] = model_state[e];
      if (model_discard[e]) model_next[e] = ST_FREE;
      if (bind_take && head_entry == 5'(e)) model_next[e] = ST_TAKEN;
      if (nal_rel_valid && nal_rel_entry == 5'(e)) model_next[e] = ST_FREE;
      if (model_push && push_entry == 5'(e)) model_next[e] = ST_QUEUED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 32; e++) begin
        model_state[e] <= ST_FREE;
        model_tag[e]   <= '0;
        older_q[e]     <= '0;
      end
      for (int s = 0; s < 8; s++) model_closed_tag[s] <= '0;
      model_closed_valid <= '0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        model_state[e] <= model_next[e];
        if (model_push && push_entry == 5'(e)) begin
          model_tag[e] <= push_tag;
          for (int k = 0; k < 4; k++) begin
            older_q[e][k] <= model_next[(e/4)*4+k] == ST_QUEUED && k != e % 4;
          end
        end else if (model_push && push_stream_q == 3'(e / 4)) begin
          older_q[e][push_slot_q] <= 1'b0;
        end
      end
      for (int s = 0; s < 8; s++) begin
        if (regs_abort_valid && abort_stream_q == 3'(s)) begin
          model_closed_valid[s] <= 1'b1;
          model_closed_tag[s]   <= abort_tag_q;
        end else if (in_close_valid && in_close_stream == 3'(s)) begin
          model_closed_valid[s] <= 1'b1;
          model_closed_tag[s]   <= in_close_tag;
        end else if (bind_take && in_bind_first && in_bind_stream == 3'(s) &&
                     model_closed_tag[s] != in_bind_tag) begin
          model_closed_valid[s] <= 1'b0;
        end
      end
    end
  end

  // model against the queue
  logic [2:0] model_held[8];
  logic [7:0] order_ok;

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      model_held[s] = '0;
      for (int k = 0; k < 4; k++) model_held[s] += 3'(model_state[4*s+k] != ST_FREE);
      order_ok[s] = 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (3'(k + 1) < count_q[s] && !older_q[4*s+order_q[s][2*k+2+:2]][order_q[s][2*k+:2]]) begin
          order_ok[s] = 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < 32; e++) begin : g_model
    a_state_model :
    assert property (state_q[e] == model_state[e])
    else $error("entry %0d in state %0d, model %0d", e, state_q[e], model_state[e]);
  end

  for (genvar s = 0; s < 8; s++) begin : g_level
    a_level_held :
    assert property (queue_level[4*s+:4] == {1'b0, model_held[s]})
    else $error("Q_LEVEL of stream %0d is %0d, %0d held", s, queue_level[4*s+:4], model_held[s]);
  end

  a_list_in_push_order :
  assert property (&order_ok);
  a_push_kept :
  assert property (push_commit |-> push_append == model_push);
  a_bind_oldest :
  assert property (bind_take |-> model_oldest[head_entry] && head_entry[4:2] == in_bind_stream &&
                   model_tag[head_entry] == in_bind_tag && ent_x_q[head_entry] == in_bind_x &&
                   ent_y_q[head_entry] == in_bind_y);
  a_bind_ok_entry :
  assert property (bind_take |=> regs_bind_entry == $past(head_entry));

  // A request seen with a queued entry and no close or abort of its stream
  // is answered in the next cycle.
  logic bind_stalled;

  assign bind_stalled = (in_close_valid && in_close_stream == in_bind_stream) ||
      (regs_abort_valid && abort_stream_q == in_bind_stream);

  a_bind_progress :
  assert property (in_bind_valid && !regs_bind_done && !bind_stalled &&
                   count_q[in_bind_stream] != 3'd0 |=> regs_bind_done);

  c_wait_then_bind :
  cover property (wait_q ##[1:$] regs_bind_done && regs_bind_result == 2'd0);
  c_abort_and_close :
  cover property (regs_abort_valid && in_close_valid);
  c_read_delays_copy :
  cover property (copy_active_q && nal_hdr_rd_valid);

endmodule

bind tq_cabac_regs_queue tq_cabac_regs_queue_chk u_tq_cabac_regs_queue_chk (.*);
