// =============================================================================
// tq_axis_skid_chk.sv : assertions bound to the stream input buffer
// =============================================================================

module tq_axis_skid_chk #(
    parameter int WIDTH     = 64,
    parameter int HEAD_GATE = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_tvalid,
    input logic             s_tready,
    input logic [WIDTH-1:0] s_tdata,
    input logic             s_tlast,
    input logic             m_tvalid,
    input logic             m_tready,
    input logic [WIDTH-1:0] m_tdata,
    input logic             m_tlast,
    input logic             head_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  // Every beat taken at the port leaves on the ingest side, once and in order.
  logic [WIDTH:0] queue    [$];
  logic           push;
  logic           pop;
  logic [WIDTH:0] expected;
  int             depth;

  assign push = s_tvalid && s_tready;
  assign pop  = m_tvalid && m_tready;

  // depth and head are refreshed with the queue, and the assertions sample them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (pop && queue.size() > 0) void'(queue.pop_front());
      if (push) queue.push_back({s_tlast, s_tdata});
    end
    depth    = queue.size();
    expected = (depth > 0) ? queue[0] : '0;
  end

  a_valid_has_beat :
  assert property (m_tvalid == (depth > 0))
  else $error("ingest-side TVALID %0d with %0d beats held", m_tvalid, depth);

  a_beat_in_order :
  assert property (m_tvalid |-> {m_tlast, m_tdata} == expected)
  else $error("ingest-side beat differs from the oldest beat taken");

  a_depth :
  assert property (depth <= 2)
  else $error("%0d beats held in a two-beat buffer", depth);

  // ---------------------------------------------------------------------------
  // AXI4-Stream on the ingest side
  // ---------------------------------------------------------------------------
  a_hold :
  assert property (m_tvalid && !m_tready |=> m_tvalid && $stable(m_tdata) && $stable(m_tlast))
  else $error("ingest-side beat changed before it was taken");

  // ---------------------------------------------------------------------------
  // Throughput and reset
  // ---------------------------------------------------------------------------
  // sampled reset keeps the attempt of the release edge out
  a_full_throughput :
  assert property (rst_n && m_tready |=> s_tready || (HEAD_GATE != 0 && head_q))
  else $error("port not ready after a ready ingest cycle");

  // A flop that powers up with a random value while the reset is already low takes its
  // reset only at the first edge, so the check skips that edge.
  bit started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n && started |-> !s_tready)
  else $error("port ready in reset");

  // head_q names the next port beat as a packet head, the first beat after reset included
  logic port_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_head <= 1'b1;
    else if (push) port_head <= s_tlast;
  end

  a_head_flag :
  assert property (head_q == port_head)
  else $error("head flag %0d where the port beats give %0d", head_q, port_head);

  // With the head gate, a packet head leaves in the cycle after it was taken.
  if (HEAD_GATE != 0) begin : g_head
    a_head_next_cycle :
    assert property (push && head_q |=> pop)
    else $error("packet head held in the buffer");
  end

endmodule

bind tq_axis_skid tq_axis_skid_chk #(
    .WIDTH    (WIDTH),
    .HEAD_GATE(HEAD_GATE)
) u_tq_axis_skid_chk (.*);
