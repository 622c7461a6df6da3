// =============================================================================
// tq_cabac_tb_tests.svh : tests of the coder testbench
// =============================================================================

class tqc_tests;
  tqc_env env;
  tqc_syn_gen gen;
  tqc_md_source src;
  tqc_h264_writer writers[8];
  tqc_clip clips[8];
  tqc_frame refs[8];
  int next_tag[8];
  int frame_num[8];
  bit need_idr[8];
  int pictures;

  function new(tqc_env env);
    this.env = env;
    gen = new();
    src = new();
    for (int s = 0; s < 8; s++) begin
      next_tag[s] = urange(0, 15);
      need_idr[s] = 1;
    end
  endfunction

  task run(string name);
    int gap = 15;
    int ready = 75;
    void'($value$plusargs("GAP=%d", gap));
    void'($value$plusargs("READY=%d", ready));
    env.drv.gap_pct = gap;
    env.nmon.ready_pct = ready;
    case (name)
      "clips":        t_clips();
      "perf":         t_perf();
      "rand_records": t_rand_records();
      "rand_i16_cbp": t_rand_i16_cbp();
      "abort_stall":  t_abort_stall();
      "abort_wait":   t_abort_wait();
      "queue_mismatch": t_queue_mismatch();
      "queue_full":   t_queue_full();
      "framing":      t_framing();
      "order":        t_order();
      "hdr_max":      t_hdr_max();
      "regs":         t_regs();
      "reset_mid":    t_reset_mid();
      "rand_init":    t_rand_init();
      "wide_256":     t_wide_256();
      default: tqc_report::fail({"unknown test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Streams and pictures
  // ---------------------------------------------------------------------------
  // A stream's decode file starts with its SPS and PPS; with pixels set its
  // pictures are compared with the Tambaqui-MD reconstruction.
  function void open_stream(int s, int width, int height, bit pixels = 0);
    byte unsigned ps[$];
    tqc_stream_feed f = env.sb.feeds[s];
    writers[s] = new(width, height, 0, 0);
    f.active = 1;
    f.width = width;
    f.height = height;
    writers[s].sps(ps);
    foreach (ps[i]) f.bytes.push_back(ps[i]);
    writers[s].pps(ps);
    foreach (ps[i]) f.bytes.push_back(ps[i]);
    if (pixels) f.pixels = new($sformatf("%s/stream%0d", env.run_dir, s), width, height);
  endfunction

  function int take_tag(int s);
    int tag = next_tag[s];
    next_tag[s] = (tag + 1) % 16;
    return tag;
  endfunction

  // the next synthetic picture of a stream; good marks one that must decode
  function tqc_pic syn_pic(int s, bit p_pic, int qp = 30, bit good = 1);
    tqc_pic pic;
    bit idr = need_idr[s];
    if (idr) p_pic = 0;
    pic = gen.build(s, take_tag(s), writers[s].width, writers[s].height, p_pic, idr,
                    idr ? 0 : frame_num[s], qp, writers[s]);
    if (good) advance(s, idr);
    return pic;
  endfunction

  function void advance(int s, bit idr);
    frame_num[s] = idr ? 1 : frame_num[s] + 1;
    need_idr[s] = 0;
  endfunction

  // queues the entries with the feeder and the records with the driver
  function void send(tqc_pic pic, int records = -1, bit entries = 1);
    if (entries) env.fw.queue_entries(pic.stream, pic.entries);
    foreach (pic.records[i])
      if (records < 0 || i < records) env.drv.put_record(pic.records[i].beat);
    pictures++;
  endfunction

  function void send_beats(bit [127:0] beats[$], int last_at);
    bit lasts[$];
    foreach (beats[i]) lasts.push_back(i == last_at);
    env.drv.put(beats, lasts);
  endfunction

  task wait_sent(int limit = 2000000);
    longint start = env.sys.cycle;
    while (!env.drv.idle()) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > limit) begin
        tqc_report::fail("watchdog: records not taken");
        return;
      end
    end
  endtask

  // until every beat is in or the input has taken none for 300 cycles
  task wait_stuck();
    longint beats = env.rmon.beats;
    int still = 0;
    while (!env.drv.idle() && still < 300) begin
      @(posedge env.sys.clk);
      if (env.rmon.beats == beats) still++;
      else begin
        still = 0;
        beats = env.rmon.beats;
      end
    end
  endtask

  task push_now(int s, tqc_entry_t e, int expect_result);
    int result;
    env.fw.push(s, e, result);
    tqc_report::check(result == expect_result, $sformatf(
                      "stream %0d push of tag %0d: model result %0d, test expected %0d", s, e.tag,
                      result, expect_result));
  endtask

  // drains, then checks the flags of the case against the model's
  task expect_err(bit [10:0] value, string where);
    env.drain(where);
    tqc_report::check(env.sb.err_seen == value, $sformatf(
                      "%s: model ERR 0x%03h, the case expects 0x%03h", where, env.sb.err_seen,
                      value));
  endtask

  function bit load_clip(int s, string name, int width, int height);
    string dir = "build/clips";
    void'($value$plusargs("CLIPDIR=%s", dir));
    clips[s] = new();
    if (!clips[s].load({dir, "/", name, ".yuv"}, width, height)) begin
      tqc_report::fail($sformatf("clip %s/%s.yuv could not be read", dir, name));
      return 0;
    end
    open_stream(s, width / 16, height / 16, 1);
    return 1;
  endfunction

  function bit load_clips();
    string names[8] = '{"testsrc2_64x48", "testsrc2_96x32", "mandelbrot_96x32",
                        "mandelbrot_80x64", "noise_80x64", "noise_64x48", "testsrc2_64x48",
                        "mandelbrot_80x64"};
    int sizes[8][2] = '{'{64, 48}, '{96, 32}, '{96, 32}, '{80, 64}, '{80, 64}, '{64, 48},
                        '{64, 48}, '{80, 64}};
    for (int s = 0; s < 8; s++) if (!load_clip(s, names[s], sizes[s][0], sizes[s][1])) return 0;
    return 1;
  endfunction

  function tqc_pic clip_pic(int s, int n, bit p_pic, int qp);
    bit idr = need_idr[s];
    tqc_pic pic;
    if (idr) p_pic = 0;
    pic = src.build(s, take_tag(s), clips[s], n, p_pic, idr, idr ? 0 : frame_num[s], qp,
                    refs[s], writers[s]);
    advance(s, idr);
    refs[s] = pic.recon;
    env.sb.feeds[s].pixels.add_frame(pic.recon.y, pic.recon.cb, pic.recon.cr);
    return pic;
  endfunction

  // ---------------------------------------------------------------------------
  // clips: eight streams interleaved by picture, decoded and compared
  // ---------------------------------------------------------------------------
  task t_clips();
    int qps[3] = '{22, 30, 38};
    int pics = 3;
    void'($value$plusargs("PICS=%d", pics));
    src.qp_spread = 3;
    if (!load_clips()) return;
    for (int n = 0; n < pics; n++)
      for (int s = 0; s < 8; s++) begin
        send(clip_pic(s, n, n > 0 && !(s >= 6 && n == 2), qps[(s + n) % 3]));
        if (env.drv.beats.size() > 4000) wait_sent();
      end
    env.drain("clips");
  endtask

  // ---------------------------------------------------------------------------
  // perf: no gaps, no backpressure, cycle targets per MB and slice start
  // ---------------------------------------------------------------------------
  task t_perf();
    int qps[3] = '{22, 30, 38};
    longint bytes_before;
    if (!load_clips()) return;
    env.drv.gap_pct = 0;
    env.nmon.ready_pct = 100;
    src.slice_pct = 0;
    src.slice_qp_pct = 0;
    src.qp_spread = 0;
    env.fw.read_last = 0;
    foreach (qps[q])
      for (int p = 0; p < 2; p++) begin
        tqc_pic group[$];
        int n = 2 * q + p;
        for (int s = 0; s < 8; s++) group.push_back(clip_pic(s, n, p, qps[q]));
        // entries of the first picture of each stream go in before any record
        env.drv.hold = 1;
        env.rmon.slice_done_at.delete();
        env.perf.hdr_bits.delete();
        env.perf.slice_index = 0;
        foreach (group[i]) begin
          send(group[i]);
          foreach (group[i].entries[k]) env.perf.hdr_bits.push_back(group[i].entries[k].hdr_bits);
        end
        while (env.fw.entries_pending()) @(posedge env.sys.clk);
        bytes_before = env.nmon.beats;
        env.perf.enabled = 1;
        env.drv.hold = 0;
        env.drain($sformatf("perf %s QP %0d", p ? "P" : "I", qps[q]));
        env.perf.enabled = 0;
        env.perf.report($sformatf("%s QP %0d", p ? "P" : "I", qps[q]),
                        4 * (env.nmon.beats - bytes_before), group.size());
      end
    env.perf.complete = 1;
  endtask

  // ---------------------------------------------------------------------------
  // wide_256: pictures 256 MBs wide and two rows high
  // ---------------------------------------------------------------------------
  // Slices start at (255,0) and (0,1), and P pictures skip there, so that the
  // next position, the slice availability and the skip predictor all cross
  // the row end. Narrow pictures of other streams come in between.
  function bit edge_skip(tqc_pic pic, int addr);
    bit [127:0] head = pic.records[addr].beat[0];
    bit [127:0] motion = pic.records[addr].beat[3];
    return head[46] && head[38:36] == 3'd0 && head[52:47] == 6'd0 && motion[27:0] == 28'd0;
  endfunction

  function tqc_pic wide_clip_pic(int s, int n, bit p_pic, int qp, int starts[$]);
    tqc_pic pic;
    src.extra_starts = starts;
    pic = clip_pic(s, n, p_pic, qp);
    src.extra_starts.delete();
    return pic;
  endfunction

  function tqc_pic wide_syn_pic(int s, bit p_pic, int qp, int starts[$], int skips[$]);
    tqc_pic pic;
    gen.extra_starts = starts;
    gen.skip_at = skips;
    pic = syn_pic(s, p_pic, qp);
    gen.extra_starts.delete();
    gen.skip_at.delete();
    return pic;
  endfunction

  task t_wide_256();
    int row_end[$] = '{255, 256};
    int col_255[$] = '{255};
    int row_1[$] = '{256};
    int edges[$] = '{255, 256, 511};
    int none[$];
    int sent[8];
    int mbs = 0;
    tqc_pic pics[$];
    tqc_pic pic;

    if (!load_clip(0, "testsrc2_4096x32", 4096, 32)) return;
    if (!load_clip(1, "mandelbrot_4096x32", 4096, 32)) return;
    if (!load_clip(2, "testsrc2_64x48", 64, 48)) return;
    open_stream(3, 256, 2);
    open_stream(4, 4, 2);
    src.mid_start = 0;
    src.slice_pct = 1;
    src.qp_spread = 2;
    gen.slice_pct = 1;
    gen.skip_pct = 25;

    // I pictures
    pics.push_back(wide_clip_pic(0, 0, 0, 22, row_end));
    pics.push_back(syn_pic(4, 0, 28));
    pics.push_back(wide_syn_pic(3, 0, 26, col_255, edges));
    pics.push_back(clip_pic(2, 0, 0, 30));
    pics.push_back(wide_clip_pic(1, 0, 0, 38, row_1));

    // P pictures, with skips at (255,0) and (0,1)
    pics.push_back(wide_clip_pic(0, 1, 1, 34, row_end));
    pics.push_back(wide_syn_pic(3, 1, 30, row_end, edges));
    pics.push_back(syn_pic(4, 1, 32));
    pics.push_back(clip_pic(2, 1, 1, 30));
    pics.push_back(wide_syn_pic(3, 1, 34, col_255, edges));
    pics.push_back(wide_syn_pic(3, 1, 28, none, edges));
    pics.push_back(wide_clip_pic(1, 1, 1, 38, col_255));

    foreach (pics[i]) begin
      pic = pics[i];
      sent[pic.stream]++;
      mbs += pic.width * pic.height;
      if (pic.stream == 0 && pic.p_pic)
        foreach (row_end[k])
          tqc_report::check(edge_skip(pic, row_end[k]), $sformatf(
                            "stimulus: stream %0d P picture has no skip at MB address %0d",
                            pic.stream, row_end[k]));
      send(pic);
      if (env.drv.beats.size() > 30000) wait_sent();
    end
    expect_err(11'h000, "wide_256");

    tqc_report::check(env.sb.model.mbs_coded == mbs, $sformatf(
                      "model coded %0d MBs of the %0d sent", env.sb.model.mbs_coded, mbs));
    for (int s = 0; s < 5; s++)
      tqc_report::check(env.sb.feeds[s].pictures == sent[s] && env.sb.feeds[s].cut == 0,
                        $sformatf("stream %0d: %0d pictures out and %0d cut, %0d sent", s,
                                  env.sb.feeds[s].pictures, env.sb.feeds[s].cut, sent[s]));
  endtask

  // ---------------------------------------------------------------------------
  // Synthetic records
  // ---------------------------------------------------------------------------
  task t_rand_records();
    int rounds = 2;
    void'($value$plusargs("ROUNDS=%d", rounds));
    open_stream(0, 4, 3);
    open_stream(1, urange(4, 7), urange(1, 3));
    open_stream(2, 5, 2);
    open_stream(3, 4, 1);
    for (int r = 0; r < rounds; r++) begin
      // mixed pictures with skips, garbage in ignored levels and large MVDs
      gen.level_mode = TQC_LV_SMALL;
      gen.mvd_large_pct = 10;
      gen.skip_pct = 35;
      gen.slice_pct = 20;
      for (int s = 0; s < 3; s++) send(syn_pic(s, 1, urange(10, 45)));
      // QP 0 and 51 in one row
      gen.qp_extremes = 1;
      send(syn_pic(0, 1));
      send(syn_pic(1, 0));
      gen.qp_extremes = 0;
      // levels at the ends of their range
      gen.level_mode = TQC_LV_EXTREME;
      send(syn_pic(2, 1, urange(0, 51)));
      send(syn_pic(0, 0, urange(0, 51)));
      // one-MB slices, the 64-pixel width
      gen.level_mode = TQC_LV_SMALL;
      gen.one_mb_slices = 1;
      send(syn_pic(0, 1, 26));
      send(syn_pic(3, 1, 30));
      gen.one_mb_slices = 0;
      // long bypass runs for carries
      gen.level_mode = TQC_LV_CARRY;
      send(syn_pic(1, 1, 20));
      wait_sent();
    end
    // a picture over the bin-count limit
    gen.level_mode = TQC_LV_DENSE15;
    gen.slice_pct = 30;
    send(syn_pic(3, 0, 12));
    env.drain("rand_records");
    $display("synthetic MB types: %p, %0d P_16x16 with CBP 0", gen.type_count, gen.skip_like);
    tqc_report::check(env.sb.zero_word_pics > 0, "no picture carried cabac_zero_word");
  endtask

  task t_rand_i16_cbp();
    open_stream(0, 5, 3);
    open_stream(1, 4, 2);
    gen.i16_partial_pct = 70;
    gen.skip_pct = 10;
    for (int n = 0; n < 4; n++)
      for (int s = 0; s < 2; s++) send(syn_pic(s, n % 2, urange(15, 40)));
    env.drain("rand_i16_cbp");
    tqc_report::check(gen.partial_i16 > 20, $sformatf("only %0d I_16x16 MBs with a partial CBP",
                                                      gen.partial_i16));
  endtask

  // ---------------------------------------------------------------------------
  // Aborts
  // ---------------------------------------------------------------------------
  task t_abort_stall();
    tqc_pic pic;
    bit [127:0] marker[$];
    open_stream(0, 8, 3);
    open_stream(1, 4, 2);
    send(syn_pic(0, 0));
    send(syn_pic(1, 0));
    env.drain("abort_stall start");

    // marker in mid-slice with the output stalled
    env.nmon.stall = 1;
    gen.slice_pct = 0;
    pic = syn_pic(0, 1, 30, 0);
    send(pic, 2);
    marker.push_back(tqc_marker(0, pic.tag));
    send_beats(marker, 0);
    wait_stuck();
    tqc_report::check(env.drv.idle(), "marker did not enter with the output stalled");
    env.cycles(300);
    env.nmon.stall = 0;
    env.drain("marker in mid-slice");

    // APB abort in mid-slice with the output stalled, then its late records
    // and its marker, which change nothing
    env.nmon.stall = 1;
    pic = syn_pic(0, 1, 30, 0);
    send(pic, 9);
    wait_stuck();
    env.fw.abort(0, pic.tag);
    env.cycles(100);
    foreach (pic.records[i]) if (i >= 9) env.drv.put_record(pic.records[i].beat);
    marker[0] = tqc_marker(0, pic.tag);
    send_beats(marker, 0);
    env.cycles(300);
    env.nmon.stall = 0;
    env.drain("APB abort in mid-slice");

    // marker of a picture that has not started discards its entries
    pic = syn_pic(1, 1, 30, 0);
    env.fw.queue_entries(1, pic.entries);
    while (env.fw.entries_pending()) @(posedge env.sys.clk);
    marker[0] = tqc_marker(1, pic.tag);
    send_beats(marker, 0);
    env.drain("marker before the start");

    // random stalls and aborts between clean pictures; the aborted picture
    // has one slice, so that its entry is in before the marker
    for (int k = 0; k < 4; k++) begin
      gen.slice_pct = 0;
      pic = syn_pic(k % 2, 1, 30, 0);
      gen.slice_pct = 15;
      env.nmon.ready_pct = 20;
      env.fw.queue_entries(pic.stream, pic.entries);
      while (env.fw.entries_pending()) @(posedge env.sys.clk);
      send(pic, urange(1, pic.records.size() - 1), 0);
      marker[0] = tqc_marker(pic.stream, pic.tag);
      send_beats(marker, 0);
      send(syn_pic(k % 2, 1));
      env.drain($sformatf("abort %0d", k));
    end
    send(syn_pic(0, 1));
    send(syn_pic(1, 1));
    env.drain("abort_stall end");
  endtask

  task t_abort_wait();
    tqc_pic pic;
    bit [127:0] marker[$];
    bit [31:0] status;
    open_stream(0, 4, 2);
    open_stream(1, 6, 1);
    open_stream(2, 5, 2);
    send(syn_pic(2, 0));
    env.drain("abort_wait start");

    // slice start with no entry: the input waits
    pic = syn_pic(2, 1, 30, 0);
    send(pic, -1, 0);
    env.cycles(400);
    env.fw.read(TQC_R_STATUS, status);
    tqc_report::check(status[0] && status[3:1] == 2 && status[7:4] == pic.tag, $sformatf(
                      "STATUS 0x%05h while waiting for stream 2 tag %0d", status, pic.tag));
    env.fw.abort(2, pic.tag);
    marker.push_back(tqc_marker(2, pic.tag));
    send_beats(marker, 0);
    env.drain("APB abort of a wait");

    // the aborted tag is closed
    push_now(2, pic.entries[0], TQC_E_PUSH_DISCARD);
    env.drain("push of the aborted tag");

    // other streams go on, and the stream itself with a new tag
    send(syn_pic(0, 0));
    send(syn_pic(1, 0));
    send(syn_pic(2, 1));
    send(syn_pic(0, 1));
    env.drain("abort_wait end");
  endtask

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  task t_queue_mismatch();
    tqc_pic pic;
    open_stream(0, 5, 2);
    open_stream(1, 4, 2);
    open_stream(3, 4, 2);
    open_stream(4, 6, 1);
    send(syn_pic(0, 0));
    send(syn_pic(1, 0));
    send(syn_pic(3, 0));
    send(syn_pic(4, 0));
    env.drain("queue_mismatch start");

    // wrong first MB in slice 1 of a two-slice picture
    gen.slice_pct = 0;
    pic = syn_pic(0, 1, 30, 0);
    begin
      tqc_entry_t second = writers[0].slice(1, 0, frame_num[0], 1, 1, 28, 1, pic.tag, 1);
      bit [127:0] beats[$];
      pic.entries[0].last_slice = 0;
      second.first_x = 2;
      pic.entries.push_back(second);
      // the record at (1,1) starts the second slice
      beats = pic.records[6].beat;
      beats[0][45] = 1;
      pic.records[6].beat = beats;
    end
    send(pic);
    expect_err(11'h0B0, "wrong first MB in slice 1");
    for (int k = 0; k < 3; k++) begin
      gen.slice_pct = 25;
      send(syn_pic(0, 1));
    end
    env.drain("three pictures after the mismatch");

    // a push after the picture was aborted
    pic = syn_pic(1, 1, 30, 0);
    send(pic, 4);
    wait_sent();
    env.cycles(100);
    env.fw.abort(1, pic.tag);
    env.drain("abort before the push");
    push_now(1, pic.entries[pic.entries.size()-1], TQC_E_PUSH_DISCARD);
    env.drain("push after the abort");

    // a new picture with no end of the previous one
    pic = syn_pic(3, 1, 30, 0);
    send(pic, 5);
    send(syn_pic(4, 1));
    env.drain("new picture before the end");

    // head entry of another tag: dropped without taking the entry
    pic = syn_pic(3, 1, 30, 0);
    begin
      tqc_pic next = syn_pic(3, 1);
      env.fw.queue_entries(3, next.entries);
      while (env.fw.entries_pending()) @(posedge env.sys.clk);
      send(pic, -1, 0);
      send(next, -1, 0);
    end
    env.drain("head entry of another tag");
    send(syn_pic(1, 1));
    send(syn_pic(3, 1));
    env.drain("queue_mismatch end");
  endtask

  task t_queue_full();
    tqc_pic pics[$];
    tqc_pic pic;
    tqc_entry_t bad;
    bit [31:0] status;
    open_stream(6, 4, 1);
    open_stream(5, 4, 2);
    send(syn_pic(6, 0));
    env.drain("queue_full start");

    // four entries fill the queue, the fifth is rejected
    gen.slice_pct = 0;
    for (int k = 0; k < 5; k++) pics.push_back(syn_pic(6, 1));
    for (int k = 0; k < 4; k++) push_now(6, pics[k].entries[0], -1);
    push_now(6, pics[4].entries[0], TQC_E_QUEUE_FULL);
    env.drain("full queue");
    for (int k = 0; k < 4; k++) send(pics[k], -1, 0);
    env.drain("pictures of the full queue");
    push_now(6, pics[4].entries[0], -1);
    send(pics[4], -1, 0);
    env.drain("picture after the full queue");

    // fields out of range
    pic = syn_pic(5, 1, 30, 0);
    for (int f = 0; f < 12; f++) begin
      bad = pic.entries[0].copy();
      case (f)
        0: bad.hdr_bits = 8;
        1: begin
          bad.hdr_bits = 1025;
          while (bad.hdr.size() < 1025) bad.hdr.push_back(1'b1);
        end
        2: bad.slice_qp = 52;
        3: bad.init_idc = 3;
        4: bad.width = 3;
        5: bad.width = 257;
        6: bad.height = 0;
        7: bad.height = 145;
        8: bad.first_x = bad.width;
        9: bad.first_y = bad.height;
        10: begin
          bad.slice_type = 0;
          bad.init_idc = 3;
        end
        default: bad.first_x = 255;
      endcase
      push_now(5, bad, TQC_E_BAD_PARAM);
    end
    env.drain("out-of-range fields");

    // empty queue: the record waits until the push
    send(pic, -1, 0);
    env.cycles(300);
    env.fw.read(TQC_R_STATUS, status);
    tqc_report::check(status[0] && status[3:1] == 5 && status[7:4] == pic.tag, $sformatf(
                      "STATUS 0x%05h while waiting for stream 5 tag %0d", status, pic.tag));
    env.fw.queue_entries(5, pic.entries);
    advance(5, 0);
    env.drain("wait ended by the push");
    send(syn_pic(5, 1));
    env.drain("queue_full end");
  endtask

  // ---------------------------------------------------------------------------
  // Framing and order
  // ---------------------------------------------------------------------------
  task t_framing();
    tqc_pic pic;
    bit [127:0] beats[$];
    open_stream(0, 4, 2);
    open_stream(1, 5, 1);
    send(syn_pic(0, 0));
    send(syn_pic(1, 0));
    env.drain("framing start");
    gen.slice_pct = 0;
    for (int f = 0; f < 6; f++) begin
      pic = syn_pic(f % 2, 1, 30, 0);
      send(pic, 3);
      beats = pic.records[3].beat;
      case (f)
        0: send_beats(beats, 20);
        1: begin
          beats.push_back(beats[5]);
          beats.push_back(beats[6]);
          send_beats(beats, 57);
        end
        2: begin
          beats[0][1:0] = 2'd2;
          send_beats(beats, 55);
        end
        3: begin
          beats[0][1:0] = 2'd3;
          send_beats(beats, 55);
        end
        4: begin
          bit [127:0] marker[$];
          marker.push_back(tqc_marker(pic.stream, pic.tag));
          marker.push_back(beats[1]);
          send_beats(marker, 1);
        end
        default: begin
          beats = '{beats[0], beats[1]};
          send_beats(beats, 0);
        end
      endcase
      send(syn_pic(f % 2, 1));
      env.drain($sformatf("framing case %0d", f));
    end
    send(syn_pic(0, 1));
    env.drain("framing end");
  endtask

  task t_order();
    tqc_pic pic;
    bit [127:0] beats[$];
    open_stream(2, 4, 2);
    open_stream(3, 4, 2);
    send(syn_pic(2, 0));
    send(syn_pic(3, 0));
    env.drain("order start");
    gen.slice_pct = 0;
    for (int c = 0; c < 11; c++) begin
      int s = 2 + c % 2;
      pic = syn_pic(s, 1, 30, 0);
      case (c)
        0: begin  // an MB left out
          send(pic, 3);
          env.drv.put_record(pic.records[4].beat);
        end
        1: begin  // an MB twice
          send(pic, 3);
          env.drv.put_record(pic.records[2].beat);
        end
        2: begin  // first record not at (0,0)
          env.fw.queue_entries(s, pic.entries);
          for (int i = 1; i < pic.records.size(); i++) env.drv.put_record(pic.records[i].beat);
        end
        3: begin  // a record of the last closed picture
          tqc_pic good = syn_pic(s, 1);
          send(good);
          env.drv.put_record(good.records[good.records.size()-1].beat);
        end
        4, 5, 6, 7, 8: begin  // fields out of range
          send(pic, 3);
          beats = pic.records[3].beat;
          case (c)
            4: beats[0][38:36] = 3'd6 + 3'(urange(0, 1));
            5: begin
              beats[0][38:36] = 3'd0;
              beats[0][46] = 1'b0;
            end
            6: beats[0][46] = 1'b0;
            7: beats[0][44:39] = 6'(urange(52, 63));
            default: beats[0][52:51] = 2'd3;
          endcase
          env.drv.put_record(beats);
        end
        9: begin  // a slice start after the slice marked last
          beats = pic.records[5].beat;
          beats[0][45] = 1'b1;
          pic.records[5].beat = beats;
          pic.entries.push_back(writers[s].slice(1, 0, frame_num[s], 1, 1, 30, 0, pic.tag, 1));
          send(pic);
        end
        default: begin  // the last slice not marked
          pic.entries[0].last_slice = 0;
          send(pic);
        end
      endcase
      if (c == 10) advance(s, 0);
      send(syn_pic(s, 1));
      env.drain($sformatf("order case %0d", c));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Header of the largest length
  // ---------------------------------------------------------------------------
  // The header bits are random, so that stream is not decoded; the unit is
  // checked against the model and its first 128 bytes, unescaped, against the
  // pushed bits.
  task t_hdr_max();
    int lengths[4] = '{1024, 1023, 9, 1000};
    open_stream(0, 4, 2);
    send(syn_pic(0, 0));
    env.drain("hdr_max start");
    foreach (lengths[k]) begin
      tqc_pic pic;
      byte unsigned raw[$];
      int zeros = 0;
      int n = env.sb.model.nals.size();
      gen.slice_pct = 0;
      pic = gen.build(7, take_tag(7), 4, 2, 0, 1, 0, 30, writers[0]);
      pic.entries[0].hdr.delete();
      for (int i = 0; i < lengths[k]; i++) pic.entries[0].hdr.push_back(1'($urandom));
      for (int i = 0; i < 8 && i < lengths[k]; i++) pic.entries[0].hdr[i] = (8'h65 >> (7 - i)) & 1;
      for (int i = 40; i < 64 && i < lengths[k]; i++) pic.entries[0].hdr[i] = 1'b0;
      pic.entries[0].hdr_bits = lengths[k];
      send(pic);
      env.drain($sformatf("header of %0d bits", lengths[k]));
      tqc_report::check(env.sb.model.nals.size() == n + 1, "header test picture gave no unit");
      if (env.sb.model.nals.size() != n + 1) continue;
      for (int i = 4; i < env.sb.model.nals[n].data.size(); i++) begin
        byte unsigned b = env.sb.model.nals[n].data[i];
        if (zeros >= 2 && b == 8'h03) begin
          zeros = 0;
          continue;
        end
        raw.push_back(b);
        zeros = b == 0 ? zeros + 1 : 0;
      end
      for (int i = 0; i < lengths[k]; i++)
        if (raw[i/8][7-i%8] != pic.entries[0].hdr[i]) begin
          tqc_report::fail($sformatf("header of %0d bits: bit %0d differs in the output",
                                     lengths[k], i));
          break;
        end
      for (int i = lengths[k]; i % 8 != 0; i++)
        tqc_report::check(raw[i/8][7-i%8] == 1'b1, "alignment bit not one");
    end
    send(syn_pic(0, 1));
    env.drain("hdr_max end");
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task check_reset_values(string where);
    bit [8:0] addrs[$] = '{TQC_R_STATUS, TQC_R_ERR, TQC_R_IRQ_EN, TQC_R_Q_LEVEL, TQC_R_SLICE_A,
                           TQC_R_SLICE_B, TQC_R_SLICE_C, TQC_R_LAST_PIC, TQC_R_LAST_BINS,
                           TQC_R_LAST_BYTES, TQC_R_PIC_COUNT};
    bit [31:0] value;
    env.fw.read(TQC_R_ID, value);
    tqc_report::check(value == 32'h5451_4341, $sformatf("%s: ID 0x%08h", where, value));
    env.fw.read(TQC_R_VERSION, value);
    tqc_report::check(value == 32'h0001_0000, $sformatf("%s: VERSION 0x%08h", where, value));
    foreach (addrs[i]) begin
      env.fw.read(addrs[i], value);
      tqc_report::check(value == 0, $sformatf("%s: register 0x%03h is 0x%08h after reset", where,
                                              addrs[i], value));
    end
    for (int w = 0; w < 32; w++) begin
      env.fw.read(TQC_R_HDR0 + 9'(4 * w), value);
      tqc_report::check(value == 0, $sformatf("%s: HDR%0d is 0x%08h after reset", where, w,
                                              value));
    end
    tqc_report::check(!env.sys.irq, {where, ": irq high after reset"});
  endtask

  task t_regs();
    bit [31:0] value;
    bit [8:0] unmapped[$] = '{9'h01C, 9'h040, 9'h07C, 9'h0FC, 9'h180, 9'h1FC, 9'h001, 9'h102,
                              9'h00E, 9'h033};
    bit [8:0] read_only[$] = '{TQC_R_ID, TQC_R_VERSION, TQC_R_STATUS, TQC_R_Q_LEVEL,
                               TQC_R_LAST_PIC, TQC_R_LAST_BINS, TQC_R_LAST_BYTES,
                               TQC_R_PIC_COUNT};
    check_reset_values("regs");

    // unmapped and misaligned addresses
    foreach (unmapped[i]) begin
      env.fw.read(unmapped[i], value, 1);
      tqc_report::check(value == 0, $sformatf("unmapped read 0x%03h gave 0x%08h", unmapped[i],
                                              value));
      env.fw.write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    env.fw.check_err("unmapped addresses");

    // read-only registers keep their values
    foreach (read_only[i]) begin
      bit [31:0] old_value;
      env.fw.read(read_only[i], old_value);
      env.fw.write(read_only[i], ~old_value, 1);
      env.fw.read(read_only[i], value);
      tqc_report::check(value == old_value, $sformatf("write to read-only 0x%03h changed it",
                                                   read_only[i]));
    end
    env.fw.check_err("read-only registers");

    // write-only registers read as zero
    env.fw.read(TQC_R_ABORT, value);
    tqc_report::check(value == 0, "ABORT reads nonzero");
    env.fw.read(TQC_R_PUSH, value);
    tqc_report::check(value == 0, "PUSH reads nonzero");
    env.fw.check_err("write-only registers");

    // stored bits of the read-write registers
    env.fw.write(TQC_R_SLICE_A, 32'hFFFF_FFFF);
    env.fw.read(TQC_R_SLICE_A, value);
    tqc_report::check(value == 32'h01FF_FFFF, $sformatf("SLICE_A reads 0x%08h", value));
    env.fw.write(TQC_R_SLICE_B, 32'hFFFF_FFFF);
    env.fw.read(TQC_R_SLICE_B, value);
    tqc_report::check(value == 32'h0000_FFFF, $sformatf("SLICE_B reads 0x%08h", value));
    env.fw.write(TQC_R_SLICE_C, 32'hFFFF_FFFF);
    env.fw.read(TQC_R_SLICE_C, value);
    tqc_report::check(value == 32'h00FF_01FF, $sformatf("SLICE_C reads 0x%08h", value));
    env.fw.write(TQC_R_IRQ_EN, 32'hFFFF_FFFF);
    env.fw.read(TQC_R_IRQ_EN, value);
    tqc_report::check(value == 32'h0000_07FF, $sformatf("IRQ_EN reads 0x%08h", value));
    for (int w = 0; w < 32; w++) env.fw.write(TQC_R_HDR0 + 9'(4 * w), 32'hA5C3_0000 + w);
    for (int w = 0; w < 32; w++) begin
      env.fw.read(TQC_R_HDR0 + 9'(4 * w), value);
      tqc_report::check(value == 32'hA5C3_0000 + w, $sformatf("HDR%0d reads 0x%08h", w, value));
    end

    // a write with a strobe low is ignored
    for (int k = 0; k < 4; k++) begin
      env.fw.write(TQC_R_SLICE_B, 32'h0000_1234, 1, 4'hF & ~(4'b1 << k));
      env.fw.read(TQC_R_SLICE_B, value);
      tqc_report::check(value == 32'h0000_FFFF, $sformatf("SLICE_B 0x%08h after a strobe-low write",
                                                          value));
    end

    // W1C and irq
    env.fw.write(TQC_R_IRQ_EN, 32'h0000_0200);
    env.fw.read(TQC_R_ERR, value);
    tqc_report::check(value[9] && env.sys.irq, $sformatf("ERR 0x%03h irq %0d with BAD_ADDRESS enabled",
                                                         value, env.sys.irq));
    env.fw.write(TQC_R_ERR, 32'h0000_0000);
    env.fw.read(TQC_R_ERR, value);
    tqc_report::check(value[9], "writing zero cleared BAD_ADDRESS");
    env.fw.write(TQC_R_IRQ_EN, 32'h0000_0000);
    env.cycles(4);
    tqc_report::check(!env.sys.irq, "irq high with no enable");
    env.fw.write(TQC_R_IRQ_EN, 32'h0000_07FF);
    env.cycles(4);
    tqc_report::check(env.sys.irq, "irq low with BAD_ADDRESS set and enabled");
    env.fw.write(TQC_R_ERR, 32'h0000_0200);
    env.sb.clear_err(11'h200);
    env.cycles(4);
    tqc_report::check(!env.sys.irq, "irq high after ERR was cleared");
    env.fw.read(TQC_R_ERR, value);
    tqc_report::check(value == 0, $sformatf("ERR 0x%03h after clearing", value));

    // a flag from traffic drives irq; clearing another bit leaves it set
    open_stream(0, 4, 1);
    send(syn_pic(0, 0));
    env.drain("regs picture");
    begin
      tqc_pic pics[$];
      gen.slice_pct = 0;
      for (int k = 0; k < 5; k++) pics.push_back(syn_pic(0, 1));
      for (int k = 0; k < 4; k++) push_now(0, pics[k].entries[0], -1);
      push_now(0, pics[4].entries[0], TQC_E_QUEUE_FULL);
      env.cycles(4);
      tqc_report::check(env.sys.irq, "irq low after QUEUE_FULL");
      env.fw.write(TQC_R_ERR, 32'h0000_0002);
      env.fw.read(TQC_R_ERR, value);
      tqc_report::check(value == 1 && env.sys.irq, $sformatf(
                        "ERR 0x%03h irq %0d after clearing another bit", value, env.sys.irq));
      env.fw.check_idle("regs queue full");
      for (int k = 0; k < 4; k++) send(pics[k], -1, 0);
      env.drain("regs pictures of the full queue");
      push_now(0, pics[4].entries[0], -1);
      send(pics[4], -1, 0);
    end
    env.fw.write(TQC_R_IRQ_EN, 32'h0000_0000);
    env.drain("regs end");
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task t_reset_mid();
    tqc_pic pic;
    bit [31:0] value;
    open_stream(0, 6, 2);
    open_stream(1, 4, 3);
    for (int round = 0; round < 2; round++) begin
      send(syn_pic(0, 1));
      send(syn_pic(1, 1));
      env.drain($sformatf("before reset %0d", round));

      // reset with records flowing and a unit half sent
      gen.slice_pct = 10;
      env.nmon.ready_pct = 30;
      pic = syn_pic(0, 1, 30, 0);
      send(pic);
      send(syn_pic(1, 1, 30, 0));
      env.cycles(round == 0 ? 700 : 1500);
      env.reset_pulse(urange(2, 6));
      need_idr[0] = 1;
      need_idr[1] = 1;

      // an access and a record beat in the first cycle after reset
      pic = syn_pic(1, 0);
      env.drv.hold = 1;
      env.fw.queue_entries(1, pic.entries);
      env.fw.feeding = 0;
      foreach (pic.records[i]) env.drv.put_record(pic.records[i].beat);
      @(posedge env.sys.clk);
      @(negedge env.sys.clk);
      env.drv.hold = 0;
      env.fw.read(TQC_R_PIC_COUNT, value);
      tqc_report::check(value == 0, "PIC_COUNT not zero after reset");
      env.fw.feeding = 1;
      env.drain("first cycle after reset");
      check_reset_values_after_traffic();
      env.nmon.ready_pct = 75;
    end
    send(syn_pic(0, 1));
    send(syn_pic(1, 1));
    env.drain("reset_mid end");
  endtask

  task check_reset_values_after_traffic();
    bit [31:0] value;
    env.fw.read(TQC_R_PIC_COUNT, value);
    tqc_report::check(value == 1, $sformatf("PIC_COUNT %0d after one picture since reset", value));
  endtask

  task t_rand_init();
    check_reset_values("rand_init");
    open_stream(0, 4, 2);
    open_stream(1, 5, 1);
    gen.skip_pct = 30;
    for (int n = 0; n < 3; n++)
      for (int s = 0; s < 2; s++) send(syn_pic(s, n > 0, urange(10, 45)));
    env.drain("rand_init");
  endtask
endclass
