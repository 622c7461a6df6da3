// =============================================================================
// tq_regs_dq.v : descriptor queue of in-flight macroblocks
// =============================================================================

module tq_regs_dq (
    clk,
    rst_n,
    alloc_valid,
    alloc_stream,
    alloc_tag,
    alloc_mbx,
    alloc_mby,
    alloc_slice,
    alloc_bank,
    alloc_gen,
    alloc_qp,
    alloc_ptype,
    alloc_width,
    alloc_height,
    alloc_qid,
    dq_ready,
    pre_dq_drop,
    pre_dq_qid,
    out_dq_retire,
    out_dq_qid,
    entry_streams,
    entry_tags,
    entry_lasts,
    dq_valid,
    dq_bank_ref,
    rd_qid,
    rd_stream,
    rd_tag,
    rd_mbx,
    rd_mby,
    rd_slice,
    rd_bank,
    rd_gen,
    rd_qp,
    rd_ptype,
    rd_width,
    rd_height
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 4;

  input wire clk;
  input wire rst_n;

  // allocation
  input wire alloc_valid;
  input wire [TQ_STREAM_W-1:0] alloc_stream;
  input wire [TQ_TAG_W-1:0] alloc_tag;
  input wire [TQ_MBX_W-1:0] alloc_mbx;
  input wire [TQ_MBY_W-1:0] alloc_mby;
  input wire alloc_slice;
  input wire [TQ_BANK_W-1:0] alloc_bank;
  input wire [TQ_GEN_W-1:0] alloc_gen;
  input wire [TQ_QP_W-1:0] alloc_qp;
  input wire alloc_ptype;
  input wire [TQ_WIDTH_MB_W-1:0] alloc_width;
  input wire [TQ_HEIGHT_MB_W-1:0] alloc_height;
  output wire [1:0] alloc_qid;
  output wire dq_ready;

  // release
  input wire pre_dq_drop;
  input wire [1:0] pre_dq_qid;
  input wire out_dq_retire;
  input wire [1:0] out_dq_qid;
  output reg [ENTRIES*TQ_STREAM_W-1:0] entry_streams;
  output reg [ENTRIES*TQ_TAG_W-1:0] entry_tags;
  output reg [ENTRIES-1:0] entry_lasts;

  // state
  output wire [3:0] dq_valid;
  output wire [15:0] dq_bank_ref;

  // entry read for the working-set fetch
  input wire [1:0] rd_qid;
  output wire [TQ_STREAM_W-1:0] rd_stream;
  output wire [TQ_TAG_W-1:0] rd_tag;
  output wire [TQ_MBX_W-1:0] rd_mbx;
  output wire [TQ_MBY_W-1:0] rd_mby;
  output wire rd_slice;
  output wire [TQ_BANK_W-1:0] rd_bank;
  output wire [TQ_GEN_W-1:0] rd_gen;
  output wire [TQ_QP_W-1:0] rd_qp;
  output wire rd_ptype;
  output wire [TQ_WIDTH_MB_W-1:0] rd_width;
  output wire [TQ_HEIGHT_MB_W-1:0] rd_height;

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------
  reg [       ENTRIES-1:0] valid_q;
  reg [   TQ_STREAM_W-1:0] stream_q [0:ENTRIES-1];
  reg [      TQ_TAG_W-1:0] tag_q    [0:ENTRIES-1];
  reg [      TQ_MBX_W-1:0] mbx_q    [0:ENTRIES-1];
  reg [      TQ_MBY_W-1:0] mby_q    [0:ENTRIES-1];
  reg                      slice_q  [0:ENTRIES-1];
  reg [     TQ_BANK_W-1:0] bank_q   [0:ENTRIES-1];
  reg [      TQ_GEN_W-1:0] gen_q    [0:ENTRIES-1];
  reg [       TQ_QP_W-1:0] qp_q     [0:ENTRIES-1];
  reg                      ptype_q  [0:ENTRIES-1];
  reg [ TQ_WIDTH_MB_W-1:0] width_q  [0:ENTRIES-1];
  reg [TQ_HEIGHT_MB_W-1:0] height_q [0:ENTRIES-1];
  reg                      last_q   [0:ENTRIES-1];

  // ---------------------------------------------------------------------------
  // Lowest free entry
  // ---------------------------------------------------------------------------
  reg [               1:0] free_qid;

  always @(*) begin
    if (!valid_q[0]) begin
      free_qid = 2'd0;
    end else if (!valid_q[1]) begin
      free_qid = 2'd1;
    end else if (!valid_q[2]) begin
      free_qid = 2'd2;
    end else begin
      free_qid = 2'd3;
    end
  end

  assign alloc_qid = free_qid;
  assign dq_ready  = ~&valid_q;

  // last MB of its picture
  wire [8:0] alloc_mbx_next = {1'b0, alloc_mbx} + 9'd1;
  wire [8:0] alloc_mby_next = {1'b0, alloc_mby} + 9'd1;
  wire alloc_last = (alloc_mbx_next == alloc_width) && (alloc_mby_next == {1'b0, alloc_height});

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (alloc_valid && dq_ready && free_qid == i[1:0]) begin
          valid_q[i] <= 1'b1;
        end else if ((pre_dq_drop && pre_dq_qid == i[1:0]) ||
                     (out_dq_retire && out_dq_qid == i[1:0])) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // Fields are written on allocation and read only while the entry is valid.
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_valid && dq_ready && free_qid == i[1:0]) begin
        stream_q[i] <= alloc_stream;
        tag_q[i]    <= alloc_tag;
        mbx_q[i]    <= alloc_mbx;
        mby_q[i]    <= alloc_mby;
        slice_q[i]  <= alloc_slice;
        bank_q[i]   <= alloc_bank;
        gen_q[i]    <= alloc_gen;
        qp_q[i]     <= alloc_qp;
        ptype_q[i]  <= alloc_ptype;
        width_q[i]  <= alloc_width;
        height_q[i] <= alloc_height;
        last_q[i]   <= alloc_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks referenced by valid entries
  // ---------------------------------------------------------------------------
  reg [15:0] bank_ref;

  always @(*) begin
    bank_ref = 16'd0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (valid_q[i]) begin
        bank_ref[bank_q[i]] = 1'b1;
      end
    end
  end

  assign dq_valid    = valid_q;
  assign dq_bank_ref = bank_ref;

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  // Every entry goes out from its flops, because a release names its entry late in the
  // cycle and the picture records compare all entries ahead of that select.
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry_streams[i*TQ_STREAM_W+:TQ_STREAM_W] = stream_q[i];
      entry_tags[i*TQ_TAG_W+:TQ_TAG_W]          = tag_q[i];
      entry_lasts[i]                            = last_q[i];
    end
  end

  assign rd_stream = stream_q[rd_qid];
  assign rd_tag    = tag_q[rd_qid];
  assign rd_mbx    = mbx_q[rd_qid];
  assign rd_mby    = mby_q[rd_qid];
  assign rd_slice  = slice_q[rd_qid];
  assign rd_bank   = bank_q[rd_qid];
  assign rd_gen    = gen_q[rd_qid];
  assign rd_qp     = qp_q[rd_qid];
  assign rd_ptype  = ptype_q[rd_qid];
  assign rd_width  = width_q[rd_qid];
  assign rd_height = height_q[rd_qid];

endmodule
