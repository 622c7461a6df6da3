// =============================================================================
// tq_cabac_nal_out.v : NAL packer byte buffer and output beats
// =============================================================================

module tq_cabac_nal_out (
    input  wire        clk,
    input  wire        rst_n,
    output wire        advance,
    output wire        idle,
    output wire        eop_in,
    output wire        eop_load,
    output wire        eop_discard,
    input  wire        eop_hold,
    // escaped group
    input  wire        e_valid,
    input  wire [ 2:0] e_count,
    input  wire [55:0] e_bytes,
    input  wire        e_last,
    input  wire        e_eop,
    input  wire        e_discard,
    input  wire [ 2:0] e_stream,
    input  wire [ 3:0] e_tag,
    // byte stream
    output wire        m_nal_tvalid,
    input  wire        m_nal_tready,
    output wire [31:0] m_nal_tdata,
    output wire [ 3:0] m_nal_tkeep,
    output wire        m_nal_tlast,
    output wire [ 8:0] m_nal_tuser
);

  `include "tq_cabac_defs.vh"

  localparam integer BUF_BYTES = 16;
  localparam integer GROUP_MAX = 7;
  localparam [4:0] ADVANCE_FILL = BUF_BYTES[4:0] - GROUP_MAX[4:0];

  // ---------------------------------------------------------------------------
  // Byte buffer of one NAL unit
  // ---------------------------------------------------------------------------
  // The buffer holds bytes of one NAL unit only. Once the unit's last group is
  // in, nothing more enters until its last beat has been loaded, and a full beat
  // leaves only while a fifth byte waits, so the last beat always holds a byte.
  // Bytes stay where they are written, and beats are read at a word pointer, so
  // that a group's place depends on flops alone. Both pointers return to zero
  // after the last beat of a unit.
  reg  [8*BUF_BYTES-1:0] buf_q;
  reg  [            3:0] wr_ptr_q;
  reg  [            1:0] rd_ptr_q;
  reg  [            4:0] fill_q;
  reg                    advance_q;
  reg                    full_q;
  reg                    held_q;
  reg                    end_q;
  reg                    eop_q;
  reg                    discard_q;
  reg  [            2:0] stream_q;
  reg  [            3:0] tag_q;

  reg                    out_valid_q;
  reg  [           31:0] out_data_q;
  reg  [            3:0] out_keep_q;
  reg                    out_last_q;
  reg  [            8:0] out_user_q;

  // The skid register takes a beat loaded while the output stalls, so that
  // TREADY reaches only the output and skid registers and never the buffer.
  reg                    skid_valid_q;
  reg  [           31:0] skid_data_q;
  reg  [            3:0] skid_keep_q;
  reg                    skid_last_q;
  reg  [            8:0] skid_user_q;

  // An end-of-picture beat waits while the previous picture's report is
  // pending, so that the two reports never overlap.
  wire                   beat_full = full_q;
  wire                   beat_last = end_q && held_q && !full_q;
  wire                   last_held = eop_q && eop_hold;
  wire                   load = !skid_valid_q && (beat_full || (beat_last && !last_held));
  wire                   load_last = load && beat_last;

  assign advance = advance_q;

  // group write at the write pointer, kept one-hot for the byte selects
  reg  [  BUF_BYTES-1:0] wr_hot_q;
  wire                   take = advance_q && e_valid;
  wire [   GROUP_MAX-1:0] group_lane = ~({GROUP_MAX{1'b1}} << e_count);
  reg  [8*BUF_BYTES-1:0] group_rot;
  reg  [  BUF_BYTES-1:0] byte_mask;
  integer                p;
  integer                j;

  always @(*) begin
    group_rot = {8 * BUF_BYTES{1'b0}};
    byte_mask = {BUF_BYTES{1'b0}};
    for (p = 0; p < BUF_BYTES; p = p + 1) begin
      for (j = 0; j < GROUP_MAX; j = j + 1) begin
        if (wr_hot_q[(p-j+BUF_BYTES)%BUF_BYTES]) begin
          group_rot[8*p+:8] = group_rot[8*p+:8] | e_bytes[8*j+:8];
          byte_mask[p]      = byte_mask[p] | group_lane[j];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < BUF_BYTES; p = p + 1) begin
      if (take && byte_mask[p]) begin
        buf_q[8*p+:8] <= group_rot[8*p+:8];
      end
    end
  end

  // fill level and the flags taken from it
  wire [4:0] fill_ins = take ? fill_q + {2'd0, e_count} : fill_q;
  wire [4:0] fill_d = !load ? fill_ins : beat_last ? 5'd0 : fill_ins - 5'd4;
  wire       end_d = take ? e_last : (load_last ? 1'b0 : end_q);
  wire [3:0] wr_ptr_d = load_last ? 4'd0 : (take ? wr_ptr_q + {1'b0, e_count} : wr_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= 4'd0;
      wr_hot_q  <= {{(BUF_BYTES - 1) {1'b0}}, 1'b1};
      rd_ptr_q  <= 2'd0;
      fill_q    <= 5'd0;
      advance_q <= 1'b1;
      full_q    <= 1'b0;
      held_q    <= 1'b0;
      end_q     <= 1'b0;
      eop_q     <= 1'b0;
      discard_q <= 1'b0;
      stream_q  <= 3'd0;
      tag_q     <= 4'd0;
    end else begin
      fill_q    <= fill_d;
      advance_q <= (fill_d <= ADVANCE_FILL) && !end_d;
      full_q    <= (fill_d > 5'd4);
      held_q    <= (fill_d != 5'd0);
      end_q     <= end_d;
      wr_ptr_q  <= wr_ptr_d;
      wr_hot_q  <= {{(BUF_BYTES - 1) {1'b0}}, 1'b1} << wr_ptr_d;
      if (load_last) begin
        rd_ptr_q <= 2'd0;
      end else if (load) begin
        rd_ptr_q <= rd_ptr_q + 2'd1;
      end
      if (take) begin
        eop_q     <= e_eop;
        discard_q <= e_discard;
        stream_q  <= e_stream;
        tag_q     <= e_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  reg [3:0] last_keep;

  always @(*) begin
    case (fill_q[2:0])
      3'd1: last_keep = 4'b0001;
      3'd2: last_keep = 4'b0011;
      3'd3: last_keep = 4'b0111;
      default: last_keep = 4'b1111;
    endcase
  end

  // TREADY only enables the output registers and sets the skid flag. The
  // next beat and the skid copy are chosen from flops alone.
  wire                   out_free = !out_valid_q || m_nal_tready;
  wire [            3:0] beat_keep = beat_last ? last_keep : 4'b1111;
  wire [            8:0] beat_user = {beat_last && discard_q, beat_last && eop_q, tag_q, stream_q};
  wire [           31:0] beat_word = buf_q[32*rd_ptr_q+:32];
  wire [           31:0] beat_data = beat_word & {{8{beat_keep[3]}}, {8{beat_keep[2]}},
                                                  {8{beat_keep[1]}}, {8{beat_keep[0]}}};
  wire [           45:0] beat_fields = {beat_data, beat_keep, beat_last, beat_user};
  wire [           45:0] skid_fields = {skid_data_q, skid_keep_q, skid_last_q, skid_user_q};
  wire [           45:0] next_fields = skid_valid_q ? skid_fields : beat_fields;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_data_q   <= 32'd0;
      out_keep_q   <= 4'd0;
      out_last_q   <= 1'b0;
      out_user_q   <= 9'd0;
      skid_valid_q <= 1'b0;
      skid_data_q  <= 32'd0;
      skid_keep_q  <= 4'd0;
      skid_last_q  <= 1'b0;
      skid_user_q  <= 9'd0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q || load;
        {out_data_q, out_keep_q, out_last_q, out_user_q} <= next_fields;
      end
      skid_valid_q <= !out_free && (skid_valid_q || load);
      if (!skid_valid_q) begin
        {skid_data_q, skid_keep_q, skid_last_q, skid_user_q} <= beat_fields;
      end
    end
  end

  assign eop_in       = take && e_last && e_eop;
  assign eop_load     = load_last && eop_q;
  assign eop_discard  = discard_q;
  assign idle         = !held_q && !out_valid_q && !skid_valid_q;

  assign m_nal_tvalid = out_valid_q;
  assign m_nal_tdata  = out_data_q;
  assign m_nal_tkeep  = out_keep_q;
  assign m_nal_tlast  = out_last_q;
  assign m_nal_tuser  = out_user_q;

endmodule
