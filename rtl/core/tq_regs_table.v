// =============================================================================
// tq_regs_table.v : four-lane table RAM, APB before fetch
// =============================================================================

module tq_regs_table (
    input  wire         clk,
    // APB word access, one lane
    input  wire         apb_read,
    input  wire         apb_write,
    input  wire [ 12:0] apb_word,
    input  wire [ 31:0] apb_wdata,
    output wire [ 31:0] apb_rdata,
    // working-set fetch, one quad
    input  wire         fetch_req,
    input  wire [ 10:0] fetch_row,
    output wire         fetch_grant,
    output wire [127:0] fetch_rdata
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANE_W = 2;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  wire                     apb_access = apb_read || apb_write;
  wire [       LANE_W-1:0] apb_lane = apb_word[LANE_W-1:0];
  wire [TQ_TBL_ROW_AW-1:0] apb_row = apb_word[TQ_TBL_AW-1:LANE_W];
  wire                     fetch_issue = fetch_req && !apb_access;
  wire [TQ_TBL_ROW_AW-1:0] row = apb_access ? apb_row : fetch_row;
  reg  [       LANE_W-1:0] read_lane_q;
  wire [ TQ_TBL_LANES-1:0] lane_en;

  assign fetch_grant = !apb_access;

  // The lane of an APB read is kept for its data, which returns a cycle later
  always @(posedge clk) begin
    if (apb_read) begin
      read_lane_q <= apb_lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  genvar l;
  generate
    for (l = 0; l < TQ_TBL_LANES; l = l + 1) begin : g_lane
      wire apb_here = apb_access && (apb_lane == l);

      assign lane_en[l] = apb_here || fetch_issue;

      tq_ram_sp #(
          .DEPTH (TQ_TBL_ROWS),
          .WIDTH (32),
          .ADDR_W(TQ_TBL_ROW_AW)
      ) u_ram (
          .clk  (clk),
          .en   (lane_en[l]),
          .we   (apb_write && apb_here),
          .addr (row),
          .wdata(apb_wdata),
          .rdata(fetch_rdata[l*32+:32])
      );
    end
  endgenerate

  assign apb_rdata = fetch_rdata[read_lane_q*32+:32];

endmodule
