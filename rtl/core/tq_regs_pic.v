// =============================================================================
// tq_regs_pic.v : open pictures per stream and abort requests
// =============================================================================

module tq_regs_pic (
    clk,
    rst_n,
    start_vec,
    start_drop,
    start_tag,
    stream_gens,
    abort_write,
    abort_write_stream,
    abort_write_tag,
    pre_abort_valid,
    pre_abort_stream,
    pre_abort_tag,
    entry_streams,
    entry_tags,
    entry_lasts,
    pre_dq_drop,
    pre_dq_qid,
    out_dq_retire,
    out_dq_qid,
    pic_open,
    abort_ignored,
    regs_abort_ack,
    regs_abort_valid,
    regs_abort_stream,
    regs_abort_tag,
    regs_abort_gen
);

  `include "tq_defs.vh"

  localparam integer ENTRIES = 4;
  localparam integer QID_W = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // picture starts and generations
  input wire [TQ_STREAMS-1:0] start_vec;
  input wire start_drop;
  input wire [TQ_TAG_W-1:0] start_tag;
  input wire [TQ_STREAMS*TQ_GEN_W-1:0] stream_gens;

  // abort requests, from APB first
  input wire abort_write;
  input wire [TQ_STREAM_W-1:0] abort_write_stream;
  input wire [TQ_TAG_W-1:0] abort_write_tag;
  input wire pre_abort_valid;
  input wire [TQ_STREAM_W-1:0] pre_abort_stream;
  input wire [TQ_TAG_W-1:0] pre_abort_tag;

  // queue entries and releases
  input wire [ENTRIES*TQ_STREAM_W-1:0] entry_streams;
  input wire [ENTRIES*TQ_TAG_W-1:0] entry_tags;
  input wire [ENTRIES-1:0] entry_lasts;
  input wire pre_dq_drop;
  input wire [QID_W-1:0] pre_dq_qid;
  input wire out_dq_retire;
  input wire [QID_W-1:0] out_dq_qid;

  // picture state and accepted aborts
  output wire [TQ_STREAMS-1:0] pic_open;
  output wire abort_ignored;
  output wire regs_abort_ack;
  output wire regs_abort_valid;
  output wire [TQ_STREAM_W-1:0] regs_abort_stream;
  output wire [TQ_TAG_W-1:0] regs_abort_tag;
  output wire [TQ_GEN_W-1:0] regs_abort_gen;

  integer s;
  integer e;

  // ---------------------------------------------------------------------------
  // Current and previous picture per stream
  // ---------------------------------------------------------------------------
  reg [TQ_STREAMS-1:0] cur_open_q;
  reg [TQ_TAG_W-1:0] cur_tag_q[0:TQ_STREAMS-1];
  reg [TQ_STREAMS-1:0] prev_open_q;
  reg [TQ_TAG_W-1:0] prev_tag_q[0:TQ_STREAMS-1];

  assign pic_open = cur_open_q | prev_open_q;

  // ---------------------------------------------------------------------------
  // Abort decision
  // ---------------------------------------------------------------------------
  // A malformed-source abort from stage 1 waits while an ABORT write completes
  wire abort_internal = pre_abort_valid && !abort_write;
  wire abort_request = abort_write || abort_internal;
  wire [TQ_STREAM_W-1:0] abort_stream = abort_write ? abort_write_stream : pre_abort_stream;
  wire [TQ_TAG_W-1:0] abort_tag = abort_write ? abort_write_tag : pre_abort_tag;

  // The tag is compared in every stream at once, for both sources apart, so the late
  // stage-1 request and the write strobe only pick a result.
  reg [TQ_STREAMS-1:0] write_cur_hit;
  reg [TQ_STREAMS-1:0] write_prev_hit;
  reg [TQ_STREAMS-1:0] internal_cur_hit;
  reg [TQ_STREAMS-1:0] internal_prev_hit;

  always @(*) begin
    for (s = 0; s < TQ_STREAMS; s = s + 1) begin
      write_cur_hit[s] = abort_write_stream == s[2:0] && cur_open_q[s] &&
          cur_tag_q[s] == abort_write_tag;
      write_prev_hit[s] = abort_write_stream == s[2:0] && prev_open_q[s] &&
          prev_tag_q[s] == abort_write_tag;
      internal_cur_hit[s] = pre_abort_stream == s[2:0] && cur_open_q[s] &&
          cur_tag_q[s] == pre_abort_tag;
      internal_prev_hit[s] = pre_abort_stream == s[2:0] && prev_open_q[s] &&
          prev_tag_q[s] == pre_abort_tag;
    end
  end

  wire write_found = |(write_cur_hit | write_prev_hit);
  wire internal_found = |(internal_cur_hit | internal_prev_hit);
  wire [TQ_STREAMS-1:0] abort_cur_hit = abort_write ? write_cur_hit : internal_cur_hit;
  wire [TQ_STREAMS-1:0] abort_prev_hit = abort_write ? write_prev_hit : internal_prev_hit;
  wire abort_accept = abort_write ? write_found : (pre_abort_valid && internal_found);

  assign abort_ignored  = abort_write && !write_found;
  assign regs_abort_ack = abort_internal;

  // ---------------------------------------------------------------------------
  // Open and close
  // ---------------------------------------------------------------------------
  // The last MB of each queue entry is compared with both pictures of its stream from flops,
  // so the late release strobes and entry numbers only select a result.
  reg [TQ_STREAMS-1:0] entry_cur_hit[0:ENTRIES-1];
  reg [TQ_STREAMS-1:0] entry_prev_hit[0:ENTRIES-1];
  reg [TQ_STREAM_W-1:0] entry_stream;
  reg [TQ_TAG_W-1:0] entry_tag;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_stream = entry_streams[e*TQ_STREAM_W+:TQ_STREAM_W];
      entry_tag = entry_tags[e*TQ_TAG_W+:TQ_TAG_W];
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        entry_cur_hit[e][s] = entry_lasts[e] && entry_stream == s[2:0] && entry_tag == cur_tag_q[s];
        entry_prev_hit[e][s] = entry_lasts[e] && entry_stream == s[2:0] && prev_open_q[s] &&
            entry_tag == prev_tag_q[s];
      end
    end
  end

  wire [TQ_STREAMS-1:0] drop_cur = {TQ_STREAMS{pre_dq_drop}} & entry_cur_hit[pre_dq_qid];
  wire [TQ_STREAMS-1:0] drop_prev = {TQ_STREAMS{pre_dq_drop}} & entry_prev_hit[pre_dq_qid];
  wire [TQ_STREAMS-1:0] retire_cur = {TQ_STREAMS{out_dq_retire}} & entry_cur_hit[out_dq_qid];
  wire [TQ_STREAMS-1:0] retire_prev = {TQ_STREAMS{out_dq_retire}} & entry_prev_hit[out_dq_qid];

  // the last MB leaving, or an abort, closes its picture
  wire [TQ_STREAMS-1:0] close_prev = drop_prev | retire_prev |
      ({TQ_STREAMS{abort_request}} & abort_prev_hit);
  wire [TQ_STREAMS-1:0] close_cur = ({TQ_STREAMS{abort_request}} & abort_cur_hit) |
      (~drop_prev & drop_cur) | (~retire_prev & retire_cur);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_open_q  <= {TQ_STREAMS{1'b0}};
      prev_open_q <= {TQ_STREAMS{1'b0}};
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        cur_tag_q[s]  <= {TQ_TAG_W{1'b0}};
        prev_tag_q[s] <= {TQ_TAG_W{1'b0}};
      end
    end else begin
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        // A started picture moves the current one to the previous record only while it is
        // still open. An aborted current picture must not push out an older open one.
        if (start_vec[s] && !start_drop) begin
          cur_open_q[s] <= 1'b1;
          cur_tag_q[s]  <= start_tag;
          if (cur_open_q[s] && !close_cur[s]) begin
            prev_open_q[s] <= 1'b1;
            prev_tag_q[s]  <= cur_tag_q[s];
          end else if (close_prev[s]) begin
            prev_open_q[s] <= 1'b0;
          end
        end else begin
          if (close_cur[s]) begin
            cur_open_q[s] <= 1'b0;
          end
          if (close_prev[s]) begin
            prev_open_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held-back request generation
  // ---------------------------------------------------------------------------
  // A stage-1 request held back by an ABORT write keeps the generation of the cycle it was
  // raised in. A restart raises its request with the picture start that moves the generation.
  reg held_q;
  reg [TQ_GEN_W-1:0] held_gen_q;

  wire held_now = pre_abort_valid && abort_write;
  wire [TQ_GEN_W-1:0] gen_now = stream_gens[{abort_stream, 3'b000}+:TQ_GEN_W];
  wire [TQ_GEN_W-1:0] gen_raised = stream_gens[{pre_abort_stream, 3'b000}+:TQ_GEN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      held_gen_q <= {TQ_GEN_W{1'b0}};
    end else begin
      held_q <= held_now;
      if (held_now && !held_q) begin
        held_gen_q <= gen_raised;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort request
  // ---------------------------------------------------------------------------
  reg abort_valid_q;
  reg [TQ_STREAM_W-1:0] abort_stream_q;
  reg [TQ_TAG_W-1:0] abort_tag_q;
  reg [TQ_GEN_W-1:0] abort_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q  <= 1'b0;
      abort_stream_q <= {TQ_STREAM_W{1'b0}};
      abort_tag_q    <= {TQ_TAG_W{1'b0}};
      abort_gen_q    <= {TQ_GEN_W{1'b0}};
    end else begin
      abort_valid_q <= abort_accept;
      // Loaded on every request, not only on an accepted one, to keep the tag compare off
      // the enables. The fields are read only with the valid flag.
      if (abort_request) begin
        abort_stream_q <= abort_stream;
        abort_tag_q    <= abort_tag;
        abort_gen_q    <= (abort_internal && held_q) ? held_gen_q : gen_now;
      end
    end
  end

  assign regs_abort_valid  = abort_valid_q;
  assign regs_abort_stream = abort_stream_q;
  assign regs_abort_tag    = abort_tag_q;
  assign regs_abort_gen    = abort_gen_q;

endmodule
