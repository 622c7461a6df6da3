// =============================================================================
// tq_cost_i4_chk.sv : mode range and schedule checks of the I4 chain
// =============================================================================

module tq_cost_i4_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        mb_setup,
    input logic        best4_take,
    input logic        commit_pending,
    input logic        i4_issue,
    input logic [ 3:0] i4_iss_mode,
    input logic        lev_valid,
    input logic [15:0] lev_tag,
    input logic        rec_valid,
    input logic [15:0] rec_tag,
    input logic        rate_valid,
    input logic [15:0] rate_tag,
    input logic        ssd_valid,
    input logic [15:0] ssd_tag,
    input logic [ 8:0] ssd_mode_hot,
    input logic        mb_valid,
    input logic [ 3:0] mb_mode,
    input logic        j_valid,
    input logic [ 3:0] j_mode,
    input logic        i4_first,
    input logic [ 3:0] i4_blk,
    input logic [15:0] i4_blk_hot,
    input logic [ 3:0] list_blk
);

  `include "tq_stage2.vh"

  localparam int I4_MODES = 9;
  localparam int MODE_LSB = TQ_ITAG_MODE_LSB;
  localparam int I16_BIT = TQ_ITAG_I16;

  // The per-mode arrays hold nine entries and read as zero past them, so every
  // I4 result must name one of the nine modes
  a_issue_mode :
  assert property (@(posedge clk) disable iff (!rst_n) i4_issue |-> i4_iss_mode < I4_MODES)
  else $error("I4 mode %0d issued", $sampled(i4_iss_mode));

  a_lev_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      lev_valid && !lev_tag[I16_BIT] |-> lev_tag[MODE_LSB+:TQ_ITAG_MODE_W] < I4_MODES)
  else $error("I4 levels tagged with mode %0d", $sampled(lev_tag[MODE_LSB+:TQ_ITAG_MODE_W]));

  a_rec_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_tag[I16_BIT] |-> rec_tag[MODE_LSB+:TQ_ITAG_MODE_W] < I4_MODES)
  else
    $error("I4 reconstruction tagged with mode %0d", $sampled(rec_tag[MODE_LSB+:TQ_ITAG_MODE_W]));

  a_rate_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_valid && !rate_tag[I16_BIT] |-> rate_tag[MODE_LSB+:TQ_ITAG_MODE_W] < I4_MODES)
  else $error("I4 rate tagged with mode %0d", $sampled(rate_tag[MODE_LSB+:TQ_ITAG_MODE_W]));

  a_ssd_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssd_valid && !ssd_tag[I16_BIT] |-> ssd_tag[MODE_LSB+:TQ_ITAG_MODE_W] < I4_MODES)
  else $error("I4 SSD tagged with mode %0d", $sampled(ssd_tag[MODE_LSB+:TQ_ITAG_MODE_W]));

  // The decoded mode that follows the SSD stages names the mode of the SSD
  a_ssd_mode_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssd_valid |-> ssd_mode_hot == (9'd1 << ssd_tag[MODE_LSB+:TQ_ITAG_MODE_W]))
  else $error("SSD of mode %0d met the decoded mode %b",
              $sampled(ssd_tag[MODE_LSB+:TQ_ITAG_MODE_W]), $sampled(ssd_mode_hot));

  // The I4 sum of a block is formed when a J is taken and copied at the
  // commit, so no MB setup may fall between the two
  logic take_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_open <= 1'b0;
    else if (commit_pending) take_open <= 1'b0;
    else if (best4_take) take_open <= 1'b1;
  end

  a_take_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mb_setup |-> !take_open && !best4_take && !commit_pending)
  else $error("MB setup between a taken J and its block commit");

  a_lr_mode :
  assert property (@(posedge clk) disable iff (!rst_n) mb_valid |-> mb_mode < I4_MODES)
  else $error("I4 lambda-rate product stored for mode %0d", $sampled(mb_mode));

  a_j_mode :
  assert property (@(posedge clk) disable iff (!rst_n) j_valid |-> j_mode < I4_MODES)
  else $error("I4 cost formed for mode %0d", $sampled(j_mode));

  // The list block flop follows the block after the open one, or the open one
  // before the first issue
  a_list_blk :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_blk == (i4_first ? i4_blk : i4_blk + 4'd1))
  else $error("list block %0d beside open block %0d, first %b",
              $sampled(list_blk), $sampled(i4_blk), $sampled(i4_first));

  a_blk_hot :
  assert property (@(posedge clk) disable iff (!rst_n) i4_blk_hot == 16'd1 << i4_blk)
  else $error("one-hot block %b beside block %0d", $sampled(i4_blk_hot), $sampled(i4_blk));

endmodule

bind tq_cost_i4 tq_cost_i4_chk u_tq_cost_i4_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mb_setup      (mb_setup),
    .best4_take    (best4_take),
    .commit_pending(commit_pending),
    .i4_issue      (i4_issue),
    .i4_iss_mode   (i4_iss_mode),
    .lev_valid     (lev_valid),
    .lev_tag       (lev_tag),
    .rec_valid     (rec_valid),
    .rec_tag       (rec_tag),
    .rate_valid    (rate_valid),
    .rate_tag      (rate_tag),
    .ssd_valid     (ssd_valid),
    .ssd_tag       (ssd_tag),
    .ssd_mode_hot  (ssd_mode_hot),
    .mb_valid      (mb_valid),
    .mb_mode       (mb_mode),
    .j_valid       (j_valid),
    .j_mode        (j_mode),
    .i4_first      (i4_first),
    .i4_blk        (i4_blk),
    .i4_blk_hot    (i4_blk_hot),
    .list_blk      (list_blk)
);
