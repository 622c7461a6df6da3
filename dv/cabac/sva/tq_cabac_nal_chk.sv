// =============================================================================
// tq_cabac_nal_chk.sv : assertions bound to the NAL packer
// =============================================================================

module tq_cabac_nal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ae_tok_valid,
    input logic        nal_ae_ready,
    input logic [ 1:0] ae_tok_kind,
    input logic [49:0] ae_tok_data,
    input logic        nal_hdr_rd_valid,
    input logic        nal_pic_valid,
    input logic [15:0] nal_pic_zero_words,
    input logic        m_nal_tvalid,
    input logic        m_nal_tready,
    input logic [31:0] m_nal_tdata,
    input logic [ 3:0] m_nal_tkeep,
    input logic        m_nal_tlast,
    input logic [ 8:0] m_nal_tuser,
    input logic [ 1:0] fifo_count_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the word within the line matters here
    input logic [ 4:0] hdr_word_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 3:0] gen_state_q
);

  `include "tq_cabac_defs.vh"

  localparam int ENDS_DEPTH = 512;
  localparam logic [3:0] G_HDR = 4'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic beat;
  logic token;

  assign beat  = m_nal_tvalid && m_nal_tready;
  assign token = ae_tok_valid && nal_ae_ready;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_out_stable :
  assert property (m_nal_tvalid && !m_nal_tready |=> m_nal_tvalid && $stable(m_nal_tdata) &&
                   $stable(m_nal_tkeep) && $stable(m_nal_tlast) && $stable(m_nal_tuser));
  a_keep_full_inside :
  assert property (m_nal_tvalid && !m_nal_tlast |-> m_nal_tkeep == 4'b1111);
  a_keep_contiguous :
  assert property (m_nal_tvalid && m_nal_tlast |->
                   m_nal_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_marks_on_last :
  assert property (m_nal_tvalid && !m_nal_tlast |->
                   !m_nal_tuser[TQC_USER_EOP_BIT] && !m_nal_tuser[TQC_USER_DISCARD_BIT]);
  a_discard_with_eop :
  assert property (m_nal_tvalid && m_nal_tuser[TQC_USER_DISCARD_BIT] |->
                   m_nal_tuser[TQC_USER_EOP_BIT]);
  a_fifo_bound :
  assert property (fifo_count_q <= 2'd2);
  a_read_spacing :
  assert property (nal_hdr_rd_valid |=> !nal_hdr_rd_valid);
  a_read_in_header :
  assert property (nal_hdr_rd_valid && gen_state_q == G_HDR |-> hdr_word_q[1:0] == 2'd1);
  a_report_pulse :
  assert property (nal_pic_valid |=> !nal_pic_valid);
  a_report_after_eop :
  assert property (nal_pic_valid |-> $past(beat && m_nal_tlast && m_nal_tuser[TQC_USER_EOP_BIT]));

  // ---------------------------------------------------------------------------
  // Ends of NAL units
  // ---------------------------------------------------------------------------
  // Each token that ends a NAL unit queues the marks its last beat must carry:
  // END without the picture mark none, END of a picture eop, a closing CUT
  // eop and discard.
  logic [1:0] ends_q      [ENDS_DEPTH];
  int         ends_wr;
  int         ends_rd;
  logic       end_push;
  logic [1:0] end_marks;

  always_comb begin
    end_push  = 1'b0;
    end_marks = 2'b00;
    if (token && ae_tok_kind == TQC_AE_END) begin
      end_push  = 1'b1;
      end_marks = {1'b0, ae_tok_data[TQC_END_PEND_BIT]};
    end else if (token && ae_tok_kind == TQC_AE_CUT && ae_tok_data[TQC_CUT_CLOSE_BIT]) begin
      end_push  = 1'b1;
      end_marks = 2'b11;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_wr <= 0;
      ends_rd <= 0;
    end else begin
      if (end_push) begin
        ends_q[ends_wr%ENDS_DEPTH] <= end_marks;
        ends_wr <= ends_wr + 1;
      end
      if (beat && m_nal_tlast) begin
        ends_rd <= ends_rd + 1;
      end
    end
  end

  a_end_expected :
  assert property (beat && m_nal_tlast |-> ends_wr > ends_rd)
  else $error("NAL unit ended with no END or closing CUT behind it");
  a_end_marks :
  assert property (beat && m_nal_tlast && ends_wr > ends_rd |->
                   {m_nal_tuser[TQC_USER_DISCARD_BIT], m_nal_tuser[TQC_USER_EOP_BIT]} ==
                   ends_q[ends_rd%ENDS_DEPTH])
  else $error("NAL unit end marks %b, expected %b",
              {m_nal_tuser[TQC_USER_DISCARD_BIT], m_nal_tuser[TQC_USER_EOP_BIT]},
              ends_q[ends_rd%ENDS_DEPTH]);

  // ---------------------------------------------------------------------------
  // Emulation prevention
  // ---------------------------------------------------------------------------
  // Bytes are followed in order across beats, leaving out the four bytes of
  // the start code. After two zero bytes only 03 may come, and the byte after
  // such an 03 must be 03 or less, or the NAL unit must end there.
  localparam logic [2:0] SCAN_ZERO1 = 3'd1;
  localparam logic [2:0] SCAN_ZERO2 = 3'd2;
  localparam logic [2:0] SCAN_EPB = 3'd3;
  localparam logic [2:0] SCAN_ANY = 3'd0;

  int         nal_pos_q;
  logic [2:0] scan_q;
  logic [2:0] scan_d;
  logic       pattern_seen;
  logic       last_zero;

  function automatic logic [2:0] scan_byte(logic [2:0] scan, logic [7:0] value);
    if (value == 8'h00) begin
      return (scan == SCAN_ZERO1 || scan == SCAN_ZERO2) ? SCAN_ZERO2 : SCAN_ZERO1;
    end else if (value == 8'h03 && scan == SCAN_ZERO2) begin
      return SCAN_EPB;
    end
    return SCAN_ANY;
  endfunction

  always_comb begin
    automatic int pos = nal_pos_q;
    scan_d       = scan_q;
    pattern_seen = 1'b0;
    last_zero    = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (m_nal_tkeep[i]) begin
        if (pos >= 4) begin
          if ((scan_d == SCAN_ZERO2 && m_nal_tdata[8*i+:8] <= 8'h02) ||
              (scan_d == SCAN_EPB && m_nal_tdata[8*i+:8] > 8'h03)) begin
            pattern_seen = 1'b1;
          end
          scan_d    = scan_byte(scan_d, m_nal_tdata[8*i+:8]);
          last_zero = (m_nal_tdata[8*i+:8] == 8'h00);
        end
        pos++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nal_pos_q <= 0;
      scan_q    <= SCAN_ANY;
    end else if (beat) begin
      if (m_nal_tlast) begin
        nal_pos_q <= 0;
        scan_q    <= SCAN_ANY;
      end else begin
        nal_pos_q <= nal_pos_q + 4;
        scan_q    <= scan_d;
      end
    end
  end

  a_start_code :
  assert property (m_nal_tvalid && nal_pos_q == 0 |-> m_nal_tdata == 32'h0100_0000 &&
                   m_nal_tkeep == 4'b1111);
  a_no_start_code_emulation :
  assert property (beat |-> !pattern_seen)
  else $error("start code emulated or 03 not followed by 03 or less in a NAL unit payload");
  a_no_trailing_zero :
  assert property (beat && m_nal_tlast && nal_pos_q > 0 |-> !last_zero);

  c_zero_words :
  cover property (nal_pic_valid && nal_pic_zero_words != 16'd0);
  c_discard_beat :
  cover property (beat && m_nal_tuser[TQC_USER_DISCARD_BIT]);
  c_lone_start_code :
  cover property (beat && m_nal_tlast && nal_pos_q == 0);

endmodule

bind tq_cabac_nal tq_cabac_nal_chk u_tq_cabac_nal_chk (.*);
