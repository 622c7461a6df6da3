// =============================================================================
// tq_regs_chk.sv : assertions bound to the register file
// =============================================================================

module tq_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       irq,
    input logic       psel,
    input logic       penable,
    input logic       pwrite,
    input logic       pready,
    input logic       pslverr,
    input logic       regs_dq_ready,
    input logic       pre_desc_valid,
    input logic       regs_rsp_valid,
    input logic       pre_dq_drop,
    input logic [1:0] pre_dq_qid,
    input logic       out_dq_retire,
    input logic [1:0] out_dq_qid,
    input logic [3:0] dq_valid,
    input logic       pre_s1_start,
    input logic       pre_s1_slot,
    input logic [1:0] regs_ws_done,
    input logic [7:0] gen_q            [0:7],
    input logic [7:0] start_vec,
    input logic [7:0] pending_q,
    input logic [7:0] active_valid_q,
    input logic [8:0] err_q,
    input logic [8:0] irq_en_q,
    input logic       apb_table_write,
    input logic       write_done,
    input logic       hit_scalar,
    input logic       hit_table,
    input logic       wr_abort_q,
    input logic       wr_scalar_q,
    input logic       abort_write_q,
    input logic       scalar_write_q,
    input logic       pre_abort_valid,
    input logic       regs_abort_ack,
    input logic       regs_abort_valid,
    input logic [2:0] regs_abort_stream,
    input logic [3:0] regs_abort_tag
);

  localparam int MAX_WAIT = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reset guards
  // ---------------------------------------------------------------------------
  // past_ok is low at the first edge after a reset, so $past never reaches
  // into a reset. A reset that powers up low gives no falling edge, and the
  // flops only take their reset value at the first clock edge, so the checks
  // in reset skip the first edge of the simulation.
  logic past_ok;
  logic in_reset;
  bit   started = 1'b0;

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

  // An access whose setup phase fell into reset only has to complete, so the
  // two-wait rule covers only transfers set up after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else if (psel && !penable) begin
      setup_seen <= 1'b1;
    end else if (pready || !psel) begin
      setup_seen <= 1'b0;
    end
  end

  a_wait_bound :
  assert property (access && !pready |-> wait_count < MAX_WAIT)
  else $error("PREADY later than %0d wait states", MAX_WAIT);
  a_ready_in_access :
  assert property (pready |-> access);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_ready_one_cycle :
  assert property (pready |=> !pready);
  a_no_ready_in_first_wait :
  assert property (access && !pready && wait_count == 0 |=> !pready);
  a_register_two_waits :
  assert property (access && !pready && wait_count == 1 && !hit_table && setup_seen |=> pready);

  // reset holds pready and irq low, checked without the reset disable
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) in_reset |-> !pready);
  a_irq_low_in_reset :
  assert property (disable iff (1'b0) in_reset |-> !irq);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // A write reaches a bank only in the cycle after an accepted transfer completes.
  a_table_write_accepted :
  assert property (apb_table_write |-> past_ok && $past(pready && pwrite && !pslverr));
  a_scalar_write_accepted :
  assert property (write_done && hit_scalar |-> past_ok && $past(pready && pwrite && !pslverr));
  a_scalar_strobe_accepted :
  assert property (scalar_write_q |-> past_ok && $past(pready && pwrite && !pslverr));
  a_rejected_changes_nothing :
  assert property (pready && pslverr && pwrite |=> !apb_table_write && !write_done &&
      !scalar_write_q && !abort_write_q);

  // the early strobes stand for the completed write of their target
  a_abort_strobe :
  assert property (abort_write_q == (write_done && wr_abort_q));
  a_scalar_strobe :
  assert property (scalar_write_q == (write_done && wr_scalar_q));

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (pre_desc_valid |-> regs_dq_ready);
  a_answer_next_cycle :
  assert property (past_ok |-> regs_rsp_valid == $past(pre_desc_valid));
  a_drop_valid_entry :
  assert property (pre_dq_drop |-> dq_valid[pre_dq_qid]);
  a_retire_valid_entry :
  assert property (out_dq_retire |-> dq_valid[out_dq_qid]);
  a_no_double_release :
  assert property (pre_dq_drop && out_dq_retire |-> pre_dq_qid != out_dq_qid);

  // ---------------------------------------------------------------------------
  // Commit and generation
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < 8; s++) begin : g_stream
    logic [7:0] gen_before;
    logic       took_commit;

    always_ff @(posedge clk) begin
      gen_before  <= gen_q[s];
      took_commit <= start_vec[s] && pending_q[s];
    end

    a_gen_at_start :
    assert property (##1 gen_q[s] != gen_before |-> took_commit && gen_q[s] == gen_before + 8'd1);
    a_commit_taken :
    assert property (start_vec[s] && pending_q[s] |=> !pending_q[s] && active_valid_q[s]);
    a_active_stays :
    assert property (active_valid_q[s] |=> active_valid_q[s]);
  end

  // ---------------------------------------------------------------------------
  // Working set and flags
  // ---------------------------------------------------------------------------
  for (genvar h = 0; h < 2; h++) begin : g_slot
    a_done_clears_on_start :
    assert property (past_ok && $fell(regs_ws_done[h]) |-> $past(pre_s1_start && pre_s1_slot == h));
    a_start_clears_done :
    assert property (pre_s1_start && pre_s1_slot == h |=> !regs_ws_done[h]);
  end

  a_irq_level :
  assert property (irq == |(err_q & irq_en_q));

  // ---------------------------------------------------------------------------
  // Accepted aborts
  // ---------------------------------------------------------------------------
  // An ABORT write and an internal abort can be accepted in consecutive cycles, in either
  // order, as when an internal abort meets the write and is held back a cycle. The two name
  // different pictures, and no third abort follows them.
  logic       abort_write;
  logic       abort_pair;
  logic       valid_before;
  logic [6:0] name_before;
  logic [1:0] write_seen;
  logic [1:0] ack_seen;
  logic [1:0] request_seen;

  assign abort_write = write_done && wr_abort_q;
  assign abort_pair  = regs_abort_valid && valid_before;

  // bit 0 is the cycle of the second accept, bit 1 that of the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
      name_before  <= '0;
      write_seen   <= '0;
      ack_seen     <= '0;
      request_seen <= '0;
    end else begin
      valid_before <= regs_abort_valid;
      name_before  <= {regs_abort_stream, regs_abort_tag};
      write_seen   <= {write_seen[0], abort_write};
      ack_seen     <= {ack_seen[0], regs_abort_ack};
      request_seen <= {request_seen[0], pre_abort_valid};
    end
  end

  a_abort_pair_sources :
  assert property (abort_pair |->
      (write_seen == 2'b10 && ack_seen == 2'b01) || (write_seen == 2'b01 && ack_seen == 2'b10))
  else $error("aborts in consecutive cycles not one ABORT write and one internal request");
  a_abort_pair_pictures :
  assert property (abort_pair |-> {regs_abort_stream, regs_abort_tag} != name_before)
  else $error("aborts in consecutive cycles both name stream %0d tag %0d", regs_abort_stream,
              regs_abort_tag);
  a_abort_run :
  assert property (abort_pair |=> !regs_abort_valid)
  else $error("three aborts accepted in consecutive cycles");

  c_abort_pair :
  cover property (abort_pair);
  c_abort_pair_held :
  cover property (abort_pair && write_seen[1] && request_seen[1]);

endmodule

bind tq_regs tq_regs_chk u_tq_regs_chk (.*);

// -----------------------------------------------------------------------------
// Working-set fetch
// -----------------------------------------------------------------------------
module tq_regs_ws_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        launch,
    input logic        busy_q,
    input logic        finish,
    input logic        issue,
    input logic        fetch_req,
    input logic [10:0] fetch_row,
    input logic        tbl_grant,
    input logic [ 2:0] addr_phase_q,
    input logic        rd2_valid_q,
    input logic [ 2:0] rd2_phase_q,
    input logic        ls_valid_q
);

  // Quads of one fetch, and the cycles from launch to finish with the RAM free
  localparam int QUADS = 55;
  localparam int FINISH_AGE = 60;
  localparam logic [2:0] PH_MAP = 3'd0;
  localparam logic [2:0] PH_SLIST = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int age;
  int stolen;
  int issued;
  int maps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age    <= 0;
      stolen <= 0;
      issued <= 0;
      maps   <= 0;
    end else if (launch) begin
      age    <= 1;
      stolen <= 0;
      issued <= 0;
      maps   <= 0;
    end else if (busy_q) begin
      age    <= age + 1;
      stolen <= stolen + int'(fetch_req && !tbl_grant);
      issued <= issued + int'(issue);
      maps   <= maps + int'(rd2_valid_q && rd2_phase_q == PH_MAP);
    end
  end

  // a request waits for the RAM with its row held
  a_request_held :
  assert property (fetch_req && !tbl_grant && !launch |=> fetch_req && $stable(fetch_row));

  // the scaling lists and multipliers are read after both map words returned
  a_map_before_lists :
  assert property (issue && addr_phase_q >= PH_SLIST |-> maps == 2);

  // every quad once, and one cycle late for each cycle APB took the RAM
  a_all_quads :
  assert property (finish |-> issued == QUADS);
  a_fetch_bound :
  assert property (busy_q |-> age <= FINISH_AGE + stolen)
  else $error("fetch running %0d cycles, %0d taken by APB", age, stolen);
  a_finish_exact :
  assert property (finish |-> age == FINISH_AGE + stolen);

  // the registered level scales are written before the fetch can finish
  a_lists_before_finish :
  assert property (finish |-> !ls_valid_q);

endmodule

bind tq_regs_ws tq_regs_ws_chk u_tq_regs_ws_chk (.*);

// -----------------------------------------------------------------------------
// Table RAM lanes
// -----------------------------------------------------------------------------
module tq_regs_table_chk (
    input logic       clk,
    input logic       apb_read,
    input logic       apb_write,
    input logic       fetch_req,
    input logic       fetch_grant,
    input logic [3:0] lane_en
);

  default clocking cb @(posedge clk);
  endclocking

  a_one_apb_access :
  assert property (!(apb_read && apb_write));
  a_apb_one_lane :
  assert property (apb_read || apb_write |-> $onehot(lane_en) && !fetch_grant);
  a_fetch_four_lanes :
  assert property (fetch_req && fetch_grant |-> lane_en == 4'hF);
  a_lanes_idle :
  assert property (!(apb_read || apb_write) && !fetch_req |-> lane_en == 4'h0);

endmodule

bind tq_regs_table tq_regs_table_chk u_tq_regs_table_chk (.*);

// -----------------------------------------------------------------------------
// Open pictures and abort requests
// -----------------------------------------------------------------------------
module tq_regs_pic_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] start_vec,
    input logic [63:0] stream_gens,
    input logic        pre_abort_valid,
    input logic [ 2:0] pre_abort_stream,
    input logic        regs_abort_ack,
    input logic        abort_internal,
    input logic        abort_accept,
    input logic        regs_abort_valid,
    input logic [ 7:0] regs_abort_gen
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // generation in force when the stage-1 request was raised
  logic       waiting_q;
  logic [7:0] raised_gen_q;
  logic [7:0] request_gen;
  logic [7:0] raised_gen;

  assign request_gen = stream_gens[8*pre_abort_stream+:8];
  assign raised_gen  = waiting_q ? raised_gen_q : request_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q    <= 1'b0;
      raised_gen_q <= '0;
    end else begin
      waiting_q <= pre_abort_valid && !regs_abort_ack;
      if (pre_abort_valid && !waiting_q) raised_gen_q <= request_gen;
    end
  end

  // A restart's abort carries the generation from before the start it makes
  a_internal_gen :
  assert property (abort_internal && abort_accept |=> regs_abort_valid &&
      regs_abort_gen == $past(raised_gen))
  else $error("stage-1 abort with generation %0d, raised under %0d", regs_abort_gen,
              $past(raised_gen));

  c_internal_with_start :
  cover property (abort_internal && abort_accept && start_vec[pre_abort_stream]);
  c_internal_held :
  cover property (pre_abort_valid && !regs_abort_ack ##1 abort_internal && abort_accept);

endmodule

bind tq_regs_pic tq_regs_pic_chk u_tq_regs_pic_chk (.*);
