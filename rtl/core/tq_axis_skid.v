// =============================================================================
// tq_axis_skid.v : two-beat AXI4-Stream input buffer
// =============================================================================

module tq_axis_skid #(
    parameter integer WIDTH     = 64,
    parameter integer HEAD_GATE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    // port side
    input  wire             s_tvalid,
    output wire             s_tready,
    input  wire [WIDTH-1:0] s_tdata,
    input  wire             s_tlast,
    // ingest side
    output wire             m_tvalid,
    input  wire             m_tready,
    output wire [WIDTH-1:0] m_tdata,
    output wire             m_tlast,
    // ingest side takes a packet head two cycles on (HEAD_GATE only)
    input  wire             m_head_ready
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  reg  [      1:0] valid_q;
  reg  [WIDTH-1:0] data_q                     [0:1];
  reg  [      1:0] last_q;
  reg              wr_ptr_q;
  reg              rd_ptr_q;
  reg              ready_q;
  reg              head_q;

  wire             push = s_tvalid && ready_q;
  wire             pop = m_tvalid && m_tready;

  assign s_tready = ready_q;
  assign m_tvalid = valid_q[rd_ptr_q];
  assign m_tdata  = data_q[rd_ptr_q];
  assign m_tlast  = last_q[rd_ptr_q];

  // port beats reach the entries through their write enables only
  always @(posedge clk) begin
    if (push && !wr_ptr_q) begin
      data_q[0] <= s_tdata;
    end
    if (push && wr_ptr_q) begin
      data_q[1] <= s_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  // The ready flop assumes a beat arrives whenever it is high, so the port side never
  // reaches it, and a ready ingest side keeps the port ready.
  wire [1:0] count = {1'b0, valid_q[0]} + {1'b0, valid_q[1]};
  wire [1:0] fill = count + {1'b0, ready_q} - {1'b0, pop};
  wire       room = (fill != 2'd2);

  // With HEAD_GATE set, the first beat of a packet is taken only into an empty buffer and
  // while the idle ingest side promises to take it, so the ingest side takes it in the next
  // cycle and the port transfer fixes the cycle of the packet start. TLAST of a beat being
  // taken therefore clears the ready flop.
  wire       head_next = push ? s_tlast : head_q;
  wire       head_room = !m_tvalid && m_head_ready && !push;
  wire       ready_next = (HEAD_GATE != 0 && head_next) ? head_room : room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 2'b00;
      last_q   <= 2'b00;
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      ready_q  <= 1'b0;
      head_q   <= 1'b1;
    end else begin
      ready_q <= ready_next;
      if (push) begin
        valid_q[wr_ptr_q] <= 1'b1;
        last_q[wr_ptr_q]  <= s_tlast;
        wr_ptr_q          <= !wr_ptr_q;
        head_q            <= s_tlast;
      end
      if (pop) begin
        valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q          <= !rd_ptr_q;
      end
    end
  end

endmodule
