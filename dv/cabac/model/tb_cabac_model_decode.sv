// =============================================================================
// tb_cabac_model_decode.sv : coder model output decoded by ffmpeg
// =============================================================================

module tb_cabac_model_decode;
  import tq_model_pkg::*;
  import tq_cabac_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int shown;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (shown < 30) $display("ERROR: %s", what);
      shown++;
    end
  endfunction

  function automatic int urange(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures of one stream
  // ---------------------------------------------------------------------------
  class frame;
    int width;
    int height;
    byte unsigned y[];
    byte unsigned cb[];
    byte unsigned cr[];

    function new(int width, int height);
      this.width = width;
      this.height = height;
      y = new[256 * width * height];
      cb = new[64 * width * height];
      cr = new[64 * width * height];
    endfunction

    static function int clamp(int value, int high);
      return value < 0 ? 0 : (value > high ? high : value);
    endfunction

    function int luma(int x, int y_pos);
      return y[clamp(y_pos, 16 * height - 1) * 16 * width + clamp(x, 16 * width - 1)];
    endfunction

    function int chroma(int comp, int x, int y_pos);
      int at = clamp(y_pos, 8 * height - 1) * 8 * width + clamp(x, 8 * width - 1);
      return comp == 0 ? cb[at] : cr[at];
    endfunction
  endclass

  class clip;
    string path;
    int width;
    int height;
    int frames;
    byte unsigned data[$];

    function bit load(string path, int width, int height);
      int fd;
      int value;
      this.path = path;
      this.width = width;
      this.height = height;
      fd = $fopen(path, "rb");
      if (fd == 0) return 0;
      value = $fgetc(fd);
      while (value >= 0) begin
        data.push_back(8'(value));
        value = $fgetc(fd);
      end
      $fclose(fd);
      frames = data.size() / (width * height * 3 / 2);
      return frames > 0;
    endfunction

    function void fill(tq_mb_in mb, int n);
      int base = (n % frames) * width * height * 3 / 2;
      int cb_base = base + width * height;
      int cr_base = cb_base + width * height / 4;
      for (int r = 0; r < 16; r++)
        for (int c = 0; c < 16; c++) mb.y[16*r+c] = data[base+(16*mb.mby+r)*width+16*mb.mbx+c];
      for (int r = 0; r < 8; r++)
        for (int c = 0; c < 8; c++) begin
          mb.cb[8*r+c] = data[cb_base+(8*mb.mby+r)*(width/2)+8*mb.mbx+c];
          mb.cr[8*r+c] = data[cr_base+(8*mb.mby+r)*(width/2)+8*mb.mbx+c];
        end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Integer motion search
  // ---------------------------------------------------------------------------
  // Four candidates, one of each shape. Each partition takes the least SAD
  // over the window, a tie going to the shorter vector. Luma is fetched at the
  // integer vector and chroma is interpolated as the standard does.
  function automatic void part_rect(int shape, int part, output int x, output int y,
                                    output int w, output int h);
    case (shape)
      0: begin x = 0; y = 0; w = 16; h = 16; end
      1: begin x = 0; y = 8 * part; w = 16; h = 8; end
      2: begin x = 8 * part; y = 0; w = 8; h = 16; end
      default: begin x = 8 * (part % 2); y = 8 * (part / 2); w = 8; h = 8; end
    endcase
  endfunction

  function automatic void estimate(tq_mb_in mb, frame ref_pic, int range);
    int side = 2 * range + 1;
    int sad4[16][];
    for (int b = 0; b < 16; b++) begin
      sad4[b] = new[side * side];
      for (int dy = -range; dy <= range; dy++)
        for (int dx = -range; dx <= range; dx++) begin
          int sad = 0;
          for (int r = 0; r < 4; r++)
            for (int c = 0; c < 4; c++) begin
              int x = 4 * (b % 4) + c;
              int y = 4 * (b / 4) + r;
              int s = mb.y[16*y+x];
              int p = ref_pic.luma(16 * mb.mbx + x + dx, 16 * mb.mby + y + dy);
              sad += s > p ? s - p : p - s;
            end
          sad4[b][(dy+range)*side+dx+range] = sad;
        end
    end

    mb.ncand = 4;
    for (int k = 0; k < 4; k++) begin
      int parts = k == 0 ? 1 : (k == 3 ? 4 : 2);
      mb.shape[k] = k;
      for (int p = 0; p < 4; p++) begin
        mb.mvx[k][p] = 0;
        mb.mvy[k][p] = 0;
      end
      for (int p = 0; p < parts; p++) begin
        int px, py, pw, ph;
        int best = -1;
        int best_len = 0;
        int bdx = 0;
        int bdy = 0;
        part_rect(k, p, px, py, pw, ph);
        for (int dy = -range; dy <= range; dy++)
          for (int dx = -range; dx <= range; dx++) begin
            int sad = 0;
            int len = (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
            for (int b = 0; b < 16; b++)
              if (4 * (b % 4) >= px && 4 * (b % 4) < px + pw && 4 * (b / 4) >= py
                  && 4 * (b / 4) < py + ph)
                sad += sad4[b][(dy+range)*side+dx+range];
            if (best < 0 || sad < best || (sad == best && len < best_len)) begin
              best = sad;
              best_len = len;
              bdx = dx;
              bdy = dy;
            end
          end
        mb.mvx[k][p] = 4 * bdx;
        mb.mvy[k][p] = 4 * bdy;
        for (int r = py; r < py + ph; r++)
          for (int c = px; c < px + pw; c++)
            mb.py[k][16*r+c] = 8'(ref_pic.luma(16 * mb.mbx + c + bdx, 16 * mb.mby + r + bdy));
        for (int comp = 0; comp < 2; comp++)
          for (int r = py / 2; r < (py + ph) / 2; r++)
            for (int c = px / 2; c < (px + pw) / 2; c++) begin
              int mvx = 4 * bdx;
              int mvy = 4 * bdy;
              int xi = 8 * mb.mbx + c + (mvx >>> 3);
              int yi = 8 * mb.mby + r + (mvy >>> 3);
              int xf = mvx & 7;
              int yf = mvy & 7;
              int value = ((8 - xf) * (8 - yf) * ref_pic.chroma(comp, xi, yi)
                           + xf * (8 - yf) * ref_pic.chroma(comp, xi + 1, yi)
                           + (8 - xf) * yf * ref_pic.chroma(comp, xi, yi + 1)
                           + xf * yf * ref_pic.chroma(comp, xi + 1, yi + 1) + 32) >> 6;
              if (comp == 0) mb.pcb[k][8*r+c] = 8'(value);
              else mb.pcr[k][8*r+c] = 8'(value);
            end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  tq_model md;
  tqc_coder_model coder;
  clip clips[8];
  tqc_h264_writer writers[8];
  tqc_decode_check decode[8];
  frame refs[8];
  int frame_num[8];
  int next_tag[8];
  int slices_sent;
  int pictures_sent;
  int mbs_sent;
  longint picture_mbs[$];
  int picture_stream[$];

  // entries of the picture being sent, pushed as the queue has room
  tqc_entry_t pending[$];

  function automatic void feed_entries(int stream);
    while (pending.size() > 0 && coder.queue_level(stream) < 4) begin
      int result = coder.push(stream, pending.pop_front());
      check(result == 0, $sformatf("push to stream %0d rejected with flag %0d", stream, result));
    end
  endfunction

  // One picture of one stream through Tambaqui-MD's model and the coder model.
  // A fault other than FAULT_NONE breaks the picture, so it neither decodes
  // nor serves as a reference, and its entries are pushed only when the coder
  // waits for them.
  localparam int FAULT_NONE      = 0;
  localparam int FAULT_FIRST_MB  = 1;  // second slice's entry names another first MB
  localparam int FAULT_NO_HEADER = 2;  // no entry, then an APB abort and a marker
  localparam int FAULT_TRUNCATE  = 3;  // only the first half of the MBs is sent
  localparam int FAULT_FRAMING   = 4;  // third record ends at beat 20, none follows
  localparam int FAULT_MARKER    = 5;  // abort marker after the third record
  // Both entries of a faulty picture are queued at its first wait, so a cut
  // before the second slice also discards an entry.

  bit cut_pics[int];
  int type_count[8];

  function automatic void send_picture(int stream, int n, bit p_pic, int qp, int slice_pct,
                                       int qp_spread, int fault = FAULT_NONE);
    clip c = clips[stream];
    int width = c.width / 16;
    int height = c.height / 16;
    int tag = next_tag[stream];
    tq_bank_cfg cfg = new();
    tq_mb_in mbs[$];
    bit starts[$];
    frame recon = new(width, height);
    int slice_count = 0;
    bit idr = n == 0;

    next_tag[stream] = (tag + 1) % 16;
    cfg.load_defaults(0);
    cfg.width_mbs = width;
    cfg.height_mbs = height;
    cfg.pic_qp = qp;
    cfg.pic_type = p_pic;
    cfg.cb_qp_offset = 0;
    cfg.cr_qp_offset = 0;

    // MBs, slices and QP deltas
    for (int i = 0; i < width * height; i++) begin
      tq_mb_in mb = new();
      bit start = i == 0 || i == (width * height) / 2 || urange(0, 99) < slice_pct;
      if (fault != FAULT_NONE) start = i == 0 || i == width + 1;
      mb.stream = stream;
      mb.tag = tag;
      mb.mbx = i % width;
      mb.mby = i / width;
      mb.slice_start = start;
      mb.qp_delta = qp_spread > 0 ? urange(-qp_spread, qp_spread) : 0;
      mb.ncand = 0;
      for (int k = 0; k < 4; k++) mb.shape[k] = 0;
      c.fill(mb, n);
      if (p_pic) estimate(mb, refs[stream], 6);
      mbs.push_back(mb);
      starts.push_back(start);
      if (start) slice_count++;
    end

    // slice headers
    pending.delete();
    begin
      int seen = 0;
      foreach (mbs[i])
        if (starts[i]) begin
          int slice_qp = urange(0, 99) < 30 ? urange(0, 51) : qp;
          seen++;
          pending.push_back(writers[stream].slice(p_pic, idr, frame_num[stream], mbs[i].mbx,
                                                  mbs[i].mby, slice_qp, urange(0, 2), tag,
                                                  seen == slice_count));
        end
    end
    if (fault == FAULT_FIRST_MB) pending[1].first_x++;
    if (fault != FAULT_NONE) begin
      if (fault != FAULT_NO_HEADER) cut_pics[16*stream+tag] = 1;
      if (fault == FAULT_FRAMING || fault == FAULT_MARKER) while (mbs.size() > 3) mbs.pop_back();
    end else begin
      frame_num[stream] = idr ? 1 : frame_num[stream] + 1;
      slices_sent += slice_count;
      pictures_sent++;
      picture_mbs.push_back(width * height);
      picture_stream.push_back(stream);
    end

    // records
    foreach (mbs[i]) begin
      tq_mb_out out = md.process(mbs[i], cfg, 0, 0, 0, mbs[i].ncand);
      bit tl[$];
      int wait_stream, wait_tag;
      for (int b = 0; b < 56; b++) tl.push_back(b == 55);
      check(out.rec.size() == 56 && out.pix.size() == 25,
            $sformatf("Tambaqui-MD model gave %0d record and %0d pixel beats", out.rec.size(),
                      out.pix.size()));
      if (fault == FAULT_FRAMING && i == 2) begin
        while (out.rec.size() > 21) void'(out.rec.pop_back());
        tl[20] = 1;
      end
      if (fault == FAULT_TRUNCATE && i == mbs.size() / 2 + 1) break;
      type_count[out.rec[0][38:36]]++;
      if (fault == FAULT_NONE && urange(0, 1) == 0) feed_entries(stream);
      coder.record(out.rec, tl);
      if (coder.is_waiting(wait_stream, wait_tag)) begin
        check(wait_stream == stream && wait_tag == tag && (pending.size() > 0
              || fault == FAULT_NO_HEADER), $sformatf("coder model waits on stream %0d tag %0d",
                                                      wait_stream, wait_tag));
        if (fault == FAULT_NO_HEADER) begin
          coder.apb_abort(stream, tag);
          check(!coder.is_waiting(wait_stream, wait_tag), "APB abort did not end the wait");
        end else begin
          feed_entries(stream);
        end
      end
      for (int r = 0; r < 16; r++)
        for (int x = 0; x < 16; x++)
          recon.y[(16*mbs[i].mby+r)*16*width+16*mbs[i].mbx+x] = out.pix[1+r][8*x+:8];
      for (int pair = 0; pair < 4; pair++)
        for (int half = 0; half < 2; half++)
          for (int x = 0; x < 8; x++) begin
            int at = (8 * mbs[i].mby + 2 * pair + half) * 8 * width + 8 * mbs[i].mbx + x;
            recon.cb[at] = out.pix[17+pair][64*half+8*x+:8];
            recon.cr[at] = out.pix[21+pair][64*half+8*x+:8];
          end
    end
    if (fault == FAULT_MARKER) begin
      bit [127:0] abort_marker[$];
      bit tl[$];
      abort_marker.push_back({119'd0, tag[3:0], stream[2:0], 2'd1});
      tl.push_back(1'b1);
      coder.record(abort_marker, tl);
    end
    if (fault == FAULT_NO_HEADER) begin
      bit [127:0] abort_marker[$];
      bit tl[$];
      check(coder.err == 0, $sformatf("APB abort before the start raised ERR 0x%03h",
                                      coder.err));
      check(coder.push(stream, pending[0]) == 1 && coder.err == 2,
            "a push with the aborted tag was not rejected with PUSH_DISCARD");
      abort_marker.push_back({119'd0, tag[3:0], stream[2:0], 2'd1});
      tl.push_back(1'b1);
      coder.err = 0;
      coder.record(abort_marker, tl);
      check(coder.err == 0, $sformatf("marker after the APB abort raised ERR 0x%03h", coder.err));
      check(coder.push(stream, pending[0]) == 1, "the marker reopened the aborted tag");
      coder.err = 0;
    end
    if (fault != FAULT_NONE) return;
    check(pending.size() == 0, $sformatf("stream %0d tag %0d: %0d entries never taken", stream,
                                         tag, pending.size()));
    refs[stream] = recon;
    decode[stream].add_frame(recon.y, recon.cb, recon.cr);
    mbs_sent += width * height;
  endfunction

  // ---------------------------------------------------------------------------
  // Push rules on a model of their own
  // ---------------------------------------------------------------------------
  // Random fields out of range, a full queue, and a marker that closes the
  // queued picture before it starts.
  function automatic void push_checks(int rounds);
    tqc_coder_model m = new();
    tqc_h264_writer w = new(5, 4);
    for (int round = 0; round < rounds; round++) begin
      int stream = urange(0, 7);
      int tag = urange(0, 15);
      int field = urange(0, 7);
      tqc_entry_t e = w.slice(1, 0, 1, 0, 0, 30, 1, tag, 1);
      tqc_entry_t bad = e.copy();
      bit [127:0] abort_marker[$];
      bit tl[$];
      case (field)
        0: bad.hdr_bits = urange(0, 1) ? 8 : 1025;
        1: bad.slice_qp = urange(52, 63);
        2: bad.init_idc = 3;
        3: bad.width = urange(0, 1) ? urange(0, 3) : urange(257, 511);
        4: bad.height = urange(0, 1) ? 0 : urange(145, 255);
        5: bad.first_x = urange(bad.width, 255);
        6: bad.first_y = urange(bad.height, 255);
        default: bad.slice_type = urange(2, 3);
      endcase
      m.err = 0;
      check(m.push(stream, bad) == 2 && m.err == 11'h004 && m.queue_level(stream) == 0,
            $sformatf("field %0d out of range: push not rejected with BAD_PARAM", field));
      for (int k = 0; k < 4; k++) check(m.push(stream, e) == 0, "push to a free queue rejected");
      m.err = 0;
      check(m.push(stream, e) == TQC_E_QUEUE_FULL && m.err == 11'h001,
            "fifth push not rejected with QUEUE_FULL");
      abort_marker.push_back({119'd0, tag[3:0], stream[2:0], 2'd1});
      tl.push_back(1'b1);
      m.err = 0;
      m.record(abort_marker, tl);
      check(m.queue_level(stream) == 0 && m.err == 11'h010 && m.nals.size() == 0,
            "marker before the start did not discard the queued entries");
      m.err = 0;
      check(m.push(stream, e) == TQC_E_PUSH_DISCARD && m.err == 11'h002,
            "push with the closed tag not rejected with PUSH_DISCARD");
      m.reset();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  function automatic void check_units();
    int pic_index = 0;
    longint bin_total = 0;
    longint bytes = 0;
    int units = 0;
    int cut_units = 0;
    foreach (coder.nals[i]) begin
      tqc_nal_t nal = coder.nals[i];
      int zeros = 0;
      bit escaped = 1;
      if (cut_pics.exists(16 * nal.stream + nal.tag)) begin
        check(nal.discard == nal.eop && (nal.discard || nal.may_drop), $sformatf(
              "unit %0d of cut picture stream %0d tag %0d: eop %0d discard %0d may_drop %0d", i,
              nal.stream, nal.tag, nal.eop, nal.discard, nal.may_drop));
        if (nal.discard) cut_units++;
        continue;
      end
      units++;
      check(!nal.discard && !nal.may_drop, $sformatf("unit %0d is marked discard", i));
      check(nal.data.size() > 5 && nal.data[0] == 0 && nal.data[1] == 0 && nal.data[2] == 0
            && nal.data[3] == 1, $sformatf("unit %0d does not start with a start code", i));
      for (int k = 4; k < nal.data.size(); k++) begin
        if (zeros >= 2 && nal.data[k] <= 3 && nal.data[k] != 3) escaped = 0;
        if (zeros >= 2 && nal.data[k] == 3) zeros = 0;
        else zeros = nal.data[k] == 0 ? zeros + 1 : 0;
      end
      check(escaped && nal.data[nal.data.size()-1] != 0,
            $sformatf("unit %0d carries a start code emulation", i));
      bin_total += nal.bin_count;
      bytes += nal.data.size() - 4;
      if (nal.eop) begin
        if (pic_index < picture_mbs.size()) begin
          check(nal.stream == picture_stream[pic_index], $sformatf(
                "picture %0d ended on stream %0d, sent on %0d", pic_index, nal.stream,
                picture_stream[pic_index]));
          check(3 * bin_total <= 32 * bytes + 288 * picture_mbs[pic_index], $sformatf(
                "picture %0d: %0d bins in %0d bytes break the bin-count limit", pic_index, bin_total,
                bytes));
        end
        pic_index++;
        bin_total = 0;
        bytes = 0;
      end
      decode[nal.stream].add_bytes(nal.data);
    end
    check(units == slices_sent, $sformatf("%0d units for %0d slices", units, slices_sent));
    check(pic_index == pictures_sent, $sformatf("%0d pictures ended, %0d sent", pic_index,
                                                pictures_sent));
    check(cut_units == cut_pics.num(), $sformatf("%0d cut pictures ended, %0d cut",
                                                  cut_units, cut_pics.num()));
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string dir = "build/clips";
    string run_dir = "build/cabac_model_decode";
    string names[8] = '{"testsrc2_64x48", "testsrc2_96x32", "mandelbrot_96x32",
                        "mandelbrot_80x64", "noise_80x64", "noise_64x48", "testsrc2_64x48",
                        "mandelbrot_80x64"};
    int sizes[8][2] = '{'{64, 48}, '{96, 32}, '{96, 32}, '{80, 64}, '{80, 64}, '{64, 48},
                        '{64, 48}, '{80, 64}};
    int qps[3] = '{22, 30, 38};
    int pics = 3;
    int slice_pct = 15;
    bit loaded = 1;

    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("RUNDIR=%s", run_dir));
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("SLICES=%d", slice_pct));

    if ($system({"mkdir -p ", run_dir}) != 0) check(0, {"cannot make ", run_dir});
    md = new();
    coder = new();
    for (int s = 0; s < 8; s++) begin
      int w = sizes[s][0];
      int h = sizes[s][1];
      clips[s] = new();
      if (!clips[s].load({dir, "/", names[s], ".yuv"}, w, h)) begin
        check(0, $sformatf("clip %s/%s.yuv could not be read", dir, names[s]));
        loaded = 0;
        continue;
      end
      writers[s] = new(w / 16, h / 16, 0, 0);
      decode[s] = new($sformatf("%s/stream%0d", run_dir, s), w / 16, h / 16);
      begin
        byte unsigned ps[$];
        writers[s].sps(ps);
        decode[s].add_bytes(ps);
        writers[s].pps(ps);
        decode[s].add_bytes(ps);
      end
      frame_num[s] = 0;
      next_tag[s] = urange(0, 15);
    end

    push_checks(50);

    if (loaded) begin
      // eight streams, interleaved by picture
      for (int n = 0; n < pics; n++)
        for (int s = 0; s < 8; s++) begin
          bit p_pic = n > 0 && !(s >= 6 && n == 2);
          int qp = qps[(s + n) % 3];
          int spread = (s + n) % 2 == 0 ? 0 : 6;
          send_picture(s, n, p_pic, qp, slice_pct, spread);
        end
      check(coder.err == 0, $sformatf("coder model raised ERR 0x%03h", coder.err));

      // wrong first MB in the second slice, then three clean pictures
      coder.err = 0;
      send_picture(0, pics, 1, 30, 0, 0, FAULT_FIRST_MB);
      check(coder.err == 11'h0B0, $sformatf("wrong first MB raised ERR 0x%03h, not 0x0B0",
                                            coder.err));
      coder.err = 0;
      for (int k = 1; k <= 3; k++) send_picture(0, pics + k, 1, qps[k%3], slice_pct, 0);

      // slice start with no entry, ended by an APB abort; other streams go on
      send_picture(3, pics, 1, 30, 0, 0, FAULT_NO_HEADER);
      send_picture(1, pics, 1, 38, slice_pct, 3);
      send_picture(3, pics + 1, 1, 22, slice_pct, 0);

      // a picture that never ends, cut by the next one
      send_picture(5, pics, 1, 30, 0, 0, FAULT_TRUNCATE);
      send_picture(6, pics, 1, 30, slice_pct, 0);
      check(coder.err == 11'h0A0, $sformatf("unfinished picture raised ERR 0x%03h, not 0x0A0",
                                            coder.err));
      coder.err = 0;
      send_picture(5, pics + 1, 0, 38, slice_pct, 0);
      check(coder.err == 0, $sformatf("clean pictures after the faults raised ERR 0x%03h",
                                      coder.err));

      // a record cut short by TLAST, and an abort marker in mid-picture
      send_picture(2, pics, 1, 30, 0, 0, FAULT_FRAMING);
      check(coder.err == 11'h070, $sformatf("early TLAST raised ERR 0x%03h, not 0x070",
                                            coder.err));
      coder.err = 0;
      send_picture(2, pics + 1, 1, 22, slice_pct, 0);
      send_picture(7, pics, 1, 30, 0, 0, FAULT_MARKER);
      check(coder.err == 11'h030, $sformatf("abort marker raised ERR 0x%03h, not 0x030",
                                            coder.err));
      coder.err = 0;
      send_picture(7, pics + 1, 1, 38, slice_pct, 0);
      check(coder.err == 0, $sformatf("clean pictures after the cuts raised ERR 0x%03h",
                                      coder.err));

      $display("sent %0d pictures, %0d slices, %0d MBs; model coded %0d MBs, %0d skipped",
               pictures_sent, slices_sent, mbs_sent, coder.mbs_coded, coder.mbs_skipped);
      $display("MB types: P_16x16 %0d, P_16x8 %0d, P_8x16 %0d, P_8x8 %0d, I_NxN %0d, I_16x16 %0d",
               type_count[0], type_count[1], type_count[2], type_count[3], type_count[4],
               type_count[5]);
      check(coder.mbs_coded >= mbs_sent, $sformatf("model coded %0d of %0d MBs",
                                                   coder.mbs_coded, mbs_sent));
      check_units();

      for (int s = 0; s < 8; s++) begin
        decode[s].run();
        passed += decode[s].passed;
        failed += decode[s].failed;
        foreach (decode[s].notes[i]) begin
          if (shown < 30) $display("ERROR: %s", decode[s].notes[i]);
          shown++;
        end
        $display("stream %0d: %s, %0d pictures, %0d bytes, %0d checks failed", s, names[s],
                 decode[s].frames.size(), decode[s].stream_bytes.size(), decode[s].failed);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_cabac_model_decode failed");
    $finish;
  end
endmodule
