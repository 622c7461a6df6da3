// =============================================================================
// tq_pool_env.sv : formal environment of the pool
// =============================================================================

module tq_pool_env (
    input logic       clk,
    input logic       rst_n,
    input logic       cost_la_take,
    input logic       inter_lb_take,
    input logic       inter_cb_take,
    input logic [7:0] cost_lfree,
    input logic [7:0] inter_lfree,
    input logic [7:0] inter_cfree,
    input logic [7:0] out_lfree,
    input logic [7:0] out_cfree
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // write and read ports idle, the proof covers allocation and release only
  logic       pool_la_valid;
  logic [2:0] pool_la_id;
  logic       pool_lb_valid;
  logic [2:0] pool_lb_id;
  logic       pool_cb_valid;
  logic [2:0] pool_cb_id;

  tq_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_la_valid      (pool_la_valid),
      .pool_la_id         (pool_la_id),
      .cost_la_take       (cost_la_take),
      .pool_lb_valid      (pool_lb_valid),
      .pool_lb_id         (pool_lb_id),
      .inter_lb_take      (inter_lb_take),
      .pool_cb_valid      (pool_cb_valid),
      .pool_cb_id         (pool_cb_id),
      .inter_cb_take      (inter_cb_take),
      .cost_lfree         (cost_lfree),
      .inter_lfree        (inter_lfree),
      .inter_cfree        (inter_cfree),
      .out_lfree          (out_lfree),
      .out_cfree          (out_cfree),
      .cost_pw_lev_en     (1'b0),
      .cost_pw_lev_buf    (3'd0),
      .cost_pw_lev_blk    (4'd0),
      .cost_pw_lev        (256'd0),
      .cost_pw_rec_en     (1'b0),
      .cost_pw_rec_buf    (3'd0),
      .cost_pw_rec_blk    (4'd0),
      .cost_pw_rec        (128'd0),
      .cost_pw_dc_en      (1'b0),
      .cost_pw_dc_buf     (3'd0),
      .cost_pw_dc         (256'd0),
      .inter_pw_lev_en    (1'b0),
      .inter_pw_lev_chroma(1'b0),
      .inter_pw_lev_buf   (3'd0),
      .inter_pw_lev_blk   (4'd0),
      .inter_pw_lev       (256'd0),
      .inter_pw_rec_en    (1'b0),
      .inter_pw_rec_chroma(1'b0),
      .inter_pw_rec_buf   (3'd0),
      .inter_pw_rec_blk   (4'd0),
      .inter_pw_rec       (128'd0),
      .inter_pw_dc_en     (1'b0),
      .inter_pw_dc_comp   (1'b0),
      .inter_pw_dc_buf    (3'd0),
      .inter_pw_dc        (64'd0),
      .out_rd_lbuf        (3'd0),
      .out_rd_lblk        (4'd0),
      .pool_rd_llev       (),
      .out_rd_cbuf        (3'd0),
      .out_rd_cblk        (3'd0),
      .pool_rd_clev       (),
      .pool_rd_ldc        (),
      .pool_rd_cdc        (),
      .out_px_lbuf        (3'd0),
      .out_px_row         (4'd0),
      .pool_px_lrow       (),
      .out_px_cbuf        (3'd0),
      .out_px_crow        (3'd0),
      .pool_px_crow       (),
      .cost_wb_lbuf       (3'd0),
      .cost_wb_cbuf       (3'd0),
      .pool_wb_bottom_y   (),
      .pool_wb_right_y    (),
      .pool_wb_bottom_cb  (),
      .pool_wb_bottom_cr  (),
      .pool_wb_right_cb   (),
      .pool_wb_right_cr   ()
  );

  // Owners take only an offered buffer and free only buffers they hold, each once. The pool
  // checker asserts the same in simulation.
  logic [7:0] l_held;
  logic [7:0] c_held;

  assign l_held = ~u_pool.lfree_q;
  assign c_held = ~u_pool.cfree_q;

  always @* begin
    if (rst_n) begin
      assume (!cost_la_take || pool_la_valid);
      assume (!inter_lb_take || pool_lb_valid);
      assume (!inter_cb_take || pool_cb_valid);
      assume (((cost_lfree | inter_lfree | out_lfree) & ~l_held) == 8'd0);
      assume (((inter_cfree | out_cfree) & ~c_held) == 8'd0);
      assume (((cost_lfree & inter_lfree) | (cost_lfree & out_lfree) |
               (inter_lfree & out_lfree)) == 8'd0);
      assume ((inter_cfree & out_cfree) == 8'd0);
    end
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) begin
      c_luma_both_taken : cover (cost_la_take && inter_lb_take);
      c_luma_exhausted : cover (l_held == 8'hFE);
      c_chroma_exhausted : cover (&c_held);
      c_free_and_take : cover (inter_cb_take && out_cfree != 8'd0);
    end
  end

endmodule
