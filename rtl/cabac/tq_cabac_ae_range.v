// =============================================================================
// tq_cabac_ae_range.v : range and low update, flush, bin count
// =============================================================================

module tq_cabac_ae_range (
    clk,
    rst_n,
    en,
    ready,
    in_valid,
    in_kind,
    in_data,
    in_lps,
    in_lps_ranges,
    in_norm_ranges,
    in_norm_shifts,
    out_valid,
    out_kind,
    out_data
);

  `include "tq_cabac_defs.vh"

  localparam integer RANGE_W = 9;
  localparam integer LOW_W = 10;
  localparam integer LPS_W = 8;
  localparam integer SHIFT_W = 3;
  localparam integer QUARTERS = 4;
  localparam integer BITS_W = 7;
  localparam [RANGE_W-1:0] RANGE_START = 9'd510;
  localparam [RANGE_W-1:0] RANGE_TERM = 9'd2;

  // items to the bit packer
  localparam integer ITEM_KIND_W = 3;
  localparam [ITEM_KIND_W-1:0] ITEM_BITS = 3'd0;
  localparam [ITEM_KIND_W-1:0] ITEM_PAD = 3'd1;
  localparam [ITEM_KIND_W-1:0] ITEM_END = 3'd2;
  localparam [ITEM_KIND_W-1:0] ITEM_SLICE = 3'd3;
  localparam [ITEM_KIND_W-1:0] ITEM_CUT = 3'd4;
  localparam integer BITS_CARRY_BIT = 0;
  localparam integer BITS_COUNT_LSB = 1;  // [4:1]
  localparam integer BITS_VALUE_LSB = 5;  // [11:5]

  // flush steps of the terminating bin
  localparam integer STEP_W = 2;
  localparam [STEP_W-1:0] STEP_RENORM = 2'd0;
  localparam [STEP_W-1:0] STEP_TAIL = 2'd1;
  localparam [STEP_W-1:0] STEP_PAD = 2'd2;
  localparam [STEP_W-1:0] STEP_END = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire en;
  output wire ready;

  // stage A
  input wire in_valid;
  input wire [TQC_TOK_KIND_W-1:0] in_kind;
  input wire [TQC_TOK_W-1:0] in_data;
  input wire in_lps;
  input wire [QUARTERS*LPS_W-1:0] in_lps_ranges;
  input wire [QUARTERS*RANGE_W-1:0] in_norm_ranges;
  input wire [QUARTERS*SHIFT_W-1:0] in_norm_shifts;

  // bit packer
  output reg out_valid;
  output reg [ITEM_KIND_W-1:0] out_kind;
  output reg [TQC_TOK_W-1:0] out_data;

  // stage B register
  reg p1_valid;
  reg [TQC_TOK_KIND_W-1:0] p1_kind;
  reg p1_val;
  reg [1:0] p1_mode;
  reg p1_pend;
  reg [TQC_TOK_W-1:0] p1_data;
  reg p1_lps;
  reg [QUARTERS*LPS_W-1:0] p1_lps_ranges;
  reg [QUARTERS*RANGE_W-1:0] p1_norm_ranges;
  reg [QUARTERS*SHIFT_W-1:0] p1_norm_shifts;

  // coder state
  reg [RANGE_W-1:0] range_q;
  reg [LOW_W-1:0] low_q;
  reg [TQC_BINS_W-1:0] bin_count;
  reg [STEP_W-1:0] step;

  wire p1_bin = p1_valid && p1_kind == TQC_SE_BIN;
  wire p1_regular = p1_bin && p1_mode == TQC_MODE_REGULAR;
  wire p1_bypass = p1_bin && p1_mode == TQC_MODE_BYPASS;
  wire p1_terminate = p1_bin && p1_mode == TQC_MODE_TERMINATE;
  wire p1_flush = p1_terminate && p1_val;

  // The terminating bin holds stage B for its four flush steps.
  assign ready = !p1_flush || step == STEP_END;

  // ---------------------------------------------------------------------------
  // Range loop
  // ---------------------------------------------------------------------------
  wire [1:0] quarter = range_q[7:6];
  wire [LPS_W-1:0] lps_range = p1_lps_ranges[quarter*LPS_W+:LPS_W];
  wire [RANGE_W-1:0] lps_norm = p1_norm_ranges[quarter*RANGE_W+:RANGE_W];
  wire [SHIFT_W-1:0] lps_shift = p1_norm_shifts[quarter*SHIFT_W+:SHIFT_W];
  wire [RANGE_W-1:0] mps_range = range_q - {1'b0, lps_range};
  wire [RANGE_W-1:0] term_range = range_q - RANGE_TERM;

  // low + range - rLPS as one carry-save step; the +1 of the two's
  // complement sits in the free carry LSB
  wire [LOW_W:0] csa_a = {1'b0, low_q};
  wire [LOW_W:0] csa_b = {2'b00, range_q};
  wire [LOW_W:0] csa_c = {3'b111, ~lps_range};
  wire [LOW_W:0] csa_sum = csa_a ^ csa_b ^ csa_c;
  wire [LOW_W:0] csa_carry = {(csa_a[LOW_W-1:0] & csa_b[LOW_W-1:0]) |
                              (csa_a[LOW_W-1:0] & csa_c[LOW_W-1:0]) |
                              (csa_b[LOW_W-1:0] & csa_c[LOW_W-1:0]), 1'b1};
  wire [LOW_W:0] low_lps = csa_sum + csa_carry;
  wire [LOW_W:0] low_term = {1'b0, low_q} + {2'b00, term_range};
  wire [LOW_W+1:0] low_bypass = {1'b0, low_q, 1'b0} + (p1_val ? {3'b000, range_q} : {(LOW_W + 2) {1'b0}});

  reg [RANGE_W-1:0] next_range;
  reg [LOW_W:0] sum;
  reg [SHIFT_W-1:0] shift;
  reg [LOW_W+BITS_W-1:0] shifted;

  always @(*) begin
    next_range = range_q;
    sum        = {1'b0, low_q};
    shift      = {SHIFT_W{1'b0}};
    if (p1_regular && p1_lps) begin
      next_range = lps_norm;
      sum        = low_lps;
      shift      = lps_shift;
    end else if (p1_regular) begin
      next_range = mps_range[RANGE_W-1] ? mps_range : {mps_range[RANGE_W-2:0], 1'b0};
      shift      = {{(SHIFT_W - 1) {1'b0}}, !mps_range[RANGE_W-1]};
    end else if (p1_flush) begin
      sum   = low_term;
      shift = 3'd7;
    end else if (p1_terminate) begin
      next_range = term_range[RANGE_W-1] ? term_range : {term_range[RANGE_W-2:0], 1'b0};
      shift      = {{(SHIFT_W - 1) {1'b0}}, !term_range[RANGE_W-1]};
    end
    shifted = {{BITS_W{1'b0}}, sum[LOW_W-1:0]} << shift;
  end

  // ---------------------------------------------------------------------------
  // Stage B register
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_kind  <= TQC_SE_BIN;
      p1_val   <= 1'b0;
      p1_mode  <= TQC_MODE_REGULAR;
      p1_pend  <= 1'b0;
      p1_lps   <= 1'b0;
    end else if (en && ready) begin
      p1_valid <= in_valid;
      p1_kind  <= in_kind;
      p1_val   <= in_data[TQC_BIN_VAL_BIT];
      p1_mode  <= in_data[TQC_BIN_MODE_LSB+:2];
      p1_pend  <= in_data[TQC_BIN_PEND_BIT];
      p1_lps   <= in_lps;
    end
  end

  always @(posedge clk) begin
    if (en && ready) begin
      p1_data        <= in_data;
      p1_lps_ranges  <= in_lps_ranges;
      p1_norm_ranges <= in_norm_ranges;
      p1_norm_shifts <= in_norm_shifts;
    end
  end

  // ---------------------------------------------------------------------------
  // Coder state and items
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_q   <= RANGE_START;
      low_q     <= {LOW_W{1'b0}};
      bin_count      <= {TQC_BINS_W{1'b0}};
      step      <= STEP_RENORM;
      out_valid <= 1'b0;
      out_kind  <= ITEM_BITS;
      out_data  <= {TQC_TOK_W{1'b0}};
    end else if (en) begin
      out_valid <= p1_valid;
      out_data  <= {TQC_TOK_W{1'b0}};
      if (p1_valid && p1_kind == TQC_SE_SLICE) begin
        range_q  <= RANGE_START;
        low_q    <= {LOW_W{1'b0}};
        bin_count     <= {TQC_BINS_W{1'b0}};
        step     <= STEP_RENORM;
        out_kind <= ITEM_SLICE;
        out_data <= p1_data;
      end else if (p1_valid && p1_kind == TQC_SE_CUT) begin
        step     <= STEP_RENORM;
        out_kind <= ITEM_CUT;
        out_data <= p1_data;
      end else if (p1_bypass) begin
        low_q                                 <= low_bypass[LOW_W-1:0];
        bin_count                                  <= bin_count + 1'b1;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_CARRY_BIT]              <= low_bypass[LOW_W+1];
        out_data[BITS_COUNT_LSB+:4]           <= 4'd1;
        out_data[BITS_VALUE_LSB+:BITS_W]      <= {{(BITS_W - 1) {1'b0}}, low_bypass[LOW_W]};
      end else if (p1_flush && step == STEP_TAIL) begin
        // last two bits of low, then the stop bit
        step                                  <= STEP_PAD;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_COUNT_LSB+:4]           <= 4'd3;
        out_data[BITS_VALUE_LSB+:BITS_W]      <= {4'b0000, low_q[LOW_W-1:LOW_W-2], 1'b1};
      end else if (p1_flush && step == STEP_PAD) begin
        step     <= STEP_END;
        out_kind <= ITEM_PAD;
      end else if (p1_flush && step == STEP_END) begin
        step                                  <= STEP_RENORM;
        out_kind                              <= ITEM_END;
        out_data[TQC_END_PEND_BIT]            <= p1_pend;
        out_data[TQC_END_BINS_LSB+:TQC_BINS_W] <= bin_count;
      end else if (p1_bin) begin
        // regular, terminate 0 and the renormalization of the flush
        range_q                               <= next_range;
        low_q                                 <= shifted[LOW_W-1:0];
        bin_count                                  <= bin_count + 1'b1;
        if (p1_flush) step <= STEP_TAIL;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_CARRY_BIT]              <= sum[LOW_W];
        out_data[BITS_COUNT_LSB+:4]           <= {1'b0, shift};
        out_data[BITS_VALUE_LSB+:BITS_W]      <= shifted[LOW_W+:BITS_W];
      end
    end
  end

endmodule
