// =============================================================================
// tq_cabac_nal_spill_chk.sv : assertions bound to the packer's spill buffer
// =============================================================================

module tq_cabac_nal_spill_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        in_ready,
    input logic [ 1:0] in_kind,
    input logic [49:0] in_data,
    input logic        out_valid,
    input logic        out_ready,
    input logic [ 1:0] out_kind,
    input logic [49:0] out_data,
    input logic        busy,
    input logic [ 1:0] head_count_q,
    input logic [ 8:0] ram_count_q,
    input logic        rd_wait_q,
    input logic        direct,
    input logic        spill,
    input logic        rd_issue
);

  localparam int SHADOW_DEPTH = 512;
  localparam logic [8:0] RAM_FULL = 9'd256;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic accept;
  logic pop;

  assign accept = in_valid && in_ready;
  assign pop    = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Handshakes and bounds
  // ---------------------------------------------------------------------------
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_kind) && $stable(out_data));
  a_head_bound :
  assert property (head_count_q <= 2'd2);
  a_ram_bound :
  assert property (ram_count_q <= RAM_FULL);
  a_ready_room :
  assert property (in_ready |-> ram_count_q != RAM_FULL);
  // The sampled reset keeps the cycle in which reset is released out, as the
  // flops still see it at that edge.
  a_ready_back :
  assert property (rst_n && ram_count_q != RAM_FULL |=> in_ready || ram_count_q == RAM_FULL);
  a_spill_room :
  assert property (spill |-> ram_count_q != RAM_FULL);
  a_direct_empty :
  assert property (direct |-> ram_count_q == 9'd0 && !rd_wait_q);
  a_port_shared :
  assert property (!(spill && rd_issue));
  a_read_lands :
  assert property (rd_wait_q |-> head_count_q != 2'd2 || pop);
  a_valid_head :
  assert property (out_valid == (head_count_q != 2'd0));
  a_busy :
  assert property (busy == (head_count_q != 2'd0 || ram_count_q != 9'd0 || rd_wait_q));

  // ---------------------------------------------------------------------------
  // Order and content
  // ---------------------------------------------------------------------------
  // A shadow ring keeps every token taken, and each token leaving must be
  // the oldest one held.
  logic [51:0] shadow_q  [SHADOW_DEPTH];
  int          shadow_wr;
  int          shadow_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr <= 0;
      shadow_rd <= 0;
    end else begin
      if (accept) begin
        shadow_q[shadow_wr%SHADOW_DEPTH] <= {in_kind, in_data};
        shadow_wr <= shadow_wr + 1;
      end
      if (pop) shadow_rd <= shadow_rd + 1;
    end
  end

  a_held_count :
  assert property (shadow_wr - shadow_rd ==
                   int'(head_count_q) + int'(ram_count_q) + int'(rd_wait_q));
  a_order :
  assert property (pop |-> shadow_wr > shadow_rd &&
                   {out_kind, out_data} == shadow_q[shadow_rd%SHADOW_DEPTH])
  else $error("spill buffer token %h left out of order", {out_kind, out_data});

endmodule

bind tq_cabac_nal_spill tq_cabac_nal_spill_chk u_tq_cabac_nal_spill_chk (.*);
