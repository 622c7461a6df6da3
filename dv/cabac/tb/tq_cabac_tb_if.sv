// =============================================================================
// tq_cabac_tb_if.sv : interfaces of the coder testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Record stream into the coder
// -----------------------------------------------------------------------------
interface tqc_rec_if (
    input logic clk
);

  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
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
// NAL byte stream out of the coder
// -----------------------------------------------------------------------------
interface tqc_nal_if (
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

// -----------------------------------------------------------------------------
// APB4
// -----------------------------------------------------------------------------
interface tqc_apb_if (
    input logic clk
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [ 8:0] paddr;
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

endinterface

// -----------------------------------------------------------------------------
// Clock, reset, interrupt and timing probes
// -----------------------------------------------------------------------------
// The probes carry only signals named in the microarchitecture (the bin
// token handshake between sequencer and arithmetic coder).
interface tqc_sys_if (
    input logic clk
);

  logic        rst_n;
  logic        irq;
  longint      cycle;
  logic        tok_valid;
  logic        tok_ready;
  logic [ 1:0] tok_kind;
  logic [49:0] tok_data;

  always @(posedge clk) cycle <= cycle + 1;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input rst_n, irq, tok_valid, tok_ready, tok_kind, tok_data;
  endclocking

endinterface
