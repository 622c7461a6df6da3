// =============================================================================
// tb_pre.sv : unit testbench of stage-1 ingest
// =============================================================================

package tb_pre_pkg;

  localparam int STREAMS = 8;

  // Source packet faults
  localparam int SRC_OK = 0;
  localparam int SRC_ONE_BEAT = 1;
  localparam int SRC_EARLY = 2;
  localparam int SRC_UNCLOSED = 3;
  localparam int SRC_OUTSIDE = 4;

  // Candidate group shapes
  localparam int GRP_OK = 0;
  localparam int GRP_COUNT_HIGH = 1;
  localparam int GRP_SHORT = 2;
  localparam int GRP_LONG = 3;
  localparam int GRP_HEADER_ONLY = 4;

  // ---------------------------------------------------------------------------
  // One source MB and what stage 2 must see of it
  // ---------------------------------------------------------------------------
  class pre_mb;
    int         n;
    int         stream;
    int         tag;
    int         x;
    int         y;
    bit         slice;
    int         qpd;
    int         width;
    int         height;
    bit         ptype;
    bit         drop;
    int         fault;
    int         early_at;
    int         extra;
    bit [ 63:0] pix      [48];

    bit         kept;
    bit         bad;
    int         ncand;
    bit [  6:0] flags;
    bit [113:0] hdr      [ 4];
    bit [127:0] pred     [ 4] [24];
    bit [  2:0] avail;

    function bit [63:0] descriptor();
      bit [63:0] d = '0;
      d[2:0]   = 3'(stream);
      d[7:4]   = 4'(tag);
      d[15:8]  = 8'(x);
      d[23:16] = 8'(y);
      d[24]    = slice;
      d[38:32] = 7'(qpd);
      return d;
    endfunction

    // Pixel (px, py) of 4x4 block blk, from the beat layout of the source packet
    function bit [127:0] block(int blk);
      bit [127:0] r;
      for (int py = 0; py < 4; py++) begin
        for (int px = 0; px < 4; px++) begin
          int beat;
          int lane;
          if (blk < 16) begin
            int row = (blk / 4) * 4 + py;
            int col = (blk % 4) * 4 + px;
            beat = 2 * row + col / 8;
            lane = col % 8;
          end else begin
            int comp = (blk - 16) / 4;
            int sub = (blk - 16) % 4;
            beat = 32 + 8 * comp + (sub / 2) * 4 + py;
            lane = (sub % 2) * 4 + px;
          end
          r[8*(4*py+px)+:8] = pix[beat][8*lane+:8];
        end
      end
      return r;
    endfunction
  endclass

  class pre_group;
    bit [127:0] beat[$];
  endclass

  // ---------------------------------------------------------------------------
  // Sequence of pictures and the pairing rules of the candidate stream
  // ---------------------------------------------------------------------------
  class pre_model;
    int       width        [STREAMS];
    int       height       [STREAMS];
    bit       ptype        [STREAMS];
    bit       disabled     [STREAMS];
    pre_mb    mbs          [      $];
    pre_group groups       [      $];
    pre_mb    kept         [      $];
    int       ev_ignored   [      $];
    int       ev_missing   [      $];
    int       ev_framing   [      $];
    int       ev_malformed [      $];
    int       dq_drops;
    int       stale_groups;

    static function bit [127:0] random_beat();
      return {$urandom(), $urandom(), $urandom(), $urandom()};
    endfunction

    function pre_group group(int stream, int tag, int x, int y, int shape, int count);
      pre_group g = new();
      bit [127:0] h = random_beat();
      int beats;
      h[2:0]   = 3'(stream);
      h[7:4]   = 4'(tag);
      h[15:8]  = 8'(x);
      h[23:16] = 8'(y);
      h[26:24] = 3'(count);
      g.beat.push_back(h);
      case (shape)
        GRP_OK:         beats = count * 25;
        GRP_COUNT_HIGH: beats = $urandom_range(0, 30);
        GRP_SHORT:      beats = count * 25 - 1 - $urandom_range(0, 20);
        GRP_LONG:       beats = count * 25 + 1 + $urandom_range(0, 3);
        default:        beats = (count == 0) ? 1 : 0;
      endcase
      repeat (beats) g.beat.push_back(random_beat());
      return g;
    endfunction

    function pre_mb new_mb(int stream, int tag, int x, int y);
      pre_mb m = new();
      m.n      = mbs.size();
      m.stream = stream;
      m.tag    = tag;
      m.x      = x;
      m.y      = y;
      m.slice  = ($urandom_range(0, 3) == 0);
      m.qpd    = $urandom_range(0, 127);
      m.width  = width[stream];
      m.height = height[stream];
      m.ptype  = ptype[stream];
      m.drop   = disabled[stream];
      foreach (m.pix[i]) m.pix[i] = {$urandom(), $urandom()};
      return m;
    endfunction

    function void add_picture(int stream, int tag);
      pre_mb prev = null;
      for (int y = 0; y < height[stream]; y++) begin
        for (int x = 0; x < width[stream]; x++) begin
          pre_mb m = new_mb(stream, tag, x, y);
          if (!(x == 0 && y == 0) && $urandom_range(0, 99) < 8) begin
            m.fault    = $urandom_range(SRC_ONE_BEAT, SRC_UNCLOSED);
            m.early_at = $urandom_range(3, 46);
            m.extra    = $urandom_range(1, 3);
          end

          // A repeat of the previous MB's group is stale
          if (prev != null && $urandom_range(0, 99) < 10) begin
            groups.push_back(group(stream, tag, prev.x, prev.y, GRP_OK, $urandom_range(0, 2)));
            stale_groups++;
          end

          // Most MBs get a group, some of them malformed
          if ($urandom_range(0, 99) < 92) begin
            int shape = GRP_OK;
            int count = $urandom_range(0, 4);
            int r = $urandom_range(0, 99);
            if (r < 4) shape = GRP_COUNT_HIGH;
            else if (r < 8) shape = GRP_SHORT;
            else if (r < 12) shape = GRP_LONG;
            else if (r < 14) shape = GRP_HEADER_ONLY;
            if (shape == GRP_COUNT_HIGH) count = $urandom_range(5, 7);
            if ((shape == GRP_SHORT || shape == GRP_LONG) && count == 0) count = 1;
            groups.push_back(group(stream, tag, x, y, shape, count));
          end
          mbs.push_back(m);
          prev = m;

          // A descriptor outside the picture, at the end of a row. No column lies past the
          // widest picture in the 8-bit field, so that picture gets none.
          if (x == width[stream] - 1 && width[stream] < 256 && $urandom_range(0, 99) < 15) begin
            pre_mb o = new_mb(stream, tag, width[stream] + $urandom_range(0, 2), y);
            o.slice = 1'b0;
            o.fault = SRC_OUTSIDE;
            mbs.push_back(o);
            groups.push_back(group(stream, tag, o.x, y, GRP_OK, 1));
          end
        end
      end
    endfunction

    // Outcome of every MB, in arrival order
    function void resolve();
      int last_tag [STREAMS];
      bit tag_valid[STREAMS];
      int head = 0;
      foreach (mbs[i]) begin
        pre_mb m = mbs[i];
        if (m.x == 0 && m.y == 0) begin
          last_tag[m.stream]  = m.tag;
          tag_valid[m.stream] = 1'b1;
        end
        if (m.fault == SRC_OUTSIDE && m.drop) m.fault = SRC_OK;
        m.bad  = (m.fault != SRC_OK);
        m.kept = !m.drop && m.fault != SRC_OUTSIDE;
        if (m.bad) begin
          ev_malformed.push_back(m.stream);
          if (!m.drop) dq_drops++;
        end

        // Every MB pairs, even one found malformed later; a dropped one only discards its group
        while (1) begin
          bit [127:0] h = groups[head].beat[0];
          int gs = h[2:0];
          int gt = h[7:4];
          int gx = h[15:8];
          int gy = h[23:16];
          int gc = h[26:24];
          int size = groups[head].beat.size();
          bit same = (gs == m.stream) && (gt == m.tag);
          bit earlier = (gy < m.y) || (gy == m.y && gx < m.x);
          if (same && gx == m.x && gy == m.y) begin
            if (!m.kept) begin
              // discarded
            end else if (gc == 0 && size == 1) begin
              // an empty group binds with no candidates and no flag
            end else if (gc >= 1 && gc <= 4 && size == 1 + 25 * gc) begin
              if (m.ptype) begin
                m.ncand = gc;
                for (int c = 0; c < gc; c++) begin
                  m.hdr[c] = {groups[head].beat[1+25*c][127:16], groups[head].beat[1+25*c][1:0]};
                  for (int b = 0; b < 24; b++) m.pred[c][b] = groups[head].beat[1+25*c+1+b];
                end
              end else begin
                m.flags[1] = 1'b1;
                ev_ignored.push_back(m.stream);
              end
            end else begin
              // wrong framing, in I and P pictures alike
              m.flags[0] = 1'b1;
              ev_framing.push_back(m.stream);
            end
            head++;
            break;
          end else if ((same && earlier) ||
                       (!same && tag_valid[gs] && ((last_tag[gs] - gt) & 15) <= 7)) begin
            head++;
          end else begin
            // only an MB that goes on to stage 2 sets CAND_MISSING
            if (m.kept) m.flags[0] = 1'b1;
            if (m.kept && !m.bad) ev_missing.push_back(m.stream);
            break;
          end
        end
        if (m.kept && !m.bad) kept.push_back(m);
      end
    endfunction
  endclass

