// =============================================================================
// tq_tb_switch_mon.sv : stage-2 start and release timing probe
// =============================================================================

module tq_switch_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        s_src_tvalid,
    input logic        s_src_tready,
    input logic [63:0] s_src_tdata,
    input logic        s_src_tlast,
    input logic        pre_s1_start,
    input logic [ 7:0] pre_s1_mbx,
    input logic [ 7:0] pre_s1_mby,
    input logic        pre_s2_valid,
    input logic        cost_s2_release,
    input logic        cost_mb_start,
    input logic [ 2:0] ws_stream,
    input logic [ 3:0] ws_tag,
    input logic [ 7:0] ws_mbx,
    input logic [ 7:0] ws_mby
);

  import tq_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Cycle marks
  // ---------------------------------------------------------------------------
  // Each edge reports the cycle that it closes, so a pulse seen at an edge
  // belongs to the cycle numbered before the count moves on.
  longint cycle;
  bit     src_mid;
  longint src_idle_last;
  longint releases;
  longint release_last;
  longint full_first;
  longint desc_origin;
  longint s1_origin;
  longint start_last;

  initial begin
    cycle                  = 0;
    src_mid                = 1'b0;
    src_idle_last          = -1;
    releases               = 0;
    release_last           = -1;
    full_first             = -1;
    desc_origin            = -1;
    s1_origin              = -1;
    start_last             = -1;
    tq_switch_probe::bound = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      src_mid       = 1'b0;
      src_idle_last = cycle;
      release_last  = -1;
      full_first    = -1;
    end else begin

      // picture starts at the source port
      if (!s_src_tvalid) src_idle_last = cycle;
      if (s_src_tvalid && s_src_tready) begin
        if (!src_mid && s_src_tdata[23:8] == 16'h0) desc_origin = cycle;
        src_mid = !s_src_tlast;
      end

      // stage 1
      if (pre_s1_start && pre_s1_mbx == 8'h0 && pre_s1_mby == 8'h0) s1_origin = cycle;
      if (pre_s2_valid && full_first < 0 && release_last >= 0 && cycle > release_last)
        full_first = cycle;

      // stage 2
      if (cost_mb_start) begin
        tq_switch_probe::stage2_start(cycle, int'(ws_stream), int'(ws_tag), int'(ws_mbx),
                                      int'(ws_mby), release_last, full_first, src_idle_last,
                                      desc_origin, s1_origin, start_last, releases);
        start_last = cycle;
      end
      if (cost_s2_release) begin
        releases++;
        release_last = cycle;
        full_first   = -1;
      end
    end
    cycle++;
  end

endmodule

bind tq_top tq_switch_mon u_tq_switch_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_src_tvalid   (s_src_tvalid),
    .s_src_tready   (s_src_tready),
    .s_src_tdata    (s_src_tdata),
    .s_src_tlast    (s_src_tlast),
    .pre_s1_start   (pre_s1_start),
    .pre_s1_mbx     (pre_s1_mbx),
    .pre_s1_mby     (pre_s1_mby),
    .pre_s2_valid   (pre_s2_valid),
    .cost_s2_release(cost_s2_release),
    .cost_mb_start  (cost_mb_start),
    .ws_stream      (ws_stream),
    .ws_tag         (ws_tag),
    .ws_mbx         (ws_mbx),
    .ws_mby         (ws_mby)
);
