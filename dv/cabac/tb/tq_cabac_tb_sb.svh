// =============================================================================
// tq_cabac_tb_sb.svh : scoreboard against the coder model, decode feeds
// =============================================================================

// -----------------------------------------------------------------------------
// Expected picture ends
// -----------------------------------------------------------------------------
class tqc_exp_pic;
  int stream;
  int tag;
  bit discard;
  bit exact;
  longint bin_total;
  longint byte_total;
  int zero_words;
endclass

// -----------------------------------------------------------------------------
// Annex B decode by ffmpeg
// -----------------------------------------------------------------------------
class tqc_ffmpeg;
  static function int file_size(string path);
    int fd = $fopen(path, "rb");
    int size;
    if (fd == 0) return -1;
    void'($fseek(fd, 0, 2));
    size = $ftell(fd);
    $fclose(fd);
    return size;
  endfunction

  // Decodes with every error made fatal and checks the number of pictures.
  // The samples of synthetic records have no reference, so they are not
  // compared.
  static function void decode(string base, byte unsigned data[$], int width, int height,
                              int pictures);
    string h264 = {base, ".264"};
    string yuv = {base, ".yuv"};
    string log = {base, ".ffmpeg.log"};
    int fd = $fopen(h264, "wb");
    int status;
    int size;
    if (fd == 0) begin
      tqc_report::fail({"cannot write ", h264});
      return;
    end
    foreach (data[i]) $fwrite(fd, "%c", data[i]);
    $fclose(fd);
    void'($system({"rm -f ", yuv}));
    status = $system({"ffmpeg -nostdin -hide_banner -loglevel error -err_detect explode -y ",
                      "-f h264 -i ", h264, " -fps_mode passthrough -f rawvideo -pix_fmt yuv420p ",
                      yuv, " 2> ", log});
    tqc_report::check(status == 0, $sformatf("ffmpeg exited with %0d on %s", status, h264));
    tqc_report::check(file_size(log) == 0, $sformatf("ffmpeg reported errors (see %s)", log));
    size = file_size(yuv);
    tqc_report::check(size == pictures * 384 * width * height, $sformatf(
                      "%s decoded to %0d bytes, expected %0d pictures of %0dx%0d MBs", h264, size,
                      pictures, width, height));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Output of one stream for the decoder
// -----------------------------------------------------------------------------
// Units of a picture wait until its last unit, and join the Annex B bytes
// only when the picture was not cut.
class tqc_stream_feed;
  int width;
  int height;
  bit active;
  tqc_decode_check pixels;
  byte unsigned bytes[$];
  byte unsigned held[$];
  int pictures;
  int cut;

  function void unit(tqc_nal_t nal);
    foreach (nal.data[i]) held.push_back(nal.data[i]);
    if (!nal.eop) return;
    if (nal.discard) cut++;
    else begin
      foreach (held[i]) bytes.push_back(held[i]);
      pictures++;
    end
    held.delete();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
