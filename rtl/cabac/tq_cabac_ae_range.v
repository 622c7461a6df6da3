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

  // bit packer
  output reg out_valid;
  output reg [ITEM_KIND_W-1:0] out_kind;
  output reg [TQC_TOK_W-1:0] out_data;

  // stage B register
  reg p1_valid;
  reg p1_slice;
  reg p1_val;
  reg p1_cut;
  reg p1_pend;
  reg [TQC_TOK_W-1:0] p1_data;
  reg p1_bin;
  reg [QUARTERS*LPS_W-1:0] p1_lps_ranges;
  reg [QUARTERS*RANGE_W-1:0] p1_norm_ranges;
  reg [QUARTERS*SHIFT_W-1:0] p1_norm_shifts;
  integer q;
  integer bit_index;
  integer doublings;

  // coder state
  reg [RANGE_W-1:0] range_q;
  reg [LOW_W-1:0] low_q;
  reg [TQC_BINS_W-1:0] bin_count;
  reg bin_count_wrap;
  reg [STEP_W-1:0] step;

  // The first bit of a slice is dropped from the count of the item that
  // carries it, as the standard's firstBitFlag does.
  reg skip_first;

  reg p1_regular;
  reg p1_bypass;
  reg p1_terminate;
  reg p1_flush;
  reg p1_regular_lps;

  // The terminating bin holds stage B for its four flush steps.
  assign ready = !p1_flush || step == STEP_END;

  // ---------------------------------------------------------------------------
  // Range loop
  // ---------------------------------------------------------------------------
  // LPS ranges renormalized beside the range loop, six doublings at most
  always @(*) begin
    p1_norm_ranges = {QUARTERS * RANGE_W{1'b0}};
    p1_norm_shifts = {QUARTERS * SHIFT_W{1'b0}};
    doublings      = 0;
    for (q = 0; q < QUARTERS; q = q + 1) begin
      for (bit_index = 1; bit_index < LPS_W; bit_index = bit_index + 1) begin
        if (p1_lps_ranges[q*LPS_W+bit_index]) begin
          doublings = LPS_W - bit_index;
          p1_norm_shifts[q*SHIFT_W+:SHIFT_W] = doublings[SHIFT_W-1:0];
          p1_norm_ranges[q*RANGE_W+:RANGE_W] = {1'b0, p1_lps_ranges[q*LPS_W+:LPS_W]} << doublings;
        end
      end
    end
  end

  // Every quarter's MPS range, LPS low and its shift are formed at once from
  // the four LPS ranges, and the range's quarter picks among them last. As
  // codIRange is 256 or more, bit 8 of a difference compares the low bytes.
  wire [1:0] quarter = range_q[7:6];
  wire [RANGE_W-1:0] lps_norm = p1_norm_ranges[quarter*RANGE_W+:RANGE_W];
  wire [SHIFT_W-1:0] lps_shift = p1_norm_shifts[quarter*SHIFT_W+:SHIFT_W];
  wire [RANGE_W-1:0] term_range = {|range_q[7:1], range_q[7:0] - RANGE_TERM[7:0]};

  // low + range - rLPS as one carry-save step; the +1 of the two's
  // complement sits in the free carry LSB
  reg [RANGE_W-1:0] mps_quarter[0:QUARTERS-1];
  reg [LOW_W:0] lps_low_quarter[0:QUARTERS-1];
  reg [LOW_W+BITS_W-1:0] lps_shifted_quarter[0:QUARTERS-1];
  reg [LPS_W-1:0] lps_quarter;
  reg [LOW_W:0] csa_a;
  reg [LOW_W:0] csa_b;
  reg [LOW_W:0] csa_c;
  reg [LOW_W:0] csa_sum;
  reg [LOW_W:0] csa_carry;
  integer qi;

  always @(*) begin
    for (qi = 0; qi < QUARTERS; qi = qi + 1) begin
      lps_quarter = p1_lps_ranges[qi*LPS_W+:LPS_W];
      mps_quarter[qi] = {(lps_quarter[7:6] < qi[1:0]) || ((lps_quarter[7:6] == qi[1:0]) &&
          (range_q[5:0] >= lps_quarter[5:0])), range_q[7:0] - lps_quarter};
      csa_a = {1'b0, low_q};
      csa_b = {2'b00, range_q};
      csa_c = {3'b111, ~lps_quarter};
      csa_sum = csa_a ^ csa_b ^ csa_c;
      csa_carry = {(csa_a[LOW_W-1:0] & csa_b[LOW_W-1:0]) | (csa_a[LOW_W-1:0] & csa_c[LOW_W-1:0]) |
                   (csa_b[LOW_W-1:0] & csa_c[LOW_W-1:0]), 1'b1};
      lps_low_quarter[qi] = add_low(csa_sum, csa_carry);
      lps_shifted_quarter[qi] = {{BITS_W{1'b0}}, lps_low_quarter[qi][LOW_W-1:0]} <<
          p1_norm_shifts[qi*SHIFT_W+:SHIFT_W];
    end
  end

  wire [RANGE_W-1:0] mps_range = mps_quarter[quarter];
  wire [LOW_W:0] low_lps = lps_low_quarter[quarter];
  wire [LOW_W+BITS_W-1:0] lps_shifted = lps_shifted_quarter[quarter];
  wire [LOW_W:0] low_term = {1'b0, low_q} + {2'b00, term_range};
  wire [LOW_W+1:0] low_bypass = {1'b0, low_q, 1'b0} + (p1_val ? {3'b000, range_q} : {(LOW_W + 2) {1'b0}});

  reg [RANGE_W-1:0] next_range;
  reg [LOW_W:0] sum;
  reg [SHIFT_W-1:0] shift;
  reg [SHIFT_W-1:0] shift_kept;
  reg [LOW_W+BITS_W-1:0] shifted;

  always @(*) begin
    next_range = range_q;
    sum        = {1'b0, low_q};
    shift      = {SHIFT_W{1'b0}};
    if (p1_regular_lps) begin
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
    if (p1_regular_lps) begin
      shifted = lps_shifted;
    end else begin
      shifted = {{BITS_W{1'b0}}, sum[LOW_W-1:0]} << shift;
    end
    shift_kept = (skip_first && shift != {SHIFT_W{1'b0}}) ? shift - 1'b1 : shift;
  end

  // ---------------------------------------------------------------------------
  // Stage B register
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_slice <= 1'b0;
      p1_val   <= 1'b0;
      p1_cut   <= 1'b0;
      p1_pend  <= 1'b0;
      p1_bin   <= 1'b0;
    end else if (en && ready) begin
      p1_valid <= in_valid;
      p1_slice <= in_valid && in_kind == TQC_SE_SLICE;
      p1_val   <= in_data[TQC_BIN_VAL_BIT];
      p1_cut   <= in_valid && in_kind == TQC_SE_CUT;
      p1_pend  <= in_data[TQC_BIN_PEND_BIT];
      p1_bin   <= in_valid && in_kind == TQC_SE_BIN;
    end
  end

  always @(posedge clk) begin
    if (en && ready) begin
      p1_data        <= in_data;
      p1_lps_ranges  <= in_lps_ranges;
    end
  end

  // ---------------------------------------------------------------------------
  // Coder state and items
  // ---------------------------------------------------------------------------
  // The bin count steps in two halves, the upper one on a carry flagged a bin
  // ahead, so that no increment spans all 32 bits.
  localparam integer COUNT_HALF = TQC_BINS_W / 2;

  wire [TQC_BINS_W-1:0] bin_count_next = {
    bin_count[TQC_BINS_W-1:COUNT_HALF] + {{(COUNT_HALF - 1) {1'b0}}, bin_count_wrap},
    bin_count[COUNT_HALF-1:0] + 1'b1
  };
  wire bin_count_wrap_next = &bin_count[COUNT_HALF-1:1] && !bin_count[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_q   <= RANGE_START;
      low_q     <= {LOW_W{1'b0}};
      bin_count      <= {TQC_BINS_W{1'b0}};
      bin_count_wrap <= 1'b0;
      step      <= STEP_RENORM;
      skip_first <= 1'b1;
      out_valid <= 1'b0;
      out_kind  <= ITEM_BITS;
      out_data  <= {TQC_TOK_W{1'b0}};
    end else if (en) begin
      out_valid <= p1_valid;
      out_data  <= {TQC_TOK_W{1'b0}};
      if (p1_slice) begin
        range_q  <= RANGE_START;
        low_q    <= {LOW_W{1'b0}};
        bin_count     <= {TQC_BINS_W{1'b0}};
        bin_count_wrap <= 1'b0;
        step     <= STEP_RENORM;
        skip_first <= 1'b1;
        out_kind <= ITEM_SLICE;
        out_data <= p1_data;
      end else if (p1_cut) begin
        step     <= STEP_RENORM;
        skip_first <= 1'b1;
        out_kind <= ITEM_CUT;
        out_data <= p1_data;
      end else if (p1_bypass) begin
        low_q                                 <= low_bypass[LOW_W-1:0];
        bin_count                             <= bin_count_next;
        bin_count_wrap                        <= bin_count_wrap_next;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_CARRY_BIT]              <= low_bypass[LOW_W+1];
        out_data[BITS_COUNT_LSB+:4]           <= {3'd0, !skip_first};
        skip_first                            <= 1'b0;
        out_data[BITS_VALUE_LSB+:BITS_W]      <= {{(BITS_W - 1) {1'b0}}, low_bypass[LOW_W]};
      end else if (p1_flush && step == STEP_TAIL) begin
        // last two bits of low, then the stop bit
        step                                  <= STEP_PAD;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_COUNT_LSB+:4]           <= skip_first ? 4'd2 : 4'd3;
        skip_first                            <= 1'b0;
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
        bin_count                             <= bin_count_next;
        bin_count_wrap                        <= bin_count_wrap_next;
        if (p1_flush) step <= STEP_TAIL;
        out_kind                              <= ITEM_BITS;
        out_data[BITS_CARRY_BIT]              <= sum[LOW_W];
        out_data[BITS_COUNT_LSB+:4]           <= {1'b0, shift_kept};
        if (shift != {SHIFT_W{1'b0}}) skip_first <= 1'b0;
        out_data[BITS_VALUE_LSB+:BITS_W]      <= shifted[LOW_W+:BITS_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin kinds of stage B
  // ---------------------------------------------------------------------------
  // The kinds are decoded as the bin enters stage B, so that the selects of
  // the range loop come straight from flops.
  wire in_bin = in_valid && in_kind == TQC_SE_BIN;
  wire [1:0] in_mode = in_data[TQC_BIN_MODE_LSB+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_regular     <= 1'b0;
      p1_bypass      <= 1'b0;
      p1_terminate   <= 1'b0;
      p1_flush       <= 1'b0;
      p1_regular_lps <= 1'b0;
    end else if (en && ready) begin
      p1_regular     <= in_bin && in_mode == TQC_MODE_REGULAR;
      p1_bypass      <= in_bin && in_mode == TQC_MODE_BYPASS;
      p1_terminate   <= in_bin && in_mode == TQC_MODE_TERMINATE;
      p1_flush       <= in_bin && in_mode == TQC_MODE_TERMINATE && in_data[TQC_BIN_VAL_BIT];
      p1_regular_lps <= in_bin && in_mode == TQC_MODE_REGULAR && in_lps;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry-select add of the carry-save low
  // ---------------------------------------------------------------------------
  // The upper six bits are added for both carries from the lower five, so
  // that the top bits of low, which leave first, do not wait for a ripple.
  function [LOW_W:0] add_low;
    input [LOW_W:0] a;
    input [LOW_W:0] b;
    reg [5:0] low;
    reg [5:0] high0;
    reg [5:0] high1;
    begin
      low     = {1'b0, a[4:0]} + {1'b0, b[4:0]};
      high0   = a[LOW_W:5] + b[LOW_W:5];
      high1   = a[LOW_W:5] + b[LOW_W:5] + 6'd1;
      add_low = {low[5] ? high1 : high0, low[4:0]};
    end
  endfunction

endmodule
