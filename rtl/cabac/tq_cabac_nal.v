// =============================================================================
// tq_cabac_nal.v : NAL packer of the CABAC coder
// =============================================================================

module tq_cabac_nal (
    input  wire         clk,
    input  wire         rst_n,
    // tokens of the arithmetic coder
    input  wire         ae_tok_valid,
    output wire         nal_ae_ready,
    input  wire [  1:0] ae_tok_kind,
    input  wire [ 49:0] ae_tok_data,
    // queue RAM and entries
    output wire         nal_hdr_rd_valid,
    output wire [  7:0] nal_hdr_rd_addr,
    input  wire [127:0] regs_hdr_rdata,
    output wire         nal_rel_valid,
    output wire [  4:0] nal_rel_entry,
    // picture report
    output wire         nal_pic_valid,
    output wire [  2:0] nal_pic_stream,
    output wire [  3:0] nal_pic_tag,
    output wire         nal_pic_discard,
    output wire [ 31:0] nal_pic_bins,
    output wire [ 31:0] nal_pic_bytes,
    output wire [ 15:0] nal_pic_zero_words,
    output wire         nal_busy,
    // byte stream
    output wire         m_nal_tvalid,
    input  wire         m_nal_tready,
    output wire [ 31:0] m_nal_tdata,
    output wire [  3:0] m_nal_tkeep,
    output wire         m_nal_tlast,
    output wire [  8:0] m_nal_tuser
);

  `include "tq_cabac_defs.vh"

  // ---------------------------------------------------------------------------
  // Spill buffer
  // ---------------------------------------------------------------------------
  // Tokens that arrive while the generator is busy, with the zero words of a
  // picture end above all, wait here so that the coder runs on.
  wire                 sp_valid;
  wire [          1:0] sp_kind;
  wire [TQC_TOK_W-1:0] sp_data;
  wire                 sp_busy;
  reg                  ready_q;

  tq_cabac_nal_spill u_spill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ae_tok_valid),
      .in_ready (nal_ae_ready),
      .in_kind  (ae_tok_kind),
      .in_data  (ae_tok_data),
      .out_valid(sp_valid),
      .out_ready(ready_q),
      .out_kind (sp_kind),
      .out_data (sp_data),
      .busy     (sp_busy)
  );

  // ---------------------------------------------------------------------------
  // Token FIFO, two entries
  // ---------------------------------------------------------------------------
  localparam integer TOK_ENTRY_W = TQC_TOK_KIND_W + TQC_TOK_W;
  localparam integer THREE_W = TQC_BINS_W + 2;

  reg  [TOK_ENTRY_W-1:0] fifo_q                                                   [0:1];
  reg  [    THREE_W-1:0] fifo_three_q                                             [0:1];
  reg  [            1:0] fifo_count_q;
  wire                   pop;

  // Entry 0 is the head, so the token fields come from flops with no select.
  wire                   push = sp_valid && ready_q;
  wire [            1:0] fifo_count_d = fifo_count_q + {1'b0, push} - {1'b0, pop};
  wire                   push_head = push && ((fifo_count_q == 2'd0) || pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= 2'd0;
      ready_q      <= 1'b0;
    end else begin
      fifo_count_q <= fifo_count_d;
      ready_q      <= (fifo_count_d != 2'd2);
    end
  end

  // three times an END token's bins, formed as it enters
  wire [TQC_BINS_W-1:0] in_bins = sp_data[TQC_END_BINS_LSB+:TQC_BINS_W];
  wire [   THREE_W-1:0] in_three = {2'd0, in_bins} + {1'b0, in_bins, 1'b0};

  // a full FIFO takes no push, because its ready is low
  always @(posedge clk) begin
    if (push_head) begin
      fifo_q[0]       <= {sp_kind, sp_data};
      fifo_three_q[0] <= in_three;
    end else if (pop) begin
      fifo_q[0]       <= fifo_q[1];
      fifo_three_q[0] <= fifo_three_q[1];
    end
    if (push && !push_head) begin
      fifo_q[1]       <= {sp_kind, sp_data};
      fifo_three_q[1] <= in_three;
    end
  end

  wire                  tok_valid = (fifo_count_q != 2'd0);
  wire [           1:0] tok_kind = fifo_q[0][TOK_ENTRY_W-1-:2];
  wire [ TQC_TOK_W-1:0] tok = fifo_q[0][TQC_TOK_W-1:0];

  // token fields
  wire [           2:0] data_count = tok[TQC_DATA_COUNT_LSB+:3];
  wire [          31:0] data_bytes = tok[TQC_DATA_BYTES_LSB+:32];
  wire [           2:0] sl_stream = tok[TQC_SL_STREAM_LSB+:3];
  wire [           3:0] sl_tag = tok[TQC_SL_TAG_LSB+:4];
  wire [           4:0] sl_entry = tok[TQC_SL_ENTRY_LSB+:5];
  wire [          10:0] sl_bits = tok[TQC_SL_HBITS_LSB+:11];
  wire [           8:0] sl_width = tok[TQC_SL_WIDTH_LSB+:9];
  wire [           7:0] sl_height = tok[TQC_SL_HEIGHT_LSB+:8];
  wire                  sl_pic_first = tok[TQC_SL_PFIRST_BIT];
  wire [           2:0] cut_stream = tok[TQC_CUT_STREAM_LSB+:3];
  wire [           3:0] cut_tag = tok[TQC_CUT_TAG_LSB+:4];
  wire                  cut_close = tok[TQC_CUT_CLOSE_BIT];
  wire                  cut_release = tok[TQC_CUT_REL_BIT];
  wire [           4:0] cut_entry = tok[TQC_CUT_ENTRY_LSB+:5];
  wire                  end_pic = tok[TQC_END_PEND_BIT];
  wire [TQC_BINS_W-1:0] end_bins = tok[TQC_END_BINS_LSB+:TQC_BINS_W];
  wire [   THREE_W-1:0] end_three = fifo_three_q[0];

  // ---------------------------------------------------------------------------
  // Group generator
  // ---------------------------------------------------------------------------
  localparam [3:0] G_IDLE = 4'd0;
  localparam [3:0] G_HWAIT = 4'd1;
  localparam [3:0] G_HDR = 4'd2;
  localparam [3:0] G_ZWAIT = 4'd3;
  localparam [3:0] G_ZCALC = 4'd4;
  localparam [3:0] G_ZDIFF = 4'd5;
  localparam [3:0] G_ZLOOP = 4'd6;
  localparam [3:0] G_DRAIN = 4'd7;
  localparam [31:0] START_CODE = 32'h0100_0000;  // 00 00 00 01, first byte in 7:0
  localparam integer REMAIN_W = 40;
  localparam [REMAIN_W-1:0] ZERO_WORD_COST = 96;  // 3 bytes x 32
  localparam integer REM_HI_W = REMAIN_W - 11;
  localparam [11:0] REM_HALF = 12'd2048;
  localparam [11:0] REM_STEP = ZERO_WORD_COST[11:0];
  localparam [11:0] REM_BIAS = REM_HALF + REM_STEP;

  reg  [           3:0] gen_state_q;
  reg                   nal_open_q;
  reg                   pic_open_q;
  reg  [           2:0] stream_q;
  reg  [           3:0] tag_q;

  // header walk
  reg  [           4:0] hdr_entry_q;
  reg  [           4:0] hdr_word_q;
  reg  [           4:0] hdr_last_word_q;
  reg  [           2:0] hdr_last_count_q;
  reg  [          31:0] hdr_mask_q;
  reg  [           3:0] hdr_line_q;
  reg  [          95:0] line_q;
  reg                   rd_valid_q;
  reg  [           7:0] rd_addr_q;
  reg                   rel_valid_q;
  reg  [           4:0] rel_entry_q;

  // picture counts
  reg  [TQC_BINS_W-1:0] bins_q;
  reg  [          15:0] zero_words_q;
  reg  [ TQC_MBS_W-1:0] mbs_q;
  reg  [          24:0] mbs288_q;
  reg  [          25:0] mbs_bias_q;
  reg  [   THREE_W-1:0] three_bins_q;
  reg  [          35:0] over_base_q;
  reg  [          35:0] diff_base_q;
  reg                   remain_pos_q;
  reg  [  REM_HI_W-1:0] rem_hi_q;
  reg  [          11:0] rem_lo_q;
  reg  [          14:0] rem_hi_m1_lo_q;
  reg                   rem_hi_borrow_q;
  reg  [          13:0] rem_hi_top_q;
  reg  [  REM_HI_W-1:0] rem_hi_m1_q;
  reg                   limit_over_q;
  reg  [  REMAIN_W-1:0] limit_diff_q;

  // group register
  reg                   g_valid_q;
  reg  [           2:0] g_count_q;
  reg  [          31:0] g_bytes_q;
  reg  [           3:0] g_zero_q;
  reg  [           3:0] g_small_q;
  reg                   g_escape_q;
  reg                   g_first_q;
  reg                   g_last_q;
  reg                   g_eop_q;
  reg                   g_discard_q;
  reg  [           2:0] g_stream_q;
  reg  [           3:0] g_tag_q;

  wire                  advance;
  reg                   rep_pending_q;
  reg                   eop_in_q;
  reg                   eop_load_q;
  wire                  eop_in;
  wire                  eop_load;
  wire                  eop_discard;
  wire                  out_idle;
  wire [          31:0] pic_bytes;

  // header bytes of the first entry line come straight from the RAM
  // A 32-word header wraps its last word index to 31, so the top byte count
  // bit is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           7:0] hdr_bytes = sl_bits[10:3] + {7'd0, |sl_bits[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           4:0] hdr_last_word = hdr_bytes[6:2] + {4'd0, |hdr_bytes[1:0]} - 5'd1;
  wire [           2:0] hdr_last_count = hdr_bytes[1:0] == 2'd0 ? 3'd4 : {1'b0, hdr_bytes[1:0]};
  wire [           5:0] hdr_last_bits = sl_bits[5:0] - {hdr_last_word[0], 5'd0};
  wire [          31:0] hdr_mask = hdr_last_bits[5] ? 32'd0 : (32'hFFFF_FFFF >> hdr_last_bits[4:0]);

  reg  [          31:0] hdr_word;

  always @(*) begin
    case (hdr_word_q[1:0])
      2'd1: hdr_word = line_q[95:64];
      2'd2: hdr_word = line_q[63:32];
      2'd3: hdr_word = line_q[31:0];
      default: hdr_word = regs_hdr_rdata[127:96];
    endcase
  end

  wire        hdr_last = (hdr_word_q == hdr_last_word_q);
  wire [31:0] hdr_fill = hdr_last ? (hdr_word | hdr_mask_q) : hdr_word;
  wire [31:0] hdr_group = {hdr_fill[7:0], hdr_fill[15:8], hdr_fill[23:16], hdr_fill[31:24]};
  wire        hdr_more_lines = (hdr_line_q <= {1'b0, hdr_last_word_q[4:2]});
  // The remainder after the word being sent is hi x 2048 + lo, with lo kept
  // between 0 and 4095. A word takes 96 from lo, and 2048 moves down from hi
  // when lo would go below zero. That happens 20 words apart or more, so hi - 1
  // is ready in rem_hi_m1_q, which takes two cycles after hi changes.
  wire        rem_hi_pos = !rem_hi_q[REM_HI_W-1] && (rem_hi_q != {REM_HI_W{1'b0}});
  wire        rem_hi_zero = (rem_hi_q == {REM_HI_W{1'b0}});
  wire        rem_hi_minus1 = &rem_hi_q;
  wire        next_pos = rem_hi_pos || (rem_hi_zero && (rem_lo_q != 12'd0)) ||
      (rem_hi_minus1 && (rem_lo_q > REM_HALF));
  wire        rem_borrow = (rem_lo_q < REM_STEP);

  // token intake
  wire        idle_take = (gen_state_q == G_IDLE) && tok_valid && advance;
  assign pop = idle_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q      <= G_IDLE;
      nal_open_q       <= 1'b0;
      pic_open_q       <= 1'b0;
      stream_q         <= 3'd0;
      tag_q            <= 4'd0;
      hdr_entry_q      <= 5'd0;
      hdr_word_q       <= 5'd0;
      hdr_last_word_q  <= 5'd0;
      hdr_last_count_q <= 3'd4;
      hdr_mask_q       <= 32'd0;
      hdr_line_q       <= 4'd0;
      rd_valid_q       <= 1'b0;
      rd_addr_q        <= 8'd0;
      rel_valid_q      <= 1'b0;
      rel_entry_q      <= 5'd0;
      bins_q           <= {TQC_BINS_W{1'b0}};
      three_bins_q     <= {THREE_W{1'b0}};
      zero_words_q     <= 16'd0;
      mbs_q            <= {TQC_MBS_W{1'b0}};
      remain_pos_q     <= 1'b0;
      rem_hi_q         <= {REM_HI_W{1'b0}};
      rem_lo_q         <= 12'd0;
      g_valid_q        <= 1'b0;
      g_count_q        <= 3'd0;
      g_escape_q       <= 1'b0;
      g_first_q        <= 1'b0;
      g_last_q         <= 1'b0;
      g_eop_q          <= 1'b0;
      g_discard_q      <= 1'b0;
      g_stream_q       <= 3'd0;
      g_tag_q          <= 4'd0;
    end else begin
      rd_valid_q  <= 1'b0;
      rel_valid_q <= 1'b0;
      if (advance) begin
        g_valid_q <= 1'b0;
      end

      case (gen_state_q)
        G_IDLE: begin
          if (idle_take) begin
            g_escape_q  <= 1'b1;
            g_first_q   <= 1'b0;
            g_last_q    <= 1'b0;
            g_eop_q     <= 1'b0;
            g_discard_q <= 1'b0;
            g_stream_q  <= stream_q;
            g_tag_q     <= tag_q;
            case (tok_kind)
              TQC_AE_DATA: begin
                g_valid_q <= 1'b1;
                g_count_q <= data_count;
              end

              TQC_AE_SLICE: begin
                g_valid_q        <= 1'b1;
                g_count_q        <= 3'd4;
                g_escape_q       <= 1'b0;
                g_first_q        <= sl_pic_first;
                g_stream_q       <= sl_stream;
                g_tag_q          <= sl_tag;
                stream_q         <= sl_stream;
                tag_q            <= sl_tag;
                nal_open_q       <= 1'b1;
                pic_open_q       <= 1'b1;
                hdr_entry_q      <= sl_entry;
                hdr_word_q       <= 5'd0;
                hdr_last_word_q  <= hdr_last_word;
                hdr_last_count_q <= hdr_last_count;
                hdr_mask_q       <= hdr_mask;
                hdr_line_q       <= 4'd1;
                rd_valid_q       <= 1'b1;
                rd_addr_q        <= {sl_entry, 3'd0};
                gen_state_q      <= G_HWAIT;
                if (sl_pic_first) begin
                  bins_q       <= {TQC_BINS_W{1'b0}};
                  three_bins_q <= {THREE_W{1'b0}};
                  zero_words_q <= 16'd0;
                  mbs_q        <= {7'd0, sl_width} * {8'd0, sl_height};
                end
              end

              TQC_AE_CUT: begin
                rel_valid_q <= cut_release;
                rel_entry_q <= cut_entry;
                if (cut_close) begin
                  // an open NAL unit ends here, otherwise a lone start code
                  // carries the end of the picture
                  g_valid_q   <= 1'b1;
                  g_count_q   <= nal_open_q ? 3'd0 : 3'd4;
                  g_escape_q  <= nal_open_q;
                  g_first_q   <= !nal_open_q && !pic_open_q;
                  g_last_q    <= 1'b1;
                  g_eop_q     <= 1'b1;
                  g_discard_q <= 1'b1;
                  g_stream_q  <= cut_stream;
                  g_tag_q     <= cut_tag;
                  stream_q    <= cut_stream;
                  tag_q       <= cut_tag;
                  nal_open_q  <= 1'b0;
                  pic_open_q  <= 1'b0;
                  gen_state_q <= G_DRAIN;
                  if (!pic_open_q) begin
                    bins_q       <= {TQC_BINS_W{1'b0}};
                    three_bins_q <= {THREE_W{1'b0}};
                    zero_words_q <= 16'd0;
                  end
                end
              end

              default: begin
                bins_q       <= add_bins(bins_q, end_bins);
                three_bins_q <= add_three(three_bins_q, end_three);
                if (end_pic) begin
                  gen_state_q <= G_ZWAIT;
                end else begin
                  g_valid_q  <= 1'b1;
                  g_count_q  <= 3'd0;
                  g_last_q   <= 1'b1;
                  nal_open_q <= 1'b0;
                end
              end
            endcase
          end
        end

        G_HWAIT: begin
          gen_state_q <= G_HDR;
        end

        G_HDR: begin
          if (advance) begin
            g_valid_q  <= 1'b1;
            g_count_q  <= hdr_last ? hdr_last_count_q : 3'd4;
            g_escape_q <= 1'b1;
            g_first_q  <= 1'b0;
            hdr_word_q <= hdr_word_q + 5'd1;
            if (hdr_word_q[1:0] == 2'd0) begin
              line_q <= regs_hdr_rdata[95:0];
              if (hdr_more_lines) begin
                rd_valid_q <= 1'b1;
                rd_addr_q  <= {hdr_entry_q, hdr_line_q[2:0]};
                hdr_line_q <= hdr_line_q + 4'd1;
              end
            end
            if (hdr_last) begin
              rel_valid_q <= 1'b1;
              rel_entry_q <= hdr_entry_q;
              gen_state_q <= G_IDLE;
            end
          end
        end

        // zero words wait until every byte before them is counted
        G_ZWAIT: begin
          if (!g_valid_q) begin
            gen_state_q <= G_ZCALC;
          end
        end

        G_ZCALC: begin
          gen_state_q <= G_ZDIFF;
        end

        // the loop tests the remainder ahead of the word it emits
        G_ZDIFF: begin
          remain_pos_q  <= limit_over_q;
          rem_hi_q      <= limit_diff_q[REMAIN_W-1:11];
          rem_lo_q      <= {1'b1, limit_diff_q[10:0]};
          gen_state_q   <= G_ZLOOP;
        end

        G_ZLOOP: begin
          if (advance) begin
            g_valid_q   <= 1'b1;
            g_escape_q  <= 1'b1;
            g_first_q   <= 1'b0;
            g_eop_q     <= 1'b0;
            g_discard_q <= 1'b0;
            g_stream_q  <= stream_q;
            g_tag_q     <= tag_q;
            if (remain_pos_q) begin
              g_count_q     <= 3'd2;
              g_last_q      <= 1'b0;
              remain_pos_q  <= next_pos;
              if (rem_borrow) begin
                rem_hi_q <= rem_hi_m1_q;
                rem_lo_q <= rem_lo_q + (REM_HALF - REM_STEP);
              end else begin
                rem_lo_q <= rem_lo_q - REM_STEP;
              end
              zero_words_q  <= zero_words_q + 16'd1;
            end else begin
              g_count_q   <= 3'd0;
              g_last_q    <= 1'b1;
              g_eop_q     <= 1'b1;
              nal_open_q  <= 1'b0;
              pic_open_q  <= 1'b0;
              gen_state_q <= G_DRAIN;
            end
          end
        end

        // counts stay until the report takes them
        default: begin
          if (eop_in) begin
            gen_state_q <= G_IDLE;
          end
        end
      endcase
    end
  end

  // The byte classes that emulation prevention looks at are kept beside the
  // group, so that its escape chain starts from flops.
  reg [31:0] g_bytes_d;
  integer    j;

  always @(*) begin
    g_bytes_d = 32'd0;
    if (gen_state_q == G_HDR) begin
      g_bytes_d = hdr_group;
    end else if (idle_take && tok_kind == TQC_AE_DATA) begin
      g_bytes_d = data_bytes;
    end else if (idle_take && (tok_kind == TQC_AE_SLICE || tok_kind == TQC_AE_CUT)) begin
      g_bytes_d = START_CODE;
    end
  end

  always @(posedge clk) begin
    if (advance && (gen_state_q == G_HDR || gen_state_q == G_ZLOOP || idle_take)) begin
      g_bytes_q <= g_bytes_d;
      for (j = 0; j < 4; j = j + 1) begin
        g_zero_q[j]  <= (g_bytes_d[8*j+:8] == 8'h00);
        g_small_q[j] <= (g_bytes_d[8*j+:8] <= 8'h03);
      end
    end
  end

  // bin-count limit, 3 x bins against 32 x bytes + 288 x MBs
  // Three times the bins is counted beside the bins, and the MB terms are
  // taken from it ahead, so that the bytes, the last count to settle, enter
  // one subtract and one compare. Both are looked at no earlier than the
  // second cycle after the last bins and bytes are counted. The difference is
  // taken after one word and less a bias of 2048, so that it loads the split
  // remainder with no add.
  wire [REMAIN_W-1:0] bytes32 = {3'd0, pic_bytes, 5'd0};

  always @(posedge clk) begin
    mbs288_q     <= {1'b0, mbs_q, 8'd0} + {4'd0, mbs_q, 5'd0};
    mbs_bias_q   <= {1'b0, mbs288_q} + {14'd0, REM_BIAS};
    over_base_q  <= {2'd0, three_bins_q} - {11'd0, mbs288_q};
    diff_base_q  <= {2'd0, three_bins_q} - {10'd0, mbs_bias_q};
    limit_over_q <= $signed({{4{over_base_q[35]}}, over_base_q}) > $signed(bytes32);
    limit_diff_q <= {{4{diff_base_q[35]}}, diff_base_q} - bytes32;
  end

  always @(posedge clk) begin
    {rem_hi_borrow_q, rem_hi_m1_lo_q} <= {1'b0, rem_hi_q[14:0]} - 16'd1;
    rem_hi_top_q   <= rem_hi_q[REM_HI_W-1:15];
    rem_hi_m1_q    <= {rem_hi_top_q - {13'd0, rem_hi_borrow_q}, rem_hi_m1_lo_q};
  end

  assign nal_hdr_rd_valid = rd_valid_q;
  assign nal_hdr_rd_addr  = rd_addr_q;
  assign nal_rel_valid    = rel_valid_q;
  assign nal_rel_entry    = rel_entry_q;

  // ---------------------------------------------------------------------------
  // Emulation prevention and output
  // ---------------------------------------------------------------------------
  wire        e_valid;
  wire [ 2:0] e_count;
  wire [55:0] e_bytes;
  wire        e_last;
  wire        e_eop;
  wire        e_discard;
  wire [ 2:0] e_stream;
  wire [ 3:0] e_tag;

  tq_cabac_nal_ep u_ep (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .g_valid    (g_valid_q),
      .g_count    (g_count_q),
      .g_bytes    (g_bytes_q),
      .g_zero     (g_zero_q),
      .g_small    (g_small_q),
      .g_escape   (g_escape_q),
      .g_first    (g_first_q),
      .g_last     (g_last_q),
      .g_eop      (g_eop_q),
      .g_discard  (g_discard_q),
      .g_stream   (g_stream_q),
      .g_tag      (g_tag_q),
      .e_valid    (e_valid),
      .e_count    (e_count),
      .e_bytes    (e_bytes),
      .e_last     (e_last),
      .e_eop      (e_eop),
      .e_discard  (e_discard),
      .e_stream   (e_stream),
      .e_tag      (e_tag),
      .pic_bytes  (pic_bytes)
  );

  tq_cabac_nal_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .idle        (out_idle),
      .eop_in      (eop_in),
      .eop_load    (eop_load),
      .eop_discard (eop_discard),
      .eop_hold    (rep_pending_q || eop_load_q),
      .e_valid     (e_valid),
      .e_count     (e_count),
      .e_bytes     (e_bytes),
      .e_last      (e_last),
      .e_eop       (e_eop),
      .e_discard   (e_discard),
      .e_stream    (e_stream),
      .e_tag       (e_tag),
      .m_nal_tvalid(m_nal_tvalid),
      .m_nal_tready(m_nal_tready),
      .m_nal_tdata (m_nal_tdata),
      .m_nal_tkeep (m_nal_tkeep),
      .m_nal_tlast (m_nal_tlast),
      .m_nal_tuser (m_nal_tuser)
  );

  // ---------------------------------------------------------------------------
  // Picture report and busy
  // ---------------------------------------------------------------------------
  // The counts are staged the cycle after the picture's last group enters the
  // output buffer, and the generator waits in G_DRAIN until that group enters,
  // so no count changes before they are staged. The report takes them the
  // cycle after the last beat is loaded and is pulsed once that beat has
  // transferred, which may be in the same cycle. The next picture's last beat
  // is not loaded while a report is pending, and its group cannot enter the
  // buffer before this picture's last beat has left it.
  reg [2:0] stage_stream_q;
  reg [3:0] stage_tag_q;
  reg stage_discard_q;
  reg [31:0] stage_bins_q;
  reg [31:0] stage_bytes_q;
  reg [15:0] stage_zero_words_q;
  reg pic_valid_q;
  reg [2:0] pic_stream_q;
  reg [3:0] pic_tag_q;
  reg pic_discard_q;
  reg [31:0] pic_bins_q;
  reg [31:0] pic_bytes_q;
  reg [15:0] pic_zero_words_q;
  reg busy_q;

  wire eop_transfer = m_nal_tvalid && m_nal_tready && m_nal_tlast && m_nal_tuser[TQC_USER_EOP_BIT];

  always @(posedge clk) begin
    if (eop_in_q) begin
      stage_stream_q     <= stream_q;
      stage_tag_q        <= tag_q;
      stage_discard_q    <= eop_discard;
      stage_bins_q       <= bins_q;
      stage_bytes_q      <= pic_bytes;
      stage_zero_words_q <= zero_words_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pending_q    <= 1'b0;
      eop_in_q         <= 1'b0;
      eop_load_q       <= 1'b0;
      pic_valid_q      <= 1'b0;
      pic_stream_q     <= 3'd0;
      pic_tag_q        <= 4'd0;
      pic_discard_q    <= 1'b0;
      pic_bins_q       <= 32'd0;
      pic_bytes_q      <= 32'd0;
      pic_zero_words_q <= 16'd0;
      busy_q           <= 1'b0;
    end else begin
      pic_valid_q <= eop_transfer;
      eop_in_q    <= eop_in;
      eop_load_q  <= eop_load;
      if (eop_load_q) begin
        rep_pending_q    <= !eop_transfer;
        pic_stream_q     <= stage_stream_q;
        pic_tag_q        <= stage_tag_q;
        pic_discard_q    <= stage_discard_q;
        pic_bins_q       <= stage_bins_q;
        pic_bytes_q      <= stage_bytes_q;
        pic_zero_words_q <= stage_zero_words_q;
      end else if (eop_transfer) begin
        rep_pending_q <= 1'b0;
      end
      busy_q <= sp_busy || tok_valid || (gen_state_q != G_IDLE) || nal_open_q || g_valid_q ||
          e_valid || !out_idle || rep_pending_q || eop_in_q || eop_load_q;
    end
  end

  assign nal_pic_valid      = pic_valid_q;
  assign nal_pic_stream     = pic_stream_q;
  assign nal_pic_tag        = pic_tag_q;
  assign nal_pic_discard    = pic_discard_q;
  assign nal_pic_bins       = pic_bins_q;
  assign nal_pic_bytes      = pic_bytes_q;
  assign nal_pic_zero_words = pic_zero_words_q;
  assign nal_busy           = busy_q;

  // ---------------------------------------------------------------------------
  // Picture count adds
  // ---------------------------------------------------------------------------
  // Carry-select adds: each half is added alone, and the carry out of the
  // lower half picks one of two upper results.
  function [TQC_BINS_W-1:0] add_bins;
    input [TQC_BINS_W-1:0] a;
    input [TQC_BINS_W-1:0] b;
    reg [16:0] low;
    reg [15:0] high0;
    reg [15:0] high1;
    begin
      low      = {1'b0, a[15:0]} + {1'b0, b[15:0]};
      high0    = a[31:16] + b[31:16];
      high1    = a[31:16] + b[31:16] + 16'd1;
      add_bins = {low[16] ? high1 : high0, low[15:0]};
    end
  endfunction

  function [THREE_W-1:0] add_three;
    input [THREE_W-1:0] a;
    input [THREE_W-1:0] b;
    reg [17:0] low;
    reg [16:0] high0;
    reg [16:0] high1;
    begin
      low       = {1'b0, a[16:0]} + {1'b0, b[16:0]};
      high0     = a[33:17] + b[33:17];
      high1     = a[33:17] + b[33:17] + 17'd1;
      add_three = {low[17] ? high1 : high0, low[16:0]};
    end
  endfunction

endmodule
