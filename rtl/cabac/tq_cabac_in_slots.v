// =============================================================================
// tq_cabac_in_slots.v : MB slot fields, block summaries, head slot
// =============================================================================

module tq_cabac_in_slots (
    input  wire         clk,
    input  wire         rst_n,
    // allocation at the tail
    input  wire         alloc_valid,
    input  wire         alloc_cut,
    input  wire         alloc_complete,
    input  wire [  2:0] alloc_stream,
    input  wire [  3:0] alloc_tag,
    input  wire [  7:0] alloc_x,
    input  wire [  7:0] alloc_y,
    input  wire [  2:0] alloc_type,
    input  wire [  5:0] alloc_qp,
    input  wire [  5:0] alloc_cbp,
    input  wire [  1:0] alloc_chroma_mode,
    input  wire [  1:0] alloc_i16_mode,
    input  wire         alloc_slice_first,
    input  wire         alloc_pic_first,
    input  wire         alloc_pic_last,
    input  wire [  4:0] alloc_entry,
    input  wire [ 10:0] alloc_hdr_bits,
    input  wire         alloc_slice_type,
    input  wire [  5:0] alloc_slice_qp,
    input  wire [  1:0] alloc_init_idc,
    input  wire [  8:0] alloc_width,
    input  wire [  7:0] alloc_height,
    input  wire [  7:0] alloc_first_x,
    input  wire [  7:0] alloc_first_y,
    output wire [  1:0] slot_tail,
    output wire [  2:0] slot_count,
    output wire [  3:0] slot_occupied,
    output wire [  3:0] slot_release,
    // record beats 1 to 55
    input  wire         beat_valid,
    input  wire [  1:0] beat_slot,
    input  wire [  5:0] beat_index,
    input  wire [127:0] beat_data,
    input  wire [  2:0] beat_type,
    input  wire [  5:0] beat_cbp,
    // lookahead and cuts
    input  wire         eos_valid,
    input  wire [  1:0] eos_slot,
    input  wire         eos_value,
    input  wire [  3:0] cut_mask,
    // head slot
    input  wire         se_mb_done,
    output reg          in_mb_valid,
    output reg  [  1:0] in_mb_slot,
    output reg          in_mb_cut,
    output reg  [  2:0] in_mb_stream,
    output reg  [  3:0] in_mb_tag,
    output reg  [  7:0] in_mb_x,
    output reg  [  7:0] in_mb_y,
    output reg  [  2:0] in_mb_type,
    output reg  [  5:0] in_mb_qp,
    output reg  [  5:0] in_mb_cbp,
    output reg  [  1:0] in_mb_chroma_mode,
    output reg  [  1:0] in_mb_i16_mode,
    output reg  [ 15:0] in_mb_mpm,
    output reg  [ 47:0] in_mb_rem,
    output reg  [111:0] in_mb_mv,
    output reg  [119:0] in_mb_mvd,
    output reg          in_mb_slice_first,
    output reg          in_mb_pic_first,
    output reg          in_mb_pic_last,
    output reg          in_mb_eos,
    output reg  [  4:0] in_mb_entry,
    output reg  [ 10:0] in_mb_hdr_bits,
    output reg          in_mb_slice_type,
    output reg  [  5:0] in_mb_slice_qp,
    output reg  [  1:0] in_mb_init_idc,
    output reg  [  8:0] in_mb_width,
    output reg  [  7:0] in_mb_height,
    output reg  [  7:0] in_mb_first_x,
    output reg  [  7:0] in_mb_first_y,
    output reg  [431:0] in_mb_sig,
    output reg  [107:0] in_mb_lastpos,
    output reg  [ 26:0] in_mb_cbf
);

  `include "tq_cabac_defs.vh"

  localparam integer SIG_W = 16 * TQC_BLOCKS;
  localparam integer LAST_W = 4 * TQC_BLOCKS;
  localparam integer MPM_W = 16;
  localparam integer REM_W = 48;
  localparam integer MV_W = 112;
  localparam integer MVD_W = 120;
  localparam integer MPM_LSB = 64;
  localparam integer REM_LSB = 80;

  // ---------------------------------------------------------------------------
  // Slot control
  // ---------------------------------------------------------------------------
  reg [3:0] occupied_q;
  reg [3:0] cut_q;
  reg [3:0] complete_q;
  reg [3:0] eos_known_q;
  reg [3:0] eos_q;
  reg [TQC_SLOT_W-1:0] head_q;
  reg [TQC_SLOT_W-1:0] tail_q;
  reg [2:0] count_q;

  wire release_go = se_mb_done && in_mb_valid;
  wire [3:0] release_mask = release_go ? (4'b0001 << head_q) : 4'b0000;
  wire [3:0] alloc_mask = alloc_valid ? (4'b0001 << tail_q) : 4'b0000;
  wire [3:0] eos_mask = eos_valid ? (4'b0001 << eos_slot) : 4'b0000;
  wire [TQC_SLOT_W-1:0] head_next = release_go ? head_q + 1'b1 : head_q;
  wire [3:0] occupied_after = occupied_q & ~release_mask;
  wire                  ready_next = occupied_after[head_next] &&
      (cut_q[head_next] || (complete_q[head_next] && eos_known_q[head_next]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q  <= 4'b0000;
      cut_q       <= 4'b0000;
      complete_q  <= 4'b0000;
      eos_known_q <= 4'b0000;
      eos_q       <= 4'b0000;
      head_q      <= {TQC_SLOT_W{1'b0}};
      tail_q      <= {TQC_SLOT_W{1'b0}};
      count_q     <= 3'd0;
    end else begin
      occupied_q <= (occupied_q & ~release_mask) | alloc_mask;
      cut_q       <= (cut_q & ~release_mask & ~alloc_mask) | (cut_mask & occupied_after) |
          (alloc_cut ? alloc_mask : 4'b0000);
      complete_q <= (complete_q & ~alloc_mask) | (alloc_complete ? alloc_mask : 4'b0000);
      eos_known_q <= (eos_known_q & ~alloc_mask & ~eos_mask) | eos_mask |
          (alloc_pic_last ? alloc_mask : 4'b0000);
      eos_q       <= (eos_q & ~alloc_mask & ~eos_mask) | (eos_value ? eos_mask : 4'b0000) |
          (alloc_pic_last ? alloc_mask : 4'b0000);
      head_q <= head_next;
      if (alloc_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + {2'b00, alloc_valid} - {2'b00, release_go};
    end
  end

  assign slot_tail     = tail_q;
  assign slot_count    = count_q;
  assign slot_occupied = occupied_q;
  assign slot_release  = release_mask;

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------
  reg [ 2:0] stream_q     [0:TQC_SLOTS-1];
  reg [ 3:0] tag_q        [0:TQC_SLOTS-1];
  reg [ 7:0] x_q          [0:TQC_SLOTS-1];
  reg [ 7:0] y_q          [0:TQC_SLOTS-1];
  reg [ 2:0] type_q       [0:TQC_SLOTS-1];
  reg [ 5:0] qp_q         [0:TQC_SLOTS-1];
  reg [ 5:0] cbp_q        [0:TQC_SLOTS-1];
  reg [ 1:0] chroma_mode_q[0:TQC_SLOTS-1];
  reg [ 1:0] i16_mode_q   [0:TQC_SLOTS-1];
  reg        slice_first_q[0:TQC_SLOTS-1];
  reg        pic_first_q  [0:TQC_SLOTS-1];
  reg        pic_last_q   [0:TQC_SLOTS-1];
  reg [ 4:0] entry_q      [0:TQC_SLOTS-1];
  reg [10:0] hdr_bits_q   [0:TQC_SLOTS-1];
  reg        slice_type_q [0:TQC_SLOTS-1];
  reg [ 5:0] slice_qp_q   [0:TQC_SLOTS-1];
  reg [ 1:0] init_idc_q   [0:TQC_SLOTS-1];
  reg [ 8:0] width_q      [0:TQC_SLOTS-1];
  reg [ 7:0] height_q     [0:TQC_SLOTS-1];
  reg [ 7:0] first_x_q    [0:TQC_SLOTS-1];
  reg [ 7:0] first_y_q    [0:TQC_SLOTS-1];

  always @(posedge clk) begin
    if (alloc_valid) begin
      stream_q[tail_q]      <= alloc_stream;
      tag_q[tail_q]         <= alloc_tag;
      x_q[tail_q]           <= alloc_x;
      y_q[tail_q]           <= alloc_y;
      type_q[tail_q]        <= alloc_type;
      qp_q[tail_q]          <= alloc_qp;
      cbp_q[tail_q]         <= alloc_cbp;
      chroma_mode_q[tail_q] <= alloc_chroma_mode;
      i16_mode_q[tail_q]    <= alloc_i16_mode;
      slice_first_q[tail_q] <= alloc_slice_first;
      pic_first_q[tail_q]   <= alloc_pic_first;
      pic_last_q[tail_q]    <= alloc_pic_last;
      entry_q[tail_q]       <= alloc_entry;
      hdr_bits_q[tail_q]    <= alloc_hdr_bits;
      slice_type_q[tail_q]  <= alloc_slice_type;
      slice_qp_q[tail_q]    <= alloc_slice_qp;
      init_idc_q[tail_q]    <= alloc_init_idc;
      width_q[tail_q]       <= alloc_width;
      height_q[tail_q]      <= alloc_height;
      first_x_q[tail_q]     <= alloc_first_x;
      first_y_q[tail_q]     <= alloc_first_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  // Blocks of two beats: luma DC and luma at beats 5..38, chroma AC at 40..55.
  // The chroma DC of both components shares beat 39. Beats arrive before the
  // slot is allocated, so type and pattern come with them. The summaries are
  // written a cycle after the beat, from a stage register, which is still two
  // cycles or more before the record's slot can be allocated.
  reg       sum_valid_q;
  reg [1:0] sum_slot_q;
  reg [5:0] sum_index_q;
  reg [2:0] sum_type_q;
  reg [5:0] sum_cbp_q;
  reg [7:0] sum_nz_q;
  reg [7:0] level_nz;
  integer   i;

  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      level_nz[i] = |beat_data[TQC_LEVEL_W*i+:TQC_LEVEL_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= beat_valid;
    end
  end

  always @(posedge clk) begin
    sum_slot_q  <= beat_slot;
    sum_index_q <= beat_index;
    sum_type_q  <= beat_type;
    sum_cbp_q   <= beat_cbp;
    sum_nz_q    <= level_nz;
  end

  wire                 beat_i16 = (sum_type_q == TQC_MB_I16X16);
  wire                 beat_body = sum_valid_q && (sum_index_q >= TQC_BEAT_LUMA_DC[5:0]);
  wire                 beat_chroma_dc = (sum_index_q == TQC_BEAT_CHROMA_DC[5:0]);
  wire                 beat_chroma_ac = (sum_index_q >= TQC_BEAT_CHROMA_AC[5:0]);
  wire [          5:0] luma_offset = sum_index_q - TQC_BEAT_LUMA_DC[5:0];
  wire [          3:0] chroma_offset = sum_index_q[3:0] - TQC_BEAT_CHROMA_AC[3:0];

  reg  [TQC_BLK_W-1:0] blk;
  reg                  half;
  reg                  covered;
  reg                  skip_dc;
  wire [          3:0] luma_cbp = sum_cbp_q[3:0];
  wire [          1:0] luma_8x8 = {(blk > 5'd8), ((blk > 5'd4) && (blk < 5'd9)) || (blk > 5'd12)};

  always @(*) begin
    if (beat_chroma_ac) begin
      blk  = TQC_BLK_CB_AC[TQC_BLK_W-1:0] + {2'b00, chroma_offset[3:1]};
      half = chroma_offset[0];
    end else begin
      blk  = luma_offset[5:1];
      half = luma_offset[0];
    end

    if (blk == TQC_BLK_LUMA_DC[TQC_BLK_W-1:0]) begin
      covered = beat_i16;
      skip_dc = 1'b0;
    end else if (blk < TQC_BLK_CB_DC[TQC_BLK_W-1:0]) begin
      covered = luma_cbp[luma_8x8];
      skip_dc = beat_i16;
    end else begin
      covered = (sum_cbp_q[5:4] == 2'd2);
      skip_dc = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Level significance
  // ---------------------------------------------------------------------------
  wire [7:0] half_mask = covered ? (sum_nz_q & ~{7'b0, skip_dc && !half}) : 8'h00;
  wire       chroma_on = (sum_cbp_q[5:4] != 2'd0);
  wire [3:0] cb_mask = chroma_on ? sum_nz_q[3:0] : 4'h0;
  wire [3:0] cr_mask = chroma_on ? sum_nz_q[7:4] : 4'h0;

  function [2:0] top_bit8;
    input [7:0] mask;
    begin
      casez (mask)
        8'b1???????: top_bit8 = 3'd7;
        8'b01??????: top_bit8 = 3'd6;
        8'b001?????: top_bit8 = 3'd5;
        8'b0001????: top_bit8 = 3'd4;
        8'b00001???: top_bit8 = 3'd3;
        8'b000001??: top_bit8 = 3'd2;
        8'b0000001?: top_bit8 = 3'd1;
        default:     top_bit8 = 3'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Summaries and record fields per slot
  // ---------------------------------------------------------------------------
  reg [     SIG_W-1:0] sig_q [0:TQC_SLOTS-1];
  reg [    LAST_W-1:0] last_q[0:TQC_SLOTS-1];
  reg [TQC_BLOCKS-1:0] cbf_q [0:TQC_SLOTS-1];
  reg [     MPM_W-1:0] mpm_q [0:TQC_SLOTS-1];
  reg [     REM_W-1:0] rem_q [0:TQC_SLOTS-1];
  reg [      MV_W-1:0] mv_q  [0:TQC_SLOTS-1];
  reg [     MVD_W-1:0] mvd_q [0:TQC_SLOTS-1];

  always @(posedge clk) begin
    if (beat_valid && (beat_index == TQC_BEAT_MODES[5:0])) begin
      mpm_q[beat_slot] <= beat_data[MPM_LSB+:MPM_W];
      rem_q[beat_slot] <= beat_data[REM_LSB+:REM_W];
    end
    if (beat_valid && (beat_index == TQC_BEAT_MV[5:0])) begin
      mv_q[beat_slot] <= beat_data[MV_W-1:0];
    end
    if (beat_valid && (beat_index == TQC_BEAT_MVD[5:0])) begin
      mvd_q[beat_slot] <= beat_data[MVD_W-1:0];
    end

    // Every block gets both halves written, so a slot needs no clearing.
    if (beat_body && beat_chroma_dc) begin
      sig_q[sum_slot_q][16*TQC_BLK_CB_DC+:16] <= {12'h000, cb_mask};
      sig_q[sum_slot_q][16*TQC_BLK_CR_DC+:16] <= {12'h000, cr_mask};
      last_q[sum_slot_q][4*TQC_BLK_CB_DC+:4] <= {1'b0, top_bit8({4'h0, cb_mask})};
      last_q[sum_slot_q][4*TQC_BLK_CR_DC+:4] <= {1'b0, top_bit8({4'h0, cr_mask})};
      cbf_q[sum_slot_q][TQC_BLK_CB_DC] <= |cb_mask;
      cbf_q[sum_slot_q][TQC_BLK_CR_DC] <= |cr_mask;
    end else if (beat_body && !half) begin
      sig_q[sum_slot_q][16*blk+:16] <= {8'h00, half_mask};
      last_q[sum_slot_q][4*blk+:4] <= {1'b0, top_bit8(half_mask)};
      cbf_q[sum_slot_q][blk] <= |half_mask;
    end else if (beat_body) begin
      sig_q[sum_slot_q][16*blk+8+:8] <= half_mask;
      if (|half_mask) begin
        last_q[sum_slot_q][4*blk+:4] <= {1'b1, top_bit8(half_mask)};
        cbf_q[sum_slot_q][blk] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head slot outputs
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mb_valid <= 1'b0;
      in_mb_slot  <= {TQC_SLOT_W{1'b0}};
      in_mb_cut   <= 1'b0;
      in_mb_eos   <= 1'b0;
    end else begin
      in_mb_valid <= ready_next;
      in_mb_slot  <= head_next;
      in_mb_cut   <= occupied_after[head_next] && (cut_q[head_next] || cut_mask[head_next]);
      in_mb_eos   <= eos_q[head_next];
    end
  end

  always @(posedge clk) begin
    in_mb_stream      <= stream_q[head_next];
    in_mb_tag         <= tag_q[head_next];
    in_mb_x           <= x_q[head_next];
    in_mb_y           <= y_q[head_next];
    in_mb_type        <= type_q[head_next];
    in_mb_qp          <= qp_q[head_next];
    in_mb_cbp         <= cbp_q[head_next];
    in_mb_chroma_mode <= chroma_mode_q[head_next];
    in_mb_i16_mode    <= i16_mode_q[head_next];
    in_mb_mpm         <= mpm_q[head_next];
    in_mb_rem         <= rem_q[head_next];
    in_mb_mv          <= mv_q[head_next];
    in_mb_mvd         <= mvd_q[head_next];
    in_mb_slice_first <= slice_first_q[head_next];
    in_mb_pic_first   <= pic_first_q[head_next];
    in_mb_pic_last    <= pic_last_q[head_next];
    in_mb_entry       <= entry_q[head_next];
    in_mb_hdr_bits    <= hdr_bits_q[head_next];
    in_mb_slice_type  <= slice_type_q[head_next];
    in_mb_slice_qp    <= slice_qp_q[head_next];
    in_mb_init_idc    <= init_idc_q[head_next];
    in_mb_width       <= width_q[head_next];
    in_mb_height      <= height_q[head_next];
    in_mb_first_x     <= first_x_q[head_next];
    in_mb_first_y     <= first_y_q[head_next];
    in_mb_sig         <= sig_q[head_next];
    in_mb_lastpos     <= last_q[head_next];
    in_mb_cbf         <= cbf_q[head_next];
  end

endmodule
