// =============================================================================
// tq_cabac_regs.v : CABAC coder register file and APB slave
// =============================================================================

module tq_cabac_regs (
    input  wire         clk,
    input  wire         rst_n,
    output wire         irq,
    // APB4 slave
    input  wire         psel,
    /* verilator lint_off UNUSEDSIGNAL */
    // transfers are framed by PSEL and PREADY alone
    input  wire         penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         pwrite,
    input  wire [  8:0] paddr,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection type has no effect on this slave
    input  wire [  2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // binding
    input  wire         in_bind_valid,
    input  wire [  2:0] in_bind_stream,
    input  wire [  3:0] in_bind_tag,
    input  wire [  7:0] in_bind_x,
    input  wire [  7:0] in_bind_y,
    input  wire         in_bind_first,
    output wire         regs_bind_done,
    output wire [  1:0] regs_bind_result,
    output wire [  4:0] regs_bind_entry,
    output wire [ 10:0] regs_bind_hdr_bits,
    output wire         regs_bind_slice_type,
    output wire [  5:0] regs_bind_qp,
    output wire [  1:0] regs_bind_init_idc,
    output wire [  8:0] regs_bind_width,
    output wire [  7:0] regs_bind_height,
    output wire         regs_bind_last,
    // closing and aborts
    input  wire         in_close_valid,
    input  wire [  2:0] in_close_stream,
    input  wire [  3:0] in_close_tag,
    output wire         regs_abort_valid,
    output wire [  2:0] regs_abort_stream,
    output wire [  3:0] regs_abort_tag,
    // record input status
    input  wire [ 10:0] in_err,
    input  wire         in_open_valid,
    input  wire [  2:0] in_open_stream,
    input  wire [  3:0] in_open_tag,
    input  wire         in_busy,
    // packer
    input  wire         nal_rel_valid,
    input  wire [  4:0] nal_rel_entry,
    input  wire         nal_hdr_rd_valid,
    input  wire [  7:0] nal_hdr_rd_addr,
    output wire [127:0] regs_hdr_rdata,
    input  wire         nal_pic_valid,
    input  wire [  2:0] nal_pic_stream,
    input  wire [  3:0] nal_pic_tag,
    input  wire         nal_pic_discard,
    input  wire [ 31:0] nal_pic_bins,
    input  wire [ 31:0] nal_pic_bytes,
    input  wire [ 15:0] nal_pic_zero_words,
    input  wire         nal_busy
);

  `include "tq_cabac_defs.vh"

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------
  localparam integer SA_BITS_LSB = 0;
  localparam integer SA_TYPE_BIT = 11;
  localparam integer SA_QP_LSB = 12;
  localparam integer SA_IDC_LSB = 18;
  localparam integer SA_TAG_LSB = 20;
  localparam integer SA_LAST_BIT = 24;
  localparam integer SB_X_LSB = 0;
  localparam integer SB_Y_LSB = 8;
  localparam integer SC_WIDTH_LSB = 0;
  localparam integer SC_HEIGHT_LSB = 16;
  localparam integer ABORT_STREAM_LSB = 0;
  localparam integer ABORT_TAG_LSB = 4;
  localparam [3:0] STROBES_ALL = 4'hF;

  // ---------------------------------------------------------------------------
  // APB request register
  // ---------------------------------------------------------------------------
  // The request is sampled in its setup cycle and again in the first access
  // cycle, and held until the transfer is done, so every decode starts from flops.
  reg        busy_q;
  reg        psel_q;
  reg        write_q;
  reg [ 8:0] addr_q;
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
  wire in_hdr = (addr_q[8:7] == TQC_REG_HDR[8:7]);

  wire hit_id = (addr_q == TQC_REG_ID);
  wire hit_version = (addr_q == TQC_REG_VERSION);
  wire hit_status = (addr_q == TQC_REG_STATUS);
  wire hit_err = (addr_q == TQC_REG_ERR);
  wire hit_irq_en = (addr_q == TQC_REG_IRQ_EN);
  wire hit_abort = (addr_q == TQC_REG_ABORT);
  wire hit_q_level = (addr_q == TQC_REG_Q_LEVEL);
  wire hit_slice_a = (addr_q == TQC_REG_SLICE_A);
  wire hit_slice_b = (addr_q == TQC_REG_SLICE_B);
  wire hit_slice_c = (addr_q == TQC_REG_SLICE_C);
  wire hit_push = (addr_q == TQC_REG_PUSH);
  wire hit_last_pic = (addr_q == TQC_REG_LAST_PIC);
  wire hit_last_bins = (addr_q == TQC_REG_LAST_BINS);
  wire hit_last_bytes = (addr_q == TQC_REG_LAST_BYTES);
  wire hit_pic_count = (addr_q == TQC_REG_PIC_COUNT);
  wire hit_hdr = in_hdr && aligned;

  wire hit_read_only = hit_id || hit_version || hit_status || hit_q_level || hit_last_pic ||
      hit_last_bins || hit_last_bytes || hit_pic_count;
  wire hit_any = hit_read_only || hit_err || hit_irq_en || hit_abort || hit_slice_a ||
      hit_slice_b || hit_slice_c || hit_push || hit_hdr;

  // ---------------------------------------------------------------------------
  // Staging registers
  // ---------------------------------------------------------------------------
  reg [10:0] stage_bits_q;
  reg stage_type_q;
  reg [5:0] stage_qp_q;
  reg [1:0] stage_idc_q;
  reg [3:0] stage_tag_q;
  reg stage_last_q;
  reg [7:0] stage_x_q;
  reg [7:0] stage_y_q;
  reg [8:0] stage_width_q;
  reg [7:0] stage_height_q;
  reg [31:0] hdr_q[0:TQC_HDR_WORDS-1];
  reg [1023:0] stage_hdr;

  integer w;

  always @(*) begin
    for (w = 0; w < TQC_HDR_WORDS; w = w + 1) begin
      stage_hdr[1023-32*w-:32] = hdr_q[w];
    end
  end

  wire [31:0] slice_a = {
    7'd0, stage_last_q, stage_tag_q, stage_idc_q, stage_qp_q, stage_type_q, stage_bits_q
  };
  wire [31:0] slice_b = {16'd0, stage_y_q, stage_x_q};
  wire [31:0] slice_c = {8'd0, stage_height_q, 7'd0, stage_width_q};

  // field ranges checked by a push
  wire bad_param = (stage_bits_q < TQC_HDR_MIN_BITS[10:0]) ||
      (stage_bits_q > TQC_HDR_MAX_BITS[10:0]) || (stage_qp_q > TQC_QP_MAX[5:0]) ||
      (stage_idc_q == 2'd3) || (stage_width_q < TQC_MIN_WIDTH[8:0]) ||
      (stage_width_q > TQC_MAX_WIDTH[8:0]) || (stage_height_q == 8'd0) ||
      (stage_height_q > TQC_MAX_HEIGHT[7:0]) || ({1'b0, stage_x_q} >= stage_width_q) ||
      (stage_y_q >= stage_height_q);

  // ---------------------------------------------------------------------------
  // Flags, status and counters
  // ---------------------------------------------------------------------------
  reg [TQC_ERR_W-1:0] err_q;
  reg [TQC_ERR_W-1:0] irq_en_q;
  reg irq_q;
  reg [31:0] last_pic_q;
  reg [31:0] last_bins_q;
  reg [31:0] last_bytes_q;
  reg [31:0] pic_count_q;
  reg pic_count_wrap_q;
  reg [31:0] status_q;

  wire wait_valid;
  wire [2:0] wait_stream;
  wire [3:0] wait_tag;
  wire [31:0] queue_level;
  wire [7:0] queue_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= 32'd0;
    end else begin
      status_q <= {
        15'd0,
        in_busy || nal_busy,
        in_open_tag,
        in_open_stream,
        in_open_valid,
        wait_tag,
        wait_stream,
        wait_valid
      };
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  // A transfer is decided in the cycle after it is sampled and finishes in the
  // third access cycle. A push that passes its first checks finishes once the
  // last header line is in the RAM. Register writes take effect in the cycle
  // after the transfer completes.
  reg         decide_q;
  reg         pready_q;
  reg         pslverr_q;
  reg  [31:0] prdata_q;
  reg         done_q;
  reg         write_ok_q;
  reg         bad_address_q;
  reg         copy_wait_q;
  reg         push_reject_q;
  reg         wr_err_q;
  reg         wr_irq_en_q;
  reg         wr_abort_q;
  reg         wr_slice_a_q;
  reg         wr_slice_b_q;
  reg         wr_slice_c_q;
  reg         wr_hdr_q;
  reg  [31:0] read_data;

  wire        push_copy_last;
  wire        start = psel_q && !busy_q;
  wire        write_bad = !hit_any || hit_read_only || strb_q != STROBES_ALL;
  wire        request_error = write_q ? write_bad : !hit_any;
  wire        write_ok = write_q && !write_bad;
  wire [ 2:0] push_stream = wdata_q[2:0];
  wire        push_go = decide_q && write_ok && hit_push && !bad_param && !queue_full[push_stream];
  wire        push_commit = pready_q && copy_wait_q;
  wire        write_done = done_q && write_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      decide_q      <= 1'b0;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= 32'd0;
      done_q        <= 1'b0;
      write_ok_q    <= 1'b0;
      bad_address_q <= 1'b0;
      copy_wait_q   <= 1'b0;
      push_reject_q <= 1'b0;
      wr_err_q      <= 1'b0;
      wr_irq_en_q   <= 1'b0;
      wr_abort_q    <= 1'b0;
      wr_slice_a_q  <= 1'b0;
      wr_slice_b_q  <= 1'b0;
      wr_slice_c_q  <= 1'b0;
      wr_hdr_q      <= 1'b0;
    end else begin
      decide_q <= start;
      done_q   <= pready_q;
      pready_q <= (decide_q && !push_go) || push_copy_last;

      if (start) begin
        busy_q <= 1'b1;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end

      if (push_go) begin
        copy_wait_q <= 1'b1;
      end else if (pready_q) begin
        copy_wait_q <= 1'b0;
      end

      if (decide_q) begin
        pslverr_q     <= request_error;
        prdata_q      <= (write_q || !hit_any) ? 32'd0 : read_data;
        bad_address_q <= write_q ? write_bad : !hit_any;
        write_ok_q    <= write_ok;
        push_reject_q <= write_ok && hit_push && !push_go;
        wr_err_q      <= hit_err;
        wr_irq_en_q   <= hit_irq_en;
        wr_abort_q    <= hit_abort;
        wr_slice_a_q  <= hit_slice_a;
        wr_slice_b_q  <= hit_slice_b;
        wr_slice_c_q  <= hit_slice_c;
        wr_hdr_q      <= hit_hdr;
      end else if (pready_q) begin
        pslverr_q     <= 1'b0;
        push_reject_q <= 1'b0;
      end
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always @(*) begin
    read_data = 32'd0;
    if (hit_hdr) begin
      read_data = hdr_q[addr_q[6:2]];
    end else begin
      case (addr_q)
        TQC_REG_ID:         read_data = TQC_ID_VALUE;
        TQC_REG_VERSION:    read_data = TQC_VERSION_VALUE;
        TQC_REG_STATUS:     read_data = status_q;
        TQC_REG_ERR:        read_data = {{(32 - TQC_ERR_W) {1'b0}}, err_q};
        TQC_REG_IRQ_EN:     read_data = {{(32 - TQC_ERR_W) {1'b0}}, irq_en_q};
        TQC_REG_Q_LEVEL:    read_data = queue_level;
        TQC_REG_SLICE_A:    read_data = slice_a;
        TQC_REG_SLICE_B:    read_data = slice_b;
        TQC_REG_SLICE_C:    read_data = slice_c;
        TQC_REG_LAST_PIC:   read_data = last_pic_q;
        TQC_REG_LAST_BINS:  read_data = last_bins_q;
        TQC_REG_LAST_BYTES: read_data = last_bytes_q;
        TQC_REG_PIC_COUNT:  read_data = pic_count_q;
        default:            read_data = 32'd0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q       <= {TQC_ERR_W{1'b0}};
      stage_bits_q   <= 11'd0;
      stage_type_q   <= 1'b0;
      stage_qp_q     <= 6'd0;
      stage_idc_q    <= 2'd0;
      stage_tag_q    <= 4'd0;
      stage_last_q   <= 1'b0;
      stage_x_q      <= 8'd0;
      stage_y_q      <= 8'd0;
      stage_width_q  <= 9'd0;
      stage_height_q <= 8'd0;
      for (w = 0; w < TQC_HDR_WORDS; w = w + 1) begin
        hdr_q[w] <= 32'd0;
      end
    end else if (write_done) begin
      if (wr_irq_en_q) begin
        irq_en_q <= wdata_q[TQC_ERR_W-1:0];
      end
      if (wr_slice_a_q) begin
        stage_bits_q <= wdata_q[SA_BITS_LSB+:11];
        stage_type_q <= wdata_q[SA_TYPE_BIT];
        stage_qp_q   <= wdata_q[SA_QP_LSB+:6];
        stage_idc_q  <= wdata_q[SA_IDC_LSB+:2];
        stage_tag_q  <= wdata_q[SA_TAG_LSB+:4];
        stage_last_q <= wdata_q[SA_LAST_BIT];
      end
      if (wr_slice_b_q) begin
        stage_x_q <= wdata_q[SB_X_LSB+:8];
        stage_y_q <= wdata_q[SB_Y_LSB+:8];
      end
      if (wr_slice_c_q) begin
        stage_width_q  <= wdata_q[SC_WIDTH_LSB+:9];
        stage_height_q <= wdata_q[SC_HEIGHT_LSB+:8];
      end
      if (wr_hdr_q) begin
        hdr_q[addr_q[6:2]] <= wdata_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error flags and interrupt
  // ---------------------------------------------------------------------------
  wire                 ev_push_discard;
  wire                 ev_entry_discard;
  reg  [TQC_ERR_W-1:0] err_set;
  reg  [TQC_ERR_W-1:0] err_clear;

  always @(*) begin
    err_set = in_err;
    err_set[TQC_ERR_BAD_ADDRESS] = in_err[TQC_ERR_BAD_ADDRESS] || (done_q && bad_address_q);
    err_set[TQC_ERR_BAD_PARAM] = in_err[TQC_ERR_BAD_PARAM] ||
        (pready_q && push_reject_q && bad_param);
    err_set[TQC_ERR_QUEUE_FULL] = in_err[TQC_ERR_QUEUE_FULL] ||
        (pready_q && push_reject_q && !bad_param);
    err_set[TQC_ERR_PUSH_DISCARD] = in_err[TQC_ERR_PUSH_DISCARD] || ev_push_discard;
    err_set[TQC_ERR_ENTRY_DISCARD] = in_err[TQC_ERR_ENTRY_DISCARD] || ev_entry_discard;
    err_clear = (write_done && wr_err_q) ? wdata_q[TQC_ERR_W-1:0] : {TQC_ERR_W{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= {TQC_ERR_W{1'b0}};
      irq_q <= 1'b0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_set;
      irq_q <= |(err_q & irq_en_q);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Picture report
  // ---------------------------------------------------------------------------
  // The count steps in two halves. The upper half takes the carry that a flag
  // kept with the lower half announces, so no add spans all 32 bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pic_q       <= 32'd0;
      last_bins_q      <= 32'd0;
      last_bytes_q     <= 32'd0;
      pic_count_q      <= 32'd0;
      pic_count_wrap_q <= 1'b0;
    end else if (nal_pic_valid) begin
      last_pic_q        <= {nal_pic_zero_words, 8'd0, nal_pic_discard, nal_pic_tag, nal_pic_stream};
      last_bins_q       <= nal_pic_bins;
      last_bytes_q      <= nal_pic_bytes;
      pic_count_q[15:0] <= pic_count_q[15:0] + 16'd1;
      pic_count_wrap_q  <= (pic_count_q[15:0] == 16'hFFFE);
      if (pic_count_wrap_q) begin
        pic_count_q[31:16] <= pic_count_q[31:16] + 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice queues
  // ---------------------------------------------------------------------------
  wire abort_soon = pready_q && write_ok_q && wr_abort_q;

  tq_cabac_regs_queue u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .push_start          (push_go),
      .push_commit         (push_commit),
      .push_stream         (push_stream),
      .push_hdr            (stage_hdr),
      .push_hdr_bits       (stage_bits_q),
      .push_slice_type     (stage_type_q),
      .push_qp             (stage_qp_q),
      .push_init_idc       (stage_idc_q),
      .push_tag            (stage_tag_q),
      .push_last           (stage_last_q),
      .push_first_x        (stage_x_q),
      .push_first_y        (stage_y_q),
      .push_width          (stage_width_q),
      .push_height         (stage_height_q),
      .push_copy_last      (push_copy_last),
      .queue_full          (queue_full),
      .queue_level         (queue_level),
      .ev_push_discard     (ev_push_discard),
      .ev_entry_discard    (ev_entry_discard),
      .abort_soon          (abort_soon),
      .abort_stream        (wdata_q[ABORT_STREAM_LSB+:3]),
      .abort_tag           (wdata_q[ABORT_TAG_LSB+:4]),
      .regs_abort_valid    (regs_abort_valid),
      .regs_abort_stream   (regs_abort_stream),
      .regs_abort_tag      (regs_abort_tag),
      .in_bind_valid       (in_bind_valid),
      .in_bind_stream      (in_bind_stream),
      .in_bind_tag         (in_bind_tag),
      .in_bind_x           (in_bind_x),
      .in_bind_y           (in_bind_y),
      .in_bind_first       (in_bind_first),
      .regs_bind_done      (regs_bind_done),
      .regs_bind_result    (regs_bind_result),
      .regs_bind_entry     (regs_bind_entry),
      .regs_bind_hdr_bits  (regs_bind_hdr_bits),
      .regs_bind_slice_type(regs_bind_slice_type),
      .regs_bind_qp        (regs_bind_qp),
      .regs_bind_init_idc  (regs_bind_init_idc),
      .regs_bind_width     (regs_bind_width),
      .regs_bind_height    (regs_bind_height),
      .regs_bind_last      (regs_bind_last),
      .wait_valid          (wait_valid),
      .wait_stream         (wait_stream),
      .wait_tag            (wait_tag),
      .in_close_valid      (in_close_valid),
      .in_close_stream     (in_close_stream),
      .in_close_tag        (in_close_tag),
      .nal_rel_valid       (nal_rel_valid),
      .nal_rel_entry       (nal_rel_entry),
      .nal_hdr_rd_valid    (nal_hdr_rd_valid),
      .nal_hdr_rd_addr     (nal_hdr_rd_addr),
      .regs_hdr_rdata      (regs_hdr_rdata)
  );

endmodule
