// =============================================================================
// tq_abort_chk.sv : bound assertions for picture abort at the ports
// =============================================================================

module tq_abort_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] instance_id,
    input logic         regs_abort_valid,
    input logic [  2:0] regs_abort_stream,
    input logic [  3:0] regs_abort_tag,
    input logic [  7:0] regs_abort_gen,
    input logic         pre_desc_valid,
    input logic [  2:0] src_desc_stream,
    input logic [  3:0] src_desc_tag,
    input logic [  7:0] src_desc_mbx,
    input logic [  7:0] src_desc_mby,
    input logic         s_src_tvalid,
    input logic         s_src_tready,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tlast,
    input logic         m_pix_tvalid,
    input logic         m_pix_tready,
    input logic [127:0] m_pix_tdata,
    input logic         m_pix_tlast
);

  localparam logic [1:0] KIND_ABORT = 2'd1;
  localparam int HDR_W = 36;
  localparam int STALL_LIMIT = 8192;  // cycles, several MB intervals
  localparam int WATCH_BEATS = 500;  // source beats watched after an abort

  // ---------------------------------------------------------------------------
  // Packet starts on the two outputs
  // ---------------------------------------------------------------------------
  logic rec_mid, pix_mid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_mid <= 1'b0;
      pix_mid <= 1'b0;
    end else begin
      if (m_rec_tvalid && m_rec_tready) rec_mid <= !m_rec_tlast;
      if (m_pix_tvalid && m_pix_tready) pix_mid <= !m_pix_tlast;
    end
  end

  wire rec_head = m_rec_tvalid && m_rec_tready && !rec_mid;
  wire pix_head = m_pix_tvalid && m_pix_tready && !pix_mid;
  wire rec_is_marker = m_rec_tdata[1:0] == KIND_ABORT;
  wire pix_is_marker = m_pix_tdata[1:0] == KIND_ABORT;

  // A marker is one beat with TLAST on either output
  a_rec_marker_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && !rec_mid && rec_is_marker |-> m_rec_tlast)
  else $error("record abort marker longer than one beat");

  a_pix_marker_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pix_tvalid && !pix_mid && pix_is_marker |-> m_pix_tlast)
  else $error("pixel abort marker longer than one beat");

  // ---------------------------------------------------------------------------
  // One marker per accepted abort on each output, in the order accepted
  // ---------------------------------------------------------------------------
  logic [HDR_W-1:0] rec_expect[$];
  logic [HDR_W-1:0] pix_expect[$];
  logic [HDR_W-1:0] marker;

  always_comb begin
    marker        = '0;
    marker[1:0]   = KIND_ABORT;
    marker[4:2]   = regs_abort_stream;
    marker[8:5]   = regs_abort_tag;
    marker[27:25] = instance_id;
    marker[35:28] = regs_abort_gen;
  end

  // ---------------------------------------------------------------------------
  // Nothing of a marked picture follows its marker, until the stream starts a
  // picture with the same tag again
  // ---------------------------------------------------------------------------
  logic [7:0] rec_closed, pix_closed;
  logic [3:0] rec_closed_tag[8];
  logic [3:0] pix_closed_tag[8];

  // ---------------------------------------------------------------------------
  // Both outputs carry the same sequence of headers
  // ---------------------------------------------------------------------------
  logic [HDR_W-1:0] rec_ahead[$];
  logic [HDR_W-1:0] pix_ahead[$];

  // ---------------------------------------------------------------------------
  // Source progress after an abort, while both outputs are ready
  // ---------------------------------------------------------------------------
  int watch_beats;
  int stall;
  int rec_wait;
  int pix_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_expect.delete();
      pix_expect.delete();
      rec_ahead.delete();
      pix_ahead.delete();
      rec_closed  <= '0;
      pix_closed  <= '0;
      watch_beats <= 0;
      stall       <= 0;
      rec_wait    <= 0;
      pix_wait    <= 0;
    end else begin
      if (regs_abort_valid) begin
        rec_expect.push_back(marker);
        pix_expect.push_back(marker);
      end

      // a new picture with the closed tag opens its stream again
      if (pre_desc_valid && src_desc_mbx == 8'd0 && src_desc_mby == 8'd0) begin
        if (rec_closed_tag[src_desc_stream] == src_desc_tag) rec_closed[src_desc_stream] <= 1'b0;
        if (pix_closed_tag[src_desc_stream] == src_desc_tag) pix_closed[src_desc_stream] <= 1'b0;
      end

      if (rec_head) begin
        if (rec_is_marker) begin
          a_rec_marker_expected :
          assert (rec_expect.size() > 0 && m_rec_tdata[HDR_W-1:0] == rec_expect[0])
          else $error("record abort marker %h not expected", m_rec_tdata[HDR_W-1:0]);
          if (rec_expect.size() > 0) void'(rec_expect.pop_front());
          rec_closed[m_rec_tdata[4:2]]     <= 1'b1;
          rec_closed_tag[m_rec_tdata[4:2]] <= m_rec_tdata[8:5];
        end else begin
          a_rec_after_marker :
          assert (!(rec_closed[m_rec_tdata[4:2]] && rec_closed_tag[m_rec_tdata[4:2]] == m_rec_tdata[8:5]))
          else
            $error(
                "record of aborted picture %0d/%0d after its marker",
                m_rec_tdata[4:2],
                m_rec_tdata[8:5]
            );
        end
        if (pix_ahead.size() > 0) begin
          a_rec_order :
          assert (pix_ahead[0] == m_rec_tdata[HDR_W-1:0])
          else
            $error(
                "record header %h where the pixel output had %h",
                m_rec_tdata[HDR_W-1:0],
                pix_ahead[0]
            );
          void'(pix_ahead.pop_front());
        end else begin
          rec_ahead.push_back(m_rec_tdata[HDR_W-1:0]);
        end
      end

      if (pix_head) begin
        if (pix_is_marker) begin
          a_pix_marker_expected :
          assert (pix_expect.size() > 0 && m_pix_tdata[HDR_W-1:0] == pix_expect[0])
          else $error("pixel abort marker %h not expected", m_pix_tdata[HDR_W-1:0]);
          if (pix_expect.size() > 0) void'(pix_expect.pop_front());
          pix_closed[m_pix_tdata[4:2]]     <= 1'b1;
          pix_closed_tag[m_pix_tdata[4:2]] <= m_pix_tdata[8:5];
        end else begin
          a_pix_after_marker :
          assert (!(pix_closed[m_pix_tdata[4:2]] && pix_closed_tag[m_pix_tdata[4:2]] == m_pix_tdata[8:5]))
          else
            $error(
                "pixel packet of aborted picture %0d/%0d after its marker",
                m_pix_tdata[4:2],
                m_pix_tdata[8:5]
            );
        end
        // the record side was handled first, so a head of this cycle is already queued
        if (rec_ahead.size() > 0) begin
          a_pix_order :
          assert (rec_ahead[0] == m_pix_tdata[HDR_W-1:0])
          else
            $error(
                "pixel header %h where the record output had %h",
                m_pix_tdata[HDR_W-1:0],
                rec_ahead[0]
            );
          void'(rec_ahead.pop_front());
        end else begin
          pix_ahead.push_back(m_pix_tdata[HDR_W-1:0]);
        end
      end

      // a pending marker leaves while its output is ready
      if (rec_expect.size() == 0 || rec_head) rec_wait <= 0;
      else if (m_rec_tready) rec_wait <= rec_wait + 1;
      if (pix_expect.size() == 0 || pix_head) pix_wait <= 0;
      else if (m_pix_tready) pix_wait <= pix_wait + 1;

      // the source keeps moving after an abort
      if (regs_abort_valid) begin
        watch_beats <= WATCH_BEATS;
        stall       <= 0;
      end else if (watch_beats > 0) begin
        if (s_src_tvalid && s_src_tready) begin
          watch_beats <= watch_beats - 1;
          stall       <= 0;
        end else if (s_src_tvalid && m_rec_tready && m_pix_tready) begin
          stall <= stall + 1;
        end
      end
    end
  end

  a_marker_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wait < STALL_LIMIT && pix_wait < STALL_LIMIT)
  else $error("abort marker held back %0d/%0d ready cycles", rec_wait, pix_wait);

  a_no_hang :
  assert property (@(posedge clk) disable iff (!rst_n) stall < STALL_LIMIT)
  else $error("source input stalled %0d cycles after an abort with both outputs ready", stall);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) regs_abort_valid);
  c_rec_marker :
  cover property (@(posedge clk) disable iff (!rst_n) rec_head && rec_is_marker);
  c_marker_while_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && !m_rec_tready && !rec_mid && rec_is_marker);
  c_two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) rec_expect.size() >= 2);

endmodule

bind tq_top tq_abort_chk u_tq_abort_chk (.*);
