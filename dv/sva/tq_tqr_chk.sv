// =============================================================================
// tq_tqr_chk.sv : bound assertions for the TQR loop
// =============================================================================

module tq_tqr_chk #(
    parameter int LEV_LAT = 5,
    parameter int REC_LAT = 10,
    parameter int DC_LAT  = 12
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [ 15:0] in_tag,
    input logic         in_pass2,
    input logic [  1:0] in_dcmode,
    input logic         in_slot,
    input logic [  3:0] in_blk,
    input logic [  5:0] in_qp,
    input logic         lev_valid,
    input logic [ 15:0] lev_tag,
    input logic         lev_pass2,
    input logic [255:0] lev,
    input logic         rec_valid,
    input logic [ 15:0] rec_tag,
    input logic         dc_valid,
    input logic         dc_slot,
    input logic         dc_comp,
    input logic [ 15:0] dc_tag,
    input logic [255:0] dc_lev
);

  localparam logic [1:0] DC_NONE = 2'd0;
  localparam logic [1:0] DC_LUMA = 2'd1;
  localparam logic [1:0] DC_CHROMA = 2'd2;
  localparam logic [15:0] GROUP_LUMA = 16'hFFFF;
  localparam logic [15:0] GROUP_CB = 16'h000F;
  localparam logic [15:0] GROUP_CR = 16'h00F0;

  typedef enum logic [1:0] {
    COL_IDLE,
    COL_FILL,
    COL_WAIT,
    COL_REPLAY
  } col_state_e;

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("in_valid unknown");

  a_in_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> !$isunknown({in_tag, in_pass2, in_dcmode, in_slot, in_blk, in_qp}))
  else $error("block control unknown");

  a_in_dcmode :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_dcmode != 2'd3)
  else $error("reserved in_dcmode");

  a_in_qp :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_qp <= 6'd51)
  else $error("in_qp above 51");

  a_in_pass2_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_pass2 |-> in_dcmode != DC_NONE)
  else $error("pass 2 of a single-pass block");

  a_in_chroma_blk :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_dcmode == DC_CHROMA |-> in_blk < 4'd8)
  else $error("chroma block index above 7");

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  a_lev_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> ##LEV_LAT
      (lev_valid && lev_tag == $past(in_tag, LEV_LAT) && lev_pass2 == $past(in_pass2, LEV_LAT)))
  else $error("levels missing or wrong TQR_LEV_LAT after a block");

  a_lev_only :
  assert property (@(posedge clk) disable iff (!rst_n) lev_valid |-> $past(in_valid, LEV_LAT))
  else $error("lev_valid without a block");

  a_lev_dc_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      lev_valid && $past(in_dcmode != DC_NONE, LEV_LAT) |-> lev[15:0] == 16'd0)
  else $error("DC-mode level at position 0 is not zero");

  a_rec_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_dcmode == DC_NONE || in_pass2) |-> ##REC_LAT
      (rec_valid && rec_tag == $past(in_tag, REC_LAT)))
  else $error("reconstruction missing or wrong TQR_REC_LAT after a block");

  a_rec_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> $past(in_valid && (in_dcmode == DC_NONE || in_pass2), REC_LAT))
  else $error("rec_valid without a single-pass or pass-2 block");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({lev_valid, rec_valid, dc_valid}))
  else $error("output valid unknown");

  // ---------------------------------------------------------------------------
  // Collector model
  // ---------------------------------------------------------------------------
  col_state_e        state    [2][2];
  logic       [15:0] seen     [2][2];
  logic              is_luma  [2][2];

  logic              two_pass;
  logic              comp;
  logic       [15:0] group;
  logic       [15:0] blk_bit;
  logic              fill_bad;
  logic              replay_bad;
  logic              fill_done;
  logic              replay_done;
  logic              dc_bad;

  assign two_pass = in_valid && (in_dcmode == DC_LUMA || in_dcmode == DC_CHROMA);
  assign comp = (in_dcmode == DC_CHROMA) && in_blk[2];
  assign group = (in_dcmode == DC_LUMA) ? GROUP_LUMA : (in_blk[2] ? GROUP_CR : GROUP_CB);
  assign blk_bit = 16'd1 << in_blk;

  // A luma group holds the whole slot, so the Cr collector must be idle.
  always_comb begin
    fill_bad = 1'b0;
    if (two_pass && !in_pass2) begin
      if (state[in_slot][comp] == COL_WAIT || state[in_slot][comp] == COL_REPLAY) fill_bad = 1'b1;
      if (state[in_slot][comp] == COL_FILL &&
          (is_luma[in_slot][comp] != (in_dcmode == DC_LUMA) ||
           (seen[in_slot][comp] & blk_bit) != 0))
        fill_bad = 1'b1;
      if (in_dcmode == DC_LUMA && state[in_slot][1] != COL_IDLE) fill_bad = 1'b1;
      if (in_dcmode == DC_CHROMA && state[in_slot][0] != COL_IDLE && is_luma[in_slot][0])
        fill_bad = 1'b1;
    end
  end

  always_comb begin
    replay_bad = 1'b0;
    if (two_pass && in_pass2) begin
      if (state[in_slot][comp] != COL_REPLAY) replay_bad = 1'b1;
      else if (is_luma[in_slot][comp] != (in_dcmode == DC_LUMA)) replay_bad = 1'b1;
    end
  end

  assign fill_done = two_pass && !in_pass2 && !fill_bad &&
                     (((state[in_slot][comp] == COL_FILL ? seen[in_slot][comp] : 16'd0) | blk_bit)
                      & group) == group;
  assign replay_done = two_pass && in_pass2 && !replay_bad &&
                       ((seen[in_slot][comp] | blk_bit) & group) == group;
  assign dc_bad = dc_valid && state[dc_slot][dc_comp] != COL_WAIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < 2; c++) begin
          state[s][c]   <= COL_IDLE;
          seen[s][c]    <= 16'd0;
          is_luma[s][c] <= 1'b0;
        end
      end
    end else begin
      if (dc_valid && !dc_bad) begin
        state[dc_slot][dc_comp] <= COL_REPLAY;
        seen[dc_slot][dc_comp]  <= 16'd0;
      end
      if (two_pass && !in_pass2 && !fill_bad) begin
        if (fill_done) begin
          state[in_slot][comp] <= COL_WAIT;
        end else begin
          state[in_slot][comp] <= COL_FILL;
        end
        seen[in_slot][comp] <= (state[in_slot][comp] == COL_FILL ? seen[in_slot][comp] : 16'd0)
            | blk_bit;
        is_luma[in_slot][comp] <= (in_dcmode == DC_LUMA);
      end
      if (two_pass && in_pass2 && !replay_bad) begin
        seen[in_slot][comp] <= seen[in_slot][comp] | blk_bit;
        if (replay_done) state[in_slot][comp] <= COL_IDLE;
      end
    end
  end

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_bad)
  else $error("pass-1 block into a collector that is full, replaying or of another mode");

  a_replay_after_dc :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_bad)
  else $error("pass-2 block before the dc_valid of its collector");

  a_dc_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dc_bad)
  else $error("dc_valid for a collector that was not filled");

  // ---------------------------------------------------------------------------
  // DC path timing
  // ---------------------------------------------------------------------------
  a_dc_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done |-> ##DC_LAT
      (dc_valid && dc_slot == $past(in_slot, DC_LAT) && dc_comp == $past(comp, DC_LAT)
       && dc_tag == $past(in_tag, DC_LAT)))
  else $error("dc_valid missing or wrong DC_LAT after a full collector");

  a_dc_only :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> $past(fill_done, DC_LAT))
  else $error("dc_valid without a full collector");

  a_dc_chroma_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_valid && !$past(in_dcmode == DC_LUMA, DC_LAT) |-> dc_lev[255:64] == '0)
  else $error("chroma dc_lev above bit 63 not zero");

endmodule

bind tq_tqr tq_tqr_chk #(
    .LEV_LAT(TQR_LEV_LAT),
    .REC_LAT(TQR_REC_LAT),
    .DC_LAT (TQR_DC_LAT)
) u_tq_tqr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .in_pass2 (in_pass2),
    .in_dcmode(in_dcmode),
    .in_slot  (in_slot),
    .in_blk   (in_blk),
    .in_qp    (in_qp),
    .lev_valid(lev_valid),
    .lev_tag  (lev_tag),
    .lev_pass2(lev_pass2),
    .lev      (lev),
    .rec_valid(rec_valid),
    .rec_tag  (rec_tag),
    .dc_valid (dc_valid),
    .dc_slot  (dc_slot),
    .dc_comp  (dc_comp),
    .dc_tag   (dc_tag),
    .dc_lev   (dc_lev)
);
