// =============================================================================
// tq_cabac_h264_writer.svh : parameter sets, slice headers and decode check
// =============================================================================

// -----------------------------------------------------------------------------
// RBSP bit writer
// -----------------------------------------------------------------------------
class tqc_bit_writer;
  bit bits[$];

  function void u(longint unsigned value, int count);
    for (int i = count - 1; i >= 0; i--) bits.push_back((value >> i) & 1);
  endfunction

  function void ue(int unsigned value);
    longint unsigned code = longint'(value) + 1;
    int width = 0;
    while ((code >> width) > 1) width++;
    u(0, width);
    u(code, width + 1);
  endfunction

  function void se(int value);
    ue(value > 0 ? 2 * value - 1 : -2 * value);
  endfunction

  function void trailing();
    bits.push_back(1'b1);
    while (bits.size() % 8 != 0) bits.push_back(1'b0);
  endfunction

  // start code, then the escaped bytes
  function void nal_bytes(ref byte unsigned out[$]);
    byte unsigned rbsp[$];
    byte unsigned esc[$];
    tqc_nal_util::bits_to_bytes(bits, rbsp);
    tqc_nal_util::escape(rbsp, esc);
    out = '{8'h00, 8'h00, 8'h00, 8'h01};
    foreach (esc[i]) out.push_back(esc[i]);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Stream parameters and header writer
// -----------------------------------------------------------------------------
// High profile, frame MBs only, pic_order_cnt_type 2, one reference frame,
// CABAC, flat scaling, deblocking control present. log2_max_frame_num is 4.
class tqc_h264_writer;
  int width;
  int height;
  int cb_qp_offset;
  int cr_qp_offset;
  int level_idc = 40;

  function new(int width, int height, int cb_qp_offset = 0, int cr_qp_offset = 0);
    this.width = width;
    this.height = height;
    this.cb_qp_offset = cb_qp_offset;
    this.cr_qp_offset = cr_qp_offset;
  endfunction

  function void sps(ref byte unsigned out[$]);
    tqc_bit_writer w = new();
    w.u(8'h67, 8);
    w.u(100, 8);
    w.u(0, 8);
    w.u(level_idc, 8);
    w.ue(0);
    w.ue(1);
    w.ue(0);
    w.ue(0);
    w.u(0, 1);
    w.u(0, 1);
    w.ue(0);
    w.ue(2);
    w.ue(1);
    w.u(0, 1);
    w.ue(width - 1);
    w.ue(height - 1);
    w.u(1, 1);
    w.u(1, 1);
    w.u(0, 1);
    w.u(0, 1);
    w.trailing();
    w.nal_bytes(out);
  endfunction

  function void pps(ref byte unsigned out[$]);
    tqc_bit_writer w = new();
    w.u(8'h68, 8);
    w.ue(0);
    w.ue(0);
    w.u(1, 1);
    w.u(0, 1);
    w.ue(0);
    w.ue(0);
    w.ue(0);
    w.u(0, 1);
    w.u(0, 2);
    w.se(0);
    w.se(0);
    w.se(cb_qp_offset);
    w.u(1, 1);
    w.u(0, 1);
    w.u(0, 1);
    w.u(0, 1);
    w.u(0, 1);
    w.se(cr_qp_offset);
    w.trailing();
    w.nal_bytes(out);
  endfunction

  // NAL header and slice header up to disable_deblocking_filter_idc, as the
  // coder's queue entry wants it. Deblocking is off so that the decoder's
  // output equals the encoder's reconstruction.
  function tqc_entry_t slice(bit p_slice, bit idr, int frame_num, int first_x, int first_y,
                             int slice_qp, int init_idc, int tag, bit last_slice);
    tqc_bit_writer w = new();
    tqc_entry_t e = new();
    w.u(0, 1);
    w.u(3, 2);
    w.u(idr ? 5 : 1, 5);
    w.ue(first_y * width + first_x);
    w.ue(p_slice ? 0 : 2);
    w.ue(0);
    w.u(frame_num % 16, 4);
    if (idr) w.ue(0);
    if (p_slice) begin
      w.u(0, 1);
      w.u(0, 1);
    end
    if (idr) begin
      w.u(0, 1);
      w.u(0, 1);
    end else begin
      w.u(0, 1);
    end
    if (p_slice) w.ue(init_idc);
    w.se(slice_qp - 26);
    w.ue(1);
    e.hdr = w.bits;
    e.hdr_bits = w.bits.size();
    e.slice_type = p_slice ? 1 : 0;
    e.slice_qp = slice_qp;
    e.init_idc = p_slice ? init_idc : 0;
    e.tag = tag;
    e.last_slice = last_slice;
    e.first_x = first_x;
    e.first_y = first_y;
    e.width = width;
    e.height = height;
    return e;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Decoded-picture check
// -----------------------------------------------------------------------------
// One stream: the expected pictures (4:2:0 planes in display order) and the
// Annex B bytes. run() writes NAME.264, decodes it with ffmpeg into NAME.yuv
// and compares every sample. Results collect in passed, failed and notes.
class tqc_decode_check;
  string name;
  int width;
  int height;
  byte unsigned stream_bytes[$];
  byte unsigned frames[$][];
  int passed;
  int failed;
  string notes[$];

  function new(string name, int width, int height);
    this.name = name;
    this.width = width;
    this.height = height;
  endfunction

  function void add_bytes(byte unsigned data[$]);
    foreach (data[i]) stream_bytes.push_back(data[i]);
  endfunction

  // y, cb, cr raster planes of one picture
  function void add_frame(byte unsigned y[], byte unsigned cb[], byte unsigned cr[]);
    byte unsigned f[];
    int luma = 256 * width * height;
    f = new[luma * 3 / 2];
    for (int i = 0; i < luma; i++) f[i] = y[i];
    for (int i = 0; i < luma / 4; i++) begin
      f[luma+i] = cb[i];
      f[luma+luma/4+i] = cr[i];
    end
    frames.push_back(f);
  endfunction

  protected function void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      notes.push_back({name, ": ", what});
    end
  endfunction

  protected function int file_size(string path);
    int fd = $fopen(path, "rb");
    int count = 0;
    if (fd == 0) return -1;
    while ($fgetc(fd) >= 0) count++;
    $fclose(fd);
    return count;
  endfunction

  function void run();
    int fd;
    int status;
    int frame_bytes = 384 * width * height;
    string h264 = {name, ".264"};
    string yuv = {name, ".yuv"};
    string log = {name, ".ffmpeg.log"};
    byte unsigned decoded[$];
    int value;

    fd = $fopen(h264, "wb");
    if (fd == 0) begin
      check(0, {"cannot write ", h264});
      return;
    end
    foreach (stream_bytes[i]) $fwrite(fd, "%c", stream_bytes[i]);
    $fclose(fd);

    void'($system({"rm -f ", yuv}));
    status = $system({"ffmpeg -nostdin -hide_banner -loglevel error -y -f h264 -i ", h264,
                      " -fps_mode passthrough -f rawvideo -pix_fmt yuv420p ", yuv, " 2> ", log});
    check(status == 0, $sformatf("ffmpeg exited with status %0d (see %s)", status, log));
    check(file_size(log) == 0, $sformatf("ffmpeg reported errors (see %s)", log));

    fd = $fopen(yuv, "rb");
    if (fd == 0) begin
      check(0, {"no decoded output ", yuv});
      return;
    end
    value = $fgetc(fd);
    while (value >= 0) begin
      decoded.push_back(8'(value));
      value = $fgetc(fd);
    end
    $fclose(fd);

    check(decoded.size() == frames.size() * frame_bytes, $sformatf(
          "decoded %0d bytes, expected %0d pictures of %0d", decoded.size(), frames.size(),
          frame_bytes));
    foreach (frames[n]) begin
      int wrong = 0;
      int first = -1;
      for (int i = 0; i < frame_bytes; i++) begin
        int at = n * frame_bytes + i;
        if (at >= decoded.size() || decoded[at] != frames[n][i]) begin
          wrong++;
          if (first < 0) first = i;
        end
      end
      check(wrong == 0, $sformatf("picture %0d: %0d samples differ, first at byte %0d (%s)", n,
                                  wrong, first, sample_name(first)));
    end
  endfunction

  function string sample_name(int offset);
    int luma = 256 * width * height;
    int plane_w;
    int at;
    string plane;
    if (offset < 0) return "none";
    if (offset < luma) begin
      plane = "Y";
      plane_w = 16 * width;
      at = offset;
    end else begin
      plane = offset < luma + luma / 4 ? "Cb" : "Cr";
      plane_w = 8 * width;
      at = (offset - luma) % (luma / 4);
    end
    return $sformatf("%s x %0d y %0d, MB (%0d,%0d)", plane, at % plane_w, at / plane_w,
                     (at % plane_w) / (plane == "Y" ? 16 : 8),
                     (at / plane_w) / (plane == "Y" ? 16 : 8));
  endfunction
endclass
