// =============================================================================
// tq_cov.sv : test-plan cover points of the engine
// =============================================================================

module tq_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tlast,
    input logic         m_pix_tvalid,
    input logic         m_pix_tready,
    input logic         pre_s1_start,
    input logic [  1:0] pre_s1_qid,
    input logic [  7:0] pre_s1_mbx,
    input logic [  7:0] pre_s1_mby,
    input logic [  8:0] pre_s1_width,
    input logic [  7:0] pre_s1_height,
    input logic         cost_h_valid,
    input logic         out_h_ready,
    input logic [  1:0] cost_h_qid,
    input logic         out_dq_retire,
    input logic [  1:0] out_dq_qid,
    input logic         pre_dq_drop,
    input logic [  1:0] pre_dq_qid,
    input logic [  8:0] err_set,
    input logic [  7:0] start_vec,
    input logic [  7:0] pending_q
);

  localparam int KIND_LSB = 0;
  localparam int MBX_LSB = 9;
  localparam int TYPE_LSB = 36;
  localparam int QP_LSB = 39;
  localparam int SLICE_BIT = 45;
  localparam int CMODE_LSB = 53;
  localparam int I16M_LSB = 55;
  localparam int MB_I4 = 4;
  localparam int MB_I16 = 5;
  localparam int QP_MAX = 51;

  // ---------------------------------------------------------------------------
  // Record beat tracking
  // ---------------------------------------------------------------------------
  logic       rec_beat_take;
  logic [5:0] rec_beat;
  logic [2:0] hdr_type;
  logic       hdr_is_mb;

  assign rec_beat_take = m_rec_tvalid && m_rec_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_beat  <= '0;
      hdr_type  <= '0;
      hdr_is_mb <= 1'b0;
    end else if (rec_beat_take) begin
      rec_beat <= m_rec_tlast ? 6'd0 : rec_beat + 6'd1;
      if (rec_beat == 6'd0) begin
        hdr_type  <= m_rec_tdata[TYPE_LSB+:3];
        hdr_is_mb <= m_rec_tdata[KIND_LSB+:2] == 2'd0;
      end
    end
  end

  logic       rec_hdr;
  logic       rec_modes;
  logic [2:0] mb_type;
  logic [5:0] mb_qp;
  logic [1:0] chroma_mode;
  logic [1:0] i16_mode;
  logic       mid_row_slice;

  assign rec_hdr       = rec_beat_take && rec_beat == 6'd0 && m_rec_tdata[KIND_LSB+:2] == 2'd0;
  assign rec_modes     = rec_beat_take && rec_beat == 6'd1 && hdr_is_mb && hdr_type == MB_I4;
  assign mb_type       = m_rec_tdata[TYPE_LSB+:3];
  assign mb_qp         = m_rec_tdata[QP_LSB+:6];
  assign chroma_mode   = m_rec_tdata[CMODE_LSB+:2];
  assign i16_mode      = m_rec_tdata[I16M_LSB+:2];
  assign mid_row_slice = m_rec_tdata[SLICE_BIT] && m_rec_tdata[MBX_LSB+:8] != 8'd0;

  // I4 modes present in the record's modes beat
  logic [8:0] i4_seen;

  always_comb begin
    i4_seen = '0;
    for (int b = 0; b < 16; b++) begin
      if (m_rec_tdata[4*b+:4] < 4'd9) i4_seen[m_rec_tdata[4*b+:4]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Last MB of a picture at the output
  // ---------------------------------------------------------------------------
  logic [3:0] qid_last;
  logic [3:0] qid_live;
  logic       out_last;
  logic       last_stall;
  logic       last_in_flight;
  logic       output_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qid_last <= '0;
      qid_live <= '0;
      out_last <= 1'b0;
    end else begin
      if (pre_dq_drop) qid_live[pre_dq_qid] <= 1'b0;
      if (out_dq_retire) qid_live[out_dq_qid] <= 1'b0;
      if (pre_s1_start) begin
        qid_live[pre_s1_qid] <= 1'b1;
        qid_last[pre_s1_qid] <= ({1'b0, pre_s1_mbx} + 9'd1 == pre_s1_width) &&
            (pre_s1_mby + 8'd1 == pre_s1_height);
      end
      if (cost_h_valid && out_h_ready) begin
        out_last <= qid_last[cost_h_qid];
      end else if (out_dq_retire) begin
        out_last <= 1'b0;
      end
    end
  end

  assign output_stall   = (m_rec_tvalid && !m_rec_tready) || (m_pix_tvalid && !m_pix_tready);
  assign last_stall     = out_last && output_stall;
  assign last_in_flight = |(qid_last & qid_live);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Hits are counted here and printed at the end of the run, because the
  // coverage database of the line-coverage simulator folds cover properties of
  // a generate loop into one point.
  localparam int POINTS = 41;
  localparam string NAMES[POINTS] = '{
      "mb_type_p16x16",
      "mb_type_p16x8",
      "mb_type_p8x16",
      "mb_type_p8x8",
      "mb_type_i_nxn",
      "mb_type_i16x16",
      "i4_mode_v",
      "i4_mode_h",
      "i4_mode_dc",
      "i4_mode_ddl",
      "i4_mode_ddr",
      "i4_mode_vr",
      "i4_mode_hd",
      "i4_mode_vl",
      "i4_mode_hu",
      "i16_mode_v",
      "i16_mode_h",
      "i16_mode_dc",
      "i16_mode_plane",
      "chroma_mode_dc",
      "chroma_mode_h",
      "chroma_mode_v",
      "chroma_mode_plane",
      "qp_0",
      "qp_51",
      "width_4",
      "width_256",
      "slice_start_mid_row",
      "last_mb_output_stall",
      "commit_at_picture_start",
      "commit_on_last_mb_output_stalled",
      "err_cand_ignored",
      "err_cand_missing",
      "err_cand_framing",
      "err_src_malformed",
      "err_mb_dropped",
      "err_abort_ignored",
      "err_write_reject",
      "err_bad_address",
      "err_commit_ignored",
      "abort_marker"
  };

  logic [POINTS-1:0] point;
  logic              commit_start;
  logic              row_end_crossed;

  assign commit_start = |(start_vec & pending_q);

  // The widest picture counts only once an MB of its second row starts,
  // because a one-row picture never steps past column 255.
  assign row_end_crossed = pre_s1_width == 9'd256 && pre_s1_mby != 8'd0;

  always_comb begin
    point = '0;
    for (int t = 0; t < 6; t++) point[t] = rec_hdr && mb_type == 3'(t);
    for (int m = 0; m < 9; m++) point[6+m] = rec_modes && i4_seen[m];
    for (int m = 0; m < 4; m++) point[15+m] = rec_hdr && mb_type == MB_I16 && i16_mode == 2'(m);
    for (int m = 0; m < 4; m++) point[19+m] = rec_hdr && mb_type >= MB_I4 && chroma_mode == 2'(m);
    point[23] = rec_hdr && mb_qp == 6'd0;
    point[24] = rec_hdr && mb_qp == QP_MAX;
    point[25] = pre_s1_start && pre_s1_width == 9'd4;
    point[26] = pre_s1_start && row_end_crossed;
    point[27] = rec_hdr && mid_row_slice;
    point[28] = last_stall;
    point[29] = commit_start;
    point[30] = commit_start && last_in_flight && output_stall;
    for (int e = 0; e < 9; e++) point[31+e] = err_set[e];
    point[40] = rec_beat_take && rec_beat == 6'd0 && m_rec_tdata[KIND_LSB+:2] == 2'd1;
  end

  longint unsigned hits[POINTS] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < POINTS; p++) begin
        if (point[p]) hits[p] <= hits[p] + 1;
      end
    end
  end

  final begin
    for (int p = 0; p < POINTS; p++) $display("tq_cov: %s %0d", NAMES[p], hits[p]);
  end

  // ---------------------------------------------------------------------------
  // Covergroups on the record header
  // ---------------------------------------------------------------------------
  covergroup cg_record @(posedge clk iff rec_hdr);
    cp_type: coverpoint mb_type {bins types[] = {[0 : 5]};}
    cp_qp: coverpoint mb_qp {bins qp_min = {0}; bins qp_mid = {[1 : 50]}; bins qp_max = {51};}
    cp_slice: coverpoint mid_row_slice;
  endgroup

  covergroup cg_picture @(posedge clk iff pre_s1_start);
    cp_width: coverpoint pre_s1_width iff (pre_s1_width != 9'd256 || row_end_crossed) {
      bins narrowest = {4}; bins middle = {[5 : 255]}; bins widest = {256};
    }
  endgroup

  cg_record  record_cov = new();
  cg_picture picture_cov = new();

endmodule

bind tq_top tq_cov u_tq_cov (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .m_rec_tvalid (m_rec_tvalid),
    .m_rec_tready (m_rec_tready),
    .m_rec_tdata  (m_rec_tdata),
    .m_rec_tlast  (m_rec_tlast),
    .m_pix_tvalid (m_pix_tvalid),
    .m_pix_tready (m_pix_tready),
    .pre_s1_start (pre_s1_start),
    .pre_s1_qid   (pre_s1_qid),
    .pre_s1_mbx   (pre_s1_mbx),
    .pre_s1_mby   (pre_s1_mby),
    .pre_s1_width (pre_s1_width),
    .pre_s1_height(pre_s1_height),
    .cost_h_valid (cost_h_valid),
    .out_h_ready  (out_h_ready),
    .cost_h_qid   (cost_h_qid),
    .out_dq_retire(out_dq_retire),
    .out_dq_qid   (out_dq_qid),
    .pre_dq_drop  (pre_dq_drop),
    .pre_dq_qid   (pre_dq_qid),
    .err_set      (u_regs.err_set),
    .start_vec    (u_regs.start_vec),
    .pending_q    (u_regs.pending_q)
);
