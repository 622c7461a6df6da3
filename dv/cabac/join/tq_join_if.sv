// =============================================================================
// tq_join_if.sv : record link and NAL output interfaces
// =============================================================================

// -----------------------------------------------------------------------------
// Record link between the engine and the coder
// -----------------------------------------------------------------------------
// Both ends are RTL, so the testbench only samples it.
interface tq_join_link_if #(
    parameter int W = 128
) (
    input logic clk
);

  logic         tvalid;
  logic         tready;
  logic [W-1:0] tdata;
  logic         tlast;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tlast;
  endclocking

endinterface

// -----------------------------------------------------------------------------
// NAL byte stream out of the coder
// -----------------------------------------------------------------------------
interface tq_join_nal_if (
    input logic clk
);

  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [ 3:0] tkeep;
  logic        tlast;
  logic [ 8:0] tuser;

  clocking rcv_cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid, tdata, tkeep, tlast, tuser;
  endclocking

endinterface
