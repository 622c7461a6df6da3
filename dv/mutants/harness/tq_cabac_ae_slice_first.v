// =============================================================================
// tq_cabac_ae_slice_first.v : coder miter inputs, SLICE ahead of bins
// =============================================================================

module tq_seq_env (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       se_tok_valid,
    input  wire [1:0] se_tok_kind,
    input  wire       gold_ae_se_ready,
    output wire       env_ok
);

  localparam [1:0] SE_BIN = 2'd0;
  localparam [1:0] SE_SLICE = 2'd1;

  wire take = se_tok_valid && gold_ae_se_ready;

  // SLICE taken since reset
  reg  slice_seen;

  always @(posedge clk) begin
    // Tambaqui CABAC Interface, Section 3 Reset: queued slices and open pictures are lost
    if (!rst_n) begin
      slice_seen <= 1'b0;
    end else if (take && se_tok_kind == SE_SLICE) begin
      slice_seen <= 1'b1;
    end
  end

  // Tambaqui CABAC Microarchitecture, Section 5 Tokens: a SLICE goes ahead of the first bin
  assign env_ok = slice_seen || !(take && se_tok_kind == SE_BIN);

endmodule
