// =============================================================================
// tq_cabac_model_coder.svh : slice queues, record rules and NAL packing
// =============================================================================

localparam int TQC_E_QUEUE_FULL    = 0;
localparam int TQC_E_PUSH_DISCARD  = 1;
localparam int TQC_E_BAD_PARAM     = 2;
localparam int TQC_E_PIC_DROPPED   = 3;
localparam int TQC_E_ENTRY_DISCARD = 4;
localparam int TQC_E_PIC_CUT       = 5;
localparam int TQC_E_FRAMING       = 6;
localparam int TQC_E_ORDER         = 7;
localparam int TQC_E_RECORD        = 8;
localparam int TQC_E_LAST_MISMATCH = 10;

localparam int TQC_M_BIND_OK       = 0;
localparam int TQC_M_BIND_NO_ENTRY = 1;
localparam int TQC_M_BIND_MISMATCH = 2;

// -----------------------------------------------------------------------------
// NAL byte helpers
// -----------------------------------------------------------------------------
class tqc_nal_util;
  // emulation prevention of every byte after the start code
  static function void escape(byte unsigned rbsp[$], ref byte unsigned out[$]);
    int zeros = 0;
    out.delete();
    foreach (rbsp[i]) begin
      if (zeros >= 2 && rbsp[i] <= 3) begin
        out.push_back(8'h03);
        zeros = 0;
      end
      out.push_back(rbsp[i]);
      zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    end
    if (out.size() > 0 && out[out.size()-1] == 0) out.push_back(8'h03);
  endfunction

  static function void bits_to_bytes(bit bits[$], ref byte unsigned out[$]);
    byte unsigned b = 0;
    int n = 0;
    foreach (bits[i]) begin
      b = {b[6:0], bits[i]};
      n++;
      if (n == 8) begin
        out.push_back(b);
        b = 0;
        n = 0;
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Whole coder
// -----------------------------------------------------------------------------
// record() takes beats in arrival order with the TLAST of each beat. A record
// that waits for a queue entry holds every later beat inside the model until
// push() or apb_abort() ends the wait. Output units collect in nals. The
// model releases a taken entry at once, so it sees a queue as full only when
// four untaken entries are queued; the coder keeps a taken entry until its
// header bits are read. LAST_* values of a cut picture are not specified, so
// last_exact is clear after a cut.
class tqc_coder_model;
  tqc_nal_t nals[$];
  bit [10:0] err;

  // LAST_PIC, LAST_BINS, LAST_BYTES, PIC_COUNT
  int pic_stream;
  int pic_tag;
  bit pic_discard;
  int pic_zero_words;
  longint pic_bins;
  longint pic_bytes;
  int pic_count;
  bit last_exact;

  // statistics
  int mbs_coded;
  int mbs_skipped;
  int slices_coded;

  protected tqc_entry_t queue[8][$];
  protected bit closed_valid[8];
  protected int closed_tag[8];
  protected bit apb_valid[8];
  protected int apb_tag[8];

  // input
  protected bit [127:0] in_beats[$];
  protected bit in_last[$];
  protected bit [127:0] cur_beats[$];
  protected bit resync;
  protected tqc_record waiting;

  // open picture
  protected bit open;
  protected int open_stream;
  protected int open_tag;
  protected int next_x;
  protected int next_y;
  protected int first_nal;
  protected tqc_picture pic;
  protected tqc_entry_t slice_entry;
  protected tqc_arith arith;
  protected tqc_record held;
  protected longint acc_bins;
  protected longint acc_bytes;
  protected int acc_words;

  function new();
    arith = new();
    reset();
  endfunction

  function void reset();
    nals.delete();
    err = 0;
    pic_stream = 0;
    pic_tag = 0;
    pic_discard = 0;
    pic_zero_words = 0;
    pic_bins = 0;
    pic_bytes = 0;
    pic_count = 0;
    last_exact = 1;
    for (int s = 0; s < 8; s++) begin
      queue[s].delete();
      closed_valid[s] = 0;
      closed_tag[s] = 0;
      apb_valid[s] = 0;
      apb_tag[s] = 0;
    end
    in_beats.delete();
    in_last.delete();
    cur_beats.delete();
    resync = 0;
    waiting = null;
    open = 0;
    held = null;
    pic = null;
  endfunction

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  function int queue_level(int stream);
    return queue[stream].size();
  endfunction

  function bit is_waiting(output int stream, output int tag);
    stream = waiting != null ? waiting.stream : 0;
    tag = waiting != null ? waiting.tag : 0;
    return waiting != null;
  endfunction

  function bit is_open(output int stream, output int tag);
    stream = open_stream;
    tag = open_tag;
    return open;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue push
  // ---------------------------------------------------------------------------
  function int push(int stream, tqc_entry_t e);
    if (e.hdr_bits < 9 || e.hdr_bits > 1024 || e.hdr.size() < e.hdr_bits || e.slice_type > 1
        || e.slice_type < 0 || e.slice_qp < 0 || e.slice_qp > 51 || e.init_idc < 0
        || e.init_idc > 2 || e.width < 4 || e.width > 256 || e.height < 1 || e.height > 144
        || e.first_x < 0 || e.first_x >= e.width || e.first_y < 0 || e.first_y >= e.height) begin
      err[TQC_E_BAD_PARAM] = 1;
      return TQC_E_BAD_PARAM;
    end
    if (queue[stream].size() >= 4) begin
      err[TQC_E_QUEUE_FULL] = 1;
      return TQC_E_QUEUE_FULL;
    end
    if (closed_valid[stream] && closed_tag[stream] == e.tag) begin
      err[TQC_E_PUSH_DISCARD] = 1;
      return TQC_E_PUSH_DISCARD;
    end
    queue[stream].push_back(e.copy());
    if (waiting != null && waiting.stream == stream) retry();
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // APB abort
  // ---------------------------------------------------------------------------
  function void apb_abort(int stream, int tag);
    close_request(stream, tag);
    if (waiting != null && waiting.stream == stream && waiting.tag == tag) waiting = null;
    apb_valid[stream] = 1;
    apb_tag[stream] = tag;
    run();
  endfunction

  // ---------------------------------------------------------------------------
  // Record input
  // ---------------------------------------------------------------------------
  function void record(bit [127:0] beats[$], bit tlast_at[$]);
    foreach (beats[i]) begin
      in_beats.push_back(beats[i]);
      in_last.push_back(i < tlast_at.size() ? tlast_at[i] : 1'b0);
    end
    run();
  endfunction

  protected function void run();
    while (waiting == null && in_beats.size() > 0) begin
      bit [127:0] beat = in_beats.pop_front();
      bit last = in_last.pop_front();
      if (resync) begin
        if (last) resync = 0;
        continue;
      end
      cur_beats.push_back(beat);
      if (cur_beats.size() == 1) begin
        int kind = beat[1:0];
        if (kind >= 2 || (kind == 1 && !last)) begin
          framing();
          cur_beats.delete();
          if (!last) resync = 1;
          continue;
        end
        if (kind == 1) begin
          cur_beats.delete();
          marker(beat[4:2], beat[8:5]);
          continue;
        end
        lookahead(beat);
      end
      if (last) begin
        if (cur_beats.size() == 56) begin
          tqc_record r = new();
          r.parse(cur_beats);
          cur_beats.delete();
          take_record(r);
        end else begin
          cur_beats.delete();
          framing();
        end
      end else if (cur_beats.size() == 56) begin
        cur_beats.delete();
        resync = 1;
        framing();
      end
    end
  endfunction

  protected function void retry();
    tqc_record r = waiting;
    waiting = null;
    take_record(r);
    run();
  endfunction

  // The header of the next MB of the open picture decides end_of_slice_flag
  // of the MB held before it.
  protected function void lookahead(bit [127:0] h);
    if (!open || held == null) return;
    if (h[4:2] != open_stream || h[8:5] != open_tag) return;
    if (h[16:9] != next_x || h[24:17] != next_y) return;
    code_held(h[45]);
  endfunction

  protected function void framing();
    err[TQC_E_FRAMING] = 1;
    if (open) cut_open(TQC_E_FRAMING);
  endfunction

  protected function void marker(int stream, int tag);
    if (apb_valid[stream] && apb_tag[stream] == tag) begin
      apb_valid[stream] = 0;
      return;
    end
    close_request(stream, tag);
  endfunction

  // Effect of a marker or an APB abort
  protected function void close_request(int stream, int tag);
    if (open && open_stream == stream && open_tag == tag) cut_open(-1);
    else if (!(closed_valid[stream] && closed_tag[stream] == tag)) close(stream, tag);
  endfunction

  // ---------------------------------------------------------------------------
  // One well-framed MB record
  // ---------------------------------------------------------------------------
  protected function void take_record(tqc_record r);
    int s = r.stream;
    int t = r.tag;
    tqc_entry_t e;
    int result;

    if (apb_valid[s] && apb_tag[s] == t) return;
    if (open && (s != open_stream || t != open_tag)) cut_open(TQC_E_ORDER);

    if (!open) begin
      if (closed_valid[s] && closed_tag[s] == t) begin
        err[TQC_E_ORDER] = 1;
        return;
      end
      if (r.mb_x != 0 || r.mb_y != 0 || !r.slice_start) begin
        err[TQC_E_PIC_DROPPED] = 1;
        close(s, t);
        return;
      end
      result = bind_entry(r, e);
      if (result == TQC_M_BIND_NO_ENTRY) begin
        waiting = r;
        return;
      end
      if (result != TQC_M_BIND_OK) begin
        err[TQC_E_PIC_DROPPED] = 1;
        close(s, t);
        return;
      end
      start_picture(r, e);
      start_slice(e);
    end else begin
      if (r.mb_x != next_x || r.mb_y != next_y) begin
        cut_open(TQC_E_ORDER);
        return;
      end
      if (r.slice_start) begin
        if (slice_entry.last_slice) begin
          cut_open(TQC_E_ORDER);
          return;
        end
        result = bind_entry(r, e);
        if (result == TQC_M_BIND_NO_ENTRY) begin
          waiting = r;
          return;
        end
        if (result != TQC_M_BIND_OK) begin
          cut_open(TQC_E_ORDER);
          return;
        end
        start_slice(e);
      end
    end

    if (r.mb_type >= 6 || (slice_entry.slice_type == 0 && r.mb_type < 4)
        || r.pic_type != slice_entry.slice_type || r.qp > 51 || ((r.cbp >> 4) & 3) == 3) begin
      cut_open(TQC_E_RECORD);
      return;
    end
    accept(r);
  endfunction

  protected function int bind_entry(tqc_record r, output tqc_entry_t e);
    e = null;
    if (queue[r.stream].size() == 0) return TQC_M_BIND_NO_ENTRY;
    if (queue[r.stream][0].tag != r.tag || queue[r.stream][0].first_x != r.mb_x
        || queue[r.stream][0].first_y != r.mb_y)
      return TQC_M_BIND_MISMATCH;
    e = queue[r.stream].pop_front();
    return TQC_M_BIND_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures and slices
  // ---------------------------------------------------------------------------
  protected function void start_picture(tqc_record r, tqc_entry_t e);
    open = 1;
    open_stream = r.stream;
    open_tag = r.tag;
    next_x = 0;
    next_y = 0;
    pic = new(e.width, e.height);
    held = null;
    acc_bins = 0;
    acc_bytes = 0;
    first_nal = nals.size();
    closed_valid[r.stream] = 0;
    if (apb_valid[r.stream] && apb_tag[r.stream] != r.tag) apb_valid[r.stream] = 0;
  endfunction

  protected function void start_slice(tqc_entry_t e);
    slice_entry = e;
    pic.start_slice(e.slice_type != 0, e.first_y * pic.width + e.first_x, e.slice_qp);
    arith.start_slice(e.slice_type != 0, e.init_idc, e.slice_qp);
    slices_coded++;
  endfunction

  protected function void accept(tqc_record r);
    bit pic_last = r.mb_x == pic.width - 1 && r.mb_y == pic.height - 1;
    next_x = r.mb_x + 1;
    next_y = r.mb_y;
    if (next_x == pic.width) begin
      next_x = 0;
      next_y++;
    end
    held = r;
    if (pic_last) begin
      code_held(1);
      end_picture();
    end
  endfunction

  protected function void code_held(bit eos);
    bit pic_last = held.mb_x == pic.width - 1 && held.mb_y == pic.height - 1;
    pic.code_mb(held, eos);
    foreach (pic.mb_bins[i]) arith.code(pic.mb_bins[i]);
    mbs_coded++;
    if (pic.last_skip) mbs_skipped++;
    held = null;
    if (eos) finish_slice(pic_last);
  endfunction

  protected function void finish_slice(bit pic_end);
    byte unsigned rbsp[$];
    byte unsigned esc[$];
    bit bits[$];
    tqc_nal_t nal = new();
    int words = 0;

    for (int i = 0; i < slice_entry.hdr_bits; i++) bits.push_back(slice_entry.hdr[i]);
    while (bits.size() % 8 != 0) bits.push_back(1'b1);
    tqc_nal_util::bits_to_bytes(bits, rbsp);
    foreach (arith.bytes[i]) rbsp.push_back(arith.bytes[i]);
    acc_bins += arith.bin_count;
    tqc_nal_util::escape(rbsp, esc);

    if (pic_end) begin
      longint mbs = longint'(pic.width) * pic.height;
      while (3 * acc_bins > 32 * (acc_bytes + esc.size() + 3 * words) + 288 * mbs) words++;
      if (words > 0) begin
        int plain = esc.size();
        for (int i = 0; i < 2 * words; i++) rbsp.push_back(8'h00);
        tqc_nal_util::escape(rbsp, esc);
        if (esc.size() != plain + 3 * words)
          $error("tqc_coder_model: %0d zero words took %0d bytes", words, esc.size() - plain);
      end
    end

    nal.stream = open_stream;
    nal.tag = open_tag;
    nal.eop = pic_end;
    nal.discard = 0;
    nal.may_drop = 0;
    nal.bin_count = arith.bin_count;
    nal.zero_words = words;
    nal.data = '{8'h00, 8'h00, 8'h00, 8'h01};
    foreach (esc[i]) nal.data.push_back(esc[i]);
    nals.push_back(nal);
    acc_bytes += esc.size();
    acc_words = words;
  endfunction

  protected function void end_picture();
    if (!slice_entry.last_slice) err[TQC_E_LAST_MISMATCH] = 1;
    pic_stream = open_stream;
    pic_tag = open_tag;
    pic_discard = 0;
    pic_bins = acc_bins;
    pic_bytes = acc_bytes;
    pic_zero_words = acc_words;
    pic_count++;
    last_exact = 1;
    open = 0;
    close(open_stream, open_tag);
  endfunction

  // A cut picture ends with one unit marked discard. Its complete units may
  // be missing on the output, because the coder can cut before they end.
  protected function void cut_open(int cause);
    tqc_nal_t nal = new();
    err[TQC_E_PIC_CUT] = 1;
    if (cause >= 0) err[cause] = 1;
    for (int i = first_nal; i < nals.size(); i++) nals[i].may_drop = 1;
    nal.stream = open_stream;
    nal.tag = open_tag;
    nal.eop = 1;
    nal.discard = 1;
    nal.may_drop = 0;
    nal.data = '{8'h00, 8'h00, 8'h00, 8'h01};
    nals.push_back(nal);
    pic_stream = open_stream;
    pic_tag = open_tag;
    pic_discard = 1;
    pic_zero_words = 0;
    pic_count++;
    last_exact = 0;
    held = null;
    open = 0;
    close(open_stream, open_tag);
  endfunction

  protected function void close(int stream, int tag);
    int count = 0;
    while (queue[stream].size() > 0 && queue[stream][0].tag == tag) begin
      void'(queue[stream].pop_front());
      count++;
    end
    if (count > 0) err[TQC_E_ENTRY_DISCARD] = 1;
    closed_valid[stream] = 1;
    closed_tag[stream] = tag;
  endfunction
endclass
