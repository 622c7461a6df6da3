// =============================================================================
// tq_regs_bank.v : scalar registers of the sixteen configuration banks
// =============================================================================

module tq_regs_bank (
    input  wire        clk,
    input  wire        rst_n,
    // APB write, bank and register one-hot
    input  wire        wr_en,
    input  wire [15:0] wr_bank_sel,
    input  wire [ 8:0] wr_index_sel,
    input  wire [31:0] wr_data,
    // APB read
    input  wire [ 3:0] rd_bank,
    input  wire [ 3:0] rd_index,
    output reg  [31:0] rd_data,
    // descriptor resolution, QP of both banks of the stream
    input  wire [ 3:0] res_bank,
    output wire [ 8:0] res_width,
    output wire [ 7:0] res_height,
    output wire        res_ptype,
    output wire [ 5:0] res_qp_even,
    output wire [ 5:0] res_qp_odd,
    // working-set snapshot
    input  wire [ 3:0] ws_bank,
    output wire        ws_bank_policy,
    output wire [ 4:0] ws_bank_cb_offset,
    output wire [ 4:0] ws_bank_cr_offset,
    output wire [15:0] ws_bank_round,
    output wire [31:0] ws_bank_modebits0,
    output wire [31:0] ws_bank_modebits1,
    output wire [31:0] ws_bank_modebits2,
    output wire [31:0] ws_bank_thr0,
    output wire [31:0] ws_bank_thr1,
    output wire [ 1:0] ws_bank_thr2
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Register indices (byte offset / 4)
  // ---------------------------------------------------------------------------
  localparam [3:0] IDX_PIC_SIZE = TQ_B_PIC_SIZE[5:2];
  localparam [3:0] IDX_PIC_CTRL = TQ_B_PIC_CTRL[5:2];
  localparam [3:0] IDX_ROUND = TQ_B_ROUND[5:2];
  localparam [3:0] IDX_MODEBITS0 = TQ_B_MODEBITS0[5:2];
  localparam [3:0] IDX_MODEBITS1 = TQ_B_MODEBITS1[5:2];
  localparam [3:0] IDX_MODEBITS2 = TQ_B_MODEBITS2[5:2];
  localparam [3:0] IDX_THR0 = TQ_B_THR0[5:2];
  localparam [3:0] IDX_THR1 = TQ_B_THR1[5:2];
  localparam [3:0] IDX_THR2 = TQ_B_THR2[5:2];

  // field positions
  localparam integer WIDTH_LSB = 0;
  localparam integer HEIGHT_LSB = 16;
  localparam integer PTYPE_BIT = 0;
  localparam integer POLICY_BIT = 1;
  localparam integer QP_LSB = 8;
  localparam integer CB_OFFSET_LSB = 16;
  localparam integer CR_OFFSET_LSB = 24;
  localparam integer OFFSET_W = 5;
  localparam integer ROUND_W = 16;
  localparam integer THR2_W = 2;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  reg     [ TQ_WIDTH_MB_W-1:0] width_q    [0:TQ_BANKS-1];
  reg     [TQ_HEIGHT_MB_W-1:0] height_q   [0:TQ_BANKS-1];
  reg                          ptype_q    [0:TQ_BANKS-1];
  reg                          policy_q   [0:TQ_BANKS-1];
  reg     [       TQ_QP_W-1:0] qp_q       [0:TQ_BANKS-1];
  reg     [      OFFSET_W-1:0] cb_offset_q[0:TQ_BANKS-1];
  reg     [      OFFSET_W-1:0] cr_offset_q[0:TQ_BANKS-1];
  reg     [       ROUND_W-1:0] round_q    [0:TQ_BANKS-1];
  reg     [              31:0] modebits0_q[0:TQ_BANKS-1];
  reg     [              31:0] modebits1_q[0:TQ_BANKS-1];
  reg     [              31:0] modebits2_q[0:TQ_BANKS-1];
  reg     [              31:0] thr0_q     [0:TQ_BANKS-1];
  reg     [              31:0] thr1_q     [0:TQ_BANKS-1];
  reg     [        THR2_W-1:0] thr2_q     [0:TQ_BANKS-1];

  integer                      b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < TQ_BANKS; b = b + 1) begin
        width_q[b]     <= {TQ_WIDTH_MB_W{1'b0}};
        height_q[b]    <= {TQ_HEIGHT_MB_W{1'b0}};
        ptype_q[b]     <= 1'b0;
        policy_q[b]    <= 1'b0;
        qp_q[b]        <= {TQ_QP_W{1'b0}};
        cb_offset_q[b] <= {OFFSET_W{1'b0}};
        cr_offset_q[b] <= {OFFSET_W{1'b0}};
        round_q[b]     <= {ROUND_W{1'b0}};
        modebits0_q[b] <= 32'd0;
        modebits1_q[b] <= 32'd0;
        modebits2_q[b] <= 32'd0;
        thr0_q[b]      <= 32'd0;
        thr1_q[b]      <= 32'd0;
        thr2_q[b]      <= {THR2_W{1'b0}};
      end
    end else begin
      for (b = 0; b < TQ_BANKS; b = b + 1) begin
        if (wr_en && wr_bank_sel[b]) begin
          if (wr_index_sel[IDX_PIC_SIZE]) begin
            width_q[b]  <= wr_data[WIDTH_LSB+:TQ_WIDTH_MB_W];
            height_q[b] <= wr_data[HEIGHT_LSB+:TQ_HEIGHT_MB_W];
          end
          if (wr_index_sel[IDX_PIC_CTRL]) begin
            ptype_q[b]     <= wr_data[PTYPE_BIT];
            policy_q[b]    <= wr_data[POLICY_BIT];
            qp_q[b]        <= wr_data[QP_LSB+:TQ_QP_W];
            cb_offset_q[b] <= wr_data[CB_OFFSET_LSB+:OFFSET_W];
            cr_offset_q[b] <= wr_data[CR_OFFSET_LSB+:OFFSET_W];
          end
          if (wr_index_sel[IDX_ROUND]) round_q[b] <= wr_data[ROUND_W-1:0];
          if (wr_index_sel[IDX_MODEBITS0]) modebits0_q[b] <= wr_data;
          if (wr_index_sel[IDX_MODEBITS1]) modebits1_q[b] <= wr_data;
          if (wr_index_sel[IDX_MODEBITS2]) modebits2_q[b] <= wr_data;
          if (wr_index_sel[IDX_THR0]) thr0_q[b] <= wr_data;
          if (wr_index_sel[IDX_THR1]) thr1_q[b] <= wr_data;
          if (wr_index_sel[IDX_THR2]) thr2_q[b] <= wr_data[THR2_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  always @(*) begin
    rd_data = 32'd0;
    case (rd_index)
      IDX_PIC_SIZE: begin
        rd_data[WIDTH_LSB+:TQ_WIDTH_MB_W]   = width_q[rd_bank];
        rd_data[HEIGHT_LSB+:TQ_HEIGHT_MB_W] = height_q[rd_bank];
      end
      IDX_PIC_CTRL: begin
        rd_data[PTYPE_BIT]               = ptype_q[rd_bank];
        rd_data[POLICY_BIT]              = policy_q[rd_bank];
        rd_data[QP_LSB+:TQ_QP_W]         = qp_q[rd_bank];
        rd_data[CB_OFFSET_LSB+:OFFSET_W] = cb_offset_q[rd_bank];
        rd_data[CR_OFFSET_LSB+:OFFSET_W] = cr_offset_q[rd_bank];
      end
      IDX_ROUND:     rd_data[ROUND_W-1:0] = round_q[rd_bank];
      IDX_MODEBITS0: rd_data = modebits0_q[rd_bank];
      IDX_MODEBITS1: rd_data = modebits1_q[rd_bank];
      IDX_MODEBITS2: rd_data = modebits2_q[rd_bank];
      IDX_THR0:      rd_data = thr0_q[rd_bank];
      IDX_THR1:      rd_data = thr1_q[rd_bank];
      IDX_THR2:      rd_data[THR2_W-1:0] = thr2_q[rd_bank];
      default:       rd_data = 32'd0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Resolution and snapshot reads
  // ---------------------------------------------------------------------------
  assign res_width         = width_q[res_bank];
  assign res_height        = height_q[res_bank];
  assign res_ptype         = ptype_q[res_bank];
  assign res_qp_even       = qp_q[{res_bank[3:1], 1'b0}];
  assign res_qp_odd        = qp_q[{res_bank[3:1], 1'b1}];

  assign ws_bank_policy    = policy_q[ws_bank];
  assign ws_bank_cb_offset = cb_offset_q[ws_bank];
  assign ws_bank_cr_offset = cr_offset_q[ws_bank];
  assign ws_bank_round     = round_q[ws_bank];
  assign ws_bank_modebits0 = modebits0_q[ws_bank];
  assign ws_bank_modebits1 = modebits1_q[ws_bank];
  assign ws_bank_modebits2 = modebits2_q[ws_bank];
  assign ws_bank_thr0      = thr0_q[ws_bank];
  assign ws_bank_thr1      = thr1_q[ws_bank];
  assign ws_bank_thr2      = thr2_q[ws_bank];

endmodule
