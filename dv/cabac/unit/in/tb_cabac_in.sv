// =============================================================================
// tb_cabac_in.sv : record input testbench against the coder model
// =============================================================================

module tb_cabac_in;

  import tq_cabac_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         s_rec_tvalid = 1'b0;
  logic         s_rec_tready;
  logic [127:0] s_rec_tdata = '0;
  logic         s_rec_tlast = 1'b0;
  logic         se_rd_valid = 1'b0;
  logic [  1:0] se_rd_slot = '0;
  logic [  5:0] se_rd_beat = '0;
  logic [127:0] in_rd_data;
  logic         se_mb_done = 1'b0;
  logic         in_mb_valid;
  logic [  1:0] in_mb_slot;
  logic         in_mb_cut;
  logic [  2:0] in_mb_stream;
  logic [  3:0] in_mb_tag;
  logic [  7:0] in_mb_x;
  logic [  7:0] in_mb_y;
  logic [  2:0] in_mb_type;
  logic [  5:0] in_mb_qp;
  logic [  5:0] in_mb_cbp;
  logic [  1:0] in_mb_chroma_mode;
  logic [  1:0] in_mb_i16_mode;
  logic [ 15:0] in_mb_mpm;
  logic [ 47:0] in_mb_rem;
  logic [111:0] in_mb_mv;
  logic [119:0] in_mb_mvd;
  logic         in_mb_slice_first;
  logic         in_mb_pic_first;
  logic         in_mb_pic_last;
  logic         in_mb_eos;
  logic [  4:0] in_mb_entry;
  logic [ 10:0] in_mb_hdr_bits;
  logic         in_mb_slice_type;
  logic [  5:0] in_mb_slice_qp;
  logic [  1:0] in_mb_init_idc;
  logic [  8:0] in_mb_width;
  logic [  7:0] in_mb_height;
  logic [  7:0] in_mb_first_x;
  logic [  7:0] in_mb_first_y;
  logic [431:0] in_mb_sig;
  logic [107:0] in_mb_lastpos;
  logic [ 26:0] in_mb_cbf;
  logic         in_top_rd_valid;
  logic [  1:0] in_top_rd_slot;
  logic [  7:0] in_top_rd_column;
  logic         in_bind_valid;
  logic [  2:0] in_bind_stream;
  logic [  3:0] in_bind_tag;
  logic [  7:0] in_bind_x;
  logic [  7:0] in_bind_y;
  logic         in_bind_first;
  logic         regs_bind_done = 1'b0;
  logic [  1:0] regs_bind_result = '0;
  logic [  4:0] regs_bind_entry = '0;
  logic [ 10:0] regs_bind_hdr_bits = '0;
  logic         regs_bind_slice_type = 1'b0;
  logic [  5:0] regs_bind_qp = '0;
  logic [  1:0] regs_bind_init_idc = '0;
  logic [  8:0] regs_bind_width = '0;
  logic [  7:0] regs_bind_height = '0;
  logic         regs_bind_last = 1'b0;
  logic         in_close_valid;
  logic [  2:0] in_close_stream;
  logic [  3:0] in_close_tag;
  logic         regs_abort_valid = 1'b0;
  logic [  2:0] regs_abort_stream = '0;
  logic [  3:0] regs_abort_tag = '0;
  logic [ 10:0] in_err;
  logic         in_open_valid;
  logic [  2:0] in_open_stream;
  logic [  3:0] in_open_tag;
  logic         in_busy;

  tq_cabac_in u_dut (.*);

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  tqc_coder_model model = new();

  // beats waiting for the port, {tlast, data}
  logic [128:0] beat_q[$];

  // every record sent, by its beat 0 in order, with its body
  typedef struct {
    logic [127:0] beats[56];
    int nbeats;
  } sent_t;
  sent_t sent[$];

  // bench slice queues and the entries taken
  typedef struct {
    int tag;
    int first_x;
    int first_y;
    int slice_type;
    int qp;
    int idc;
    int width;
    int height;
    bit last;
    int hdr_bits;
    int id;
  } entry_t;
  entry_t queue[8][$];
  entry_t taken[$];
  int entry_owed[32];
  int entry_count = 0;

  // picture outcomes, {stream, tag, discard}
  int rtl_pics[$];
  int last_end = -1;
  logic [10:0] err_seen = '0;

  // ---------------------------------------------------------------------------
  // Record construction
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] header(int kind, int stream, int tag, int x, int y, int mb_type,
                                          int qp, bit slice, bit ptype, int cbp, int cmode,
                                          int i16);
    logic [127:0] h = '0;
    h[1:0]   = kind[1:0];
    h[4:2]   = stream[2:0];
    h[8:5]   = tag[3:0];
    h[16:9]  = x[7:0];
    h[24:17] = y[7:0];
    h[35:25] = $urandom;
    h[38:36] = mb_type[2:0];
    h[44:39] = qp[5:0];
    h[45]    = slice;
    h[46]    = ptype;
    h[52:47] = cbp[5:0];
    h[54:53] = cmode[1:0];
    h[56:55] = i16[1:0];
    h[127:57] = {$urandom, $urandom, $urandom};
    return h;
  endfunction

  function automatic logic [15:0] level();
    int r = $urandom_range(0, 99);
    if (r < 70) return 16'h0000;
    if (r < 90) return 16'($urandom_range(1, 3)) * ($urandom_range(0, 1) ? 16'h0001 : 16'hFFFF);
    if (r < 95) return 16'h7FFF;
    return 16'h8001;
  endfunction

  function automatic void body(ref logic [127:0] beats[56], input int mb_type, input int dense);
    for (int b = 1; b < 56; b++) begin
      beats[b] = {$urandom, $urandom, $urandom, $urandom};
      if (b >= 5) begin
        for (int i = 0; i < 8; i++) beats[b][16*i+:16] = (dense != 0) ? level() : 16'h0000;
      end
    end
    if (dense == 2) begin
      for (int b = 5; b < 56; b++)
        for (int i = 0; i < 8; i++) if ($urandom_range(0, 3) == 0) beats[b][16*i+:16] = 16'h0001;
    end
  endfunction

  // sends a record whose beat 55 carries TLAST, or with framing faults
  task automatic send_record(logic [127:0] h, int mb_type, int framing);
    sent_t r;
    bit tl[$];
    logic [127:0] bl[$];
    int n = 56;
    r.beats[0] = h;
    body(r.beats, mb_type, $urandom_range(0, 2));
    if (framing == 1) n = $urandom_range(1, 55);
    r.nbeats = n;
    sent.push_back(r);
    for (int b = 0; b < n; b++) begin
      bit last = (b == n - 1) && (framing != 2);
      beat_q.push_back({last, r.beats[b]});
      bl.push_back(r.beats[b]);
      tl.push_back(last);
    end
    if (framing == 2) begin
      // no TLAST on beat 55: a spare beat ends the resynchronization
      beat_q.push_back({1'b1, 128'h0});
      bl.push_back('0);
      tl.push_back(1'b1);
    end
    model.record(bl, tl);
  endtask

  task automatic send_marker(int stream, int tag, bit good);
    bit tl[$];
    logic [127:0] bl[$];
    logic [127:0] h = header(1, stream, tag, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    beat_q.push_back({good, h});
    bl.push_back(h);
    tl.push_back(good);
    if (!good) begin
      beat_q.push_back({1'b1, 128'h0});
      bl.push_back('0);
      tl.push_back(1'b1);
    end
    model.record(bl, tl);
  endtask

  function automatic void push_entry(int stream, int tag, int fx, int fy, int st, int w, int h,
                                     bit last);
    tqc_entry_t e = new();
    entry_t b;
    e.put_bits(64'h0000_0000_4100_0000 | $urandom, 9 + $urandom_range(0, 40));
    e.slice_type = st;
    e.slice_qp = $urandom_range(0, 51);
    e.init_idc = $urandom_range(0, 2);
    e.tag = tag;
    e.last_slice = last;
    e.first_x = fx;
    e.first_y = fy;
    e.width = w;
    e.height = h;
    if (model.push(stream, e) != 0) return;
    b.tag = tag;
    b.first_x = fx;
    b.first_y = fy;
    b.slice_type = st;
    b.qp = e.slice_qp;
    b.idc = e.init_idc;
    b.width = w;
    b.height = h;
    b.last = last;
    b.hdr_bits = e.hdr_bits;
    if ($test$plusargs("DEBUG"))
      $display("%0t push s%0d t%0d (%0d,%0d) type %0d last %0d", $time, stream, tag, fx, fy, st,
               last);
    b.id = entry_count % 32;
    entry_count++;
    queue[stream].push_back(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Source driver
  // ---------------------------------------------------------------------------
  int src_gap = 10;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_rec_tvalid && s_rec_tready) s_rec_tvalid <= 1'b0;
      if ((!s_rec_tvalid || s_rec_tready) && beat_q.size() > 0 &&
          $urandom_range(0, 99) >= src_gap) begin
        {s_rec_tlast, s_rec_tdata} <= beat_q.pop_front();
        s_rec_tvalid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice queue stand-in
  // ---------------------------------------------------------------------------
  int bind_wait = 0;
  bit abort_bind = 1'b0;

  always @(posedge clk) begin
    regs_bind_done <= 1'b0;
    if (rst_n && in_bind_valid && !regs_bind_done) begin
      if (abort_bind) begin
        regs_bind_done   <= 1'b1;
        regs_bind_result <= 2'd3;
        abort_bind = 1'b0;
      end else if (queue[in_bind_stream].size() > 0) begin
        if (bind_wait > 0) bind_wait--;
        else begin
          entry_t e;
          e = queue[in_bind_stream][0];
          bind_wait = $urandom_range(0, 4);
          regs_bind_done <= 1'b1;
          if ($test$plusargs("DEBUG"))
            $display("%0t head s%0d t%0d (%0d,%0d)", $time, in_bind_stream, e.tag, e.first_x,
                     e.first_y);
          if (e.tag != in_bind_tag || e.first_x != in_bind_x || e.first_y != in_bind_y) begin
            regs_bind_result <= 2'd2;
          end else begin
            void'(queue[in_bind_stream].pop_front());
            taken.push_back(e);
            entry_owed[e.id]++;
            regs_bind_result     <= 2'd0;
            regs_bind_entry      <= 5'(e.id);
            regs_bind_hdr_bits   <= 11'(e.hdr_bits);
            regs_bind_slice_type <= e.slice_type[0];
            regs_bind_qp         <= 6'(e.qp);
            regs_bind_init_idc   <= 2'(e.idc);
            regs_bind_width      <= 9'(e.width);
            regs_bind_height     <= 8'(e.height);
            regs_bind_last       <= e.last;
          end
        end
      end
    end
    if (rst_n && in_close_valid) begin
      while (queue[in_close_stream].size() > 0 && queue[in_close_stream][0].tag == in_close_tag)
        void'(queue[in_close_stream].pop_front());
    end
    if (rst_n) err_seen <= err_seen | in_err;
    if (rst_n && $test$plusargs("DEBUG")) begin
      if (in_err != 0) $display("%0t err %b", $time, in_err);
      if (in_close_valid) $display("%0t close s%0d t%0d", $time, in_close_stream, in_close_tag);
      if (regs_bind_done)
        $display("%0t bind s%0d t%0d (%0d,%0d) first %0d -> %0d", $time, in_bind_stream,
                 in_bind_tag, in_bind_x, in_bind_y, in_bind_first, regs_bind_result);
      if (u_dut.head_pop && u_dut.state_q == 0)
        $display("%0t beat0 kind %0d s%0d t%0d (%0d,%0d) ss %0d last %0d", $time,
                 u_dut.head_data[1:0], u_dut.head_data[4:2], u_dut.head_data[8:5],
                 u_dut.head_data[16:9], u_dut.head_data[24:17], u_dut.head_data[45],
                 u_dut.head_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Independent summaries
  // ---------------------------------------------------------------------------
  function automatic void summaries(logic [127:0] beats[56], output logic [431:0] sig,
                                    output logic [107:0] lastpos, output logic [26:0] cbf);
    int t = beats[0][38:36];
    logic [5:0] cbp = beats[0][52:47];
    sig = '0;
    lastpos = '0;
    cbf = '0;
    if (t == 5 && cbp[3:0] != 0) cbp[3:0] = 4'hF;
    for (int blk = 0; blk < 27; blk++) begin
      bit covered;
      int npos = (blk == 17 || blk == 18) ? 4 : 16;
      bit skip0 = (blk >= 1 && blk <= 16 && t == 5) || blk >= 19;
      if (blk == 0) covered = (t == 5);
      else if (blk <= 16) covered = cbp[(blk-1)/4];
      else if (blk <= 18) covered = cbp[5:4] != 0;
      else covered = cbp[5:4] == 2;
      for (int k = 0; k < npos; k++) begin
        logic [15:0] v;
        if (blk == 0) v = beats[5+k/8][16*(k%8)+:16];
        else if (blk <= 16) v = beats[7+2*(blk-1)+k/8][16*(k%8)+:16];
        else if (blk == 17) v = beats[39][16*k+:16];
        else if (blk == 18) v = beats[39][64+16*k+:16];
        else v = beats[40+2*(blk-19)+k/8][16*(k%8)+:16];
        if (covered && v != 0 && !(skip0 && k == 0)) begin
          sig[16*blk+k] = 1'b1;
          lastpos[4*blk+:4] = 4'(k);
          cbf[blk] = 1'b1;
        end
      end
    end
  endfunction

  // the first later beat 0 of the same picture at the next raster position
  function automatic int eos_of(int index, int width, int height);
    logic [127:0] h = sent[index].beats[0];
    int nx = h[16:9] + 1;
    int ny = h[24:17];
    if (nx == width) begin
      nx = 0;
      ny++;
    end
    if (ny == height) return 1;
    for (int i = index + 1; i < sent.size(); i++) begin
      logic [127:0] g = sent[i].beats[0];
      if (g[1:0] == 0 && g[4:2] == h[4:2] && g[8:5] == h[8:5] && g[16:9] == nx && g[24:17] == ny)
        return g[45];
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer stand-in
  // ---------------------------------------------------------------------------
  int seq_gap = 30;
  int reads_left = 0;
  int hold = 0;
  bit noted = 1'b0;
  logic rd_pend = 1'b0;
  logic [127:0] rd_expect;
  logic [127:0] rd_expect_next;

  function automatic int find_sent(logic [2:0] stream, logic [3:0] tag, logic [7:0] x,
                                   logic [7:0] y);
    for (int i = sent.size() - 1; i >= 0; i--) begin
      logic [127:0] g = sent[i].beats[0];
      if (g[1:0] == 0 && g[4:2] == stream && g[8:5] == tag && g[16:9] == x && g[24:17] == y &&
          sent[i].nbeats == 56)
        return i;
    end
    return -1;
  endfunction

  // Top entry reads: a coded slot must have been named, with its own column,
  // since it was last released
  bit         top_read_seen[4];
  logic [7:0] top_read_column[4];

  always @(posedge clk) begin
    if (rst_n && in_top_rd_valid) begin
      top_read_seen[in_top_rd_slot]   = 1'b1;
      top_read_column[in_top_rd_slot] = in_top_rd_column;
    end
  end

  task automatic check_slot();
    int i = find_sent(in_mb_stream, in_mb_tag, in_mb_x, in_mb_y);
    logic [431:0] sig;
    logic [107:0] lastpos;
    logic [26:0] cbf;
    logic [127:0] h;
    logic [5:0] cbp;
    int eos;
    int ti = -1;
    check(i >= 0, $sformatf("slot (%0d,%0d) of %0d/%0d was never sent", in_mb_x, in_mb_y,
                            in_mb_stream, in_mb_tag));
    if (i < 0) return;
    h = sent[i].beats[0];
    cbp = h[52:47];
    if (h[38:36] == 5 && cbp[3:0] != 0) cbp[3:0] = 4'hF;
    summaries(sent[i].beats, sig, lastpos, cbf);
    check(in_mb_type == h[38:36] && in_mb_qp == h[44:39] && in_mb_cbp == cbp &&
          in_mb_chroma_mode == h[54:53] && in_mb_i16_mode == h[56:55], "header fields");
    check(in_mb_mpm == sent[i].beats[1][79:64] && in_mb_rem == sent[i].beats[1][127:80],
          "intra modes");
    check(in_mb_mv == sent[i].beats[3][111:0] && in_mb_mvd == sent[i].beats[4][119:0], "MVs");
    check(in_mb_sig == sig, $sformatf("significance of (%0d,%0d)", in_mb_x, in_mb_y));
    check(in_mb_lastpos == lastpos, "last positions");
    check(in_mb_cbf == cbf, $sformatf("coded_block_flag %h, expected %h", in_mb_cbf, cbf));
    check(top_read_seen[in_mb_slot] && top_read_column[in_mb_slot] == in_mb_x,
          $sformatf("top entry read of slot %0d for (%0d,%0d)", in_mb_slot, in_mb_x, in_mb_y));
    foreach (taken[k])
      if (taken[k].id == in_mb_entry) ti = k;  // the latest entry with that number
    check(ti >= 0, "slice entry was never taken");
    if (ti >= 0) begin
      check(taken[ti].first_x == in_mb_first_x && taken[ti].first_y == in_mb_first_y &&
            taken[ti].slice_type == in_mb_slice_type && taken[ti].qp == in_mb_slice_qp &&
            taken[ti].idc == in_mb_init_idc && taken[ti].hdr_bits == in_mb_hdr_bits,
            "slice parameters");
      eos = eos_of(i, in_mb_width, in_mb_height);
      check(eos == in_mb_eos, $sformatf("end_of_slice_flag %0d, expected %0d at (%0d,%0d)",
                                         in_mb_eos, eos, in_mb_x, in_mb_y));
      check(in_mb_pic_last == (in_mb_x == in_mb_width - 1 && in_mb_y == in_mb_height - 1),
            "picture last MB");
    end
  endtask

  always @(posedge clk) begin
    se_mb_done  <= 1'b0;
    se_rd_valid <= 1'b0;
    rd_pend     <= se_rd_valid;
    rd_expect   <= rd_expect_next;
    if (rd_pend) check(in_rd_data == rd_expect, "record buffer read data");
    if (rst_n && in_mb_valid && !se_mb_done) begin
      if (hold == 0) begin
        hold = 1 + $urandom_range(0, seq_gap);
        reads_left = in_mb_cut ? 0 : $urandom_range(0, 12);
        noted = 1'b0;
        if ($test$plusargs("DEBUG"))
          $display("%0t slot %0d s%0d t%0d (%0d,%0d) cut %0d sf %0d eos %0d pl %0d", $time,
                   in_mb_slot, in_mb_stream, in_mb_tag, in_mb_x, in_mb_y, in_mb_cut,
                   in_mb_slice_first, in_mb_eos, in_mb_pic_last);
        if (!in_mb_cut) check_slot();
        if (in_mb_slice_first) begin
          check(entry_owed[in_mb_entry] > 0, "entry carried with none owed");
          entry_owed[in_mb_entry]--;
        end
        if (!in_mb_cut && in_mb_pic_last) begin
          rtl_pics.push_back({in_mb_stream, in_mb_tag, 1'b0});
          last_end = {in_mb_stream, in_mb_tag};
        end
      end
      // picture outcomes as the sequencer sees them; a cut can rise while presented
      if (in_mb_cut && !noted) begin
        noted = 1'b1;
        if ({in_mb_stream, in_mb_tag} != last_end) begin
          rtl_pics.push_back({in_mb_stream, in_mb_tag, 1'b1});
          last_end = {in_mb_stream, in_mb_tag};
        end
      end
      if (in_mb_cut) reads_left = 0;
      if (hold == 0) begin
      end else if (reads_left > 0 && $urandom_range(0, 1)) begin
        int i;
        int beat;
        i = find_sent(in_mb_stream, in_mb_tag, in_mb_x, in_mb_y);
        beat = $urandom_range(1, 55);
        reads_left--;
        se_rd_valid <= 1'b1;
        se_rd_slot  <= in_mb_slot;
        se_rd_beat  <= 6'(beat);
        rd_expect_next <= (i >= 0) ? sent[i].beats[beat] : 'x;
      end else if (reads_left == 0 && !rd_pend && !se_rd_valid) begin
        hold--;
        if (hold == 0) begin
          se_mb_done <= 1'b1;
          top_read_seen[in_mb_slot] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int last_tag[8];
  int recent[$];
  int avoid_stream = -1;

  task automatic pick(output int s, output int t);
    do begin
      s = $urandom_range(0, 7);
      t = $urandom_range(0, 15);
    end while (s == avoid_stream || ({s[2:0], t[3:0]} inside {recent}) || t == last_tag[s]);
    recent.push_back({s[2:0], t[3:0]});
    if (recent.size() > 8) void'(recent.pop_front());
    last_tag[s] = t;
    avoid_stream = -1;
    while (beat_q.size() > 100) @(posedge clk);
  endtask

  task automatic wait_drained();
    int guard = 0;
    while ((beat_q.size() > 0 || s_rec_tvalid || u_dut.state_q != 3'd0 ||
            u_dut.u_buf.count_q != 0 || u_dut.cut_pend_q) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
    check(guard < 200000, "input drained");
  endtask

  task automatic wait_queue(int stream);
    int guard = 0;
    while (queue[stream].size() > 0 && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, "slice queue emptied");
  endtask

  // one picture of stream s with faults picked by fault
  task automatic picture(int fault);
    int s;
    int t;
    int w = $urandom_range(4, 6);
    int h = $urandom_range(1, 3);
    int st = $urandom_range(0, 1);
    int n = w * h;
    int slices = $urandom_range(1, (n < 3) ? n : 3);
    int starts[$];
    int stop_at = n;
    pick(s, t);
    wait_queue(s);

    // slice starts in raster order, the first at MB 0
    starts.push_back(0);
    while (starts.size() < slices) begin
      int a = $urandom_range(1, n - 1);
      if (!(a inside {starts})) starts.push_back(a);
    end
    starts.sort();
    foreach (starts[k]) begin
      int fx = starts[k] % w;
      int fy = starts[k] / w;
      bit last = (k == starts.size() - 1);
      if (fault == 1 && k == starts.size() - 1) fx = (fx + 1) % w;  // wrong first MB
      if (fault == 2) last = !last;  // LAST_SLICE in the wrong place
      push_entry(s, t, fx, fy, st, w, h, last);
    end

    if (fault == 3) begin  // next picture comes early
      stop_at = $urandom_range(1, n - 1);
      avoid_stream = s;
    end
    for (int a = 0; a < stop_at; a++) begin
      int x = a % w;
      int y = a / w;
      int mt = st ? $urandom_range(0, 5) : $urandom_range(4, 5);
      int qp = $urandom_range(0, 51);
      int cbp = {$urandom_range(0, 2), 4'($urandom)};
      int framing = 0;
      bit ss = (a inside {starts});
      if (fault == 4 && a == n / 2) qp = 60;
      if (fault == 5 && a == n / 2) cbp[5:4] = 3;
      if (fault == 6 && a == n / 2) framing = $urandom_range(1, 2);
      if (fault == 7 && a == n / 2) x = (x + 1) % w;  // out of order
      if (fault == 8 && a == 0) begin  // starts mid-picture
        x = 1;
      end
      if (fault == 9 && a == n / 2) mt = st ? 7 : 0;
      if (fault == 10 && a == n / 2) send_marker(s, t, 1);
      if (fault == 11 && a == n / 2) send_marker(s, t, 0);
      if (fault == 12 && a == n / 2) begin
        logic [127:0] r = header(2 + $urandom_range(0, 1), s, t, x, y, 0, 0, 0, 0, 0, 0, 0);
        bit tl[$];
        logic [127:0] bl[$];
        beat_q.push_back({1'b1, r});
        bl.push_back(r);
        tl.push_back(1'b1);
        model.record(bl, tl);
      end
      if (fault == 13 && a == n / 2) begin
        // APB abort of the open picture, then the rest of its records and its marker
        wait_drained();
        regs_abort_stream <= 3'(s);
        regs_abort_tag    <= 4'(t);
        regs_abort_valid  <= 1'b1;
        while (queue[s].size() > 0 && queue[s][0].tag == t) void'(queue[s].pop_front());
        @(posedge clk);
        regs_abort_valid <= 1'b0;
        model.apb_abort(s, t);
      end
      send_record(header(0, s, t, x, y, mt, qp, ss, st, cbp, $urandom_range(0, 3),
                         $urandom_range(0, 3)), mt, framing);
    end
    if (fault == 13) send_marker(s, t, 1);
  endtask

  // widest picture, slices from column 255 and from column 0
  int wide_pics[$];

  // With misplace set, (0, y) is sent again after (255, y), where (0, y + 1) is
  // expected, and no entry is pushed after it.
  task automatic wide_picture(int rows, bit misplace);
    localparam int W = 256;
    int s;
    int t;
    int st = $urandom_range(0, 1);
    int n = W * rows;
    int fault_row = misplace ? $urandom_range(0, rows - 2) : -1;
    bit start[];
    int last_start = 0;
    bit faulted = 1'b0;
    pick(s, t);
    wait_queue(s);
    wide_pics.push_back({s[2:0], t[3:0], misplace});

    start = new[n];
    start[0] = 1'b1;
    for (int y = 0; y < rows; y++) begin
      start[y*W+W-1] = (y == 0) || ($urandom_range(0, 1) == 1);
      if (y > 0) start[y*W] = (y == 1) || ($urandom_range(0, 1) == 1);
    end
    for (int a = 0; a < n; a++) if (start[a]) last_start = a;

    for (int a = 0; a < n; a++) begin
      int x = a % W;
      int y = a / W;
      int mt = st ? $urandom_range(0, 5) : $urandom_range(4, 5);
      while (beat_q.size() > 200) @(posedge clk);
      if (start[a] && !faulted) push_entry(s, t, x, y, st, W, rows, a == last_start);
      send_record(header(0, s, t, x, y, mt, $urandom_range(0, 51), start[a], st,
                         {$urandom_range(0, 2), 4'($urandom)}, $urandom_range(0, 3),
                         $urandom_range(0, 3)), mt, 0);
      if (y == fault_row && x == W - 1) begin
        send_record(header(0, s, t, 0, y, mt, $urandom_range(0, 51), 1'b0, st, 0, 0, 0), mt, 0);
        faulted = 1'b1;
      end
    end
  endtask

  // a slice start with no queued entry, ended by an APB abort
  task automatic waiting_picture();
    int s;
    int t;
    int guard = 0;
    pick(s, t);
    wait_queue(s);
    send_record(header(0, s, t, 0, 0, 4, 30, 1, 0, 0, 0, 0), 4, 0);
    while (!(in_bind_valid && in_bind_stream == s && in_bind_tag == t) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 100000, "bind request of a waiting picture");
    repeat ($urandom_range(1, 20)) @(posedge clk);
    abort_bind = 1'b1;
    regs_abort_stream <= 3'(s);
    regs_abort_tag    <= 4'(t);
    regs_abort_valid  <= 1'b1;
    @(posedge clk);
    regs_abort_valid <= 1'b0;
    model.apb_abort(s, t);
    // a later record of the aborted picture is dropped with no flag
    send_record(header(0, s, t, 1, 0, 4, 30, 0, 0, 0, 0, 0), 4, 0);
    send_marker(s, t, 1);
  endtask

  initial begin
    int pictures;
    int wide_rows;
    int model_pics[$];
    pictures = 60;
    wide_rows = 2;
    void'($value$plusargs("PICTURES=%d", pictures));
    void'($value$plusargs("WIDE_ROWS=%d", wide_rows));
    for (int s = 0; s < 8; s++) last_tag[s] = $urandom_range(0, 15);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int p = 0; p < pictures; p++) begin
      int r;
      r = $urandom_range(0, 99);
      src_gap = $urandom_range(0, 1) ? 0 : $urandom_range(0, 60);
      seq_gap = $urandom_range(0, 1) ? 2 : $urandom_range(0, 120);

      // widest pictures first, at a pace that keeps a full-size one short
      if (p < 2) begin
        src_gap = $urandom_range(0, 10);
        seq_gap = $urandom_range(2, 8);
      end
      if (p == 0) wide_picture(wide_rows, 1'b0);
      else if (p == 1 && wide_rows > 1 && pictures > 2) wide_picture(wide_rows, 1'b1);
      else if (r < 45 || p == pictures - 1) picture(0);
      else if (r < 95) picture($urandom_range(1, 13));
      else waiting_picture();
    end
    wait_drained();
    begin
      int guard;
      guard = 0;
      while ((u_dut.u_slots.count_q != 0 || u_dut.cutonly_q) && guard < 200000) begin
        @(posedge clk);
        guard++;
      end
    end
    repeat (20) @(posedge clk);

    // picture outcomes against the model
    foreach (model.nals[k])
      if (model.nals[k].eop) model_pics.push_back({3'(model.nals[k].stream), 4'(model.nals[k].tag),
                                                   model.nals[k].discard});
    check(rtl_pics.size() == model_pics.size(), $sformatf(
          "%0d pictures ended, model %0d", rtl_pics.size(), model_pics.size()));
    for (int k = 0; k < rtl_pics.size() && k < model_pics.size(); k++)
      check(rtl_pics[k] == model_pics[k], $sformatf(
            "picture %0d ended as %h, model %h", k, rtl_pics[k], model_pics[k]));
    foreach (entry_owed[k]) check(entry_owed[k] == 0, $sformatf("entry %0d not carried", k));
    foreach (wide_pics[k])
      check(k < model_pics.size() && model_pics[k] == wide_pics[k], $sformatf(
            "widest picture %0d should end as %h in the model", k, wide_pics[k]));
    check((err_seen & 11'h5E8) == (model.err & 11'h5E8), $sformatf(
          "flags %h, model %h", err_seen & 11'h5E8, model.err & 11'h5E8));
    $display("tb_cabac_in: %0d pictures, %0d MBs coded by the model", pictures, model.mbs_coded);
    if ($test$plusargs("DEBUG")) begin
      foreach (rtl_pics[k]) $display("rtl %0d: %h", k, rtl_pics[k]);
      foreach (model_pics[k]) $display("model %0d: %h", k, model_pics[k]);
      $display("state %0d slots %0d open %0d cutonly %0d", u_dut.state_q, u_dut.u_slots.count_q,
               u_dut.open_valid_q, u_dut.cutonly_q);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_cabac_in failed");
    $finish;
  end

  initial begin
    #20000000;
    $error("tb_cabac_in: cycle watchdog");
    $finish;
  end

endmodule
