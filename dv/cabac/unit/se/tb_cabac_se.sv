// =============================================================================
// tb_cabac_se.sv : sequencer testbench on one-MB slices against the model
// =============================================================================
// Every MB is a slice of its own at (0,0), so neither neighbor is available
// and the neighbor outputs follow from the standard's rules alone.

module tb_cabac_se;

  import tq_cabac_model_pkg::*;

  localparam int MBS_DEFAULT = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  logic         in_mb_valid = 1'b0;
  logic [  1:0] in_mb_slot = '0;
  logic         in_mb_cut = 1'b0;
  logic [  2:0] in_mb_stream = '0;
  logic [  3:0] in_mb_tag = '0;
  logic [  2:0] in_mb_type = '0;
  logic [  5:0] in_mb_qp = '0;
  logic [  5:0] in_mb_cbp = '0;
  logic [  1:0] in_mb_chroma_mode = '0;
  logic [  1:0] in_mb_i16_mode = '0;
  logic [ 15:0] in_mb_mpm = '0;
  logic [ 47:0] in_mb_rem = '0;
  logic [119:0] in_mb_mvd = '0;
  logic         in_mb_slice_first = 1'b0;
  logic         in_mb_pic_first = 1'b0;
  logic         in_mb_pic_last = 1'b0;
  logic         in_mb_eos = 1'b0;
  logic [  4:0] in_mb_entry = '0;
  logic [ 10:0] in_mb_hdr_bits = '0;
  logic         in_mb_slice_type = 1'b0;
  logic [  5:0] in_mb_slice_qp = '0;
  logic [  1:0] in_mb_init_idc = '0;
  logic [  8:0] in_mb_width = '0;
  logic [  7:0] in_mb_height = '0;
  logic [431:0] in_mb_sig = '0;
  logic [107:0] in_mb_lastpos = '0;
  logic [ 26:0] in_mb_cbf = '0;
  logic         se_mb_done;
  logic         se_rd_valid;
  logic [  1:0] se_rd_slot;
  logic [  5:0] se_rd_beat;
  logic [127:0] in_rd_data;
  logic         se_mb_start;
  logic         nbr_ctx_valid = 1'b0;
  logic         nbr_skip = 1'b0;
  logic [ 10:0] nbr_cbf = '0;
  logic         se_tok_valid;
  logic [  1:0] se_tok_kind;
  logic [ 49:0] se_tok_data;
  logic         ae_se_ready = 1'b0;

  tq_cabac_se dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_mb_valid      (in_mb_valid),
      .in_mb_slot       (in_mb_slot),
      .in_mb_cut        (in_mb_cut),
      .in_mb_stream     (in_mb_stream),
      .in_mb_tag        (in_mb_tag),
      .in_mb_type       (in_mb_type),
      .in_mb_qp         (in_mb_qp),
      .in_mb_cbp        (in_mb_cbp),
      .in_mb_chroma_mode(in_mb_chroma_mode),
      .in_mb_i16_mode   (in_mb_i16_mode),
      .in_mb_mpm        (in_mb_mpm),
      .in_mb_rem        (in_mb_rem),
      .in_mb_mvd        (in_mb_mvd),
      .in_mb_slice_first(in_mb_slice_first),
      .in_mb_pic_first  (in_mb_pic_first),
      .in_mb_pic_last   (in_mb_pic_last),
      .in_mb_eos        (in_mb_eos),
      .in_mb_entry      (in_mb_entry),
      .in_mb_hdr_bits   (in_mb_hdr_bits),
      .in_mb_slice_type (in_mb_slice_type),
      .in_mb_slice_qp   (in_mb_slice_qp),
      .in_mb_init_idc   (in_mb_init_idc),
      .in_mb_width      (in_mb_width),
      .in_mb_height     (in_mb_height),
      .in_mb_sig        (in_mb_sig),
      .in_mb_lastpos    (in_mb_lastpos),
      .in_mb_cbf        (in_mb_cbf),
      .se_mb_done       (se_mb_done),
      .se_rd_valid      (se_rd_valid),
      .se_rd_slot       (se_rd_slot),
      .se_rd_beat       (se_rd_beat),
      .in_rd_data       (in_rd_data),
      .se_mb_start      (se_mb_start),
      .nbr_ctx_valid    (nbr_ctx_valid),
      .nbr_skip         (nbr_skip),
      .nbr_skip_ctx     (2'd0),
      .nbr_mbtype_ctx   (2'd0),
      .nbr_chroma_ctx   (2'd0),
      .nbr_cbp_a        (2'd0),
      .nbr_cbp_b        (2'd0),
      .nbr_cbpc_a       (2'd0),
      .nbr_cbpc_b       (2'd0),
      .nbr_cbf_a        (nbr_cbf),
      .nbr_cbf_b        (nbr_cbf),
      .nbr_mvd_a        (24'd0),
      .nbr_mvd_b        (24'd0),
      .nbr_qpd_prev     (1'b0),
      .se_tok_valid     (se_tok_valid),
      .se_tok_kind      (se_tok_kind),
      .se_tok_data      (se_tok_data),
      .ae_se_ready      (ae_se_ready)
  );

  logic [127:0] rbuf[256];
  always @(posedge clk) begin
    in_rd_data <= se_rd_valid ? rbuf[{se_rd_slot, se_rd_beat}] : {4{$urandom()}};
  end

  // neighbor unit stand-in: context 1 to 4 cycles after the start
  always @(posedge clk) begin
    if (se_mb_start) begin
      nbr_ctx_valid <= 1'b0;
      fork
        begin
          repeat ($urandom_range(0, 3)) @(posedge clk);
          nbr_ctx_valid <= 1'b1;
          @(posedge clk);
          nbr_ctx_valid <= 1'b0;
        end
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // Token collection
  // ---------------------------------------------------------------------------
  int              passed = 0;
  int              failed = 0;
  int              busy_cycles;
  int              bin_count;
  tqc_bin_t        got          [$];
  logic     [ 1:0] kinds        [$];
  logic     [49:0] datas        [$];
  bit              backpressure;

  always @(posedge clk) begin
    if (rst_n && se_tok_valid && ae_se_ready) begin
      kinds.push_back(se_tok_kind);
      datas.push_back(se_tok_data);
      if (se_tok_kind == 2'd0) begin
        tqc_bin_t b;
        b.val  = se_tok_data[0];
        b.mode = se_tok_data[2:1];
        b.ctx  = se_tok_data[11:3];
        got.push_back(b);
      end
    end
  end

  always @(negedge clk) ae_se_ready <= backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;

  // ---------------------------------------------------------------------------
  // Random MB
  // ---------------------------------------------------------------------------
  function automatic int pick_level();
    int r = $urandom_range(0, 99);
    int mag = (r < 50) ? 1 : (r < 80) ? $urandom_range(
        2, 16
    ) : (r < 95) ? $urandom_range(
        17, 3000
    ) : 32767;
    return $urandom_range(0, 1) ? -mag : mag;
  endfunction

  function automatic int pick_mvd();
    int r = $urandom_range(0, 9);
    int mag = (r < 3) ? 0 : (r < 6) ? $urandom_range(
        1, 10
    ) : (r < 9) ? $urandom_range(
        11, 600
    ) : 16383;
    if ($urandom_range(0, 1)) return (mag == 16383 && $urandom_range(0, 1)) ? -16384 : -mag;
    return mag;
  endfunction

  task automatic make_record(bit p_slice, output bit [127:0] beats[$]);
    int mb_type;
    int cbp;
    bit i16;
    beats.delete();
    for (int i = 0; i < 56; i++) beats.push_back({4{$urandom()}});
    mb_type = p_slice ? $urandom_range(0, 5) : $urandom_range(4, 5);
    i16 = mb_type == 5;
    cbp = {2'($urandom_range(0, 2)), 4'($urandom_range(0, 15))};
    if ($urandom_range(0, 4) == 0) cbp = 0;
    beats[0] = '0;
    beats[0][38:36] = 3'(mb_type);
    beats[0][44:39] = 6'($urandom_range(0, 51));
    beats[0][45] = 1'b1;
    beats[0][46] = p_slice;
    beats[0][52:47] = 6'(cbp);
    beats[0][54:53] = 2'($urandom_range(0, 3));
    beats[0][56:55] = 2'($urandom_range(0, 3));
    for (int b = 0; b < 16; b++) begin
      bit mpm = $urandom_range(0, 1);
      beats[1][64+b] = mpm;
      beats[1][80+3*b+:3] = mpm ? 3'd0 : 3'($urandom_range(0, 7));
    end
    beats[3] = '0;
    beats[4] = '0;
    for (int p = 0; p < 4; p++) begin
      bit zero_mv = $urandom_range(0, 1);
      beats[3][28*p+:14] = zero_mv ? 14'd0 : 14'($urandom());
      beats[3][28*p+14+:14] = zero_mv ? 14'd0 : 14'($urandom());
      beats[4][30*p+:15] = 15'(pick_mvd());
      beats[4][30*p+15+:15] = 15'(pick_mvd());
    end

    // levels, position 0 cleared where the record format says so
    for (int w = 5; w < 56; w++) begin
      beats[w] = '0;
      for (int k = 0; k < 8; k++) begin
        if ($urandom_range(0, 99) < 30) beats[w][16*k+:16] = 16'(pick_level());
      end
    end
    if (i16) for (int b = 0; b < 16; b++) beats[7+2*b][15:0] = 16'd0;
    for (int b = 0; b < 8; b++) beats[40+2*b][15:0] = 16'd0;
  endtask

  // summaries as the record input forms them
  task automatic drive_slot(bit [127:0] beats[$], tqc_record r, int slot, bit p_slice);
    int luma = r.cbp & 15;
    int chroma = (r.cbp >> 4) & 3;
    bit i16 = r.mb_type == 5;
    if (i16 && luma != 0) luma = 15;
    for (int w = 0; w < 64; w++) rbuf[64*slot+w] = (w < 56) ? beats[w] : {4{$urandom()}};
    in_mb_slot = 2'(slot);
    in_mb_stream = 3'($urandom());
    in_mb_tag = in_mb_tag + 4'd1;
    in_mb_type = 3'(r.mb_type);
    in_mb_qp = 6'(r.qp);
    in_mb_cbp = {2'(chroma), 4'(luma)};
    in_mb_chroma_mode = 2'(r.chroma_mode);
    in_mb_i16_mode = 2'(r.i16_mode);
    in_mb_mpm = beats[1][79:64];
    in_mb_rem = beats[1][127:80];
    in_mb_mvd = beats[4][119:0];
    in_mb_slice_first = 1'b1;
    in_mb_pic_first = 1'b1;
    in_mb_pic_last = $urandom_range(0, 1);
    in_mb_eos = 1'b1;
    in_mb_entry = 5'($urandom());
    in_mb_hdr_bits = 11'($urandom());
    in_mb_slice_type = p_slice;
    in_mb_slice_qp = 6'($urandom_range(0, 51));
    in_mb_init_idc = 2'($urandom_range(0, 2));
    in_mb_width = 9'd4;
    in_mb_height = 8'd1;
    for (int b = 0; b < 27; b++) begin
      int vals[16];
      int n = 16;
      int first = 0;
      bit covered;
      bit [15:0] m = '0;
      int last = 0;
      for (int k = 0; k < 16; k++) vals[k] = 0;
      if (b == 0) begin
        for (int k = 0; k < 16; k++) vals[k] = r.luma_dc[k];
        covered = i16;
      end else if (b <= 16) begin
        for (int k = 0; k < 16; k++) vals[k] = r.luma[b-1][k];
        first   = i16 ? 1 : 0;
        covered = (luma >> ((b - 1) / 4)) & 1;
      end else if (b <= 18) begin
        for (int k = 0; k < 4; k++) vals[k] = r.chroma_dc[b-17][k];
        n = 4;
        covered = chroma != 0;
      end else begin
        for (int k = 0; k < 16; k++) vals[k] = r.chroma_ac[(b-19)/4][(b-19)%4][k];
        first   = 1;
        covered = chroma == 2;
      end
      for (int k = first; k < n; k++) begin
        if (vals[k] != 0) begin
          m[k] = 1'b1;
          last = k;
        end
      end
      in_mb_sig[16*b+:16] = m;
      in_mb_lastpos[4*b+:4] = 4'(last);
      in_mb_cbf[b] = covered && (m != 0);
    end

    // neighbors unavailable: intra MBs see coded_block_flag 1, inter 0
    nbr_cbf = (r.mb_type >= 4) ? '1 : '0;
    nbr_skip = p_slice && r.mb_type == 0 && luma == 0 && chroma == 0 &&
        r.mvx[0] == 0 && r.mvy[0] == 0;
  endtask

  // ---------------------------------------------------------------------------
  // One slot: coded, cut on arrival, or cut while coded
  // ---------------------------------------------------------------------------
  task automatic run_slot(int mode);
    bit [127:0] beats[$];
    tqc_record r = new();
    tqc_picture pic = new(4, 1);
    bit p_slice = $urandom_range(0, 1);
    int slot = $urandom_range(0, 3);
    int cycles = 0;
    int cut_at = $urandom_range(2, 40);
    bit ok = 1'b1;

    make_record(p_slice, beats);
    r.parse(beats);
    drive_slot(beats, r, slot, p_slice);
    pic.start_slice(p_slice, 0, in_mb_slice_qp);
    pic.code_mb(r, 1'b1);

    got.delete();
    kinds.delete();
    datas.delete();
    backpressure = $urandom_range(0, 1);
    in_mb_cut = mode == 1;
    in_mb_valid = 1'b1;
    while (!se_mb_done) begin
      @(negedge clk);
      cycles++;
      if (mode == 2 && cycles == cut_at) in_mb_cut = 1'b1;
      if (cycles > 5000) begin
        $error("slot never released");
        ok = 1'b0;
        break;
      end
    end
    @(negedge clk);
    in_mb_valid = 1'b0;
    in_mb_cut   = 1'b0;
    repeat (2) @(negedge clk);
    while (se_tok_valid) @(negedge clk);
    repeat (2) @(negedge clk);

    if (mode == 0) begin
      // SLICE, then the model's bins
      if (kinds.size() == 0 || kinds[0] != 2'd1) ok = 1'b0;
      else if (datas[0] != {1'b1, in_mb_height, in_mb_width, in_mb_slice_qp, in_mb_init_idc,
                            in_mb_slice_type, in_mb_hdr_bits, in_mb_entry, in_mb_tag,
                            in_mb_stream}) begin
        $display("SLICE payload differs");
        ok = 1'b0;
      end
      if (got.size() != pic.mb_bins.size()) ok = 1'b0;
      for (int i = 0; i < got.size() && i < pic.mb_bins.size(); i++) begin
        if (got[i] !== pic.mb_bins[i]) begin
          $display("bin %0d: expected val %0d mode %0d ctx %0d, got val %0d mode %0d ctx %0d", i,
                   pic.mb_bins[i].val, pic.mb_bins[i].mode, pic.mb_bins[i].ctx, got[i].val,
                   got[i].mode, got[i].ctx);
          ok = 1'b0;
          break;
        end
      end
      if (!ok) begin
        $display("type %0d cbp %0h p %0d: %0d bins expected, %0d seen", r.mb_type, r.cbp, p_slice,
                 pic.mb_bins.size(), got.size());
      end else if (datas[datas.size()-1][12] != in_mb_pic_last) begin
        $display("picture-end mark %0d on the last bin, expected %0d", datas[datas.size()-1][12],
                 in_mb_pic_last);
        ok = 1'b0;
      end
    end else if (mode == 1) begin
      // one CUT that closes and releases, and nothing else
      if (kinds.size() != 1 || kinds[0] != 2'd2 || datas[0][8:7] != 2'b11 ||
          datas[0][13:9] != in_mb_entry)
        ok = 1'b0;
    end else begin
      // bins of the model's prefix, then one CUT that closes without release
      int n = kinds.size();
      if (n == 0) ok = 1'b0;
      else if (kinds[n-1] != 2'd2 && got.size() != pic.mb_bins.size()) ok = 1'b0;
      else if (kinds[n-1] == 2'd2 && datas[n-1][8:7] != 2'b01) ok = 1'b0;
      for (int i = 0; i < got.size(); i++) begin
        if (i >= pic.mb_bins.size() || got[i] !== pic.mb_bins[i]) ok = 1'b0;
      end
    end

    if (ok) passed++;
    else begin
      failed++;
      $error("slot mode %0d failed", mode);
    end
  endtask

  initial begin
    int mbs;
    if (!$value$plusargs("mbs=%d", mbs)) mbs = MBS_DEFAULT;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < mbs; n++) begin
      int r;
      r = $urandom_range(0, 9);
      run_slot(r == 0 ? 1 : (r == 1 ? 2 : 0));
    end
    $display("tb_cabac_se: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