// The model takes the beats, pushes and aborts in the order the coder took
// them. Output units are compared in order once the model has produced them.
class tqc_scoreboard;
  tqc_coder_model model;
  tqc_nal_t dut_units[$];
  int model_index;
  tqc_exp_pic expected[$];
  bit [10:0] extra_err;
  tqc_stream_feed feeds[8];
  event pic_end;
  longint compared_units;
  longint compared_bytes;
  longint zero_word_pics;
  int longest_ff_run;

  // LAST_* values read by firmware, checked once the picture is known
  protected int last_count[$];
  protected bit [31:0] last_pic[$];
  protected bit [31:0] last_bins[$];
  protected bit [31:0] last_bytes[$];
  protected longint bins_acc;
  protected longint bytes_acc;

  function new();
    model = new();
    for (int s = 0; s < 8; s++) feeds[s] = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  function void on_beat(bit [127:0] data, bit last);
    bit [127:0] beats[$];
    bit lasts[$];
    beats.push_back(data);
    lasts.push_back(last);
    model.record(beats, lasts);
    compare();
  endfunction

  // Returns -1 for an accepted push, else the ERR bit that rejected it. The
  // model returns 0 both for an accepted push and for QUEUE_FULL (bit 0), so
  // its flags tell the two apart.
  function int on_push(int stream, tqc_entry_t e);
    bit [10:0] saved = model.err;
    int result;
    model.err = 0;
    result = model.push(stream, e);
    if (result == 0 && !model.err[0]) result = -1;
    model.err |= saved;
    compare();
    return result;
  endfunction

  function void on_abort(int stream, int tag);
    model.apb_abort(stream, tag);
    compare();
  endfunction

  function void on_nal(tqc_nal_t nal);
    dut_units.push_back(nal);
    feeds[nal.stream].unit(nal);
    compare();
    if (nal.eop) ->pic_end;
  endfunction

  // reset of the coder: output in progress is lost
  function void on_reset();
    compare();
    tqc_report::check(dut_units.size() == 0, $sformatf(
                      "%0d output units before reset had no model unit", dut_units.size()));
    dut_units.delete();
    model.reset();
    model_index = 0;
    expected.delete();
    last_count.delete();
    last_pic.delete();
    last_bins.delete();
    last_bytes.delete();
    bins_acc = 0;
    bytes_acc = 0;
    extra_err = 0;
    for (int s = 0; s < 8; s++) feeds[s].held.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Unit comparison
  // ---------------------------------------------------------------------------
  protected function bit same_pic(tqc_nal_t a, tqc_nal_t b);
    return a.stream == b.stream && a.tag == b.tag;
  endfunction

  protected function void run_lengths(byte unsigned data[$]);
    int ff = 0;
    for (int i = 4; i < data.size(); i++) begin
      ff = data[i] == 8'hFF ? ff + 1 : 0;
      if (ff > longest_ff_run) longest_ff_run = ff;
    end
  endfunction

  function void compare();
    while (dut_units.size() > 0) begin
      tqc_nal_t d = dut_units[0];
      tqc_nal_t m;
      if (d.discard) begin
        int j = model_index;
        tqc_exp_pic p;
        while (j < model.nals.size() && model.nals[j].may_drop && same_pic(model.nals[j], d)) j++;
        if (j >= model.nals.size()) return;
        m = model.nals[j];
        tqc_report::check(m.discard && same_pic(m, d), $sformatf(
                          "coder cut stream %0d tag %0d, model unit %0d is stream %0d tag %0d discard %0d",
                          d.stream, d.tag, j, m.stream, m.tag, m.discard));
        tqc_report::check(d.data.size() >= 4 && d.data[0] == 0 && d.data[1] == 0 && d.data[2] == 0
                          && d.data[3] == 1, "discard unit does not begin with a start code");
        p = new();
        p.stream = d.stream;
        p.tag = d.tag;
        p.discard = 1;
        p.exact = 0;
        expected.push_back(p);
        bins_acc = 0;
        bytes_acc = 0;
        model_index = j + 1;
      end else begin
        bit same;
        int first = -1;
        if (model_index >= model.nals.size()) return;
        m = model.nals[model_index];
        same = m.stream == d.stream && m.tag == d.tag && m.eop == d.eop && !m.discard
            && m.data.size() == d.data.size();
        for (int i = 0; i < d.data.size() && i < m.data.size(); i++)
          if (d.data[i] != m.data[i] && first < 0) first = i;
        same = same && first < 0;
        tqc_report::check(same, $sformatf(
                          "unit %0d: coder stream %0d tag %0d eop %0d discard %0d %0d bytes, model stream %0d tag %0d eop %0d discard %0d %0d bytes, first byte differing %0d",
                          model_index, d.stream, d.tag, d.eop, d.discard, d.data.size(), m.stream,
                          m.tag, m.eop, m.discard, m.data.size(), first));
        if (!same && first >= 0)
          $display("  byte %0d: coder %02h model %02h", first, d.data[first], m.data[first]);
        compared_units++;
        compared_bytes += d.data.size();
        run_lengths(d.data);
        bins_acc += m.bin_count;
        bytes_acc += m.data.size() - 4;
        if (m.eop) begin
          tqc_exp_pic p = new();
          p.stream = m.stream;
          p.tag = m.tag;
          p.discard = 0;
          p.exact = 1;
          p.bin_total = bins_acc;
          p.byte_total = bytes_acc;
          p.zero_words = m.zero_words;
          if (m.zero_words > 0) zero_word_pics++;
          expected.push_back(p);
          bins_acc = 0;
          bytes_acc = 0;
        end
        model_index++;
      end
      void'(dut_units.pop_front());
      check_last_values();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register values
  // ---------------------------------------------------------------------------
  function void on_last(int count, bit [31:0] pic, bit [31:0] bin_count, bit [31:0] bytes);
    last_count.push_back(count);
    last_pic.push_back(pic);
    last_bins.push_back(bin_count);
    last_bytes.push_back(bytes);
    check_last_values();
  endfunction

  protected function void check_last_values();
    while (last_count.size() > 0 && last_count[0] <= expected.size()) begin
      int n = last_count.pop_front();
      bit [31:0] pic = last_pic.pop_front();
      bit [31:0] bin_count = last_bins.pop_front();
      bit [31:0] bytes = last_bytes.pop_front();
      tqc_exp_pic p;
      if (n == 0) continue;
      p = expected[n-1];
      tqc_report::check(pic[2:0] == p.stream && pic[6:3] == p.tag && pic[7] == p.discard,
                        $sformatf("LAST_PIC 0x%08h after picture %0d, expected stream %0d tag %0d discard %0d",
                                  pic, n, p.stream, p.tag, p.discard));
      if (p.exact)
        tqc_report::check(pic[31:16] == p.zero_words && bin_count == p.bin_total && bytes == p.byte_total,
                          $sformatf("picture %0d: LAST_PIC 0x%08h LAST_BINS %0d LAST_BYTES %0d, expected %0d zero words, %0d bin_count, %0d bytes",
                                    n, pic, bin_count, bytes, p.zero_words, p.bin_total, p.byte_total));
    end
  endfunction

  bit [10:0] err_seen;

  function void check_err(bit [10:0] value, string where);
    err_seen = model.err | extra_err;
    tqc_report::check(value == (model.err | extra_err), $sformatf(
                      "%s: ERR 0x%03h, expected 0x%03h", where, value, model.err | extra_err));
  endfunction

  function void clear_err(bit [10:0] value);
    model.err &= ~value;
    extra_err &= ~value;
  endfunction

  function bit [31:0] expected_q_level();
    bit [31:0] value = 0;
    for (int s = 0; s < 8; s++) value[4*s+:3] = 3'(model.queue_level(s));
    return value;
  endfunction

  // a quiescent coder only: every beat taken and every unit out
  function void check_idle(bit [31:0] status, bit [31:0] q_level, bit [31:0] pic,
                           bit [31:0] bin_count, bit [31:0] bytes, bit [31:0] count, string where);
    int ws, wt, os, ot;
    bit waiting = model.is_waiting(ws, wt);
    bit open = model.is_open(os, ot);
    compare();
    tqc_report::check(dut_units.size() == 0 && model_index == model.nals.size(), $sformatf(
                      "%s: %0d coder units unmatched, %0d of %0d model units matched", where,
                      dut_units.size(), model_index, model.nals.size()));
    tqc_report::check(q_level == expected_q_level(), $sformatf(
                      "%s: Q_LEVEL 0x%08h, expected 0x%08h", where, q_level, expected_q_level()));
    tqc_report::check(status[0] == waiting && (!waiting || (status[3:1] == ws && status[7:4] == wt)),
                      $sformatf("%s: STATUS 0x%05h, model waiting %0d stream %0d tag %0d", where,
                                status, waiting, ws, wt));
    tqc_report::check(status[8] == open && (!open || (status[11:9] == os && status[15:12] == ot)),
                      $sformatf("%s: STATUS 0x%05h, model open %0d stream %0d tag %0d", where,
                                status, open, os, ot));
    if (!open && !waiting)
      tqc_report::check(!status[16], $sformatf("%s: STATUS 0x%05h BUSY when idle", where, status));
    tqc_report::check(count == model.pic_count, $sformatf("%s: PIC_COUNT %0d, expected %0d", where,
                                                          count, model.pic_count));
    if (model.pic_count > 0) begin
      tqc_report::check(pic[2:0] == model.pic_stream && pic[6:3] == model.pic_tag
                        && pic[7] == model.pic_discard, $sformatf(
                        "%s: LAST_PIC 0x%08h, expected stream %0d tag %0d discard %0d", where, pic,
                        model.pic_stream, model.pic_tag, model.pic_discard));
      if (model.last_exact)
        tqc_report::check(pic[31:16] == model.pic_zero_words && bin_count == model.pic_bins
                          && bytes == model.pic_bytes, $sformatf(
                          "%s: LAST_PIC 0x%08h LAST_BINS %0d LAST_BYTES %0d, expected %0d, %0d, %0d",
                          where, pic, bin_count, bytes, model.pic_zero_words, model.pic_bins,
                          model.pic_bytes));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    compare();
    tqc_report::check(dut_units.size() == 0, $sformatf(
                      "%0d coder units have no model unit", dut_units.size()));
    tqc_report::check(model_index == model.nals.size(), $sformatf(
                      "the coder sent %0d of the model's %0d units", model_index,
                      model.nals.size()));
    tqc_report::check(last_count.size() == 0, $sformatf(
                      "%0d LAST_PIC reads name pictures that never ended", last_count.size()));
  endfunction

  function void decode_all(string dir);
    for (int s = 0; s < 8; s++) begin
      tqc_stream_feed f = feeds[s];
      if (!f.active) continue;
      tqc_report::check(f.held.size() == 0, $sformatf(
                        "stream %0d: %0d bytes of an unfinished picture", s, f.held.size()));
      if (f.pixels != null) begin
        f.pixels.add_bytes(f.bytes);
        f.pixels.run();
        tqc_report::passed += f.pixels.passed;
        foreach (f.pixels.notes[i]) tqc_report::fail(f.pixels.notes[i]);
        $display("stream %0d: %0d pictures, %0d cut, %0d bytes, decoded and compared with the reconstruction",
                 s, f.pictures, f.cut, f.bytes.size());
      end else begin
        tqc_ffmpeg::decode($sformatf("%s/stream%0d", dir, s), f.bytes, f.width, f.height,
                           f.pictures);
        $display("stream %0d: %0d pictures, %0d cut, %0d bytes, decoded without error", s,
                 f.pictures, f.cut, f.bytes.size());
      end
    end
  endfunction
endclass
