// =============================================================================
// tq_cabac_regs_queue_env.sv : formal environment of the slice queues
// =============================================================================

// -----------------------------------------------------------------------------
// Reference model and properties, bound into the queue
// -----------------------------------------------------------------------------
module tq_cabac_regs_queue_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] state_q         [0:31],
    input logic [ 7:0] order_q         [ 0:7],
    input logic [ 2:0] count_q         [ 0:7],
    input logic [ 3:0] ent_tag_q       [0:31],
    input logic [ 7:0] ent_x_q         [0:31],
    input logic [ 7:0] ent_y_q         [0:31],
    input logic        copy_active_q,
    input logic [ 2:0] push_stream_q,
    input logic [ 1:0] push_slot_q,
    input logic        push_commit,
    input logic        push_append,
    input logic [ 3:0] push_tag,
    input logic [31:0] queue_level,
    input logic        abort_valid_q,
    input logic [ 2:0] abort_stream_q,
    input logic [ 3:0] abort_tag_q,
    input logic        in_close_valid,
    input logic [ 2:0] in_close_stream,
    input logic [ 3:0] in_close_tag,
    input logic        in_bind_valid,
    input logic [ 2:0] in_bind_stream,
    input logic [ 3:0] in_bind_tag,
    input logic [ 7:0] in_bind_x,
    input logic [ 7:0] in_bind_y,
    input logic        in_bind_first,
    input logic        bind_take,
    input logic [ 4:0] head_entry,
    input logic        regs_bind_done,
    input logic [ 1:0] regs_bind_result,
    input logic [ 4:0] regs_bind_entry,
    input logic        nal_rel_valid,
    input logic [ 4:0] nal_rel_entry
);

  localparam int ENTRIES = 32;
  localparam int STREAMS = 8;
  localparam int DEPTH = 4;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] QUEUED = 2'd1;
  localparam logic [1:0] TAKEN = 2'd2;
  localparam logic [1:0] BIND_OK = 2'd0;
  // A request is answered in the cycle after it is seen with a queued entry
  // and no close or abort of its stream. Those stall it a cycle each.
  localparam logic [2:0] BIND_BOUND = 3'd1;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  // older_q[e][k] is set when entry k of the same stream was queued before e.
  logic [        1:0] model_state        [ENTRIES];
  logic [        3:0] model_tag          [ENTRIES];
  logic [  DEPTH-1:0] older_q            [ENTRIES];
  logic [STREAMS-1:0] model_closed_valid;
  logic [        3:0] model_closed_tag   [STREAMS];

  logic [        4:0] push_entry;
  logic               push_closed;
  logic               push_model;

  assign push_entry = {push_stream_q, push_slot_q};
  assign push_closed = (model_closed_valid[push_stream_q] &&
      model_closed_tag[push_stream_q] == push_tag) ||
      (in_close_valid && in_close_stream == push_stream_q && in_close_tag == push_tag) ||
      (abort_valid_q && abort_stream_q == push_stream_q && abort_tag_q == push_tag);
  assign push_model = push_commit && !push_closed;

  // An entry is discarded when it and every older queued entry of its stream
  // carry the tag of a close or abort of this cycle.
  logic [ENTRIES-1:0] queued;
  logic [ENTRIES-1:0] tag_hit;
  logic [ENTRIES-1:0] discard;
  logic [ENTRIES-1:0] oldest;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      queued[e] = model_state[e] == QUEUED;
      tag_hit[e] = (in_close_valid && in_close_stream == 3'(e / DEPTH) &&
          in_close_tag == model_tag[e]) ||
          (abort_valid_q && abort_stream_q == 3'(e / DEPTH) && abort_tag_q == model_tag[e]);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      discard[e] = queued[e] && tag_hit[e];
      oldest[e]  = queued[e];
      for (int k = 0; k < DEPTH; k++) begin
        if (older_q[e][k] && queued[(e/DEPTH)*DEPTH+k]) begin
          oldest[e] = 1'b0;
          if (!tag_hit[(e/DEPTH)*DEPTH+k]) discard[e] = 1'b0;
        end
      end
    end
  end

  logic [1:0] state_next[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      state_next[e] = model_state[e];
      if (discard[e]) state_next[e] = FREE;
      if (bind_take && head_entry == 5'(e)) state_next[e] = TAKEN;
      if (nal_rel_valid && nal_rel_entry == 5'(e)) state_next[e] = FREE;
      if (push_model && push_entry == 5'(e)) state_next[e] = QUEUED;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        model_state[e] <= FREE;
        model_tag[e]   <= '0;
        older_q[e]     <= '0;
      end
      for (int s = 0; s < STREAMS; s++) model_closed_tag[s] <= '0;
      model_closed_valid <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        model_state[e] <= state_next[e];
        if (push_model && push_entry == 5'(e)) begin
          model_tag[e] <= push_tag;
          for (int k = 0; k < DEPTH; k++) begin
            older_q[e][k] <= state_next[(e/DEPTH)*DEPTH+k] == QUEUED && k != e % DEPTH;
          end
        end else if (push_model && push_stream_q == 3'(e / DEPTH)) begin
          older_q[e][push_slot_q] <= 1'b0;
        end
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (abort_valid_q && abort_stream_q == 3'(s)) begin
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

  // ---------------------------------------------------------------------------
  // Per-entry and per-stream checks
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] entry_ok;
  logic [STREAMS-1:0] list_ok;
  logic [STREAMS-1:0] level_ok;
  logic [STREAMS-1:0] count_ok;
  logic [        2:0] model_queued[STREAMS];
  logic [        2:0] model_held  [STREAMS];
  logic [        4:0] listed;
  logic [        4:0] next_listed;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_ok[e] = state_q[e] != 2'd3 && state_q[e] == model_state[e] &&
          (!queued[e] || ent_tag_q[e] == model_tag[e]);
    end
    for (int s = 0; s < STREAMS; s++) begin
      model_queued[s] = '0;
      model_held[s]   = '0;
      for (int k = 0; k < DEPTH; k++) begin
        model_queued[s] += 3'(model_state[s*DEPTH+k] == QUEUED);
        model_held[s] += 3'(model_state[s*DEPTH+k] != FREE);
      end
      count_ok[s] = count_q[s] == model_queued[s];
      level_ok[s] = queue_level[4*s+:4] == {1'b0, model_held[s]};
      // the queue list holds the queued entries, oldest first
      list_ok[s]  = 1'b1;
      for (int k = 0; k < DEPTH; k++) begin
        listed = 5'(s * DEPTH) + 5'(order_q[s][2*k+:2]);
        if (3'(k) < count_q[s]) begin
          if (!queued[listed]) list_ok[s] = 1'b0;
          if (k == 0 && !oldest[listed]) list_ok[s] = 1'b0;
          for (int j = k + 1; j < DEPTH; j++) begin
            next_listed = 5'(s * DEPTH) + 5'(order_q[s][2*j+:2]);
            if (3'(j) < count_q[s] && (!older_q[next_listed][order_q[s][2*k+:2]] ||
                older_q[listed][order_q[s][2*j+:2]])) begin
              list_ok[s] = 1'b0;
            end
          end
        end
      end
    end
  end

  // queue age is a strict order among the queued entries of a stream
  logic [ENTRIES-1:0] age_ok;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      age_ok[e] = !older_q[e][e%DEPTH];
      for (int k = 0; k < DEPTH; k++) begin
        if (queued[e] && queued[(e/DEPTH)*DEPTH+k] && k != e % DEPTH &&
            older_q[e][k] == older_q[(e/DEPTH)*DEPTH+k][e%DEPTH]) begin
          age_ok[e] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bind answers and progress
  // ---------------------------------------------------------------------------
  logic       took_q;
  logic [4:0] took_entry_q;
  logic [2:0] bind_age_q;
  logic       bind_stalled;

  assign bind_stalled = (in_close_valid && in_close_stream == in_bind_stream) ||
      (abort_valid_q && abort_stream_q == in_bind_stream);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q       <= 1'b0;
      took_entry_q <= '0;
      bind_age_q   <= '0;
    end else begin
      took_q       <= bind_take;
      took_entry_q <= head_entry;
      if (!in_bind_valid || regs_bind_done || model_queued[in_bind_stream] == 3'd0) begin
        bind_age_q <= '0;
      end else if (bind_age_q != 3'd7 && !bind_stalled) begin
        bind_age_q <= bind_age_q + 3'd1;
      end
    end
  end

  // every entry is free, queued or taken, as the model says
  f_queue_entries :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok);
  f_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
  f_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) &list_ok);
  f_queue_age :
  assert property (@(posedge clk) disable iff (!rst_n) &age_ok);
  f_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) &level_ok);

  // a push lands in a free entry, and only a rejected push is lost
  f_queue_copy_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !copy_active_q || model_state[push_entry] == FREE);
  f_queue_push_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push_commit || model_state[push_entry] == FREE);
  f_queue_push_kept :
  assert property (@(posedge clk) disable iff (!rst_n) push_append == push_model);

  // binding takes the oldest queued entry of the stream, of the right slice
  f_queue_bind_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bind_take || (oldest[head_entry] && head_entry[4:2] == in_bind_stream &&
      model_tag[head_entry] == in_bind_tag && ent_x_q[head_entry] == in_bind_x &&
      ent_y_q[head_entry] == in_bind_y));
  f_queue_bind_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_bind_done && regs_bind_result == BIND_OK) == took_q &&
      (!took_q || regs_bind_entry == took_entry_q));
  f_queue_bind_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bind_age_q <= BIND_BOUND);

  // release of a taken entry only
  f_queue_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !nal_rel_valid || model_state[nal_rel_entry] == TAKEN);

