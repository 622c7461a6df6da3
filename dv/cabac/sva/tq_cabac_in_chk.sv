// =============================================================================
// tq_cabac_in_chk.sv : assertions bound to the record input
// =============================================================================

module tq_cabac_in_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_rec_tvalid,
    input logic        s_rec_tready,
    input logic        se_rd_valid,
    input logic [ 1:0] se_rd_slot,
    input logic [ 5:0] se_rd_beat,
    input logic        se_mb_done,
    input logic        in_mb_valid,
    input logic [ 1:0] in_mb_slot,
    input logic        in_mb_cut,
    input logic [ 2:0] in_mb_stream,
    input logic [ 3:0] in_mb_tag,
    input logic [ 7:0] in_mb_x,
    input logic [ 7:0] in_mb_y,
    input logic        in_mb_eos,
    input logic        in_mb_slice_first,
    input logic [ 4:0] in_mb_entry,
    input logic        in_top_rd_valid,
    input logic        in_bind_valid,
    input logic [ 2:0] in_bind_stream,
    input logic [ 3:0] in_bind_tag,
    input logic [ 7:0] in_bind_x,
    input logic [ 7:0] in_bind_y,
    input logic        in_bind_first,
    input logic        regs_bind_done,
    input logic [ 1:0] regs_bind_result,
    input logic        regs_abort_valid,
    input logic [ 2:0] regs_abort_stream,
    input logic [ 3:0] regs_abort_tag,
    input logic        in_close_valid,
    input logic [10:0] in_err,
    input logic        ram_write,
    input logic        beat_go,
    input logic [ 1:0] cur_slot_q,
    input logic [ 2:0] slot_count,
    input logic [ 3:0] slot_occupied,
    input logic [ 3:0] slot_cut,
    input logic        cutonly_q,
    input logic [ 2:0] state_q,
    input logic        rec_entry_q,
    input logic        alloc_go,
    input logic        alloc_aux,
    input logic [ 1:0] slot_tail,
    input logic [ 2:0] alloc_stream,
    input logic [ 3:0] alloc_tag,
    input logic [ 7:0] alloc_x,
    input logic [ 7:0] alloc_y,
    input logic        alloc_cut,
    input logic        alloc_pic_last,
    input logic [ 8:0] pic_width,
    input logic [ 7:0] pic_height,
    input logic [ 7:0] next_x,
    input logic [ 7:0] next_y
);

  localparam logic [2:0] ST_COMMIT = 3'd4;
  localparam int ERR_PIC_CUT = 5;
  localparam logic [1:0] BIND_OK = 2'd0;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Record input handshake
  // ---------------------------------------------------------------------------
  // A flop that powers up with a random value while the reset is already low
  // takes its reset only at the first edge, so the check skips that edge.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      a_ready_in_reset :
      assert (!s_rec_tready)
      else $error("record input ready during reset");
    end
    reset_seen <= !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Record buffer port and slots
  // ---------------------------------------------------------------------------
  a_rbuf_one_access :
  assert property (ram_write |-> !se_rd_valid)
  else $error("ingest write in a sequencer read cycle");

  // Beats stream into a free slot, which is allocated once the record is decided.
  a_write_free_slot :
  assert property (beat_go |-> !slot_occupied[cur_slot_q])
  else $error("ingest beat into occupied slot %0d", cur_slot_q);

  a_commit_own_slot :
  assert property (alloc_go && !alloc_aux |-> slot_tail == cur_slot_q)
  else $error("record allocated to slot %0d, its beats are in %0d", slot_tail, cur_slot_q);

  a_slots_max :
  assert property (slot_count <= 3'd4)
  else $error("%0d slots occupied", slot_count);

  a_slot_count :
  assert property (slot_count == 3'($countones(slot_occupied)))
  else $error("slot count %0d, occupancy %b", slot_count, slot_occupied);

  a_read_presented :
  assert property (se_rd_valid |-> in_mb_valid && (se_rd_slot == in_mb_slot) &&
                   (se_rd_beat <= 6'd55))
  else $error("record buffer read of slot %0d beat %0d not presented", se_rd_slot, se_rd_beat);

  // ---------------------------------------------------------------------------
  // Head slot
  // ---------------------------------------------------------------------------
  a_done_presented :
  assert property (se_mb_done |-> in_mb_valid)
  else $error("se_mb_done with no slot presented");

  a_head_held :
  assert property (in_mb_valid && !se_mb_done |=> in_mb_valid && $stable(
      in_mb_slot
  ) && $stable(
      in_mb_stream
  ) && $stable(
      in_mb_tag
  ) && $stable(
      in_mb_x
  ) && $stable(
      in_mb_y
  ) && $stable(
      in_mb_slice_first
  ) && $stable(
      in_mb_entry
  ))
  else $error("head slot changed before its release");

  a_eos_held :
  assert property (in_mb_valid && !in_mb_cut && !se_mb_done |=> in_mb_cut || $stable(in_mb_eos))
  else $error("end_of_slice_flag changed while presented");

  a_cut_held :
  assert property (in_mb_valid && in_mb_cut && !se_mb_done |=> in_mb_cut)
  else $error("in_mb_cut fell before the release");

  // ---------------------------------------------------------------------------
  // Binding
  // ---------------------------------------------------------------------------
  a_bind_held :
  assert property (in_bind_valid && !regs_bind_done |=> in_bind_valid && $stable(
      in_bind_stream
  ) && $stable(
      in_bind_tag
  ) && $stable(
      in_bind_x
  ) && $stable(
      in_bind_y
  ) && $stable(
      in_bind_first
  ))
  else $error("bind request dropped or changed before its answer");

  a_bind_answered :
  assert property (regs_bind_done |-> in_bind_valid)
  else $error("bind answer with no request");

  a_bind_released :
  assert property (regs_bind_done |=> !in_bind_valid)
  else $error("bind request held after its answer");

  // An abort taken in the cycle of the answer goes first, so the entry is not taken.
  a_abort_before_ok :
  assert property (regs_bind_done && regs_abort_valid && (regs_abort_stream == in_bind_stream) &&
                   (regs_abort_tag == in_bind_tag) |-> regs_bind_result != BIND_OK)
  else $error("entry bound in the cycle its picture was aborted");

  // ---------------------------------------------------------------------------
  // Cuts
  // ---------------------------------------------------------------------------
  // The cycle after a cut, a cut slot is in the buffer or one is on its way.
  a_cut_lands :
  assert property (in_err[ERR_PIC_CUT] |-> (|(slot_cut & slot_occupied)) || cutonly_q ||
                   ((state_q == ST_COMMIT) && rec_entry_q))
  else $error("picture cut with no cut slot to carry it");

  a_cutonly_taken :
  assert property (cutonly_q && (slot_count != 3'd4) && !regs_abort_valid |=> !cutonly_q)
  else $error("cut-only slot not taken with a slot free");

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  a_top_rd_pulse :
  assert property (in_top_rd_valid |=> !in_top_rd_valid)
  else $error("in_top_rd_valid high two cycles");

  // ---------------------------------------------------------------------------
  // Slots in allocation order
  // ---------------------------------------------------------------------------
  // The formal proof of the slots checks the same model: the allocated slots
  // with their stream, tag and position, oldest first, against the head slot.
  logic [ 1:0] model_slot  [4];
  logic [22:0] model_mb    [4];
  logic [ 2:0] model_count;
  logic [ 3:0] model_held;
  logic        release_go;

  assign release_go = se_mb_done && in_mb_valid;

  always_comb begin
    model_held = '0;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < model_count) model_held[model_slot[k]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
      for (int k = 0; k < 4; k++) begin
        model_slot[k] <= '0;
        model_mb[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < 4; k++) begin
        if (alloc_go && 3'(k) == model_count - 3'(release_go)) begin
          model_slot[k] <= slot_tail;
          model_mb[k]   <= {alloc_stream, alloc_tag, alloc_x, alloc_y};
        end else if (release_go && k < 3) begin
          model_slot[k] <= model_slot[k+1];
          model_mb[k]   <= model_mb[k+1];
        end
      end
      model_count <= model_count + 3'(alloc_go) - 3'(release_go);
    end
  end

  a_slots_as_allocated :
  assert property (model_count <= 3'd4 && slot_count == model_count && slot_occupied == model_held)
  else $error("slots %b held, %0d allocated and not released", slot_occupied, model_count);
  a_alloc_free_slot :
  assert property (alloc_go |-> model_count != 3'd4 && !slot_occupied[slot_tail]);
  a_head_oldest :
  assert property (in_mb_valid |-> model_count != 3'd0 && in_mb_slot == model_slot[0] &&
                   {in_mb_stream, in_mb_tag, in_mb_x, in_mb_y} == model_mb[0])
  else $error("slot %0d presented out of allocation order", in_mb_slot);

  // ---------------------------------------------------------------------------
  // Raster position at every width
  // ---------------------------------------------------------------------------
  // The next column is formed in nine bits, so that column 255 ends a row of
  // 256 MBs.
  logic       mb_taken;
  logic [8:0] column_next;
  logic       row_end;
  logic       taken_q;
  logic [7:0] expect_x_q;
  logic [7:0] expect_y_q;

  assign mb_taken    = alloc_go && !alloc_aux && !alloc_cut;
  assign column_next = {1'b0, alloc_x} + 9'd1;
  assign row_end     = (column_next == pic_width);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= 1'b0;
    else taken_q <= mb_taken;
  end

  always_ff @(posedge clk) begin
    if (mb_taken) begin
      expect_x_q <= row_end ? 8'd0 : column_next[7:0];
      expect_y_q <= alloc_y + 8'(row_end);
    end
  end

  a_next_position :
  assert property (taken_q |-> (next_x == expect_x_q) && (next_y == expect_y_q))
  else $error("next MB (%0d,%0d), expected (%0d,%0d)", next_x, next_y, expect_x_q, expect_y_q);

  a_last_at_corner :
  assert property (mb_taken |-> alloc_pic_last == (row_end &&
                                                   ({1'b0, alloc_y} + 9'd1 == {1'b0, pic_height})))
  else $error("last MB of the picture marked %0d at (%0d,%0d)", alloc_pic_last, alloc_x, alloc_y);

  c_cut_slot :
  cover property (in_mb_valid && in_mb_cut && se_mb_done);
  c_read_stall :
  cover property (se_rd_valid && s_rec_tvalid && !s_rec_tready);
  c_close :
  cover property (in_close_valid);

endmodule

bind tq_cabac_in tq_cabac_in_chk u_tq_cabac_in_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_rec_tvalid     (s_rec_tvalid),
    .s_rec_tready     (s_rec_tready),
    .se_rd_valid      (se_rd_valid),
    .se_rd_slot       (se_rd_slot),
    .se_rd_beat       (se_rd_beat),
    .se_mb_done       (se_mb_done),
    .in_mb_valid      (in_mb_valid),
    .in_mb_slot       (in_mb_slot),
    .in_mb_cut        (in_mb_cut),
    .in_mb_stream     (in_mb_stream),
    .in_mb_tag        (in_mb_tag),
    .in_mb_x          (in_mb_x),
    .in_mb_y          (in_mb_y),
    .in_mb_eos        (in_mb_eos),
    .in_mb_slice_first(in_mb_slice_first),
    .in_mb_entry      (in_mb_entry),
    .in_top_rd_valid  (in_top_rd_valid),
    .in_bind_valid    (in_bind_valid),
    .in_bind_stream   (in_bind_stream),
    .in_bind_tag      (in_bind_tag),
    .in_bind_x        (in_bind_x),
    .in_bind_y        (in_bind_y),
    .in_bind_first    (in_bind_first),
    .regs_bind_done   (regs_bind_done),
    .regs_bind_result (regs_bind_result),
    .regs_abort_valid (regs_abort_valid),
    .regs_abort_stream(regs_abort_stream),
    .regs_abort_tag   (regs_abort_tag),
    .in_close_valid   (in_close_valid),
    .in_err           (in_err),
    .ram_write        (ram_write),
    .beat_go          (beat_go),
    .cur_slot_q       (cur_slot_q),
    .slot_count       (slot_count),
    .slot_occupied    (slot_occupied),
    .slot_cut         (u_slots.cut_q),
    .cutonly_q        (cutonly_q),
    .state_q          (state_q),
    .rec_entry_q      (rec_entry_q),
    .alloc_go         (alloc_go),
    .alloc_aux        (alloc_aux),
    .slot_tail        (slot_tail),
    .alloc_stream     (alloc_stream),
    .alloc_tag        (alloc_tag),
    .alloc_x          (hdr_x),
    .alloc_y          (hdr_y),
    .alloc_cut        (alloc_cut),
    .alloc_pic_last   (u_slots.alloc_pic_last),
    .pic_width        (pic_width_q),
    .pic_height       (pic_height_q),
    .next_x           (next_x_q),
    .next_y           (next_y_q)
);
