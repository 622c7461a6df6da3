// =============================================================================
// tq_cabac_in_env.sv : formal environment of the record buffer slots
// =============================================================================

// -----------------------------------------------------------------------------
// Slot model and properties, bound into the record input
// -----------------------------------------------------------------------------
// The model keeps the allocated slots in allocation order with the stream,
// tag and position of each, and checks the head slot against its oldest one.
module tq_cabac_in_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] occupied_q,
    input logic [2:0] count_q,
    input logic       alloc_valid,
    input logic [1:0] slot_tail,
    input logic [2:0] alloc_stream,
    input logic [3:0] alloc_tag,
    input logic [7:0] alloc_x,
    input logic [7:0] alloc_y,
    input logic       beat_valid,
    input logic [1:0] beat_slot,
    input logic       ram_write,
    input logic       se_rd_valid,
    input logic       se_mb_done,
    input logic       in_mb_valid,
    input logic [1:0] in_mb_slot,
    input logic [2:0] in_mb_stream,
    input logic [3:0] in_mb_tag,
    input logic [7:0] in_mb_x,
    input logic [7:0] in_mb_y,
    input logic [1:0] head_q,
    input logic [1:0] tail_q,
    input logic [2:0] state_q,
    input logic [1:0] cur_slot_q,
    input logic       rsv_q,
    input logic [2:0] slot_stream_q[0:3],
    input logic [3:0] slot_tag_q   [0:3],
    input logic [7:0] slot_x_q     [0:3],
    input logic [7:0] slot_y_q     [0:3]
);

  localparam int SLOTS = 4;

  logic [ 1:0] model_slot  [SLOTS];
  logic [22:0] model_mb    [SLOTS];
  logic [ 2:0] model_count;
  logic        release_go;
  logic [ 3:0] model_held;

  assign release_go = se_mb_done && in_mb_valid;

  always_comb begin
    model_held = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (3'(k) < model_count) model_held[model_slot[k]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
      for (int k = 0; k < SLOTS; k++) begin
        model_slot[k] <= '0;
        model_mb[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (alloc_valid && 3'(k) == model_count - 3'(release_go)) begin
          model_slot[k] <= slot_tail;
          model_mb[k]   <= {alloc_stream, alloc_tag, alloc_x, alloc_y};
        end else if (release_go && k < SLOTS - 1) begin
          model_slot[k] <= model_slot[k+1];
          model_mb[k]   <= model_mb[k+1];
        end
      end
      model_count <= model_count + 3'(alloc_valid) - 3'(release_go);
    end
  end

  logic [3:0] presented;

  assign presented = in_mb_valid ? 4'b0001 << in_mb_slot : 4'b0000;

  // The slots form a ring from the head, and the model's slots are its
  // members in order, with the fields that the slots hold. A record streams
  // into the tail, or the slot after it when the tail is kept for a cut.
  localparam logic [2:0] ST_TAKE = 3'd1;

  logic [3:0] ring_ok;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      ring_ok[k] = occupied_q[2'(head_q + 2'(k))] == (3'(k) < count_q) &&
          (3'(k) >= model_count || (model_slot[k] == 2'(head_q + 2'(k)) &&
          model_mb[k] == {slot_stream_q[model_slot[k]], slot_tag_q[model_slot[k]],
          slot_x_q[model_slot[k]], slot_y_q[model_slot[k]]}));
    end
  end

  f_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      &ring_ok && tail_q == 2'(head_q + count_q[1:0]) && (!in_mb_valid || in_mb_slot == head_q));
  f_in_take_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != ST_TAKE || (cur_slot_q == tail_q && count_q <= 3'd3) ||
      (rsv_q && cur_slot_q == 2'(tail_q + 2'd1) && count_q <= 3'd2));

  // at most four slots, each held once, as many as allocated and not released
  f_in_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_count <= 3'd4 && count_q == model_count && occupied_q == model_held);
  // allocation takes a free slot, and a beat never lands in a held slot
  f_in_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_valid || (model_count != 3'd4 && !occupied_q[slot_tail]));
  f_in_beat_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beat_valid || !(occupied_q[beat_slot] || presented[beat_slot]));
  f_in_ram_write :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_write || (beat_valid && !se_rd_valid));
  // the head slot is the oldest one, with its own MB
  f_in_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_mb_valid || (model_count != 3'd0 && in_mb_slot == model_slot[0] &&
      {in_mb_stream, in_mb_tag, in_mb_x, in_mb_y} == model_mb[0]));

endmodule

bind tq_cabac_in tq_cabac_in_formal u_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .occupied_q   (u_slots.occupied_q),
    .count_q      (u_slots.count_q),
    .alloc_valid  (alloc_go),
    .slot_tail    (slot_tail),
    .alloc_stream (alloc_stream),
    .alloc_tag    (alloc_tag),
    .alloc_x      (hdr_x),
    .alloc_y      (hdr_y),
    .beat_valid   (beat_go),
    .beat_slot    (cur_slot_q),
    .ram_write    (ram_write),
    .se_rd_valid  (se_rd_valid),
    .se_mb_done   (se_mb_done),
    .in_mb_valid  (in_mb_valid),
    .in_mb_slot   (in_mb_slot),
    .in_mb_stream (in_mb_stream),
    .in_mb_tag    (in_mb_tag),
    .in_mb_x      (in_mb_x),
    .in_mb_y      (in_mb_y),
    .head_q       (u_slots.head_q),
    .tail_q       (u_slots.tail_q),
    .state_q      (state_q),
    .cur_slot_q   (cur_slot_q),
    .rsv_q        (rsv_q),
    .slot_stream_q(u_slots.stream_q),
    .slot_tag_q   (u_slots.tag_q),
    .slot_x_q     (u_slots.x_q),
    .slot_y_q     (u_slots.y_q)
);

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
// Records name two of the eight streams, tags 0 to 3 and MB positions 0 and
// 1, and pictures are one or two MBs wide and high. Every other record bit is
// free.
module tq_cabac_in_env (
    input logic         clk,
    input logic         rst_n,
    input logic         s_rec_tvalid,
    input logic [127:0] s_rec_tdata_in,
    input logic         s_rec_tlast,
    input logic         se_rd_valid,
    input logic [  5:0] se_rd_beat,
    input logic         se_mb_done,
    input logic         regs_bind_done,
    input logic [  1:0] regs_bind_result,
    input logic [  4:0] regs_bind_entry,
    input logic         regs_bind_slice_type,
    input logic         regs_bind_last,
    input logic         bind_width_two,
    input logic         bind_height_two,
    input logic         regs_abort_valid,
    input logic         abort_stream_in,
    input logic [  1:0] abort_tag_in
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* assume (rst_n == started);

  logic [127:0] s_rec_tdata;
  logic         s_rec_tready;
  logic         in_mb_valid;
  logic [  1:0] in_mb_slot;
  logic         in_bind_valid;

  assign s_rec_tdata = {
    s_rec_tdata_in[127:25],
    7'd0,
    s_rec_tdata_in[17],
    7'd0,
    s_rec_tdata_in[9],
    2'd0,
    s_rec_tdata_in[6:5],
    2'd0,
    s_rec_tdata_in[2:0]
  };

  tq_cabac_in u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_rec_tvalid        (s_rec_tvalid),
      .s_rec_tready        (s_rec_tready),
      .s_rec_tdata         (s_rec_tdata),
      .s_rec_tlast         (s_rec_tlast),
      .se_rd_valid         (se_rd_valid),
      .se_rd_slot          (in_mb_slot),
      .se_rd_beat          (se_rd_beat),
      .in_rd_data          (),
      .se_mb_done          (se_mb_done),
      .in_mb_valid         (in_mb_valid),
      .in_mb_slot          (in_mb_slot),
      .in_mb_cut           (),
      .in_mb_stream        (),
      .in_mb_tag           (),
      .in_mb_x             (),
      .in_mb_y             (),
      .in_mb_type          (),
      .in_mb_qp            (),
      .in_mb_cbp           (),
      .in_mb_chroma_mode   (),
      .in_mb_i16_mode      (),
      .in_mb_mpm           (),
      .in_mb_rem           (),
      .in_mb_mv            (),
      .in_mb_mvd           (),
      .in_mb_slice_first   (),
      .in_mb_pic_first     (),
      .in_mb_pic_last      (),
      .in_mb_eos           (),
      .in_mb_entry         (),
      .in_mb_hdr_bits      (),
      .in_mb_slice_type    (),
      .in_mb_slice_qp      (),
      .in_mb_init_idc      (),
      .in_mb_width         (),
      .in_mb_height        (),
      .in_mb_first_x       (),
      .in_mb_first_y       (),
      .in_mb_sig           (),
      .in_mb_lastpos       (),
      .in_mb_cbf           (),
      .in_top_rd_valid     (),
      .in_top_rd_slot      (),
      .in_top_rd_column    (),
      .in_bind_valid       (in_bind_valid),
      .in_bind_stream      (),
      .in_bind_tag         (),
      .in_bind_x           (),
      .in_bind_y           (),
      .in_bind_first       (),
      .regs_bind_done      (regs_bind_done),
      .regs_bind_result    (regs_bind_result),
      .regs_bind_entry     (regs_bind_entry),
      .regs_bind_hdr_bits  (11'd9),
      .regs_bind_slice_type(regs_bind_slice_type),
      .regs_bind_qp        (6'd26),
      .regs_bind_init_idc  (2'd0),
      .regs_bind_width     (bind_width_two ? 9'd2 : 9'd1),
      .regs_bind_height    (bind_height_two ? 8'd2 : 8'd1),
      .regs_bind_last      (regs_bind_last),
      .in_close_valid      (),
      .in_close_stream     (),
      .in_close_tag        (),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   ({2'b00, abort_stream_in}),
      .regs_abort_tag      ({2'b00, abort_tag_in}),
      .in_err              (),
      .in_open_valid       (),
      .in_open_stream      (),
      .in_open_tag         (),
      .in_busy             ()
  );

  // ---------------------------------------------------------------------------
  // Contracts of the record source, the sequencer and the register file
  // ---------------------------------------------------------------------------
  logic         held_q;
  logic [128:0] held_beat_q;
  logic         done_q;
  logic [  1:0] abort_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      done_q      <= 1'b0;
      abort_gap_q <= '0;
    end else begin
      held_q <= s_rec_tvalid && !s_rec_tready;
      done_q <= regs_bind_done;
      if (regs_abort_valid) abort_gap_q <= 2'd3;
      else if (abort_gap_q != 2'd0) abort_gap_q <= abort_gap_q - 2'd1;
    end
  end

  always @(posedge clk) held_beat_q <= {s_rec_tlast, s_rec_tdata};

  // The sequencer reads and releases only the presented slot, and releases it
  // after its last read. The register file answers a request once, and an APB
  // abort takes at least four cycles.
  always @* begin
    if (rst_n) begin
      assume (!held_q || (s_rec_tvalid && {s_rec_tlast, s_rec_tdata} == held_beat_q));
      assume (!se_rd_valid || (in_mb_valid && !se_mb_done));
      assume (!se_mb_done || in_mb_valid);
      assume (!regs_bind_done || (in_bind_valid && !done_q));
      assume (!regs_abort_valid || abort_gap_q == 2'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      c_in_presented : cover (in_mb_valid && se_mb_done);
      c_in_cut_presented : cover (in_mb_valid && u_in.in_mb_cut);
    end
  end

endmodule
