// =============================================================================
// tq_pool_chk.sv : buffer ownership checks of the pool
// =============================================================================

module tq_pool_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pool_la_valid,
    input logic [2:0] pool_la_id,
    input logic       cost_la_take,
    input logic       pool_lb_valid,
    input logic [2:0] pool_lb_id,
    input logic       inter_lb_take,
    input logic       pool_cb_valid,
    input logic [2:0] pool_cb_id,
    input logic       inter_cb_take,
    input logic [7:0] cost_lfree,
    input logic [7:0] inter_lfree,
    input logic [7:0] inter_cfree,
    input logic [7:0] out_lfree,
    input logic [7:0] out_cfree,
    input logic       cost_pw_lev_en,
    input logic [2:0] cost_pw_lev_buf,
    input logic       cost_pw_rec_en,
    input logic [2:0] cost_pw_rec_buf,
    input logic       cost_pw_dc_en,
    input logic [2:0] cost_pw_dc_buf,
    input logic       inter_pw_lev_en,
    input logic       inter_pw_lev_chroma,
    input logic [2:0] inter_pw_lev_buf,
    input logic       inter_pw_rec_en,
    input logic       inter_pw_rec_chroma,
    input logic [2:0] inter_pw_rec_buf,
    input logic       inter_pw_dc_en,
    input logic [2:0] inter_pw_dc_buf,
    input logic [7:0] lfree_q,
    input logic [7:0] cfree_q
);

  // A buffer taken in this cycle may already be written in it
  wire [7:0] l_taken = ({8{cost_la_take}} & (8'd1 << pool_la_id)) |
                       ({8{inter_lb_take}} & (8'd1 << pool_lb_id));
  wire [7:0] c_taken = {8{inter_cb_take}} & (8'd1 << pool_cb_id);
  wire [7:0] l_owned = ~lfree_q | l_taken;
  wire [7:0] c_owned = ~cfree_q | c_taken;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  a_la_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cost_la_take |-> pool_la_valid);
  a_lb_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) inter_lb_take |-> pool_lb_valid);
  a_cb_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) inter_cb_take |-> pool_cb_valid);
  a_la_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) pool_la_valid |-> lfree_q[pool_la_id]);
  a_lb_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) pool_lb_valid |-> lfree_q[pool_lb_id]);
  a_cb_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) pool_cb_valid |-> cfree_q[pool_cb_id]);
  a_luma_ports_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pool_la_valid && pool_lb_valid) |-> (pool_la_id != pool_lb_id));

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  a_lfree_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cost_lfree | inter_lfree | out_lfree) & lfree_q) == 8'd0);
  a_cfree_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((inter_cfree | out_cfree) & cfree_q) == 8'd0);
  a_lfree_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cost_lfree & inter_lfree) | (cost_lfree & out_lfree) | (inter_lfree & out_lfree)) == 8'd0);
  a_cfree_once :
  assert property (@(posedge clk) disable iff (!rst_n) (inter_cfree & out_cfree) == 8'd0);

  // ---------------------------------------------------------------------------
  // Writes only into owned buffers
  // ---------------------------------------------------------------------------
  a_cost_lev_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cost_pw_lev_en |-> l_owned[cost_pw_lev_buf]);
  a_cost_rec_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cost_pw_rec_en |-> l_owned[cost_pw_rec_buf]);
  a_cost_dc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cost_pw_dc_en |-> l_owned[cost_pw_dc_buf]);
  a_inter_lev_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_pw_lev_en |-> (inter_pw_lev_chroma ? c_owned[inter_pw_lev_buf] :
                                                 l_owned[inter_pw_lev_buf]));
  a_inter_rec_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      inter_pw_rec_en |-> (inter_pw_rec_chroma ? c_owned[inter_pw_rec_buf] :
                                                 l_owned[inter_pw_rec_buf]));
  a_inter_dc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) inter_pw_dc_en |-> c_owned[inter_pw_dc_buf]);

  // The two luma writers never meet on one buffer
  a_lev_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_pw_lev_en && inter_pw_lev_en && !inter_pw_lev_chroma) |->
      (cost_pw_lev_buf != inter_pw_lev_buf));
  a_rec_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cost_pw_rec_en && inter_pw_rec_en && !inter_pw_rec_chroma) |->
      (cost_pw_rec_buf != inter_pw_rec_buf));

endmodule

bind tq_pool tq_pool_chk u_tq_pool_chk (.*);
