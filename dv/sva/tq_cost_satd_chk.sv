// =============================================================================
// tq_cost_satd_chk.sv : bound assertions for the SATD unit
// =============================================================================

module tq_cost_satd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        satd_clear,
    input logic        satd_in_valid,
    input logic [ 1:0] satd_in_mode,
    input logic [ 3:0] satd_in_blk,
    input logic        satd_in_mode_last,
    input logic        satd_in_last,
    input logic        satd_done,
    input logic [ 1:0] satd_mode,
    input logic [79:0] satd_value,
    input logic        best_valid_q,
    input logic        u_valid_p9,
    input logic [19:0] ac_total_p9,
    input logic [19:0] ac_total_now
);

  localparam int DONE_LIMIT = 12;

  // Blocks of the current mode and results owed, as the ports tell them
  logic [15:0] blocks_q;
  logic [ 1:0] mode_q;
  logic        mode_open_q;
  logic [ 3:0] issued_q;
  int          owed_q;

  logic [15:0] blocks_base;
  int          owed_next;

  always_comb begin
    blocks_base = satd_clear ? '0 : blocks_q;
    owed_next   = satd_clear ? 0 : owed_q - int'(satd_done);
    if (satd_in_valid && satd_in_last) owed_next = owed_next + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_q    <= '0;
      mode_q      <= '0;
      mode_open_q <= 1'b0;
      issued_q    <= '0;
      owed_q      <= 0;
    end else begin
      owed_q <= owed_next;
      if (satd_clear) begin
        issued_q    <= '0;
        mode_open_q <= 1'b0;
        blocks_q    <= '0;
      end
      if (satd_in_valid) begin
        mode_q      <= satd_in_mode;
        mode_open_q <= !satd_in_mode_last;
        blocks_q    <= satd_in_mode_last ? '0 : (blocks_base | (16'd1 << satd_in_blk));
        if (satd_in_mode_last) begin
          issued_q[satd_in_mode] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block stream
  // ---------------------------------------------------------------------------
  a_last_ends_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && satd_in_last |-> satd_in_mode_last)
  else $error("satd_in_last without satd_in_mode_last");

  a_mode_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && mode_open_q && !satd_clear |-> satd_in_mode == mode_q)
  else $error("mode changed before its last block");

  a_block_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && mode_open_q && !satd_clear |-> !blocks_q[satd_in_blk])
  else $error("block issued twice in one mode");

  a_mode_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && satd_in_mode_last && mode_open_q && !satd_clear
      |-> $countones(
      blocks_q
  ) == 15)
  else $error("mode ended without its sixteen blocks");

  a_mode_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && !mode_open_q && !satd_clear |-> !issued_q[satd_in_mode])
  else $error("mode issued twice in one MB");

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && satd_in_last |-> ##[1:DONE_LIMIT] (satd_done || satd_clear))
  else $error("satd_done later than %0d cycles after the last block", DONE_LIMIT);

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) satd_done |-> owed_q > 0)
  else $error("satd_done with no last block outstanding");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) satd_done |=> !satd_done)
  else $error("satd_done longer than one cycle");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) satd_done |-> !$isunknown(
      {satd_mode, satd_value}
  ) && best_valid_q)
  else $error("SATD result unknown at satd_done");

  a_mode_issued :
  assert property (@(posedge clk) disable iff (!rst_n) satd_done |-> issued_q[satd_mode])
  else $error("least mode was never issued");

  a_unissued_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      satd_done |-> (issued_q[0] || satd_value[19:0] == '0) &&
      (issued_q[1] || satd_value[39:20] == '0) && (issued_q[2] || satd_value[59:40] == '0) &&
      (issued_q[3] || satd_value[79:60] == '0))
  else $error("SATD of a mode that was not issued is not zero");

  // The AC sum is taken a stage before the total and must not move after
  a_ac_total_settled :
  assert property (@(posedge clk) disable iff (!rst_n) u_valid_p9 |-> ac_total_p9 == ac_total_now)
  else $error("AC sum of the mode changed after it was taken");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      satd_in_valid && satd_in_mode_last && !satd_in_last ##1 satd_in_valid);
  c_clear_with_block :
  cover property (@(posedge clk) disable iff (!rst_n) satd_clear && satd_in_valid);

endmodule

bind tq_cost_satd tq_cost_satd_chk u_tq_cost_satd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .satd_clear       (satd_clear),
    .satd_in_valid    (satd_in_valid),
    .satd_in_mode     (satd_in_mode),
    .satd_in_blk      (satd_in_blk),
    .satd_in_mode_last(satd_in_mode_last),
    .satd_in_last     (satd_in_last),
    .satd_done        (satd_done),
    .satd_mode        (satd_mode),
    .satd_value       (satd_value),
    .best_valid_q     (best_valid_q),
    .u_valid_p9       (u_valid_p9),
    .ac_total_p9      (ac_total_p9),
    .ac_total_now     (ac_total_q[u_mode_p9])
);
