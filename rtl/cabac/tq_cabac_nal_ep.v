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
    input  wire [ 3:0] g_zero,
    input  wire [ 3:0] g_small,
    input  wire        g_escape,
    input  wire        g_first,
    input  wire        g_last,
    input  wire        g_eop,
    input  wire        g_discard,
    input  wire [ 2:0] g_stream,
    input  wire [ 3:0] g_tag,
    // escaped group
    output wire        e_valid,
    output wire [ 2:0] e_count,
    output wire [55:0] e_bytes,
    output wire        e_last,
    output wire        e_eop,
    output wire        e_discard,
    output wire [ 2:0] e_stream,
    output wire [ 3:0] e_tag,
    output wire [31:0] pic_bytes
);

  localparam [7:0] EPB = 8'h03;

  // ---------------------------------------------------------------------------
  // Escape points and the stage register
  // ---------------------------------------------------------------------------
  // The points where an 0x03 goes in are found on the byte classes alone and
  // registered with the group, and the bytes are placed after the register.
  // zero_run counts the zero bytes that end the output so far, held at two.
  reg     [ 1:0] zero_run_q;
  reg     [ 1:0] run;
  reg     [ 3:0] lane;
  reg     [ 3:0] escape;
  reg            final_epb;
  reg     [ 2:0] group_count;
  integer        i;

  always @(*) begin
    run = zero_run_q;
    for (i = 0; i < 4; i = i + 1) begin
      lane[i]   = (i < g_count);
      escape[i] = 1'b0;
      if (lane[i]) begin
        escape[i] = g_escape && (run == 2'd2) && g_small[i];
        if (g_zero[i]) begin
          run = (run == 2'd2 && !escape[i]) ? 2'd2 : (escape[i] ? 2'd1 : run + 2'd1);
        end else begin
          run = 2'd0;
        end
      end
    end

    // a NAL unit never ends in a zero byte
    final_epb = g_last && g_escape && (run != 2'd0);
    if (!g_escape) begin
      run = 2'd0;
    end

    group_count = g_count + {2'd0, final_epb};
    for (i = 0; i < 4; i = i + 1) begin
      group_count = group_count + {2'd0, escape[i]};
    end
  end

  reg        x_valid_q;
  reg [ 2:0] x_count_q;
  reg [ 3:0] x_lane_q;
  reg [31:0] x_bytes_q;
  reg [ 3:0] x_escape_q;
  reg        x_final_q;
  reg [ 2:0] x_out_count_q;
  reg        x_last_q;
  reg        x_eop_q;
  reg        x_discard_q;
  reg [ 2:0] x_stream_q;
  reg [ 3:0] x_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q     <= 1'b0;
      x_count_q     <= 3'd0;
      x_lane_q      <= 4'd0;
      x_escape_q    <= 4'd0;
      x_final_q     <= 1'b0;
      x_out_count_q <= 3'd0;
      x_last_q      <= 1'b0;
      x_eop_q       <= 1'b0;
      x_discard_q   <= 1'b0;
      x_stream_q    <= 3'd0;
      x_tag_q       <= 4'd0;
      zero_run_q    <= 2'd0;
    end else if (advance) begin
      x_valid_q <= g_valid;
      if (g_valid) begin
        x_count_q     <= g_count;
        x_lane_q      <= lane;
        x_escape_q    <= escape;
        x_final_q     <= final_epb;
        x_out_count_q <= group_count;
        x_last_q      <= g_last;
        x_eop_q       <= g_eop;
        x_discard_q   <= g_discard;
        x_stream_q    <= g_stream;
        x_tag_q       <= g_tag;
        zero_run_q    <= run;
      end
    end
  end

  always @(posedge clk) begin
    if (advance && g_valid) begin
      x_bytes_q <= g_bytes;
    end
  end


  // ---------------------------------------------------------------------------
  // Byte placement
  // ---------------------------------------------------------------------------
  // Byte i moves up by the escapes at or before it, and an 0x03 sits just
  // below each escaped byte. The placed group goes straight to the buffer,
  // whose write selects follow this step.
  reg     [ 1:0] ahead     [0:3];
  reg     [55:0] out_bytes;
  reg     [ 2:0] spot;
  integer        k;

  always @(*) begin
    ahead[0] = {1'b0, x_escape_q[0]};
    for (k = 1; k < 4; k = k + 1) begin
      ahead[k] = ahead[k-1] + {1'b0, x_escape_q[k]};
    end

    out_bytes = 56'd0;
    for (k = 0; k < 4; k = k + 1) begin
      spot = k[2:0] + {1'b0, ahead[k]};
      if (x_lane_q[k]) begin
        if (x_escape_q[k]) begin
          out_bytes[8*(spot-3'd1)+:8] = EPB;
        end
        out_bytes[8*spot+:8] = x_bytes_q[8*k+:8];
      end
    end

    if (x_final_q) begin
      out_bytes[8*(x_count_q+{1'b0, ahead[3]})+:8] = EPB;
    end
  end

  // ---------------------------------------------------------------------------
  // Picture byte count
  // ---------------------------------------------------------------------------
  // The count adds each group a cycle after the stage takes it, which the
  // packer allows for before it reads the count. Its upper 24 bits step only
  // on a carry out of the lower 8, 36 cycles apart or more, and take their
  // next value from an increment that runs in two halves behind them.
  reg [ 7:0] bytes_lo_q;
  reg [23:0] bytes_hi_q;
  reg [11:0] bytes_hi_p1_lo_q;
  reg        bytes_hi_carry_q;
  reg [23:0] bytes_hi_p1_q;
  reg [ 2:0] add_count_q;
  reg        add_first_q;

  wire [8:0] bytes_lo_sum = {1'b0, bytes_lo_q} + {6'd0, add_count_q};

  always @(posedge clk) begin
    {bytes_hi_carry_q, bytes_hi_p1_lo_q} <= {1'b0, bytes_hi_q[11:0]} + 13'd1;
    bytes_hi_p1_q <= {bytes_hi_q[23:12] + {11'd0, bytes_hi_carry_q}, bytes_hi_p1_lo_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_count_q <= 3'd0;
      add_first_q <= 1'b0;
      bytes_lo_q  <= 8'd0;
      bytes_hi_q  <= 24'd0;
    end else begin
      add_count_q <= 3'd0;
      add_first_q <= 1'b0;
      if (add_first_q) begin
        bytes_lo_q <= 8'd0;
        bytes_hi_q <= 24'd0;
      end else begin
        bytes_lo_q <= bytes_lo_sum[7:0];
        if (bytes_lo_sum[8]) begin
          bytes_hi_q <= bytes_hi_p1_q;
        end
      end

      if (advance && g_valid) begin
        add_count_q <= (g_escape && !g_first) ? group_count : 3'd0;
        add_first_q <= g_first;
      end
    end
  end

  assign pic_bytes = {bytes_hi_q, bytes_lo_q};
  assign e_valid   = x_valid_q;
  assign e_count   = x_out_count_q;
  assign e_bytes   = out_bytes;
  assign e_last    = x_last_q;
  assign e_eop     = x_eop_q;
  assign e_discard = x_discard_q;
  assign e_stream  = x_stream_q;
  assign e_tag     = x_tag_q;

endmodule
