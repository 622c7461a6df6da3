// =============================================================================
// tq_regs.v : register file, configuration banks and descriptor resolution
// =============================================================================

module tq_regs (
    input  wire          clk,
    input  wire          rst_n,
    output wire          irq,
    // APB4 slave
    input  wire          psel,
    /* verilator lint_off UNUSEDSIGNAL */
    // transfers are framed by PSEL and PREADY alone
    input  wire          penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          pwrite,
    input  wire [  16:0] paddr,
    input  wire [  31:0] pwdata,
    input  wire [   3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection type has no effect on this slave
    input  wire [   2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  31:0] prdata,
    output wire          pready,
    output wire          pslverr,
    // descriptor resolution
    output wire          regs_dq_ready,
    input  wire          pre_desc_valid,
    input  wire [   2:0] src_desc_stream,
    input  wire [   3:0] src_desc_tag,
    input  wire [   7:0] src_desc_mbx,
    input  wire [   7:0] src_desc_mby,
    input  wire          pre_desc_slice,
    input  wire [   6:0] src_desc_qpd,
    output wire          regs_rsp_valid,
    output wire          regs_rsp_drop,
    output wire [   1:0] regs_rsp_qid,
    output wire [   8:0] regs_rsp_width,
    output wire [   7:0] regs_rsp_height,
    output wire          regs_rsp_ptype,
    input  wire          pre_dq_drop,
    input  wire [   1:0] pre_dq_qid,
    input  wire          out_dq_retire,
    input  wire [   1:0] out_dq_qid,
    output wire [  31:0] regs_last_tag,
    output wire [   7:0] regs_tag_valid,
    // slot ring
    input  wire          pre_s1_start,
    input  wire          pre_s1_slot,
    input  wire [   1:0] pre_s1_qid,
    input  wire          pre_s2_slot,
    output wire [   1:0] regs_ws_done,
    // working set
    output wire [   5:0] ws_qp_y,
    output wire [   5:0] ws_qp_cb,
    output wire [   5:0] ws_qp_cr,
    output wire [1535:0] ws_mf,
    output wire [1535:0] ws_ls,
    output wire [  15:0] ws_lambda,
    output wire [2719:0] ws_token,
    output wire [ 639:0] ws_level,
    output wire [ 639:0] ws_last,
    output wire [   7:0] ws_round_intra,
    output wire [   7:0] ws_round_inter,
    output wire [  31:0] ws_modebits0,
    output wire [  31:0] ws_modebits1,
    output wire [  31:0] ws_modebits2,
    output wire [  31:0] ws_thr0,
    output wire [  31:0] ws_thr1,
    output wire [  31:0] ws_thr2,
    output wire          ws_policy,
    output wire          ws_ptype,
    output wire [   8:0] ws_width,
    output wire [   7:0] ws_height,
    output wire [   2:0] ws_stream,
    output wire [   3:0] ws_tag,
    output wire [   7:0] ws_mbx,
    output wire [   7:0] ws_mby,
    output wire          ws_slice,
    output wire [   7:0] ws_gen,
    output wire [   1:0] ws_qid,
    // error events
    input  wire          pre_ev_cand_ignored,
    input  wire          pre_ev_cand_missing,
    input  wire          pre_ev_cand_framing,
    input  wire          pre_ev_src_malformed,
    /* verilator lint_off UNUSEDSIGNAL */
    // these events set global flags only
    input  wire [   2:0] pre_ev_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    // performance
    input  wire          cost_perf_done,
    input  wire [  15:0] cost_perf_cycles,
    // abort
    input  wire          pre_abort_valid,
    input  wire [   2:0] pre_abort_stream,
    input  wire [   3:0] pre_abort_tag,
    output wire          regs_abort_ack,
    output wire          regs_abort_valid,
    output wire [   2:0] regs_abort_stream,
    output wire [   3:0] regs_abort_tag,
    output wire [   7:0] regs_abort_gen
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "tq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam integer STATUS_BUSY_BIT = 8;
  localparam integer SS_ACTIVE_BANK = 0;
  localparam integer SS_ACTIVE_VALID = 1;
  localparam integer SS_COMMIT_PENDING = 2;
  localparam integer SS_SHADOW_WRITABLE = 3;
  localparam integer SS_ENABLED = 4;
  localparam integer SS_GEN_LSB = 8;
  localparam integer SS_PIC_OPEN = 16;
  localparam integer SS_TAG_LSB = 20;
  localparam integer SE_WRITE_REJECT = 0;
  localparam integer SE_MB_DROPPED = 1;
  localparam integer SE_COMMIT_IGNORED = 2;
  localparam integer SE_W = 3;
  localparam integer ABORT_STREAM_LSB = 0;
  localparam integer ABORT_TAG_LSB = 4;
  localparam integer BANK_REGS = TQ_B_THR2 / 4 + 1;
  localparam [3:0] STROBES_ALL = 4'hF;

  // ---------------------------------------------------------------------------
  // APB request register
  // ---------------------------------------------------------------------------
  // The request is sampled in its setup cycle and again in the first access cycle, and held
  // until its write has taken effect, so every decode below starts from flops.
  reg        busy_q;
  reg        psel_q;
  reg        write_q;
  reg [16:0] addr_q;
  reg [31:0] wdata_q;
  reg [ 3:0] strb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel_q <= 1'b0;
    end else begin
      psel_q <= psel;
    end
  end

  always @(posedge clk) begin
    if (!busy_q) begin
      write_q <= pwrite;
      addr_q  <= paddr;
      wdata_q <= pwdata;
      strb_q  <= pstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire aligned = (addr_q[1:0] == 2'b00);
  wire in_global = (addr_q[16:8] == TQ_REG_ID[16:8]);
  wire in_stream = (addr_q[16:8] == TQ_REG_STREAM0[16:8]);
  wire in_bank = (addr_q[16:10] == TQ_REG_BANK0[16:10]);
  wire in_table = (addr_q[16:15] == TQ_REG_TABLE0[16:15]);
  wire [2:0] addr_stream = addr_q[7:5];
  wire [4:0] stream_offset = addr_q[4:0];
  wire [3:0] scalar_bank = addr_q[9:6];
  wire [3:0] scalar_index = addr_q[5:2];
  wire [3:0] table_bank = addr_q[14:11];

  wire hit_id = in_global && addr_q[7:0] == TQ_REG_ID[7:0];
  wire hit_version = in_global && addr_q[7:0] == TQ_REG_VERSION[7:0];
  wire hit_status = in_global && addr_q[7:0] == TQ_REG_STATUS[7:0];
  wire hit_err = in_global && addr_q[7:0] == TQ_REG_ERR[7:0];
  wire hit_irq_en = in_global && addr_q[7:0] == TQ_REG_IRQ_EN[7:0];
  wire hit_abort = in_global && addr_q[7:0] == TQ_REG_ABORT[7:0];
  wire hit_perf_mbs = in_global && addr_q[7:0] == TQ_REG_PERF_MBS[7:0];
  wire hit_perf_busy = in_global && addr_q[7:0] == TQ_REG_PERF_BUSY[7:0];
  wire hit_perf_last = in_global && addr_q[7:0] == TQ_REG_PERF_LAST[7:0];
  wire hit_perf_max = in_global && addr_q[7:0] == TQ_REG_PERF_MAX[7:0];
  wire hit_perf_clear = in_global && addr_q[7:0] == TQ_REG_PERF_CLEAR[7:0];
  wire hit_s_ctrl = in_stream && stream_offset == TQ_S_CTRL[4:0];
  wire hit_s_commit = in_stream && stream_offset == TQ_S_COMMIT[4:0];
  wire hit_s_status = in_stream && stream_offset == TQ_S_STATUS[4:0];
  wire hit_s_err = in_stream && stream_offset == TQ_S_ERR[4:0];
  wire hit_scalar = in_bank && scalar_index < BANK_REGS[3:0];
  wire hit_table = in_table;

  wire hit_read_only = hit_id || hit_version || hit_status || hit_perf_mbs || hit_perf_busy ||
      hit_perf_last || hit_perf_max || hit_s_status;
  wire hit_any = aligned && (hit_read_only || hit_err || hit_irq_en || hit_abort ||
      hit_perf_clear || hit_s_ctrl || hit_s_commit || hit_s_err || hit_scalar || hit_table);

  // ---------------------------------------------------------------------------
  // Per-stream state
  // ---------------------------------------------------------------------------
  reg [TQ_STREAMS-1:0] active_bank_q;
  reg [TQ_STREAMS-1:0] active_valid_q;
  reg [TQ_STREAMS-1:0] pending_q;
  reg [TQ_STREAMS-1:0] enable_q;
  reg [TQ_STREAMS-1:0] enabled_q;
  reg [TQ_GEN_W-1:0] gen_q[0:TQ_STREAMS-1];
  reg [TQ_TAG_W-1:0] last_tag_q[0:TQ_STREAMS-1];
  reg [TQ_STREAMS-1:0] tag_valid_q;
  reg [SE_W-1:0] s_err_q[0:TQ_STREAMS-1];
  wire [TQ_STREAMS-1:0] pic_open;

  wire [15:0] bank_ref;
  wire [3:0] dq_valid;
  reg [TQ_STREAMS-1:0] shadow_writable;
  integer s;

  always @(*) begin
    for (s = 0; s < TQ_STREAMS; s = s + 1) begin
      shadow_writable[s] = !pending_q[s] && !bank_ref[{s[2:0], !active_bank_q[s]}];
    end
  end

  // a bank write is rejected when the bank is active, a commit is pending or an MB uses it
  wire [3:0] target_bank = in_table ? table_bank : scalar_bank;
  wire [2:0] target_stream = target_bank[3:1];
  wire target_rejected = (active_valid_q[target_stream] &&
      active_bank_q[target_stream] == target_bank[0]) || pending_q[target_stream] ||
      bank_ref[target_bank];

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  // A transfer is decided in the cycle after it is sampled. Register transfers finish in the
  // third access cycle and table reads in the fourth. Write effects take place one cycle
  // after the transfer completes, because the source descriptors reach the register file
  // one cycle after their port transfer too, and this keeps the order the ports see. The
  // decision also registers the write target, so the effects start from one-hot flops.
  reg decide_q;
  reg table_wait_q;
  reg pready_q;
  reg pslverr_q;
  reg [31:0] prdata_q;
  reg done_q;
  reg write_ok_q;
  reg bad_address_q;
  reg write_reject_q;
  reg wr_table_q;
  reg wr_scalar_q;
  reg wr_commit_q;
  reg wr_ctrl_q;
  reg wr_abort_q;
  reg wr_err_q;
  reg wr_irq_en_q;
  reg wr_s_err_q;
  reg wr_perf_clear_q;
  reg [31:0] read_data;
  wire [31:0] bank_read_data;
  wire [31:0] tbl_rdata;

  wire start = psel_q && !busy_q;
  wire table_read = !write_q && hit_table && aligned;
  wire write_bad = !hit_any || hit_read_only || strb_q != STROBES_ALL;
  wire write_reject = !write_bad && (hit_scalar || hit_table) && target_rejected;
  wire request_error = write_q ? (write_bad || write_reject) : !hit_any;
  wire write_done = done_q && write_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      decide_q        <= 1'b0;
      table_wait_q    <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= 32'd0;
      done_q          <= 1'b0;
      write_ok_q      <= 1'b0;
      bad_address_q   <= 1'b0;
      write_reject_q  <= 1'b0;
      wr_table_q      <= 1'b0;
      wr_scalar_q     <= 1'b0;
      wr_commit_q     <= 1'b0;
      wr_ctrl_q       <= 1'b0;
      wr_abort_q      <= 1'b0;
      wr_err_q        <= 1'b0;
      wr_irq_en_q     <= 1'b0;
      wr_s_err_q      <= 1'b0;
      wr_perf_clear_q <= 1'b0;
    end else begin
      decide_q     <= start;
      table_wait_q <= decide_q && table_read;
      done_q       <= pready_q;
      pready_q     <= (decide_q && !table_read) || table_wait_q;

      if (start) begin
        busy_q <= 1'b1;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end

      if (decide_q) begin
        pslverr_q       <= request_error;
        prdata_q        <= (write_q || !hit_any) ? 32'd0 : read_data;
        bad_address_q   <= write_q ? write_bad : !hit_any;
        write_reject_q  <= write_q && write_reject;
        write_ok_q      <= write_q && !write_bad && !write_reject;
        wr_table_q      <= hit_table;
        wr_scalar_q     <= hit_scalar;
        wr_commit_q     <= hit_s_commit;
        wr_ctrl_q       <= hit_s_ctrl;
        wr_abort_q      <= hit_abort;
        wr_err_q        <= hit_err;
        wr_irq_en_q     <= hit_irq_en;
        wr_s_err_q      <= hit_s_err;
        wr_perf_clear_q <= hit_perf_clear;
      end else if (table_wait_q) begin
        prdata_q <= tbl_rdata;
      end else if (pready_q) begin
        pslverr_q <= 1'b0;
      end
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // ABORT and bank writes
  // These strobes are formed in the PREADY cycle and equal write_done with their target, so
  // the abort compare and the bank write enables start at flops of their own.
  reg abort_write_q;
  reg scalar_write_q;
  reg [TQ_BANKS-1:0] scalar_bank_sel_q;
  reg [BANK_REGS-1:0] scalar_index_sel_q;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_write_q  <= 1'b0;
      scalar_write_q <= 1'b0;
    end else begin
      abort_write_q  <= pready_q && write_ok_q && wr_abort_q;
      scalar_write_q <= pready_q && write_ok_q && wr_scalar_q;
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < TQ_BANKS; r = r + 1) begin
      scalar_bank_sel_q[r] <= (scalar_bank == r[3:0]);
    end
    for (r = 0; r < BANK_REGS; r = r + 1) begin
      scalar_index_sel_q[r] <= (scalar_index == r[3:0]);
    end
  end

  wire         set_bad_address = done_q && bad_address_q;
  wire         set_write_reject = done_q && write_reject_q;

  // ---------------------------------------------------------------------------
  // Table RAM, APB first
  // ---------------------------------------------------------------------------
  wire         apb_table_read = decide_q && table_read;
  wire         apb_table_write = write_done && wr_table_q;
  wire         fetch_req;
  wire [ 10:0] fetch_row;
  wire         tbl_grant;
  wire [127:0] tbl_quad;

  tq_regs_table u_table (
      .clk        (clk),
      .apb_read   (apb_table_read),
      .apb_write  (apb_table_write),
      .apb_word   (addr_q[TQ_TBL_AW+1:2]),
      .apb_wdata  (wdata_q),
      .apb_rdata  (tbl_rdata),
      .fetch_req  (fetch_req),
      .fetch_row  (fetch_row),
      .fetch_grant(tbl_grant),
      .fetch_rdata(tbl_quad)
  );

  // ---------------------------------------------------------------------------
  // Descriptor resolution
  // ---------------------------------------------------------------------------
  // (0,0) starts a picture, which takes a pending commit and samples ENABLE
  wire [ 2:0] desc_stream = src_desc_stream;
  wire        desc_start = (src_desc_mbx == 8'd0) && (src_desc_mby == 8'd0);
  wire        desc_take = desc_start && pending_q[desc_stream];
  wire        desc_bank_bit = active_bank_q[desc_stream] ^ desc_take;
  wire        desc_active = active_valid_q[desc_stream] || desc_take;
  wire        desc_enabled = desc_start ? enable_q[desc_stream] : enabled_q[desc_stream];
  wire        desc_drop = !desc_active || !desc_enabled;
  wire [ 3:0] desc_bank = {desc_stream, desc_bank_bit};
  wire [ 7:0] desc_gen = gen_q[desc_stream] + {7'd0, desc_take};
  wire [ 8:0] res_width;
  wire [ 7:0] res_height;
  wire        res_ptype;
  wire [ 5:0] res_qp_even;
  wire [ 5:0] res_qp_odd;

  // bank scalars
  wire [ 3:0] fetch_bank;
  wire        bank_policy;
  wire [ 4:0] bank_cb_offset;
  wire [ 4:0] bank_cr_offset;
  wire [15:0] bank_round;
  wire [31:0] bank_modebits0;
  wire [31:0] bank_modebits1;
  wire [31:0] bank_modebits2;
  wire [31:0] bank_thr0;
  wire [31:0] bank_thr1;
  wire [ 1:0] bank_thr2;

  tq_regs_bank u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (scalar_write_q),
      .wr_bank_sel      (scalar_bank_sel_q),
      .wr_index_sel     (scalar_index_sel_q),
      .wr_data          (wdata_q),
      .rd_bank          (scalar_bank),
      .rd_index         (scalar_index),
      .rd_data          (bank_read_data),
      .res_bank         (desc_bank),
      .res_width        (res_width),
      .res_height       (res_height),
      .res_ptype        (res_ptype),
      .res_qp_even      (res_qp_even),
      .res_qp_odd       (res_qp_odd),
      .ws_bank          (fetch_bank),
      .ws_bank_policy   (bank_policy),
      .ws_bank_cb_offset(bank_cb_offset),
      .ws_bank_cr_offset(bank_cr_offset),
      .ws_bank_round    (bank_round),
      .ws_bank_modebits0(bank_modebits0),
      .ws_bank_modebits1(bank_modebits1),
      .ws_bank_modebits2(bank_modebits2),
      .ws_bank_thr0     (bank_thr0),
      .ws_bank_thr1     (bank_thr1),
      .ws_bank_thr2     (bank_thr2)
  );

  // QP of the MB, clipped to 0..51
  // Both banks of the stream are summed and clipped, and the bank bit picks one at the end,
  // so the pending commit is not ahead of the adder.
  function [5:0] qp_clip;
    input [5:0] base;
    input [6:0] delta;
    reg [7:0] sum;
    begin
      sum = {2'b00, base} + {delta[6], delta};
      if (sum[7]) begin
        qp_clip = 6'd0;
      end else if (sum[6:0] > TQ_QP_MAX[6:0]) begin
        qp_clip = TQ_QP_MAX[5:0];
      end else begin
        qp_clip = sum[5:0];
      end
    end
  endfunction

  wire [5:0] desc_qp_even = qp_clip(res_qp_even, src_desc_qpd);
  wire [5:0] desc_qp_odd = qp_clip(res_qp_odd, src_desc_qpd);
  wire [5:0] desc_qp = desc_bank_bit ? desc_qp_odd : desc_qp_even;

  // descriptor queue
  wire alloc_valid = pre_desc_valid && !desc_drop;
  wire [1:0] alloc_qid;
  wire [11:0] entry_streams;
  wire [15:0] entry_tags;
  wire [3:0] entry_lasts;
  wire [1:0] fetch_qid;
  wire [2:0] entry_stream;
  wire [3:0] entry_tag;
  wire [7:0] entry_mbx;
  wire [7:0] entry_mby;
  wire entry_slice;
  wire [3:0] entry_bank;
  wire [7:0] entry_gen;
  wire [5:0] entry_qp;
  wire entry_ptype;
  wire [8:0] entry_width;
  wire [7:0] entry_height;

  tq_regs_dq u_dq (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_stream (desc_stream),
      .alloc_tag    (src_desc_tag),
      .alloc_mbx    (src_desc_mbx),
      .alloc_mby    (src_desc_mby),
      .alloc_slice  (pre_desc_slice || desc_start),
      .alloc_bank   (desc_bank),
      .alloc_gen    (desc_gen),
      .alloc_qp     (desc_qp),
      .alloc_ptype  (res_ptype),
      .alloc_width  (res_width),
      .alloc_height (res_height),
      .alloc_qid    (alloc_qid),
      .dq_ready     (regs_dq_ready),
      .pre_dq_drop  (pre_dq_drop),
      .pre_dq_qid   (pre_dq_qid),
      .out_dq_retire(out_dq_retire),
      .out_dq_qid   (out_dq_qid),
      .entry_streams(entry_streams),
      .entry_tags   (entry_tags),
      .entry_lasts  (entry_lasts),
      .dq_valid     (dq_valid),
      .dq_bank_ref  (bank_ref),
      .rd_qid       (fetch_qid),
      .rd_stream    (entry_stream),
      .rd_tag       (entry_tag),
      .rd_mbx       (entry_mbx),
      .rd_mby       (entry_mby),
      .rd_slice     (entry_slice),
      .rd_bank      (entry_bank),
      .rd_gen       (entry_gen),
      .rd_qp        (entry_qp),
      .rd_ptype     (entry_ptype),
      .rd_width     (entry_width),
      .rd_height    (entry_height)
  );

  // answer one cycle after the descriptor
  reg       rsp_valid_q;
  reg       rsp_drop_q;
  reg [1:0] rsp_qid_q;
  reg [8:0] rsp_width_q;
  reg [7:0] rsp_height_q;
  reg       rsp_ptype_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= 1'b0;
      rsp_drop_q   <= 1'b0;
      rsp_qid_q    <= 2'd0;
      rsp_width_q  <= 9'd0;
      rsp_height_q <= 8'd0;
      rsp_ptype_q  <= 1'b0;
    end else begin
      rsp_valid_q <= pre_desc_valid;
      if (pre_desc_valid) begin
        rsp_drop_q   <= desc_drop;
        rsp_qid_q    <= alloc_qid;
        rsp_width_q  <= res_width;
        rsp_height_q <= res_height;
        rsp_ptype_q  <= res_ptype;
      end
    end
  end

  assign regs_rsp_valid  = rsp_valid_q;
  assign regs_rsp_drop   = rsp_drop_q;
  assign regs_rsp_qid    = rsp_qid_q;
  assign regs_rsp_width  = rsp_width_q;
  assign regs_rsp_height = rsp_height_q;
  assign regs_rsp_ptype  = rsp_ptype_q;

  // ---------------------------------------------------------------------------
  // Commit, generation and enable
  // ---------------------------------------------------------------------------
  wire commit_write = write_done && wr_commit_q && wdata_q[0];
  wire commit_ignored = commit_write && pending_q[addr_stream];
  wire abort_ignored;
  reg [TQ_STREAMS-1:0] start_vec;
  reg [TQ_STREAMS*TQ_GEN_W-1:0] stream_gens;

  always @(*) begin
    for (s = 0; s < TQ_STREAMS; s = s + 1) begin
      start_vec[s] = pre_desc_valid && desc_start && desc_stream == s[2:0];
      stream_gens[s*TQ_GEN_W+:TQ_GEN_W] = gen_q[s];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q  <= {TQ_STREAMS{1'b1}};
      active_valid_q <= {TQ_STREAMS{1'b0}};
      pending_q      <= {TQ_STREAMS{1'b0}};
      enable_q       <= {TQ_STREAMS{1'b0}};
      enabled_q      <= {TQ_STREAMS{1'b0}};
      tag_valid_q    <= {TQ_STREAMS{1'b0}};
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        gen_q[s]      <= {TQ_GEN_W{1'b0}};
        last_tag_q[s] <= {TQ_TAG_W{1'b0}};
      end
    end else begin
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        // picture start takes a pending commit and samples ENABLE
        if (start_vec[s]) begin
          enabled_q[s]   <= enable_q[s];
          last_tag_q[s]  <= src_desc_tag;
          tag_valid_q[s] <= 1'b1;
        end
        if (start_vec[s] && pending_q[s]) begin
          active_bank_q[s] <= !active_bank_q[s];
          active_valid_q[s] <= 1'b1;
          pending_q[s] <= 1'b0;
          gen_q[s] <= gen_q[s] + 8'd1;
        end else if (commit_write && addr_stream == s[2:0]) begin
          pending_q[s] <= 1'b1;
        end

        if (write_done && wr_ctrl_q && addr_stream == s[2:0]) begin
          enable_q[s] <= wdata_q[0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Open pictures and aborts
  // ---------------------------------------------------------------------------
  tq_regs_pic u_pic (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_vec         (start_vec),
      .start_drop        (desc_drop),
      .start_tag         (src_desc_tag),
      .stream_gens       (stream_gens),
      .abort_write       (abort_write_q),
      .abort_write_stream(wdata_q[ABORT_STREAM_LSB+:TQ_STREAM_W]),
      .abort_write_tag   (wdata_q[ABORT_TAG_LSB+:TQ_TAG_W]),
      .pre_abort_valid   (pre_abort_valid),
      .pre_abort_stream  (pre_abort_stream),
      .pre_abort_tag     (pre_abort_tag),
      .entry_streams     (entry_streams),
      .entry_tags        (entry_tags),
      .entry_lasts       (entry_lasts),
      .pre_dq_drop       (pre_dq_drop),
      .pre_dq_qid        (pre_dq_qid),
      .out_dq_retire     (out_dq_retire),
      .out_dq_qid        (out_dq_qid),
      .pic_open          (pic_open),
      .abort_ignored     (abort_ignored),
      .regs_abort_ack    (regs_abort_ack),
      .regs_abort_valid  (regs_abort_valid),
      .regs_abort_stream (regs_abort_stream),
      .regs_abort_tag    (regs_abort_tag),
      .regs_abort_gen    (regs_abort_gen)
  );

  // ---------------------------------------------------------------------------
  // Error flags and interrupt
  // ---------------------------------------------------------------------------
  reg  [TQ_ERR_W-1:0] err_q;
  reg  [TQ_ERR_W-1:0] irq_en_q;
  reg                 irq_q;
  reg  [TQ_ERR_W-1:0] err_set;
  reg  [TQ_ERR_W-1:0] err_d;
  reg  [TQ_ERR_W-1:0] irq_en_d;
  wire                mb_dropped = pre_desc_valid && desc_drop;

  always @(*) begin
    err_set = {TQ_ERR_W{1'b0}};
    err_set[TQ_ERR_CAND_IGNORED] = pre_ev_cand_ignored;
    err_set[TQ_ERR_CAND_MISSING] = pre_ev_cand_missing;
    err_set[TQ_ERR_CAND_FRAMING] = pre_ev_cand_framing;
    err_set[TQ_ERR_SRC_MALFORMED] = pre_ev_src_malformed;
    err_set[TQ_ERR_MB_DROPPED] = mb_dropped;
    err_set[TQ_ERR_ABORT_IGNORED] = abort_ignored;
    err_set[TQ_ERR_WRITE_REJECT] = set_write_reject;
    err_set[TQ_ERR_BAD_ADDRESS] = set_bad_address;
    err_set[TQ_ERR_COMMIT_IGNORED] = commit_ignored;
  end

  always @(*) begin
    if (write_done && wr_err_q) begin
      err_d = (err_q & ~wdata_q[TQ_ERR_W-1:0]) | err_set;
    end else begin
      err_d = err_q | err_set;
    end
    if (write_done && wr_irq_en_q) begin
      irq_en_d = wdata_q[TQ_ERR_W-1:0];
    end else begin
      irq_en_d = irq_en_q;
    end
  end

  // the interrupt flop sees the next flags, so it rises with them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q    <= {TQ_ERR_W{1'b0}};
      irq_en_q <= {TQ_ERR_W{1'b0}};
      irq_q    <= 1'b0;
    end else begin
      err_q    <= err_d;
      irq_en_q <= irq_en_d;
      irq_q    <= |(err_d & irq_en_d);
    end
  end

  assign irq = irq_q;

  // per-stream flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        s_err_q[s] <= {SE_W{1'b0}};
      end
    end else begin
      for (s = 0; s < TQ_STREAMS; s = s + 1) begin
        if (write_done && wr_s_err_q && addr_stream == s[2:0]) begin
          s_err_q[s] <= s_err_q[s] & ~wdata_q[SE_W-1:0];
        end
        if (set_write_reject && target_stream == s[2:0]) begin
          s_err_q[s][SE_WRITE_REJECT] <= 1'b1;
        end
        if (mb_dropped && desc_stream == s[2:0]) begin
          s_err_q[s][SE_MB_DROPPED] <= 1'b1;
        end
        if (commit_ignored && addr_stream == s[2:0]) begin
          s_err_q[s][SE_COMMIT_IGNORED] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Performance counters
  // ---------------------------------------------------------------------------
  // PERF_MBS and PERF_BUSY are kept as two halves. The carry out of the low half is registered
  // and added into the high half in the next cycle, and a registered flag holds the counter at
  // 2^32 - 1, so that no 32-bit carry or saturation select sits in front of the count flops.
  // Once the flag is set the halves are no longer meaningful, and a read returns all ones.
  localparam integer PERF_W = 32;
  localparam integer PERF_HALF_W = PERF_W / 2;
  localparam [PERF_HALF_W-1:0] HALF_ONES = {PERF_HALF_W{1'b1}};
  localparam [PERF_HALF_W-1:0] HALF_BEFORE_ONES = HALF_ONES - 1'b1;
  localparam [PERF_HALF_W-1:0] HALF_ONE = {{(PERF_HALF_W - 1) {1'b0}}, 1'b1};

  reg [PERF_HALF_W-1:0] perf_mbs_low_q;
  reg [PERF_HALF_W-1:0] perf_mbs_high_q;
  reg perf_mbs_carry_q;
  reg perf_mbs_full_q;
  reg [PERF_HALF_W-1:0] perf_busy_low_q;
  reg [PERF_HALF_W-1:0] perf_busy_high_q;
  reg perf_busy_carry_q;
  reg perf_busy_full_q;
  reg [15:0] perf_last_q;
  reg [15:0] perf_max_q;

  wire perf_clear = write_done && wr_perf_clear_q;
  wire perf_mbs_step = cost_perf_done && !perf_mbs_full_q;
  wire perf_busy_step = cost_perf_done && !perf_busy_full_q;

  // low halves
  wire [PERF_HALF_W:0] perf_mbs_low_sum = {1'b0, perf_mbs_low_q} + {1'b0, HALF_ONE};
  wire [PERF_HALF_W:0] perf_busy_low_sum = {1'b0, perf_busy_low_q} + {1'b0, cost_perf_cycles};

  // high halves with the pending carry taken in
  wire [PERF_HALF_W-1:0] perf_mbs_high = perf_mbs_high_q + {{(PERF_HALF_W - 1) {1'b0}},
      perf_mbs_carry_q};
  wire [PERF_HALF_W-1:0] perf_busy_high = perf_busy_high_q + {{(PERF_HALF_W - 1) {1'b0}},
      perf_busy_carry_q};

  // overflow when the low half carries into a high half that is all ones
  wire perf_mbs_high_top = perf_mbs_carry_q ? (perf_mbs_high_q == HALF_BEFORE_ONES) :
      (perf_mbs_high_q == HALF_ONES);
  wire perf_busy_high_top = perf_busy_carry_q ? (perf_busy_high_q == HALF_BEFORE_ONES) :
      (perf_busy_high_q == HALF_ONES);
  wire perf_mbs_overflow = perf_mbs_low_sum[PERF_HALF_W] && perf_mbs_high_top;
  wire perf_busy_overflow = perf_busy_low_sum[PERF_HALF_W] && perf_busy_high_top;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_mbs_low_q    <= {PERF_HALF_W{1'b0}};
      perf_mbs_high_q   <= {PERF_HALF_W{1'b0}};
      perf_mbs_carry_q  <= 1'b0;
      perf_mbs_full_q   <= 1'b0;
      perf_busy_low_q   <= {PERF_HALF_W{1'b0}};
      perf_busy_high_q  <= {PERF_HALF_W{1'b0}};
      perf_busy_carry_q <= 1'b0;
      perf_busy_full_q  <= 1'b0;
      perf_last_q       <= 16'd0;
      perf_max_q        <= 16'd0;
    end else if (perf_clear) begin
      perf_mbs_low_q    <= {PERF_HALF_W{1'b0}};
      perf_mbs_high_q   <= {PERF_HALF_W{1'b0}};
      perf_mbs_carry_q  <= 1'b0;
      perf_mbs_full_q   <= 1'b0;
      perf_busy_low_q   <= {PERF_HALF_W{1'b0}};
      perf_busy_high_q  <= {PERF_HALF_W{1'b0}};
      perf_busy_carry_q <= 1'b0;
      perf_busy_full_q  <= 1'b0;
      perf_last_q       <= 16'd0;
      perf_max_q        <= 16'd0;
    end else begin
      perf_mbs_high_q   <= perf_mbs_high;
      perf_mbs_carry_q  <= perf_mbs_step && perf_mbs_low_sum[PERF_HALF_W];
      perf_busy_high_q  <= perf_busy_high;
      perf_busy_carry_q <= perf_busy_step && perf_busy_low_sum[PERF_HALF_W];

      if (perf_mbs_step) begin
        perf_mbs_low_q  <= perf_mbs_low_sum[PERF_HALF_W-1:0];
        perf_mbs_full_q <= perf_mbs_overflow;
      end

      if (perf_busy_step) begin
        perf_busy_low_q  <= perf_busy_low_sum[PERF_HALF_W-1:0];
        perf_busy_full_q <= perf_busy_overflow;
      end

      if (cost_perf_done) begin
        perf_last_q <= cost_perf_cycles;
        if (cost_perf_cycles > perf_max_q) begin
          perf_max_q <= cost_perf_cycles;
        end
      end
    end
  end

  // read values
  wire [PERF_W-1:0] perf_mbs_value = perf_mbs_full_q ? {PERF_W{1'b1}} :
      {perf_mbs_high, perf_mbs_low_q};
  wire [PERF_W-1:0] perf_busy_value = perf_busy_full_q ? {PERF_W{1'b1}} :
      {perf_busy_high, perf_busy_low_q};

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always @(*) begin
    read_data = 32'd0;
    if (hit_id) begin
      read_data = TQ_ID_VALUE;
    end else if (hit_version) begin
      read_data = TQ_VERSION_VALUE;
    end else if (hit_status) begin
      read_data[TQ_STREAMS-1:0]  = pic_open;
      read_data[STATUS_BUSY_BIT] = |dq_valid;
    end else if (hit_err) begin
      read_data[TQ_ERR_W-1:0] = err_q;
    end else if (hit_irq_en) begin
      read_data[TQ_ERR_W-1:0] = irq_en_q;
    end else if (hit_perf_mbs) begin
      read_data = perf_mbs_value;
    end else if (hit_perf_busy) begin
      read_data = perf_busy_value;
    end else if (hit_perf_last) begin
      read_data[15:0] = perf_last_q;
    end else if (hit_perf_max) begin
      read_data[15:0] = perf_max_q;
    end else if (hit_s_ctrl) begin
      read_data[0] = enable_q[addr_stream];
    end else if (hit_s_status) begin
      read_data[SS_ACTIVE_BANK] = active_bank_q[addr_stream];
      read_data[SS_ACTIVE_VALID] = active_valid_q[addr_stream];
      read_data[SS_COMMIT_PENDING] = pending_q[addr_stream];
      read_data[SS_SHADOW_WRITABLE] = shadow_writable[addr_stream];
      read_data[SS_ENABLED] = enabled_q[addr_stream];
      read_data[SS_GEN_LSB+:TQ_GEN_W] = gen_q[addr_stream];
      read_data[SS_PIC_OPEN] = pic_open[addr_stream];
      read_data[SS_TAG_LSB+:TQ_TAG_W] = last_tag_q[addr_stream];
    end else if (hit_s_err) begin
      read_data[SE_W-1:0] = s_err_q[addr_stream];
    end else if (hit_scalar) begin
      read_data = bank_read_data;
    end
  end

  reg [TQ_STREAMS*TQ_TAG_W-1:0] last_tag_flat;

  always @(*) begin
    for (s = 0; s < TQ_STREAMS; s = s + 1) begin
      last_tag_flat[s*TQ_TAG_W+:TQ_TAG_W] = last_tag_q[s];
    end
  end

  assign regs_last_tag  = last_tag_flat;
  assign regs_tag_valid = tag_valid_q;

  // ---------------------------------------------------------------------------
  // Working-set fetch
  // ---------------------------------------------------------------------------
  tq_regs_ws u_ws (
      .clk           (clk),
      .rst_n         (rst_n),
      .pre_s1_start  (pre_s1_start),
      .pre_s1_slot   (pre_s1_slot),
      .pre_s1_qid    (pre_s1_qid),
      .pre_s2_slot   (pre_s2_slot),
      .regs_ws_done  (regs_ws_done),
      .fetch_qid     (fetch_qid),
      .entry_stream  (entry_stream),
      .entry_tag     (entry_tag),
      .entry_mbx     (entry_mbx),
      .entry_mby     (entry_mby),
      .entry_slice   (entry_slice),
      .entry_bank    (entry_bank),
      .entry_gen     (entry_gen),
      .entry_qp      (entry_qp),
      .entry_ptype   (entry_ptype),
      .entry_width   (entry_width),
      .entry_height  (entry_height),
      .fetch_bank    (fetch_bank),
      .bank_policy   (bank_policy),
      .bank_cb_offset(bank_cb_offset),
      .bank_cr_offset(bank_cr_offset),
      .bank_round    (bank_round),
      .bank_modebits0(bank_modebits0),
      .bank_modebits1(bank_modebits1),
      .bank_modebits2(bank_modebits2),
      .bank_thr0     (bank_thr0),
      .bank_thr1     (bank_thr1),
      .bank_thr2     (bank_thr2),
      .fetch_req     (fetch_req),
      .fetch_row     (fetch_row),
      .tbl_grant     (tbl_grant),
      .tbl_quad      (tbl_quad),
      .ws_qp_y       (ws_qp_y),
      .ws_qp_cb      (ws_qp_cb),
      .ws_qp_cr      (ws_qp_cr),
      .ws_mf         (ws_mf),
      .ws_ls         (ws_ls),
      .ws_lambda     (ws_lambda),
      .ws_token      (ws_token),
      .ws_level      (ws_level),
      .ws_last       (ws_last),
      .ws_round_intra(ws_round_intra),
      .ws_round_inter(ws_round_inter),
      .ws_modebits0  (ws_modebits0),
      .ws_modebits1  (ws_modebits1),
      .ws_modebits2  (ws_modebits2),
      .ws_thr0       (ws_thr0),
      .ws_thr1       (ws_thr1),
      .ws_thr2       (ws_thr2),
      .ws_policy     (ws_policy),
      .ws_ptype      (ws_ptype),
      .ws_width      (ws_width),
      .ws_height     (ws_height),
      .ws_stream     (ws_stream),
      .ws_tag        (ws_tag),
      .ws_mbx        (ws_mbx),
      .ws_mby        (ws_mby),
      .ws_slice      (ws_slice),
      .ws_gen        (ws_gen),
      .ws_qid        (ws_qid)
  );

endmodule
