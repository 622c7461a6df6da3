// =============================================================================
// tq_cabac_nal_out.v : NAL packer byte buffer and output beats
// =============================================================================

module tq_cabac_nal_out (
    input  wire        clk,
    input  wire        rst_n,
    output wire        advance,
    output wire        idle,
    output wire        eop_load,
    output wire        eop_discard,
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
  reg  [8*BUF_BYTES-1:0] buf_q;
  reg  [            4:0] fill_q;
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

  wire                   out_free = !out_valid_q || m_nal_tready;
  wire                   beat_full = (fill_q > 5'd4);
  wire                   beat_last = end_q && (fill_q != 5'd0) && !beat_full;
  wire                   load = out_free && (beat_full || beat_last);

  assign advance = (fill_q <= ADVANCE_FILL) && !end_q;

  reg     [8*BUF_BYTES-1:0] buf_d;
  wire    [           63:0] group_bytes = {8'd0, e_bytes};
  reg     [            4:0] base;
  reg     [            4:0] offset;
  integer                   p;

  always @(*) begin
    buf_d  = buf_q;
    base   = fill_q;
    offset = 5'd0;
    if (load && beat_last) begin
      buf_d = {8 * BUF_BYTES{1'b0}};
      base  = 5'd0;
    end else if (load) begin
      buf_d = {32'd0, buf_q[8*BUF_BYTES-1:32]};
      base  = fill_q - 5'd4;
    end
    if (advance && e_valid) begin
      for (p = 0; p < BUF_BYTES; p = p + 1) begin
        offset = p[4:0] - base;
        if (p[4:0] >= base && offset < {2'd0, e_count}) begin
          buf_d[8*p+:8] = group_bytes[8*offset[2:0]+:8];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= 5'd0;
      end_q     <= 1'b0;
      eop_q     <= 1'b0;
      discard_q <= 1'b0;
      stream_q  <= 3'd0;
      tag_q     <= 4'd0;
    end else begin
      if (advance && e_valid) begin
        fill_q    <= base + {2'd0, e_count};
        end_q     <= e_last;
        eop_q     <= e_eop;
        discard_q <= e_discard;
        stream_q  <= e_stream;
        tag_q     <= e_tag;
      end else begin
        fill_q <= base;
        if (load && beat_last) begin
          end_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    buf_q <= buf_d;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q  <= 32'd0;
      out_keep_q  <= 4'd0;
      out_last_q  <= 1'b0;
      out_user_q  <= 9'd0;
    end else if (out_free) begin
      out_valid_q <= load;
      if (load) begin
        out_data_q <= buf_q[31:0];
        out_keep_q <= beat_last ? last_keep : 4'b1111;
        out_last_q <= beat_last;
        out_user_q <= {beat_last && discard_q, beat_last && eop_q, tag_q, stream_q};
      end
    end
  end

  assign eop_load     = load && beat_last && eop_q;
  assign eop_discard  = discard_q;
  assign idle         = (fill_q == 5'd0) && !out_valid_q;

  assign m_nal_tvalid = out_valid_q;
  assign m_nal_tdata  = out_data_q;
  assign m_nal_tkeep  = out_keep_q;
  assign m_nal_tlast  = out_last_q;
  assign m_nal_tuser  = out_user_q;

endmodule
