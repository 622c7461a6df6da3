// =============================================================================
// tq_tb_fetch_mon.sv : working-set fetch timing probe
// =============================================================================

module tq_tb_fetch_mon (
    input logic       clk,
    input logic       rst_n,
    input logic       pre_s1_start,
    input logic       pre_s1_slot,
    input logic [1:0] regs_ws_done
);

  import tq_tb_pkg::*;

  longint cycle;

  initial begin
    cycle                 = 0;
    tq_fetch_probe::bound = 1'b1;
  end

  // A slot's fetch runs from its pre_s1_start until its regs_ws_done rises.
  // The done flag is read before a start of the same edge is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      tq_fetch_probe::reset();
    end else begin
      for (int slot = 0; slot < 2; slot++)
      if (tq_fetch_probe::pending[slot] && regs_ws_done[slot]) tq_fetch_probe::done(slot, cycle);
      if (pre_s1_start) tq_fetch_probe::start(int'(pre_s1_slot), cycle);
      if (tq_fetch_probe::busy()) tq_fetch_probe::busy_cycles++;
    end
    cycle++;
  end

endmodule

bind tq_top tq_tb_fetch_mon u_tq_tb_fetch_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .pre_s1_start(pre_s1_start),
    .pre_s1_slot (pre_s1_slot),
    .regs_ws_done(regs_ws_done)
);