endpackage

module tb_pre;
  import tb_pre_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // The reset pin falls once so that it acts at once, as the real one does
  initial #1 rst_n = 1'b0;

  logic         s_src_tvalid = 1'b0;
  logic         s_src_tready;
  logic [ 63:0] s_src_tdata = '0;
  logic         s_src_tlast = 1'b0;
  logic         s_cand_tvalid = 1'b0;
  logic         s_cand_tready;
  logic [127:0] s_cand_tdata = '0;
  logic         s_cand_tlast = 1'b0;
  logic         regs_dq_ready;
  logic         pre_desc_valid;
  logic         pre_desc_slice;
  logic         regs_rsp_valid = 1'b0;
  logic         regs_rsp_drop = 1'b0;
  logic [  1:0] regs_rsp_qid = '0;
  logic [  8:0] regs_rsp_width = '0;
  logic [  7:0] regs_rsp_height = '0;
  logic         regs_rsp_ptype = 1'b0;
  logic         pre_dq_drop;
  logic [  1:0] pre_dq_qid;
  logic [ 31:0] regs_last_tag = '0;
  logic [  7:0] regs_tag_valid = '0;
  logic         pre_s1_start;
  logic         pre_s1_slot;
  logic [  1:0] pre_s1_qid;
  logic [  7:0] pre_s1_mbx;
  logic [  7:0] pre_s1_mby;
  logic         pre_s1_slice;
  logic [  8:0] pre_s1_width;
  logic [  7:0] pre_s1_height;
  logic [  1:0] regs_ws_done = '0;
  logic [  1:0] nbr_fetch_done = '0;
  logic         pre_s2_valid;
  logic         pre_s2_slot;
  logic         pre_s2_slot_ws;
  logic [  1:0] pre_s2_qid;
  logic [  2:0] pre_s2_ncand;
  logic [  6:0] pre_s2_flags;
  logic [455:0] pre_s2_cand_hdr;
  logic         cost_s2_release = 1'b0;
  logic [  3:0] cost_src_blk = '0;
  logic [127:0] pre_src_l;
  logic [  4:0] inter_src_blk = '0;
  logic [127:0] pre_src_x;
  logic         inter_cand_rd = 1'b0;
  logic [  1:0] inter_cand_idx = '0;
  logic [  4:0] inter_cand_beat = '0;
  logic [127:0] pre_cand_data;
  logic         pre_ev_cand_ignored;
  logic         pre_ev_cand_missing;
  logic         pre_ev_cand_framing;
  logic         pre_ev_src_malformed;
  logic [  2:0] pre_ev_stream;
  logic         regs_abort_valid = 1'b0;
  logic [  2:0] regs_abort_stream = '0;
  logic [  3:0] regs_abort_tag = '0;
  logic         pre_abort_valid;
  logic [  2:0] pre_abort_stream;
  logic [  3:0] pre_abort_tag;
  logic         regs_abort_ack;
  logic         out_mk_hold = 1'b0;
  logic         pre_s2_abort;
  logic         cost_s2_drop = 1'b0;
  logic [  2:0] nbr_s1_avail = '0;
  logic [  3:0] cost_spp_blk = '0;
  logic [  3:0] pre_spp_m1;
  logic [  3:0] pre_spp_m2;
  logic         pre_spp_has2;
  logic [ 10:0] pre_spp_c1;
  logic [ 10:0] pre_spp_c2;

  // internal abort requests are taken at once
  assign regs_abort_ack = pre_abort_valid;

  tq_pre dut (.*);

  pre_model model;
  int errors = 0;
  int mbs_checked = 0;
  int spp_blocks = 0;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // ---------------------------------------------------------------------------
  // Register file and fetch units
  // ---------------------------------------------------------------------------
  bit [3:0] qid_free = 4'hF;
  bit [1:0] qid_of_slot[2];
  int ws_count[2];
  int fetch_count[2];
  bit room;
  int desc_seen = 0;
  int start_seen = 0;
  int kept_seen = 0;
  int dq_drops = 0;
  bit [3:0] bad_qids = '0;

  // Every accepted descriptor takes its entry in the response cycle
  assign regs_dq_ready = room && ($countones(qid_free) > 1 || (qid_free != 0 && !regs_rsp_valid));

  always @(posedge clk) begin
    room <= ($urandom_range(0, 99) < 85);
    regs_rsp_valid <= pre_desc_valid;
    if (pre_desc_valid && desc_seen >= model.mbs.size()) begin
      fail($sformatf("descriptor %0d beyond the expected ones", desc_seen));
      desc_seen++;
    end else if (pre_desc_valid) begin
      automatic pre_mb m = model.mbs[desc_seen];
      automatic int s = m.stream;
      desc_seen++;
      if (pre_desc_slice != (m.slice || (m.x == 0 && m.y == 0))) begin
        fail($sformatf("MB %0d descriptor slice start", m.n));
      end
      regs_rsp_drop   <= model.disabled[s];
      regs_rsp_width  <= 9'(model.width[s]);
      regs_rsp_height <= 8'(model.height[s]);
      regs_rsp_ptype  <= model.ptype[s];
      if (m.x == 0 && m.y == 0) begin
        regs_last_tag[4*s+:4] <= 4'(m.tag);
        regs_tag_valid[s]     <= 1'b1;
      end
      if (!model.disabled[s]) begin
        automatic int q = qid_free[0] ? 0 : qid_free[1] ? 1 : qid_free[2] ? 2 : 3;
        if (!qid_free[q]) fail("descriptor accepted with the queue full");
        qid_free[q]  <= 1'b0;
        regs_rsp_qid <= 2'(q);
        if (m.bad) bad_qids[q] <= 1'b1;
      end
    end

    if (pre_dq_drop) begin
      if (qid_free[pre_dq_qid] || !bad_qids[pre_dq_qid]) begin
        fail($sformatf("pre_dq_drop of entry %0d, which no malformed MB holds", pre_dq_qid));
      end
      qid_free[pre_dq_qid] <= 1'b1;
      bad_qids[pre_dq_qid] <= 1'b0;
      dq_drops++;
    end
    if (cost_s2_release) qid_free[pre_s2_qid] <= 1'b1;

    // Neighbor availability counts only in the cycle of pre_s1_start
    nbr_s1_avail <= 3'($urandom);

    if (pre_s1_start && desc_seen > model.mbs.size()) begin
      fail("pre_s1_start for a descriptor beyond the expected ones");
    end else if (pre_s1_start) begin
      automatic pre_mb m = model.mbs[desc_seen-1];
      m.avail = nbr_s1_avail;
      start_seen++;
      if (!m.kept || pre_s1_mbx != m.x || pre_s1_mby != m.y || pre_s1_width != m.width ||
          pre_s1_height != m.height || pre_s1_slice != (m.slice || (m.x == 0 && m.y == 0)) ||
          pre_s1_qid != regs_rsp_qid) begin
        fail($sformatf("MB %0d pre_s1_start fields", m.n));
      end
    end

    // Working-set and top fetches of random length
    for (int s = 0; s < 2; s++) begin
      if (pre_s1_start && pre_s1_slot == s) begin
        regs_ws_done[s]   <= 1'b0;
        nbr_fetch_done[s] <= 1'b0;
        ws_count[s]       <= $urandom_range(1, 40);
        fetch_count[s]    <= $urandom_range(1, 10);
      end else begin
        if (ws_count[s] == 1) regs_ws_done[s] <= 1'b1;
        if (fetch_count[s] == 1) nbr_fetch_done[s] <= 1'b1;
        if (ws_count[s] > 0) ws_count[s] <= ws_count[s] - 1;
        if (fetch_count[s] > 0) fetch_count[s] <= fetch_count[s] - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, in MB order per kind
  // ---------------------------------------------------------------------------
  task automatic expect_event(string name, int expected_size, int expected_stream);
    if (expected_size == 0) begin
      fail($sformatf("unexpected %s event", name));
    end else if (pre_ev_stream != 3'(expected_stream)) begin
      fail($sformatf("%s event for stream %0d, expected %0d", name, pre_ev_stream, expected_stream
           ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (pre_ev_cand_ignored) begin
        expect_event("CAND_IGNORED", model.ev_ignored.size(), model.ev_ignored[0]);
        void'(model.ev_ignored.pop_front());
      end
      if (pre_ev_cand_missing) begin
        expect_event("CAND_MISSING", model.ev_missing.size(), model.ev_missing[0]);
        void'(model.ev_missing.pop_front());
      end
      if (pre_ev_cand_framing) begin
        expect_event("CAND_FRAMING", model.ev_framing.size(), model.ev_framing[0]);
        void'(model.ev_framing.pop_front());
      end
      if (pre_ev_src_malformed) begin
        expect_event("SRC_MALFORMED", model.ev_malformed.size(), model.ev_malformed[0]);
        void'(model.ev_malformed.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream drivers with random gaps
  // ---------------------------------------------------------------------------
  task automatic send_source(bit [63:0] data, bit last);
    while ($urandom_range(0, 99) < 10) @(negedge clk);
    s_src_tvalid = 1'b1;
    s_src_tdata  = data;
    s_src_tlast  = last;
    #1;
    while (!s_src_tready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_src_tvalid = 1'b0;
    s_src_tdata  = {$urandom(), $urandom()};
  endtask

  bit source_done = 1'b0;

  task automatic source_driver();
    foreach (model.mbs[i]) begin
      pre_mb m = model.mbs[i];
      send_source(m.descriptor(), m.fault == SRC_ONE_BEAT);
      if (m.fault == SRC_ONE_BEAT) continue;
      for (int b = 0; b < 48; b++) begin
        if (m.fault == SRC_EARLY && b == m.early_at) begin
          send_source(m.pix[b], 1'b1);
          break;
        end
        send_source(m.pix[b], b == 47 && m.fault != SRC_UNCLOSED);
      end
      if (m.fault == SRC_UNCLOSED) begin
        for (int e = 0; e < m.extra; e++) send_source({$urandom(), $urandom()}, e == m.extra - 1);
      end
    end
    source_done = 1'b1;
  endtask

  bit cand_done = 1'b0;

  task automatic candidate_driver();
    foreach (model.groups[g]) begin
      for (int b = 0; b < model.groups[g].beat.size(); b++) begin
        while ($urandom_range(0, 99) < 10) @(negedge clk);
        s_cand_tvalid = 1'b1;
        s_cand_tdata  = model.groups[g].beat[b];
        s_cand_tlast  = (b == model.groups[g].beat.size() - 1);
        #1;
        while (!s_cand_tready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_cand_tvalid = 1'b0;
      end
    end
    cand_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stage 2: every kept MB, its buffers and its candidates
  // ---------------------------------------------------------------------------
  task automatic stage2(int first = 0);
    for (int i = first; i < model.kept.size(); i++) begin
      pre_mb m = model.kept[i];
      while (!pre_s2_valid) @(negedge clk);
      repeat ($urandom_range(
          0, 60
      )) begin
        @(negedge clk);
        if (!pre_s2_valid) fail("pre_s2_valid fell before the release");
      end
      if (pre_s2_ncand !== 3'(m.ncand)) begin
        fail($sformatf(
             "MB %0d (%0d,%0d) ncand %0d, expected %0d", m.n, m.x, m.y, pre_s2_ncand, m.ncand));
      end
      if (pre_s2_flags !== m.flags) begin
        fail($sformatf("MB %0d flags %0h, expected %0h", m.n, pre_s2_flags, m.flags));
      end
      for (int c = 0; c < m.ncand; c++) begin
        if (pre_s2_cand_hdr[114*c+:114] !== m.hdr[c]) fail($sformatf("MB %0d header %0d", m.n, c));
      end
      for (int b = 0; b < 24; b++) begin
        cost_src_blk  = 4'(b);
        inter_src_blk = 5'(b);
        #1;
        if (b < 16 && pre_src_l !== m.block(b))
          fail($sformatf("MB %0d pre_src_l block %0d", m.n, b));
        if (pre_src_x !== m.block(b)) fail($sformatf("MB %0d pre_src_x block %0d", m.n, b));
      end
      // SPP ranking of each luma block, against the reference
      for (int b = 0; b < 16; b++) begin
        tq_spp_ref_pkg::spp_rank e;
        byte unsigned px[16];
        bit [127:0] blk = m.block(b);
        for (int i = 0; i < 16; i++) px[i] = blk[8*i+:8];
        e = tq_spp_ref_pkg::spp_ref::rank(px, b, m.avail);
        cost_spp_blk = 4'(b);
        #1;
        if (pre_spp_m1 !== 4'(e.m1) || pre_spp_c1 !== 11'(e.c1) || pre_spp_has2 !== e.has2 ||
            pre_spp_m2 !== 4'(e.m2) || pre_spp_c2 !== 11'(e.c2)) begin
          fail($sformatf("MB %0d SPP block %0d: got %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                         m.n, b, pre_spp_m1, pre_spp_c1, pre_spp_m2, pre_spp_c2, e.m1, e.c1, e.m2,
                         e.c2));
        end
        spp_blocks++;
      end
      for (int c = 0; c < m.ncand; c++) begin
        for (int b = 0; b < 24; b++) begin
          @(negedge clk);
          inter_cand_rd   = 1'b1;
          inter_cand_idx  = 2'(c);
          inter_cand_beat = 5'(b);
          @(negedge clk);
          inter_cand_rd = 1'b0;
          if (pre_cand_data !== m.pred[c][b]) begin
            fail($sformatf("MB %0d candidate %0d beat %0d", m.n, c, b));
          end
        end
      end
      @(negedge clk);
      mbs_checked++;
      cost_s2_release = 1'b1;
      @(negedge clk);
      cost_s2_release = 1'b0;
      kept_seen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Two aborts back to back on one stream
  // ---------------------------------------------------------------------------
  int abort_requests = 0;

  always @(posedge clk) begin
    if (rst_n && pre_abort_valid && regs_abort_ack) abort_requests++;
  end

  task automatic send_group(pre_group g);
    for (int b = 0; b < g.beat.size(); b++) begin
      s_cand_tvalid = 1'b1;
      s_cand_tdata  = g.beat[b];
      s_cand_tlast  = (b == g.beat.size() - 1);
      #1;
      while (!s_cand_tready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_cand_tvalid = 1'b0;
    end
  endtask

  task automatic send_mb(pre_mb m);
    send_source(m.descriptor(), 1'b0);
    for (int b = 0; b < 48; b++) send_source(m.pix[b], b == 47);
  endtask

  task automatic pulse_abort(int stream, int tag);
    regs_abort_valid  = 1'b1;
    regs_abort_stream = 3'(stream);
    regs_abort_tag    = 4'(tag);
    @(negedge clk);
    regs_abort_valid = 1'b0;
  endtask

  // Picture 5 of stream 7 is aborted after two MBs, and then the older picture 4. The last two
  // MBs of picture 5 must be discarded without a queue entry or an event, and picture 6 runs.
  task automatic test_second_abort();
    int first = model.kept.size();
    int descs = desc_seen;
    int requests = abort_requests;
    pre_mb late[2];
    for (int x = 0; x < 2; x++) begin
      pre_mb m = model.new_mb(7, 5, x, 0);
      m.slice = 1'b0;
      m.kept  = 1'b1;
      model.mbs.push_back(m);
      model.kept.push_back(m);
    end
    // the group left on the input by the random part is stale for this picture
    fork
      for (int x = 0; x < 2; x++) send_mb(model.kept[first+x]);
      begin
        wait (cand_done);
        @(negedge clk);
        for (int x = 0; x < 2; x++) send_group(model.group(7, 5, x, 0, GRP_OK, 0));
      end
      stage2(first);
    join
    pulse_abort(7, 5);
    pulse_abort(7, 4);
    for (int x = 2; x < 4; x++) late[x-2] = model.new_mb(7, 5, x, 0);
    fork
      for (int x = 0; x < 2; x++) send_mb(late[x]);
      for (int x = 2; x < 4; x++) send_group(model.group(7, 5, x, 0, GRP_OK, 0));
    join
    repeat (20) @(negedge clk);
    if (desc_seen != descs + 2) fail("late MB of the aborted picture passed to the queue");
    if (abort_requests != requests) fail("abort request for the late MBs of an aborted picture");
    first = model.kept.size();
    for (int x = 0; x < 4; x++) begin
      pre_mb m = model.new_mb(7, 6, x, 0);
      m.kept = 1'b1;
      model.mbs.push_back(m);
      model.kept.push_back(m);
    end
    fork
      for (int x = 0; x < 4; x++) send_mb(model.kept[first+x]);
      for (int x = 0; x < 4; x++) send_group(model.group(7, 6, x, 0, GRP_OK, 0));
      stage2(first);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Misplaced MBs that no group names
  // ---------------------------------------------------------------------------
  // A misplaced MB is started, flagged and dropped without waiting for a group, and it raises
  // its abort one cycle after its descriptor, for the open picture or else its own.
  task automatic send_stray(pre_mb m, int abort_stream, int abort_tag);
    int descs = desc_seen;
    m.slice = 1'b0;
    m.kept  = 1'b1;
    m.bad   = 1'b1;
    model.mbs.push_back(m);
    model.ev_malformed.push_back(m.stream);
    model.dq_drops++;
    fork
      send_mb(m);
      begin
        do @(posedge clk); while (!pre_desc_valid);
        if (pre_abort_valid) fail("misplaced descriptor raised its abort in its own cycle");
        @(posedge clk);
        if (!pre_abort_valid || pre_abort_stream != 3'(abort_stream) ||
            pre_abort_tag != 4'(abort_tag)) begin
          fail($sformatf("no abort request for stream %0d tag %0d after a misplaced descriptor",
                         abort_stream, abort_tag));
        end
      end
    join
    for (int i = 0; i < 200 && !(dut.src_state_q == 0 && dut.slot_drain_q == 2'b00); i++)
      @(negedge clk);
    if (dut.src_state_q != 0) fail("misplaced MB still waits for a group");
    if (desc_seen != descs + 1) fail("misplaced descriptor not taken");
  endtask

  task automatic test_stray();
    int first;

    // Stray MB of the closed picture 6 of stream 7, with no group sent
    send_stray(model.new_mb(7, 6, 1, 0), 7, 6);

    // The source goes on with the next picture
    first = model.kept.size();
    for (int x = 0; x < 4; x++) begin
      pre_mb m = model.new_mb(7, 7, x, 0);
      m.kept = 1'b1;
      model.mbs.push_back(m);
      model.kept.push_back(m);
    end
    fork
      for (int x = 0; x < 4; x++) send_mb(model.kept[first+x]);
      for (int x = 0; x < 4; x++) send_group(model.group(7, 7, x, 0, GRP_OK, 0));
      stage2(first);
    join

    // Stray MB of stream 6 while the head group is of a picture of stream 5 that has not
    // started, which an MB that goes on would count as missing
    send_group(model.group(5, 0, 0, 0, GRP_OK, 0));
    repeat (4) @(negedge clk);
    send_stray(model.new_mb(6, 3, 2, 0), 6, 3);

    // The waiting group binds to the first MB of its picture
    first = model.kept.size();
    for (int x = 0; x < 4; x++) begin
      pre_mb m = model.new_mb(5, 0, x, 0);
      m.kept = 1'b1;
      model.mbs.push_back(m);
      model.kept.push_back(m);
    end
    fork
      for (int x = 0; x < 4; x++) send_mb(model.kept[first+x]);
      for (int x = 1; x < 4; x++) send_group(model.group(5, 0, x, 0, GRP_OK, 0));
      stage2(first);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    automatic int order[$] = '{0, 1, 2, 0, 3, 1, 4, 0, 2, 3, 0, 1, 3, 0};
    int next_tag[STREAMS];
    model = new();
    model.width    = '{4, 5, 4, 6, 256, 4, 4, 4};
    model.height   = '{2, 2, 1, 2, 2, 1, 1, 1};
    model.ptype    = '{1, 0, 1, 1, 1, 1, 1, 1};
    model.disabled = '{0, 0, 1, 0, 0, 0, 0, 0};
    foreach (next_tag[s]) next_tag[s] = $urandom_range(0, 15);
    foreach (order[p]) begin
      model.add_picture(order[p], next_tag[order[p]]);
      next_tag[order[p]] = (next_tag[order[p]] + 1) % 16;
    end
    // A group no MB takes, so the last MB's pairing ends
    model.groups.push_back(model.group(7, 0, 0, 0, GRP_OK, 0));
    model.resolve();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      source_driver();
      candidate_driver();
      stage2();
    join_any
    wait (source_done && kept_seen == model.kept.size() && dut.src_state_q == 0);
    repeat (50) @(negedge clk);
    test_second_abort();
    repeat (50) @(negedge clk);
    test_stray();
    repeat (50) @(negedge clk);

    if (pre_s2_valid) fail("stage 2 offered an MB beyond the expected ones");
    if (desc_seen != model.mbs.size()) fail("descriptors missing");
    if (dq_drops != model.dq_drops)
      fail($sformatf("%0d queue drops, expected %0d", dq_drops, model.dq_drops));
    if (model.ev_ignored.size() + model.ev_missing.size() + model.ev_framing.size() +
        model.ev_malformed.size() != 0) begin
      fail("events missing");
    end
    $display(
        "tb_pre: %0d MBs, %0d kept, %0d starts, %0d groups with %0d stale, %0d queue drops, %0d SPP blocks",
        model.mbs.size(), kept_seen, start_seen, model.groups.size(), model.stale_groups, dq_drops,
        spp_blocks);
    $display("tb_pre: %0d passed, %0d failed", (errors == 0) ? mbs_checked : 0, errors);
    if (errors != 0) $fatal(1, "tb_pre: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (300000) @(posedge clk);
    $fatal(1, "tb_pre: watchdog expired");
  end

endmodule
