// =============================================================================
// tq_cabac_nal_ep.v : NAL packer emulation prevention stage
// =============================================================================

module tq_cabac_nal_ep (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        advance,
    // raw group
    input  wire        g_valid,
    input  wire [ 2:0] g_count,
    input  wire [31:0] g_bytes,
    input  wire        g_escape,
    input  wire        g_first,
    input  wire        g_last,
    input  wire        g_eop,
    input  wire        g_discard,
    input  wire [ 2:0] g_stream,
    input  wire [ 3:0] g_tag,
    // escaped group
    output reg         e_valid_q,
    output reg  [ 2:0] e_count_q,
    output reg  [55:0] e_bytes_q,
    output reg         e_last_q,
    output reg         e_eop_q,
    output reg         e_discard_q,
    output reg  [ 2:0] e_stream_q,
    output reg  [ 3:0] e_tag_q,
    output wire [31:0] pic_bytes
);

  localparam [7:0] EPB = 8'h03;

  // ---------------------------------------------------------------------------
  // Insertion points
  // ---------------------------------------------------------------------------
  // zero_run counts the zero bytes that end the output so far, held at two.
  reg     [ 1:0] zero_run_q;
  reg     [ 1:0] run;
  reg     [ 7:0] byte_i;
  reg     [55:0] out_bytes;
  reg     [ 2:0] out_count;
  reg            final_epb;
  integer        i;

  always @(*) begin
    run       = zero_run_q;
    out_bytes = 56'd0;
    out_count = 3'd0;
    for (i = 0; i < 4; i = i + 1) begin
      byte_i = g_bytes[8*i+:8];
      if (i < g_count) begin
        if (g_escape && run == 2'd2 && byte_i <= EPB) begin
          out_bytes[8*out_count+:8] = EPB;
          out_count = out_count + 3'd1;
          run = 2'd0;
        end
        out_bytes[8*out_count+:8] = byte_i;
        out_count = out_count + 3'd1;
        if (byte_i == 8'd0) begin
          run = (run == 2'd2) ? 2'd2 : run + 2'd1;
        end else begin
          run = 2'd0;
        end
      end
    end

    // a NAL unit never ends in a zero byte
    final_epb = g_last && g_escape && (run != 2'd0);
    if (final_epb) begin
      out_bytes[8*out_count+:8] = EPB;
      out_count = out_count + 3'd1;
    end
    if (!g_escape) begin
      run = 2'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register and picture byte count
  // ---------------------------------------------------------------------------
  reg [31:0] pic_bytes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q   <= 1'b0;
      e_count_q   <= 3'd0;
      e_last_q    <= 1'b0;
      e_eop_q     <= 1'b0;
      e_discard_q <= 1'b0;
      e_stream_q  <= 3'd0;
      e_tag_q     <= 4'd0;
      zero_run_q  <= 2'd0;
      pic_bytes_q <= 32'd0;
    end else if (advance) begin
      e_valid_q <= g_valid;
      if (g_valid) begin
        e_count_q   <= out_count;
        e_last_q    <= g_last;
        e_eop_q     <= g_eop;
        e_discard_q <= g_discard;
        e_stream_q  <= g_stream;
        e_tag_q     <= g_tag;
        zero_run_q  <= run;
        if (g_first) begin
          pic_bytes_q <= 32'd0;
        end else if (g_escape) begin
          pic_bytes_q <= pic_bytes_q + {29'd0, out_count};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (advance && g_valid) begin
      e_bytes_q <= out_bytes;
    end
  end

  assign pic_bytes = pic_bytes_q;

endmodule
