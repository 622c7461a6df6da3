// =============================================================================
// tq_tb_if.sv : AXI4-Stream and APB4 testbench interfaces
// =============================================================================

// -----------------------------------------------------------------------------
// AXI4-Stream into the engine
// -----------------------------------------------------------------------------
interface tq_axis_tx_if #(
    parameter int W = 64
) (
    input logic clk
);

  logic         tvalid;
  logic         tready;
  logic [W-1:0] tdata;
  logic         tlast;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tlast;
    input tready;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tlast;
  endclocking

endinterface

// -----------------------------------------------------------------------------
// AXI4-Stream out of the engine
// -----------------------------------------------------------------------------
interface tq_axis_rx_if #(
    parameter int W = 128
) (
    input logic clk
);

  logic         tvalid;
  logic         tready;
  logic [W-1:0] tdata;
  logic         tlast;

  clocking rcv_cb @(posedge clk);
    default input #1step output #1;
    output tready;
    input tvalid, tdata, tlast;
  endclocking

endinterface

// -----------------------------------------------------------------------------
// APB4
// -----------------------------------------------------------------------------
interface tq_apb_if (
    input logic clk
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [16:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input psel, penable, pwrite, paddr, pwdata, pstrb, prdata, pready, pslverr;
  endclocking

endinterface

// -----------------------------------------------------------------------------
// Clock, reset and strap
// -----------------------------------------------------------------------------
interface tq_sys_if (
    input logic clk
);

  logic         rst_n;
  logic   [2:0] instance_id;
  logic         irq;
  longint       cycle;
  int           up_edges;  // rising edges since rst_n rose, saturating

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_edges <= 0;
    else if (up_edges < 1000) up_edges <= up_edges + 1;
  end

  // Copy taken at the falling edge, so that a process woken by the rising edge
  // reads a settled count.
  int up_edges_n;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) up_edges_n <= 0;
    else up_edges_n <= up_edges;
  end

  // The engine leaves reset on the second edge after rst_n rises. Called just
  // after a rising edge, this tells whether the engine is out of reset in the
  // cycle that the edge starts.
  function automatic bit up_next();
    return rst_n && up_edges_n >= 1;
  endfunction

endinterface
