// =============================================================================
// tq_cabac_in_buf.v : two-beat record input buffer
// =============================================================================

module tq_cabac_in_buf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_rec_tvalid,
    output wire         s_rec_tready,
    input  wire [127:0] s_rec_tdata,
    input  wire         s_rec_tlast,
    output wire         head_valid,
    output wire [127:0] head_data,
    output wire         head_last,
    input  wire         head_pop
);

  `include "tq_cabac_defs.vh"

  localparam integer ENTRY_W = TQC_REC_W + 1;

  reg  [        1:0] count_q;
  reg                ready_q;
  reg  [ENTRY_W-1:0] entry0_q;
  reg  [ENTRY_W-1:0] entry1_q;

  wire               push = s_rec_tvalid && ready_q;
  wire               pop = head_pop && (count_q != 2'd0);
  wire [        1:0] count_d = count_q + {1'b0, push} - {1'b0, pop};

  // ---------------------------------------------------------------------------
  // Occupancy and ready
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 2'd0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d != 2'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (pop) begin
      if (count_q == 2'd2) begin
        entry0_q <= entry1_q;
      end else if (push) begin
        entry0_q <= {s_rec_tlast, s_rec_tdata};
      end
    end else if (push && (count_q == 2'd0)) begin
      entry0_q <= {s_rec_tlast, s_rec_tdata};
    end

    if (push && (count_d == 2'd2)) begin
      entry1_q <= {s_rec_tlast, s_rec_tdata};
    end
  end

  assign s_rec_tready = ready_q;
  assign head_valid   = (count_q != 2'd0);
  assign head_data    = entry0_q[TQC_REC_W-1:0];
  assign head_last    = entry0_q[TQC_REC_W];

endmodule