endmodule

bind tq_cabac_regs_queue tq_cabac_regs_queue_formal u_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_q         (state_q),
    .order_q         (order_q),
    .count_q         (count_q),
    .ent_tag_q       (ent_tag_q),
    .ent_x_q         (ent_x_q),
    .ent_y_q         (ent_y_q),
    .copy_active_q   (copy_active_q),
    .push_stream_q   (push_stream_q),
    .push_slot_q     (push_slot_q),
    .push_commit     (push_commit),
    .push_append     (push_append),
    .push_tag        (push_tag),
    .queue_level     (queue_level),
    .abort_valid_q   (abort_valid_q),
    .abort_stream_q  (abort_stream_q),
    .abort_tag_q     (abort_tag_q),
    .in_close_valid  (in_close_valid),
    .in_close_stream (in_close_stream),
    .in_close_tag    (in_close_tag),
    .in_bind_valid   (in_bind_valid),
    .in_bind_stream  (in_bind_stream),
    .in_bind_tag     (in_bind_tag),
    .in_bind_x       (in_bind_x),
    .in_bind_y       (in_bind_y),
    .in_bind_first   (in_bind_first),
    .bind_take       (bind_take),
    .head_entry      (head_entry),
    .regs_bind_done  (regs_bind_done),
    .regs_bind_result(regs_bind_result),
    .regs_bind_entry (regs_bind_entry),
    .nal_rel_valid   (nal_rel_valid),
    .nal_rel_entry   (nal_rel_entry)
);

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
// Two of the eight streams, with two-bit tags and one-bit MB positions, are
// driven. The other streams stay idle and their entries free.
module tq_cabac_regs_queue_env (
    input logic       clk,
    input logic       rst_n,
    input logic       push_go,
    input logic       push_stream_in,
    input logic [1:0] push_tag_in,
    input logic       push_x_in,
    input logic       push_y_in,
    input logic       abort_go,
    input logic       abort_stream_in,
    input logic [1:0] abort_tag_in,
    input logic       bind_go,
    input logic       bind_stream_in,
    input logic [1:0] bind_tag_in,
    input logic       bind_x_in,
    input logic       bind_y_in,
    input logic       bind_first_in,
    input logic       close_go,
    input logic       close_stream_in,
    input logic [1:0] close_tag_in,
    input logic       rel_go,
    input logic [4:0] rel_entry_in,
    input logic       rd_go,
    input logic [7:0] rd_addr_in
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* assume (rst_n == started);

  // ---------------------------------------------------------------------------
  // Register file side: one APB transfer at a time
  // ---------------------------------------------------------------------------
  logic       push_busy_q;
  logic       commit_q;
  logic [1:0] apb_gap_q;
  logic [2:0] push_stream_q;
  logic [3:0] push_tag_q;
  logic [7:0] push_x_q;
  logic [7:0] push_y_q;
  logic       push_copy_last;
  logic [7:0] queue_full;
  logic [2:0] push_stream;

  assign push_stream = {2'b00, push_stream_in};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_busy_q <= 1'b0;
      commit_q    <= 1'b0;
      apb_gap_q   <= '0;
    end else begin
      commit_q <= push_copy_last;
      if (push_go) push_busy_q <= 1'b1;
      else if (commit_q) push_busy_q <= 1'b0;
      if (commit_q || abort_go) apb_gap_q <= 2'd2;
      else if (apb_gap_q != 2'd0) apb_gap_q <= apb_gap_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (push_go) begin
      push_stream_q <= push_stream;
      push_tag_q    <= {2'b00, push_tag_in};
      push_x_q      <= {7'd0, push_x_in};
      push_y_q      <= {7'd0, push_y_in};
    end
  end

  always @* begin
    if (rst_n) begin
      assume (!push_go || (!push_busy_q && apb_gap_q == 2'd0 && !queue_full[push_stream]));
      assume (!abort_go || (!push_busy_q && apb_gap_q == 2'd0 && !push_go));
    end
  end

  // ---------------------------------------------------------------------------
  // Record input side: a request held until its answer
  // ---------------------------------------------------------------------------
  logic       bind_valid_q;
  logic [2:0] bind_stream_q;
  logic [3:0] bind_tag_q;
  logic [7:0] bind_x_q;
  logic [7:0] bind_y_q;
  logic       bind_first_q;
  logic       wait_valid;
  logic       push_discard;
  logic       entry_discard;
  logic       regs_bind_done;
  logic [1:0] regs_bind_result;
  logic [4:0] regs_bind_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_valid_q <= 1'b0;
    end else begin
      if (bind_go) bind_valid_q <= 1'b1;
      else if (regs_bind_done) bind_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bind_go) begin
      bind_stream_q <= {2'b00, bind_stream_in};
      bind_tag_q    <= {2'b00, bind_tag_in};
      bind_x_q      <= {7'd0, bind_x_in};
      bind_y_q      <= {7'd0, bind_y_in};
      bind_first_q  <= bind_first_in;
    end
  end

  always @* begin
    if (rst_n) assume (!bind_go || !bind_valid_q);
  end

  // ---------------------------------------------------------------------------
  // Packer side: releases of taken entries, reads never back to back
  // ---------------------------------------------------------------------------
  logic [31:0] taken_q;
  logic        rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      rd_q    <= 1'b0;
    end else begin
      rd_q <= rd_go;
      for (int e = 0; e < 32; e++) begin
        if (regs_bind_done && regs_bind_result == 2'd0 && regs_bind_entry == 5'(e)) begin
          taken_q[e] <= 1'b1;
        end else if (rel_go && rel_entry_in == 5'(e)) begin
          taken_q[e] <= 1'b0;
        end
      end
    end
  end

  // The packer releases an entry that it took through a bind answer. The
  // assumption names the queue's state, which the model checks against the
  // answers (f_queue_bind_answer).
  always @* begin
    if (rst_n) begin
      assume (!rel_go || u_queue.state_q[rel_entry_in] == 2'd2);
      assume (!(rd_go && rd_q));
    end
  end

  // environment invariants, which also help the proof along
  always @(posedge clk) begin
    if (rst_n) begin
      f_env_push_busy : assert (push_busy_q == (u_queue.copy_active_q || commit_q));
      f_env_streams :
      assert (u_queue.push_stream_q[2:1] == 2'b00 && u_queue.abort_stream_q[2:1] == 2'b00);
    end
  end

  tq_cabac_regs_queue u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .push_start          (push_go),
      .push_commit         (commit_q),
      .push_stream         (push_stream),
      .push_hdr            (1024'd0),
      .push_hdr_bits       (11'd9),
      .push_slice_type     (1'b0),
      .push_qp             (6'd26),
      .push_init_idc       (2'd0),
      .push_tag            (push_tag_q),
      .push_last           (1'b0),
      .push_first_x        (push_x_q),
      .push_first_y        (push_y_q),
      .push_width          (9'd4),
      .push_height         (8'd1),
      .push_copy_last      (push_copy_last),
      .queue_full          (queue_full),
      .queue_level         (),
      .ev_push_discard     (push_discard),
      .ev_entry_discard    (entry_discard),
      .abort_soon          (abort_go),
      .abort_stream        ({2'b00, abort_stream_in}),
      .abort_tag           ({2'b00, abort_tag_in}),
      .regs_abort_valid    (),
      .regs_abort_stream   (),
      .regs_abort_tag      (),
      .in_bind_valid       (bind_valid_q),
      .in_bind_stream      (bind_stream_q),
      .in_bind_tag         (bind_tag_q),
      .in_bind_x           (bind_x_q),
      .in_bind_y           (bind_y_q),
      .in_bind_first       (bind_first_q),
      .regs_bind_done      (regs_bind_done),
      .regs_bind_result    (regs_bind_result),
      .regs_bind_entry     (regs_bind_entry),
      .regs_bind_hdr_bits  (),
      .regs_bind_slice_type(),
      .regs_bind_qp        (),
      .regs_bind_init_idc  (),
      .regs_bind_width     (),
      .regs_bind_height    (),
      .regs_bind_last      (),
      .wait_valid          (wait_valid),
      .wait_stream         (),
      .wait_tag            (),
      .in_close_valid      (close_go),
      .in_close_stream     ({2'b00, close_stream_in}),
      .in_close_tag        ({2'b00, close_tag_in}),
      .nal_rel_valid       (rel_go),
      .nal_rel_entry       (rel_entry_in),
      .nal_hdr_rd_valid    (rd_go),
      .nal_hdr_rd_addr     (rd_addr_in),
      .regs_hdr_rdata      ()
  );

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic waited_q;
  logic released_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q   <= 1'b0;
      released_q <= 1'b0;
    end else begin
      if (wait_valid) waited_q <= 1'b1;
      else if (regs_bind_done) waited_q <= 1'b0;
      if (rel_go && rel_entry_in == 5'd0) released_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_queue_full_with_taken : cover (queue_full[0] && taken_q[0]);
      c_bind_after_wait : cover (regs_bind_done && regs_bind_result == 2'd0 && waited_q);
      c_bind_mismatch : cover (regs_bind_done && regs_bind_result == 2'd2);
      c_discard_in_wait : cover (entry_discard && bind_valid_q && bind_stream_q == 3'd1);
      c_push_meets_close : cover (commit_q && close_go && push_discard);
      c_entry_reused : cover (released_q && taken_q[0] && commit_q && push_stream_q == 3'd0);
    end
  end

endmodule
