// =============================================================================
// tq_cabac_nal_spill.v : token spill buffer ahead of the packer
// =============================================================================

module tq_cabac_nal_spill (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_kind,
    in_data,
    out_valid,
    out_ready,
    out_kind,
    out_data,
    busy
);

  `include "tq_cabac_defs.vh"

  localparam integer ENTRY_W = TQC_TOK_KIND_W + TQC_TOK_W;
  localparam integer DEPTH = 256;
  localparam integer ADDR_W = 8;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = 9'd256;
  localparam integer HEAD_DEPTH = 2;
  localparam integer HEAD_W = 2;
  localparam [HEAD_W-1:0] HEAD_FULL = 2'd2;

  input wire clk;
  input wire rst_n;

  // arithmetic coder tokens
  input wire in_valid;
  output reg in_ready;
  input wire [TQC_TOK_KIND_W-1:0] in_kind;
  input wire [TQC_TOK_W-1:0] in_data;

  // packer token FIFO
  output wire out_valid;
  input wire out_ready;
  output wire [TQC_TOK_KIND_W-1:0] out_kind;
  output wire [TQC_TOK_W-1:0] out_data;
  output wire busy;

  reg [ENTRY_W-1:0] head_q[0:HEAD_DEPTH-1];
  reg [HEAD_W-1:0] head_count_q;
  reg head_valid_q;
  reg [COUNT_W-1:0] ram_count_q;
  reg [ADDR_W-1:0] wr_addr_q;
  reg [ADDR_W-1:0] rd_addr_q;
  reg rd_wait_q;
  wire [ENTRY_W-1:0] ram_rdata;

  // ---------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------
  // A token goes straight to the head registers while the RAM holds nothing
  // and no read is returning, and to the RAM otherwise, so order is kept.
  // A RAM write takes the port first, and a read goes in a cycle without one.
  wire accept = in_valid && in_ready;
  wire pop = head_valid_q && out_ready;
  wire ram_empty = ram_count_q == {COUNT_W{1'b0}};
  wire head_room = head_count_q != HEAD_FULL || pop;
  wire direct = accept && ram_empty && !rd_wait_q && head_room;
  wire spill = accept && !direct;

  // a read is asked only when its word will find a free head register
  wire [HEAD_W:0] head_claim = {1'b0, head_count_q} + {{HEAD_W{1'b0}}, rd_wait_q};
  wire rd_room = (head_claim < {1'b0, HEAD_FULL}) || (pop && head_claim == {1'b0, HEAD_FULL});
  wire rd_issue = !spill && !ram_empty && rd_room;

  wire head_push = direct || rd_wait_q;
  wire [ENTRY_W-1:0] head_new = rd_wait_q ? ram_rdata : {in_kind, in_data};
  wire [HEAD_W-1:0] head_count_next = head_count_q + {{(HEAD_W - 1) {1'b0}}, head_push} -
      {{(HEAD_W - 1) {1'b0}}, pop};
  wire [COUNT_W-1:0] ram_count_next = ram_count_q + {{(COUNT_W - 1) {1'b0}}, spill} -
      {{(COUNT_W - 1) {1'b0}}, rd_issue};

  // ---------------------------------------------------------------------------
  // Spill RAM
  // ---------------------------------------------------------------------------
  tq_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (spill || rd_issue),
      .we   (spill),
      .addr (spill ? wr_addr_q : rd_addr_q),
      .wdata({in_kind, in_data}),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Counters and pointers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready     <= 1'b0;
      head_count_q <= {HEAD_W{1'b0}};
      head_valid_q <= 1'b0;
      ram_count_q  <= {COUNT_W{1'b0}};
      wr_addr_q    <= {ADDR_W{1'b0}};
      rd_addr_q    <= {ADDR_W{1'b0}};
      rd_wait_q    <= 1'b0;
    end else begin
      in_ready     <= ram_count_next != COUNT_FULL;
      head_count_q <= head_count_next;
      head_valid_q <= head_count_next != {HEAD_W{1'b0}};
      ram_count_q  <= ram_count_next;
      rd_wait_q    <= rd_issue;
      if (spill) wr_addr_q <= wr_addr_q + 1'b1;
      if (rd_issue) rd_addr_q <= rd_addr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Head registers, entry 0 at the output
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (pop) begin
      head_q[0] <= (head_count_q == HEAD_FULL) ? head_q[1] : head_new;
      if (head_push) head_q[1] <= head_new;
    end else if (head_push) begin
      if (head_count_q == {HEAD_W{1'b0}}) head_q[0] <= head_new;
      else head_q[1] <= head_new;
    end
  end

  assign out_valid = head_valid_q;
  assign out_kind  = head_q[0][ENTRY_W-1-:TQC_TOK_KIND_W];
  assign out_data  = head_q[0][TQC_TOK_W-1:0];
  assign busy      = head_valid_q || !ram_empty || rd_wait_q;

endmodule
