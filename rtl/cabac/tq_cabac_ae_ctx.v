// =============================================================================
// tq_cabac_ae_ctx.v : context states and LPS range lookup
// =============================================================================

module tq_cabac_ae_ctx (
    clk,
    rd_ctx,
    rd_val,
    upd_we,
    init_we,
    init_group,
    init_states,
    rd_lps,
    rd_lps_ranges
);

  `include "tq_cabac_defs.vh"
  `include "tq_cabac_tables.vh"

  localparam integer CTX_COUNT = TQC_CTX_END_SLICE;
  localparam integer STATE_W = 7;  // {valMPS, pStateIdx}
  localparam integer PSTATE_W = 6;
  localparam integer LANES = 8;
  localparam integer GROUP_W = 6;
  localparam integer LPS_W = 8;
  localparam integer QUARTERS = 4;
  localparam [TQC_CTX_W-1:0] CTX_LIMIT = 9'd276;

  input wire clk;

  // bin in stage A
  input wire [TQC_CTX_W-1:0] rd_ctx;
  input wire rd_val;
  input wire upd_we;

  // initialization, one group of eight contexts a cycle
  input wire init_we;
  input wire [GROUP_W-1:0] init_group;
  input wire [LANES*STATE_W-1:0] init_states;

  // lookups for the range stage
  output wire rd_lps;
  output wire [QUARTERS*LPS_W-1:0] rd_lps_ranges;

  // Contexts of the subset. SI, B-slice, ref_idx and field contexts are never
  // coded, so they get no flops and read as zero.
  function ctx_used;
    input integer ctx;
    begin
      ctx_used = (ctx >= 3 && ctx <= 23) || (ctx >= 40 && ctx <= 53) ||
          (ctx >= 60 && ctx <= 69) || (ctx >= 73 && ctx < CTX_COUNT);
    end
  endfunction

  wire [STATE_W-1:0] word [0:CTX_COUNT-1];
  wire [STATE_W-1:0] cur_word;
  wire [PSTATE_W-1:0] cur_state;
  wire cur_mps;
  wire [PSTATE_W-1:0] next_state;
  wire next_mps;
  wire [STATE_W-1:0] next_word;

  // ---------------------------------------------------------------------------
  // State flops
  // ---------------------------------------------------------------------------
  // No reset: every context is written by the initialization of a slice
  // before a bin of that slice reads it.
  genvar c;
  generate
    for (c = 0; c < CTX_COUNT; c = c + 1) begin : g_ctx
      if (ctx_used(c)) begin : g_used
        localparam [TQC_CTX_W-1:0] INDEX = c;
        localparam [GROUP_W-1:0] GROUP = INDEX[TQC_CTX_W-1:3];
        reg [STATE_W-1:0] state_q;
        wire init_hit = init_we && init_group == GROUP;
        wire upd_hit = upd_we && rd_ctx == INDEX;
        always @(posedge clk) begin
          if (init_hit) state_q <= init_states[(c%LANES)*STATE_W+:STATE_W];
          else if (upd_hit) state_q <= next_word;
        end
        assign word[c] = state_q;
      end else begin : g_unused
        assign word[c] = {STATE_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read and transition
  // ---------------------------------------------------------------------------
  assign cur_word   = (rd_ctx < CTX_LIMIT) ? word[rd_ctx] : {STATE_W{1'b0}};
  assign cur_state  = cur_word[PSTATE_W-1:0];
  assign cur_mps    = cur_word[PSTATE_W];
  assign rd_lps     = rd_val != cur_mps;

  assign next_state = rd_lps ? tqc_trans_lps(cur_state) : tqc_trans_mps(cur_state);
  assign next_mps   = (rd_lps && cur_state == {PSTATE_W{1'b0}}) ? !cur_mps : cur_mps;
  assign next_word  = {next_mps, next_state};

  // ---------------------------------------------------------------------------
  // LPS ranges
  // ---------------------------------------------------------------------------
  assign rd_lps_ranges = tqc_range_lps_row(cur_state);

endmodule
