// =============================================================================
// tq_cabac_regs_queue.v : slice queues, binding and header RAM
// =============================================================================

module tq_cabac_regs_queue (
    input  wire          clk,
    input  wire          rst_n,
    // push from the staging registers
    input  wire          push_start,
    input  wire          push_commit,
    input  wire [   2:0] push_stream,
    input  wire [1023:0] push_hdr,
    input  wire [  10:0] push_hdr_bits,
    input  wire          push_slice_type,
    input  wire [   5:0] push_qp,
    input  wire [   1:0] push_init_idc,
    input  wire [   3:0] push_tag,
    input  wire          push_last,
    input  wire [   7:0] push_first_x,
    input  wire [   7:0] push_first_y,
    input  wire [   8:0] push_width,
    input  wire [   7:0] push_height,
    output wire          push_copy_last,
    output wire [   7:0] queue_full,
    output reg  [  31:0] queue_level,
    output wire          ev_push_discard,
    output wire          ev_entry_discard,
    // APB abort
    input  wire          abort_soon,
    input  wire [   2:0] abort_stream,
    input  wire [   3:0] abort_tag,
    output wire          regs_abort_valid,
    output wire [   2:0] regs_abort_stream,
    output wire [   3:0] regs_abort_tag,
    // binding
    input  wire          in_bind_valid,
    input  wire [   2:0] in_bind_stream,
    input  wire [   3:0] in_bind_tag,
    input  wire [   7:0] in_bind_x,
    input  wire [   7:0] in_bind_y,
    input  wire          in_bind_first,
    output wire          regs_bind_done,
    output wire [   1:0] regs_bind_result,
    output wire [   4:0] regs_bind_entry,
    output wire [  10:0] regs_bind_hdr_bits,
    output wire          regs_bind_slice_type,
    output wire [   5:0] regs_bind_qp,
    output wire [   1:0] regs_bind_init_idc,
    output wire [   8:0] regs_bind_width,
    output wire [   7:0] regs_bind_height,
    output wire          regs_bind_last,
    output wire          wait_valid,
    output wire [   2:0] wait_stream,
    output wire [   3:0] wait_tag,
    // closing
    input  wire          in_close_valid,
    input  wire [   2:0] in_close_stream,
    input  wire [   3:0] in_close_tag,
    // release and header read of the packer
    input  wire          nal_rel_valid,
    input  wire [   4:0] nal_rel_entry,
    input  wire          nal_hdr_rd_valid,
    input  wire [   7:0] nal_hdr_rd_addr,
    output wire [ 127:0] regs_hdr_rdata
);

  `include "tq_cabac_defs.vh"

  // ---------------------------------------------------------------------------
  // Entry states
  // ---------------------------------------------------------------------------
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_QUEUED = 2'd1;
  localparam [1:0] ST_TAKEN = 2'd2;
  localparam integer ENTRIES = TQC_STREAMS * TQC_QDEPTH;
  localparam integer ORDER_W = 2 * TQC_QDEPTH;

  integer                   s;
  integer                   k;
  integer                   e;

  reg     [            1:0] state_q        [    0:ENTRIES-1];
  reg     [    ORDER_W-1:0] order_q        [0:TQC_STREAMS-1];
  reg     [            2:0] count_q        [0:TQC_STREAMS-1];
  reg     [TQC_STREAMS-1:0] closed_valid_q;
  reg     [  TQC_TAG_W-1:0] closed_tag_q   [0:TQC_STREAMS-1];

  // slice parameters beside the RAM
  reg     [           10:0] ent_bits_q     [    0:ENTRIES-1];
  reg                       ent_type_q     [    0:ENTRIES-1];
  reg     [            5:0] ent_qp_q       [    0:ENTRIES-1];
  reg     [            1:0] ent_idc_q      [    0:ENTRIES-1];
  reg     [            3:0] ent_tag_q      [    0:ENTRIES-1];
  reg                       ent_last_q     [    0:ENTRIES-1];
  reg     [            7:0] ent_x_q        [    0:ENTRIES-1];
  reg     [            7:0] ent_y_q        [    0:ENTRIES-1];
  reg     [            8:0] ent_width_q    [    0:ENTRIES-1];
  reg     [            7:0] ent_height_q   [    0:ENTRIES-1];

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  reg     [TQC_STREAMS-1:0] full;
  reg     [            1:0] free_slot      [0:TQC_STREAMS-1];
  reg     [            2:0] held;

  always @(*) begin
    for (s = 0; s < TQC_STREAMS; s = s + 1) begin
      held = 3'd0;
      free_slot[s] = 2'd0;
      for (k = TQC_QDEPTH - 1; k >= 0; k = k - 1) begin
        if (state_q[s*TQC_QDEPTH+k] != ST_FREE) begin
          held = held + 3'd1;
        end else begin
          free_slot[s] = k[1:0];
        end
      end
      full[s] = (held == 3'd4);
      queue_level[4*s+:4] = {1'b0, held};
    end
  end

  assign queue_full = full;

  // ---------------------------------------------------------------------------
  // Header copy, one line a cycle behind the packer's reads
  // ---------------------------------------------------------------------------
  reg          copy_active_q;
  reg  [  2:0] copy_line_q;
  reg  [  2:0] push_stream_q;
  reg  [  1:0] push_slot_q;
  reg  [127:0] copy_wdata;

  wire         copy_write = copy_active_q && !nal_hdr_rd_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_line_q   <= 3'd0;
      push_stream_q <= 3'd0;
      push_slot_q   <= 2'd0;
    end else begin
      if (push_start) begin
        copy_active_q <= 1'b1;
        copy_line_q   <= 3'd0;
        push_stream_q <= push_stream;
        push_slot_q   <= free_slot[push_stream];
      end else if (copy_write) begin
        copy_line_q <= copy_line_q + 3'd1;
        if (copy_line_q == 3'd7) begin
          copy_active_q <= 1'b0;
        end
      end
    end
  end

  assign push_copy_last = copy_write && (copy_line_q == 3'd7);

  always @(*) begin
    copy_wdata = push_hdr[1023:896];
    case (copy_line_q)
      3'd1: copy_wdata = push_hdr[895:768];
      3'd2: copy_wdata = push_hdr[767:640];
      3'd3: copy_wdata = push_hdr[639:512];
      3'd4: copy_wdata = push_hdr[511:384];
      3'd5: copy_wdata = push_hdr[383:256];
      3'd6: copy_wdata = push_hdr[255:128];
      3'd7: copy_wdata = push_hdr[127:0];
      default: copy_wdata = push_hdr[1023:896];
    endcase
  end

  // The packer's read always goes first, so a copy line waits a cycle.
  tq_ram_sp #(
      .DEPTH (TQC_QRAM_DEPTH),
      .WIDTH (TQC_QRAM_W),
      .ADDR_W(TQC_QRAM_AW)
  ) u_hdr_ram (
      .clk  (clk),
      .en   (nal_hdr_rd_valid || copy_active_q),
      .we   (copy_write),
      .addr (nal_hdr_rd_valid ? nal_hdr_rd_addr : {push_stream_q, push_slot_q, copy_line_q}),
      .wdata(copy_wdata),
      .rdata(regs_hdr_rdata)
  );

  // ---------------------------------------------------------------------------
  // APB abort, taken one cycle after its write completes
  // ---------------------------------------------------------------------------
  reg       abort_valid_q;
  reg [2:0] abort_stream_q;
  reg [3:0] abort_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q  <= 1'b0;
      abort_stream_q <= 3'd0;
      abort_tag_q    <= 4'd0;
    end else begin
      abort_valid_q <= abort_soon;
      if (abort_soon) begin
        abort_stream_q <= abort_stream;
        abort_tag_q    <= abort_tag;
      end
    end
  end

  assign regs_abort_valid  = abort_valid_q;
  assign regs_abort_stream = abort_stream_q;
  assign regs_abort_tag    = abort_tag_q;

  // ---------------------------------------------------------------------------
  // Discards at the head of the queued entries
  // ---------------------------------------------------------------------------
  // A close of the record input and an APB abort can meet on one stream, so an
  // entry is discarded when it carries either tag.
  reg [TQC_STREAMS-1:0] disc_on;
  reg [            2:0] disc_pop   [0:TQC_STREAMS-1];
  reg [            3:0] disc_match;
  reg [            1:0] slot_k;
  reg [    ENTRIES-1:0] close_hit;
  reg [    ENTRIES-1:0] abort_hit;
  reg [    ENTRIES-1:0] abort_match_q;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      close_hit[e] = in_close_valid && (in_close_stream == e[4:2]) &&
          (ent_tag_q[e] == in_close_tag);
      abort_hit[e] = abort_match_q[e];
    end
  end

  always @(*) begin
    for (s = 0; s < TQC_STREAMS; s = s + 1) begin
      disc_on[s] = (in_close_valid && in_close_stream == s[2:0]) ||
          (abort_valid_q && abort_stream_q == s[2:0]);
      for (k = 0; k < TQC_QDEPTH; k = k + 1) begin
        slot_k = order_q[s][2*k+:2];
        disc_match[k] = (k < count_q[s]) &&
            (close_hit[{s[2:0], slot_k}] || abort_hit[{s[2:0], slot_k}]);
      end
      if (!disc_match[0]) begin
        disc_pop[s] = 3'd0;
      end else if (!disc_match[1]) begin
        disc_pop[s] = 3'd1;
      end else if (!disc_match[2]) begin
        disc_pop[s] = 3'd2;
      end else if (!disc_match[3]) begin
        disc_pop[s] = 3'd3;
      end else begin
        disc_pop[s] = 3'd4;
      end
    end
  end

  reg any_discard;

  always @(*) begin
    any_discard = 1'b0;
    for (s = 0; s < TQC_STREAMS; s = s + 1) begin
      any_discard = any_discard | (disc_pop[s] != 3'd0);
    end
  end

  assign ev_entry_discard = any_discard;

  // ---------------------------------------------------------------------------
  // Binding
  // ---------------------------------------------------------------------------
  reg bind_done_q;
  reg [1:0] bind_result_q;
  reg [4:0] bind_entry_q;
  reg [10:0] bind_bits_q;
  reg bind_type_q;
  reg [5:0] bind_qp_q;
  reg [1:0] bind_idc_q;
  reg [8:0] bind_width_q;
  reg [7:0] bind_height_q;
  reg bind_last_q;
  reg wait_q;
  reg [2:0] wait_stream_q;
  reg [3:0] wait_tag_q;

  wire bind_req = in_bind_valid && !bind_done_q;
  wire [1:0] head_slot = order_q[in_bind_stream][1:0];
  wire [4:0] head_entry = {in_bind_stream, head_slot};
  wire head_valid = (count_q[in_bind_stream] != 3'd0);
  wire head_tag_ok = (ent_tag_q[head_entry] == in_bind_tag);
  wire head_mb_ok = (ent_x_q[head_entry] == in_bind_x) && (ent_y_q[head_entry] == in_bind_y);

  // An abort about to be taken, or taken now, answers the request of its own
  // picture before the queue is looked at.
  wire bind_aborted = (abort_soon && abort_stream == in_bind_stream && abort_tag == in_bind_tag) ||
      (abort_valid_q && abort_stream_q == in_bind_stream && abort_tag_q == in_bind_tag);
  wire bind_stall = disc_on[in_bind_stream];
  wire bind_answer = bind_req && (bind_aborted || (!bind_stall && head_valid));
  wire bind_take = bind_req && !bind_aborted && !bind_stall && head_valid && head_tag_ok &&
      head_mb_ok;
  wire bind_wait = bind_req && !bind_aborted && !bind_stall && !head_valid;

  reg [1:0] bind_result;

  always @(*) begin
    if (bind_aborted) begin
      bind_result = TQC_BIND_ABORTED;
    end else if (!head_tag_ok) begin
      bind_result = TQC_BIND_NO_ENTRY;
    end else if (!head_mb_ok) begin
      bind_result = TQC_BIND_MISMATCH;
    end else begin
      bind_result = TQC_BIND_OK;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_done_q   <= 1'b0;
      bind_result_q <= TQC_BIND_OK;
      wait_q        <= 1'b0;
      wait_stream_q <= 3'd0;
      wait_tag_q    <= 4'd0;
    end else begin
      bind_done_q <= bind_answer;
      if (bind_answer) begin
        bind_result_q <= bind_result;
      end
      wait_q <= bind_wait;
      if (bind_req) begin
        wait_stream_q <= in_bind_stream;
        wait_tag_q    <= in_bind_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (bind_answer) begin
      bind_entry_q  <= head_entry;
      bind_bits_q   <= ent_bits_q[head_entry];
      bind_type_q   <= ent_type_q[head_entry];
      bind_qp_q     <= ent_qp_q[head_entry];
      bind_idc_q    <= ent_idc_q[head_entry];
      bind_width_q  <= ent_width_q[head_entry];
      bind_height_q <= ent_height_q[head_entry];
      bind_last_q   <= ent_last_q[head_entry];
    end
  end

  assign regs_bind_done       = bind_done_q;
  assign regs_bind_result     = bind_result_q;
  assign regs_bind_entry      = bind_entry_q;
  assign regs_bind_hdr_bits   = bind_bits_q;
  assign regs_bind_slice_type = bind_type_q;
  assign regs_bind_qp         = bind_qp_q;
  assign regs_bind_init_idc   = bind_idc_q;
  assign regs_bind_width      = bind_width_q;
  assign regs_bind_height     = bind_height_q;
  assign regs_bind_last       = bind_last_q;
  assign wait_valid           = wait_q;
  assign wait_stream          = wait_stream_q;
  assign wait_tag             = wait_tag_q;

  // ---------------------------------------------------------------------------
  // Push commit
  // ---------------------------------------------------------------------------
  // The closed tag is looked at in the cycle the push completes, closes of that
  // same cycle included.
  wire push_closed = (closed_valid_q[push_stream_q] && closed_tag_q[push_stream_q] == push_tag) ||
      (in_close_valid && in_close_stream == push_stream_q && in_close_tag == push_tag) ||
      (abort_valid_q && abort_stream_q == push_stream_q && abort_tag_q == push_tag);
  wire push_append = push_commit && !push_closed;

  assign ev_push_discard = push_commit && push_closed;

  wire [4:0] push_entry = {push_stream_q, push_slot_q};

  always @(posedge clk) begin
    if (push_append) begin
      ent_bits_q[push_entry]   <= push_hdr_bits;
      ent_type_q[push_entry]   <= push_slice_type;
      ent_qp_q[push_entry]     <= push_qp;
      ent_idc_q[push_entry]    <= push_init_idc;
      ent_tag_q[push_entry]    <= push_tag;
      ent_last_q[push_entry]   <= push_last;
      ent_x_q[push_entry]      <= push_first_x;
      ent_y_q[push_entry]      <= push_first_y;
      ent_width_q[push_entry]  <= push_width;
      ent_height_q[push_entry] <= push_height;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  // A push lands behind the entries held now, before the pops shift them out,
  // so that its place does not wait for the pop count. A push never meets a
  // full queue, because the slot it copies into was free at its start.
  reg [        1:0] state_d  [    0:ENTRIES-1];
  reg [ORDER_W-1:0] order_d  [0:TQC_STREAMS-1];
  reg [        2:0] count_d  [0:TQC_STREAMS-1];
  reg [ORDER_W-1:0] order_ins;
  reg               push_here;
  reg [        2:0] pops;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      state_d[e] = state_q[e];
    end

    if (nal_rel_valid) begin
      state_d[nal_rel_entry] = ST_FREE;
    end

    for (s = 0; s < TQC_STREAMS; s = s + 1) begin
      pops = disc_pop[s];
      if (bind_take && in_bind_stream == s[2:0]) begin
        pops = 3'd1;
        state_d[head_entry] = ST_TAKEN;
      end
      for (k = 0; k < TQC_QDEPTH; k = k + 1) begin
        if (k < disc_pop[s]) begin
          state_d[{s[2:0], order_q[s][2*k+:2]}] = ST_FREE;
        end
      end

      push_here = push_append && (push_stream_q == s[2:0]);
      order_ins = order_q[s];
      if (push_here) begin
        case (count_q[s])
          3'd0: order_ins[1:0] = push_slot_q;
          3'd1: order_ins[3:2] = push_slot_q;
          3'd2: order_ins[5:4] = push_slot_q;
          default: order_ins[7:6] = push_slot_q;
        endcase
        state_d[push_entry] = ST_QUEUED;
      end

      case (pops)
        3'd1: order_d[s] = {2'b00, order_ins[ORDER_W-1:2]};
        3'd2: order_d[s] = {4'b0000, order_ins[ORDER_W-1:4]};
        3'd3: order_d[s] = {6'b000000, order_ins[ORDER_W-1:6]};
        3'd4: order_d[s] = {ORDER_W{1'b0}};
        default: order_d[s] = order_ins;
      endcase
      count_d[s] = count_q[s] + {2'd0, push_here} - pops;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        state_q[e] <= ST_FREE;
      end
      for (s = 0; s < TQC_STREAMS; s = s + 1) begin
        order_q[s]      <= {ORDER_W{1'b0}};
        count_q[s]      <= 3'd0;
        closed_tag_q[s] <= 4'd0;
      end
      closed_valid_q <= {TQC_STREAMS{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        state_q[e] <= state_d[e];
      end
      for (s = 0; s < TQC_STREAMS; s = s + 1) begin
        order_q[s] <= order_d[s];
        count_q[s] <= count_d[s];

        // closed tag, the abort's when both close one stream
        if (abort_valid_q && abort_stream_q == s[2:0]) begin
          closed_valid_q[s] <= 1'b1;
          closed_tag_q[s]   <= abort_tag_q;
        end else if (in_close_valid && in_close_stream == s[2:0]) begin
          closed_valid_q[s] <= 1'b1;
          closed_tag_q[s]   <= in_close_tag;
        end else if (bind_take && in_bind_first && in_bind_stream == s[2:0] &&
                     closed_tag_q[s] != in_bind_tag) begin
          closed_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries matched by an abort
  // ---------------------------------------------------------------------------
  // The entries of the abort's stream and tag are found in the cycle before it
  // is taken, a push of that cycle included, so that its discard starts from
  // flops. The flags are clear in every other cycle.
  reg [ENTRIES-1:0] abort_match_d;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      abort_match_d[e] = (abort_stream == e[4:2]) &&
          (((push_append && push_entry == e[4:0]) ? push_tag : ent_tag_q[e]) == abort_tag);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_match_q <= {ENTRIES{1'b0}};
    end else begin
      abort_match_q <= abort_soon ? abort_match_d : {ENTRIES{1'b0}};
    end
  end

endmodule
