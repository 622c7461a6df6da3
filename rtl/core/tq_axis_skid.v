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
  // The oldest beat always sits in the out entry, so the ingest side is driven from flops
  // and its field decode has no read mux in front of it. The spare entry copies every port
  // beat, which keeps the ingest ready off its enables, but is valid only for a beat that
  // arrives while the out entry is held. The ready flop never lets a beat in while both
  // are full.
  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              out_last_q;
  reg              spare_valid_q;
  reg  [WIDTH-1:0] spare_data_q;
  reg              spare_last_q;
  reg              ready_q;
  reg              head_q;

  wire             push = s_tvalid && ready_q;
  wire             pop = out_valid_q && m_tready;
  wire             out_free = !out_valid_q || m_tready;
  wire             push_out = push && out_free;

  assign s_tready = ready_q;
  assign m_tvalid = out_valid_q;
  assign m_tdata  = out_data_q;
  assign m_tlast  = out_last_q;

  // port beats reach the entries through one select and their write enables
  always @(posedge clk) begin
    if (out_free && spare_valid_q) begin
      out_data_q <= spare_data_q;
    end else if (push_out) begin
      out_data_q <= s_tdata;
    end
    if (push) begin
      spare_data_q <= s_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  // The ready flop assumes a beat arrives whenever it is high, so the port side never
  // reaches it, and a ready ingest side keeps the port ready.
  wire [1:0] count = {1'b0, out_valid_q} + {1'b0, spare_valid_q};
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
      out_valid_q   <= 1'b0;
      out_last_q    <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_last_q  <= 1'b0;
      ready_q       <= 1'b0;
      head_q        <= 1'b1;
    end else begin
      ready_q <= ready_next;
      if (push) begin
        head_q <= s_tlast;
      end

      if (out_free) begin
        out_valid_q   <= spare_valid_q || push;
        spare_valid_q <= 1'b0;
      end else if (push) begin
        spare_valid_q <= 1'b1;
      end

      if (out_free && spare_valid_q) begin
        out_last_q <= spare_last_q;
      end else if (push_out) begin
        out_last_q <= s_tlast;
      end
      if (push) begin
        spare_last_q <= s_tlast;
      end
    end
  end

endmodule
