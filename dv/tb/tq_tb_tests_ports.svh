// =============================================================================
// tq_tb_tests_ports.svh : cycle figures of the interface at the ports
// =============================================================================

class tq_ports_tests extends tq_race_tests;

  // ---------------------------------------------------------------------------
  // Figures of the interface chapter
  // ---------------------------------------------------------------------------
  localparam int SRC_IDLE_MIN = 2;  // idle cycles between two source packets
  localparam int CAND_AHEAD_MAX = 4;  // candidate beats taken ahead of pairing
  localparam int PIX_BEATS_SRC = 48;  // pixel beats of a source packet
  localparam int WRITE_ACTS = 1;  // a write acts this many edges after it completes
  localparam int STRAY_RAISE = 2;  // edges from a misplaced descriptor to its abort
  localparam int CLOSE_LAG = 1;  // edges from the later TLAST to the picture close
  localparam int LENGTH_LAG = 3;  // edges from a short packet's TLAST to its abort
  localparam int GROUP_LAG = 4;  // edges from the last beat of its group to that abort

  // round kinds of the picture-start races
  localparam int START_COMMIT = 0;
  localparam int START_CTRL = 1;
  localparam int START_ABORT_NEW = 2;
  localparam int START_ABORT_OLD = 3;
  localparam int START_BANK = 4;

  // round kinds of the picture-close races
  localparam int CLOSE_ABORT = 0;
  localparam int CLOSE_STRAY = 1;

  // ---------------------------------------------------------------------------
  // Port logs, on the scale of sys.cycle read at the rising edge
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [63:0] word;
    longint    first_valid;  // first edge that sampled its TVALID high
    longint    desc_edge;
    longint    tlast_edge;
    int        beats;
    bit        steady;       // every pixel beat on the edge after the one before
  } src_packet_t;

  typedef struct {
    bit [127:0] head;
    longint     first_valid;
    longint     head_edge;
    longint     tlast_edge;
    int         beats;
  } group_t;

  typedef struct {
    bit [35:0] head;
    longint    first_valid;
    longint    tlast_edge;
  } out_packet_t;

  typedef struct {
    longint    done_edge;
    bit        write;
    bit [16:0] addr;
    bit [31:0] wdata;
    int        waits;
  } apb_done_t;

  src_packet_t src_log[$];
  group_t cand_log[$];
  out_packet_t rec_log[$];
  out_packet_t pix_log[$];
  apb_done_t apb_log[$];
  bit irq_at[longint];
  longint cand_beats;
  int idle_breaks;
  longint idle_least = 1000;  // fewest edges from a TLAST to the next descriptor
  int ready_moves;
  int rate_packets;  // source packets held to one beat a cycle
  int offsets_aimed;
  int offsets_reached;

  // pixel packet in progress, and the header on the port
  int pix_key;
  int pix_pos;
  int pix_beats;
  int pix_head_key;
  int pix_head_pos;

  // idle-engine figures taken for the reset case
  int src_wait_idle;
  int cand_wait_idle;

  // sweep tallies: rounds that reached each aimed offset
  int start_reached[5][int];
  int close_reached[2][int];
  int own_reached[int];
  int length_reached[2][int];

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env);
    tq_ports_tests t = new(env);
    t.port_cycles();
  endtask

  // ---------------------------------------------------------------------------
  // Port watchers
  // ---------------------------------------------------------------------------
  // Each wakes on the rising edge and reads the ports before the design's
  // flops update, so a value read there is the one of the cycle that ends.
  task watch_src();
    bit          head = 1'b1;
    longint      last_tlast = -100;
    src_packet_t cur;
    cur.first_valid = -1;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) begin
        head            = 1'b1;
        last_tlast      = -100;
        cur.first_valid = -1;
        continue;
      end
      if (env.src.vif.tvalid && head && cur.first_valid < 0) cur.first_valid = sys.cycle;
      if (!(env.src.vif.tvalid && env.src.vif.tready)) continue;
      if (head) begin
        cur.word      = env.src.vif.tdata;
        cur.desc_edge = sys.cycle;
        cur.beats     = 1;
        cur.steady    = 1'b1;
        if (sys.cycle - last_tlast < idle_least) idle_least = sys.cycle - last_tlast;
        if (sys.cycle - last_tlast <= SRC_IDLE_MIN) begin
          idle_breaks++;
          tq_tb_report::note_fail($sformatf(
                                  "source descriptor 0x%06h taken %0d edges after the previous TLAST, at least %0d idle cycles expected",
                                  cur.word[23:0],
                                  sys.cycle - last_tlast,
                                  SRC_IDLE_MIN
                                  ));
        end
      end else begin
        if (sys.cycle != cur.desc_edge + cur.beats) cur.steady = 1'b0;
        cur.beats++;
      end
      head = env.src.vif.tlast;
      if (head) begin
        cur.tlast_edge = sys.cycle;
        last_tlast     = sys.cycle;
        src_log.push_back(cur);
        cur.first_valid = -1;
      end
    end
  endtask

  task watch_cand();
    bit     head = 1'b1;
    group_t cur;
    cur.first_valid = -1;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) begin
        head            = 1'b1;
        cur.first_valid = -1;
        continue;
      end
      if (env.cand.vif.tvalid && head && cur.first_valid < 0) cur.first_valid = sys.cycle;
      if (!(env.cand.vif.tvalid && env.cand.vif.tready)) continue;
      cand_beats++;
      if (head) begin
        cur.head      = env.cand.vif.tdata;
        cur.head_edge = sys.cycle;
        cur.beats     = 0;
      end
      cur.beats++;
      head = env.cand.vif.tlast;
      if (head) begin
        cur.tlast_edge = sys.cycle;
        cand_log.push_back(cur);
        cur.first_valid = -1;
      end
    end
  endtask

  // Both input TREADYs come from flops, so they move only at a rising edge,
  // or with the asynchronous reset. The watch starts at the first edge it
  // sees, because it is forked in the time step of an edge.
  task watch_ready(bit is_cand);
    realtime last_edge = -1;
    fork
      forever begin
        @(posedge sys.clk);
        last_edge = $realtime;
      end
      forever begin
        if (is_cand) @(env.cand.vif.tready);
        else @(env.src.vif.tready);
        if (sys.rst_n === 1'b1 && last_edge >= 0 && $realtime != last_edge) begin
          ready_moves++;
          tq_tb_report::note_fail($sformatf(
                                  "%s TREADY changed at time %0t, between clock edges",
                                  tq_tb_report::choose(
                                      is_cand, "candidate", "source"
                                  ),
                                  $realtime
                                  ));
        end
      end
    join_none
  endtask

  task watch_out(bit is_pix);
    virtual tq_axis_rx_if #(128) vif = is_pix ? env.pix_mon.vif : env.rec_mon.vif;
    bit                          head = 1'b1;
    out_packet_t                 cur;
    cur.first_valid = -1;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) begin
        head            = 1'b1;
        cur.first_valid = -1;
        continue;
      end
      if (vif.tvalid && head && cur.first_valid < 0) begin
        cur.first_valid = sys.cycle;
        cur.head        = vif.tdata[35:0];
        if (is_pix) begin
          pix_head_key = 16 * vif.tdata[4:2] + vif.tdata[8:5];
          pix_head_pos = vif.tdata[24:9];
        end
      end
      if (!(vif.tvalid && vif.tready)) continue;
      if (is_pix) begin
        if (head) begin
          pix_key   = 16 * vif.tdata[4:2] + vif.tdata[8:5];
          pix_pos   = vif.tdata[24:9];
          pix_beats = 0;
        end
        pix_beats++;
      end
      head = vif.tlast;
      if (head) begin
        cur.tlast_edge = sys.cycle;
        if (is_pix) pix_log.push_back(cur);
        else rec_log.push_back(cur);
        cur.first_valid = -1;
      end
    end
  endtask

  task watch_bus();
    int waits = 0;
    forever begin
      @(posedge sys.clk);
      if (env.apb.vif.psel && env.apb.vif.penable) begin
        waits++;
        if (env.apb.vif.pready) begin
          apb_done_t done;
          done.done_edge = sys.cycle;
          done.write = env.apb.vif.pwrite;
          done.addr = env.apb.vif.paddr;
          done.wdata = env.apb.vif.pwdata;
          done.waits = waits;
          apb_log.push_back(done);
          waits = 0;
        end
      end else begin
        waits = 0;
      end
    end
  endtask

  // irq of the cycle that the coming edge ends, keyed by that edge
  task watch_irq();
    forever begin
      @(negedge sys.clk);
      irq_at[sys.cycle] = sys.irq;
      if (irq_at.exists(sys.cycle - 400)) irq_at.delete(sys.cycle - 400);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Log lookups
  // ---------------------------------------------------------------------------
  static function bit [23:0] desc_key(tq_mb_in mb);
    return {8'(mb.mby), 8'(mb.mbx), 4'(mb.tag), 1'b0, 3'(mb.stream)};
  endfunction

  function int find_src(tq_mb_in mb, longint from = 0);
    foreach (src_log[i])
    if (src_log[i].word[23:0] == desc_key(mb) && src_log[i].desc_edge >= from) return i;
    return -1;
  endfunction

  // the latest packet of a position, for a stray that repeats one
  function int find_src_last(tq_mb_in mb, longint from = 0);
    for (int i = src_log.size() - 1; i >= 0; i--)
    if (src_log[i].word[23:0] == desc_key(mb) && src_log[i].desc_edge >= from) return i;
    return -1;
  endfunction

  // the first record or pixel packet header of an MB (kind 0) or a marker (kind 1)
  function int find_out(ref out_packet_t log[$], input int kind, int stream, int tag, int mbx = 0,
                        int mby = 0, longint from = 0);
    foreach (log[i]) begin
      bit [35:0] h = log[i].head;
      if (h[1:0] == kind && h[4:2] == stream && h[8:5] == tag && h[16:9] == mbx &&
          h[24:17] == mby && log[i].first_valid >= from)
        return i;
    end
    return -1;
  endfunction

  function int count_out(ref out_packet_t log[$], input int kind, int stream, int tag,
                         longint from);
    int count = 0;
    foreach (log[i])
    if (log[i].head[1:0] == kind && log[i].head[4:2] == stream && log[i].head[8:5] == tag &&
          log[i].first_valid >= from)
      count++;
    return count;
  endfunction

  // edge of the latest completed write to addr at or after from, -1 when none
  function longint write_edge(bit [16:0] addr, longint from);
    for (int i = apb_log.size() - 1; i >= 0; i--)
    if (apb_log[i].write && apb_log[i].addr == addr && apb_log[i].done_edge >= from)
      return apb_log[i].done_edge;
    return -1;
  endfunction

  task wait_src_taken(tq_mb_in mb, longint from, int limit = 2000);
    int guard = 0;
    while (find_src(
        mb, from
    ) < 0 && guard < limit) begin
      @(posedge sys.clk);
      guard++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // 1. MBs into an idle engine, and the PERF counters
  // ---------------------------------------------------------------------------
  // Each MB is sent alone, so both source buffer halves are free and its 48
  // pixel beats must transfer on the 48 edges after its descriptor. Stage 2
  // holds one MB at a time between the MB's descriptor and its record, so
  // PERF_LAST stays below that span, PERF_BUSY grows by PERF_LAST with every
  // MB, PERF_MAX is the largest PERF_LAST, and nothing counts while idle.
  task idle_mbs();
    tq_bank_cfg        picture_cfg = new_cfg(1, 4, 1, 30);
    tq_picture         pic;
    bit         [31:0] perf                               [4];
    longint            busy = 0;
    longint            largest = 0;

    setup_stream(0);
    env.fw.load(0, picture_cfg);
    pic = tq_stim::picture(0, env.next_tag(0), picture_cfg, CONTENT_MIXED);
    env.fw.write(17'h00030, 32'h1);
    foreach (pic.mbs[i]) begin
      tq_mb_in mb = pic.mbs[i];
      longint  from = sys.cycle;
      int      s;
      int      r;
      int      g;
      string   what = $sformatf("idle MB (%0d,%0d)", mb.mbx, mb.mby);

      env.send_mb(mb);
      env.drain();
      for (int k = 0; k < 4; k++) env.fw.read(17'h00020 + 17'(4 * k), perf[k]);
      s = find_src(mb, from);
      r = find_out(rec_log, 0, mb.stream, mb.tag, mb.mbx, mb.mby, from);
      g = -1;
      foreach (cand_log[j])
      if (cand_log[j].head[23:0] == desc_key(mb) && cand_log[j].head_edge >= from) g = j;
      if (s < 0 || r < 0 || g < 0) begin
        tq_tb_report::note_fail({what, ": descriptor, group or record not seen at the ports"});
        continue;
      end

      // pixel beats at one a cycle
      rate_packets++;
      tq_tb_report::check(src_log[s].steady && src_log[s].beats == PIX_BEATS_SRC + 1, $sformatf(
                          "%s: %0d source beats, one a cycle %0d, expected %0d on consecutive edges",
                          what,
                          src_log[s].beats,
                          src_log[s].steady,
                          PIX_BEATS_SRC + 1
                          ));
      if (i == 0) begin
        src_wait_idle  = int'(src_log[s].desc_edge - src_log[s].first_valid);
        cand_wait_idle = int'(cand_log[g].head_edge - cand_log[g].first_valid);
        $display(
            "port_cycles: idle engine takes a descriptor %0d and a group header %0d edges after TVALID",
            src_wait_idle, cand_wait_idle);
      end

      // PERF accounting
      busy += perf[2];
      if (perf[2] > largest) largest = perf[2];
      $display(
          "port_cycles: %s: descriptor at %0d, record valid at %0d, PERF_MBS %0d PERF_BUSY %0d PERF_LAST %0d PERF_MAX %0d",
          what, src_log[s].desc_edge, rec_log[r].first_valid, perf[0], perf[1], perf[2], perf[3]);
      tq_tb_report::check(perf[0] == i + 1, $sformatf(
                          "%s: PERF_MBS %0d, expected %0d", what, perf[0], i + 1));
      tq_tb_report::check(perf[2] > 0 && perf[2] < rec_log[r].first_valid - src_log[s].desc_edge,
                          $sformatf(
                          "%s: PERF_LAST %0d outside 1 to %0d",
                          what,
                          perf[2],
                          rec_log[r].first_valid - src_log[s].desc_edge - 1
                          ));
      tq_tb_report::check(perf[1] == busy && perf[3] == largest, $sformatf(
                          "%s: PERF_BUSY %0d and PERF_MAX %0d, expected %0d and %0d",
                          what,
                          perf[1],
                          perf[3],
                          busy,
                          largest
                          ));
    end

    // nothing counts while the engine is idle
    env.cycles(300);
    env.fw.read(17'h00024, perf[1]);
    tq_tb_report::check(perf[1] == busy, $sformatf(
                        "PERF_BUSY %0d after 300 idle cycles, %0d before", perf[1], busy));
  endtask

  // ---------------------------------------------------------------------------
  // 2. irq one cycle after the write that enables or clears its flag
  // ---------------------------------------------------------------------------
  task irq_timing();
    bit     [31:0] value;
    bit     [31:0] unused;
    bit            err;
    longint        from;
    longint        done;

    env.fw.write(17'h00010, 32'h0);
    clear_err();
    env.fw.read(17'h00018, value, 1'b1);
    env.cycles(10);
    tq_tb_report::check(sys.irq === 1'b0, "irq high with IRQ_EN clear");

    // enable BAD_ADDRESS
    from = sys.cycle;
    @(env.apb.vif.drv_cb);
    env.apb.access(1'b1, 17'h00010, 32'h080, 4'hF, unused, err, 1'b1);
    env.cycles(4);
    done = write_edge(17'h00010, from);
    tq_tb_report::check(done > 0 && irq_at.exists(done + WRITE_ACTS + 1
                        ) && irq_at[done+WRITE_ACTS] === 1'b0 && irq_at[done+WRITE_ACTS+1] === 1'b1,
                        $sformatf(
                        "irq after the IRQ_EN write completed at edge %0d: %0b %0b %0b at edges +0 to +2, expected 0 0 1",
                        done,
                        irq_at[done],
                        irq_at[done+1],
                        irq_at[done+2]
                        ));

    // clear the flag
    from = sys.cycle;
    @(env.apb.vif.drv_cb);
    env.apb.access(1'b1, 17'h0000C, 32'h080, 4'hF, unused, err, 1'b1);
    env.cycles(4);
    done = write_edge(17'h0000C, from);
    tq_tb_report::check(done > 0 && irq_at.exists(done + WRITE_ACTS + 1
                        ) && irq_at[done+WRITE_ACTS] === 1'b1 && irq_at[done+WRITE_ACTS+1] === 1'b0,
                        $sformatf(
                        "irq after the ERR clear completed at edge %0d: %0b %0b %0b at edges +0 to +2, expected 1 1 0",
                        done,
                        irq_at[done],
                        irq_at[done+1],
                        irq_at[done+2]
                        ));
    env.fw.write(17'h00010, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // 3. Candidate beats taken ahead of the MB
  // ---------------------------------------------------------------------------
  // The groups of the next picture are sent before any of its MBs. None can
  // be paired or discarded, so the input may take at most four beats.
  task cand_ahead();
    tq_bank_cfg picture_cfg = new_cfg(0, 4, 1, 28, 1);
    tq_picture  pic = tq_stim::picture(0, env.next_tag(0), picture_cfg, CONTENT_MIXED);
    longint     beats_before;
    tq_stim::add_cands(pic, 4);
    env.fw.load(0, picture_cfg);
    beats_before = cand_beats;
    foreach (pic.mbs[i]) env.send_group(pic.mbs[i]);
    env.cycles(400);
    $display("port_cycles: %0d candidate beats taken with no MB to pair",
             cand_beats - beats_before);
    tq_tb_report::check(cand_beats - beats_before <= CAND_AHEAD_MAX, $sformatf(
                        "candidate input took %0d beats of a group with no MB, at most %0d expected",
                        cand_beats - beats_before,
                        CAND_AHEAD_MAX
                        ));
    foreach (pic.mbs[i]) env.send_source(pic.mbs[i]);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // 4. Dropped MBs at one beat a cycle
  // ---------------------------------------------------------------------------
  task dropped_rate();
    tq_bank_cfg picture_cfg = new_cfg(0, 4, 1, 30);
    tq_picture  off;
    tq_picture  bare;
    longint     from;
    longint     dropped = env.sb.mbs_dropped;
    env.fw.enable(5, 1'b0);
    env.fw.load(5, picture_cfg);
    setup_stream(6);
    off  = tq_stim::picture(5, env.next_tag(5), picture_cfg, CONTENT_FLAT);
    bare = tq_stim::picture(6, env.next_tag(6), picture_cfg, CONTENT_FLAT);
    from = sys.cycle;
    env.send(off);
    env.send(bare);
    env.drain_dropped("dropped pictures");
    tq_tb_report::check(env.sb.mbs_dropped - dropped == 8, $sformatf(
                        "%0d MBs dropped, expected 8", env.sb.mbs_dropped - dropped));
    foreach (off.mbs[i]) begin
      tq_mb_in mbs[2] = '{off.mbs[i], bare.mbs[i]};
      foreach (mbs[k]) begin
        int s = find_src(mbs[k], from);
        rate_packets++;
        tq_tb_report::check(s >= 0 && src_log[s].steady && src_log[s].beats == PIX_BEATS_SRC + 1,
                            $sformatf(
                            "dropped MB (%0d,%0d) of stream %0d: pixel beats not on consecutive edges",
                            mbs[k].mbx,
                            mbs[k].mby,
                            mbs[k].stream
                            ));
      end
    end
    clear_err();
  endtask

  // ---------------------------------------------------------------------------
  // 5. Writes against a picture start (interface, Concurrent requests)
  // ---------------------------------------------------------------------------
  // The held (0,0) descriptor and an aligned APB write are started so that the
  // write completes aim edges after the descriptor transfers, and both edges
  // are then read from the logs. The write completes four edges after the
  // fork edge plus a_wait, and the descriptor two edges after it plus b_wait.
  task start_race(bit [16:0] addr, bit [31:0] data, tq_mb_in first, int aim, output int offset,
                  output bit err);
    int            a_wait = (aim > 2) ? aim - 2 : 0;
    int            b_wait = (aim > 2) ? 0 : 2 - aim;
    longint        from = sys.cycle;
    longint        done;
    int            s;
    bit     [31:0] unused;
    @(env.apb.vif.drv_cb);
    fork
      begin
        repeat (a_wait) @(env.apb.vif.drv_cb);
        env.apb.access(1'b1, addr, data, 4'hF, unused, err, 1'b1);
      end
      begin
        repeat (b_wait) @(env.apb.vif.drv_cb);
        #2 env.src.hold = 1'b0;
      end
    join
    wait_src_taken(first, from);
    done = write_edge(addr, from);
    s = find_src(first, from);
    offset = (s < 0 || done < 0) ? -1000 : int'(done - src_log[s].desc_edge);
  endtask

  task start_round(int kind, int aim, output int offset);
    int                     stream = 1;
    tq_stream_mirror        m = env.sb.st[stream];
    tq_bank_cfg             active = env.sb.bank_cfg[m.active_bank];
    tq_bank_cfg             next = new_cfg((m.gen + 1) % 2, 4, 1, 24 + 2 * (m.gen % 8));
    tq_picture              old_pic;
    tq_picture              pic;
    bit              [31:0] value;
    int                     gen_before;
    int                     tag;
    longint                 from;
    bit              [16:0] addr;
    bit              [31:0] data;
    bit                     bank_err;
    string                  what;

    clear_err();
    if (kind == START_COMMIT || kind == START_ABORT_OLD || kind == START_BANK) begin
      int shadow;
      env.fw.wait_writable(stream);
      env.fw.shadow_bank(stream, shadow);
      env.fw.program_bank(shadow, next);
    end
    if (kind == START_BANK) env.fw.commit(stream);

    // an older picture kept open by its last MB in stage 3
    if (kind == START_ABORT_OLD) begin
      longint recs = env.sb.recs_checked;
      longint pixs = env.sb.pix_checked;
      int     guard = 0;
      old_pic = tq_stim::picture(stream, env.next_tag(stream), active, CONTENT_MIXED);
      env.send(old_pic);
      while ((env.sb.recs_checked < recs + 3 || env.sb.pix_checked < pixs + 3) && guard < 40000) begin
        @(posedge sys.clk);
        guard++;
      end
      env.pix_mon.force_stall = 1'b1;
      env.cycles(20);
      env.fw.commit(stream);
      env.cycles(10);
      tq_tb_report::check(env.sb.is_open(stream, old_pic.tag),
                          "older picture closed before the race");
    end

    m          = env.sb.st[stream];
    gen_before = m.gen;
    tag        = env.next_tag(stream);
    pic        = tq_stim::picture(stream, tag, active, CONTENT_MIXED);
    case (kind)
      START_COMMIT: begin
        addr = tq_regmap::stream_reg(stream, 'h04);
        data = 32'h1;
      end
      START_CTRL: begin
        addr = tq_regmap::stream_reg(stream, 'h00);
        data = 32'h0;
      end
      START_ABORT_NEW: begin
        addr = 17'h00014;
        data = {24'h0, 4'(tag), 1'b0, 3'(stream)};
      end
      START_ABORT_OLD: begin
        addr = 17'h00014;
        data = {24'h0, 4'(old_pic.tag), 1'b0, 3'(stream)};
      end
      default: begin
        // the bank that becomes the shadow at the start, rewritten with its own word
        addr = tq_regmap::table_word(m.active_bank, 'h150);
        data = env.sb.bank_table[m.active_bank]['h150];
      end
    endcase

    // A bank write is aimed and measured by the first cycle of its access
    // phase, two edges before it completes.
    from = sys.cycle;
    env.src.hold = 1'b1;
    env.send(pic);
    if (kind == START_BANK) begin
      start_race(addr, data, pic.mbs[0], aim + 2, offset, bank_err);
      if (offset > -1000) offset -= env.apb.last_waits - 1;
    end else begin
      start_race(addr, data, pic.mbs[0], aim, offset, bank_err);
    end
    env.cycles(30);
    env.pix_mon.force_stall = 1'b0;
    env.drain_dropped("start race");
    env.drain();
    if (kind == START_ABORT_NEW && offset > 0) settle_abort(stream, tag);
    if (kind == START_ABORT_OLD) settle_abort(stream, old_pic.tag);
    env.cycles(20);
    what = $sformatf(
        "start race %0d, write %s %0d edges after the (0,0) descriptor (aimed %0d)",
        kind,
        (kind == START_BANK) ? "access phase begins" : "completes",
        offset,
        aim
    );
    $display("port_cycles: %s", what);

    // outcome by the measured offset
    case (kind)
      START_COMMIT: begin
        bit taken = offset <= -1;
        int r = find_out(rec_log, 0, stream, tag, 0, 0, from);
        env.fw.status(stream, value);
        tq_tb_report::check(value[2] == !taken && value[15:8] == 8'(gen_before + taken), $sformatf(
                            "%s: S_STATUS 0x%08h, expected COMMIT_PENDING %0d and generation %0d",
                            what,
                            value,
                            !taken,
                            gen_before + taken
                            ));
        tq_tb_report::check(r >= 0 && rec_log[r].head[35:28] == 8'(gen_before + taken), $sformatf(
                            "%s: first record of the picture with generation %0d, expected %0d",
                            what,
                            (r >= 0) ? int'(rec_log[r].head[35:28]) : -1,
                            gen_before + taken
                            ));
        if (!taken) begin
          env.send(tq_stim::picture(stream, env.next_tag(stream), active, CONTENT_FLAT));
          env.drain();
        end
      end
      START_CTRL: begin
        bit seen = offset <= -1;
        int records = count_out(rec_log, 0, stream, tag, from);
        bit [31:0] status;
        env.fw.status(stream, status);
        read_err(value);
        tq_tb_report::check(
            records == (seen ? 0 : 4) && value[TB_ERR_MB_DROPPED] == seen && status[4] == !seen,
            $sformatf(
            "%s: %0d records, ERR 0x%03h and S_STATUS 0x%08h, expected %0d records, MB_DROPPED %0d and ENABLED %0d",
            what,
            records,
            value,
            status,
            seen ? 0 : 4,
            seen,
            !seen
            ));
        setup_stream(stream);
      end
      START_BANK: begin
        bit rejected = offset <= 0;
        read_err(value);
        tq_tb_report::check(bank_err == rejected && value[TB_ERR_WRITE_REJECT] == rejected,
                            $sformatf(
                            "%s: PSLVERR %0d and ERR 0x%03h, expected rejection %0d",
                            what,
                            bank_err,
                            value,
                            rejected
                            ));
      end
      START_ABORT_NEW: begin
        bit ignored = offset <= 0;
        int records = count_out(rec_log, 0, stream, tag, from);
        int markers = count_out(
            rec_log, 1, stream, tag, from
        ) + count_out(
            pix_log, 1, stream, tag, from
        );
        read_err(value);
        tq_tb_report::check(
            value[TB_ERR_ABORT_IGNORED] == ignored &&
                            markers == (ignored ? 0 : 2) && (!ignored || records == 4),
            $sformatf(
            "%s: ERR 0x%03h, %0d markers and %0d records, expected ABORT_IGNORED %0d, %0d markers%s",
            what,
            value,
            markers,
            records,
            ignored,
            ignored ? 0 : 2,
            ignored ? " and 4 records" : ""
            ));
      end
      START_ABORT_OLD: begin
        int expected = (offset <= 0) ? gen_before : gen_before + 1;
        int r = find_out(rec_log, 1, stream, old_pic.tag, 0, 0, from);
        int p = find_out(pix_log, 1, stream, old_pic.tag, 0, 0, from);
        tq_tb_report::check(
            r >= 0 && p >= 0 && rec_log[r].head[35:28] == 8'(expected) &&
                            pix_log[p].head[35:28] == 8'(expected),
            $sformatf(
            "%s: markers of the older picture with generations %0d and %0d, expected %0d",
            what,
            (r >= 0) ? int'(rec_log[r].head[35:28]) : -1,
            (p >= 0) ? int'(pix_log[p].head[35:28]) : -1,
            expected
            ));
      end
    endcase
    clear_err();
  endtask

  task start_races();
    int targets[5][$];
    targets[START_COMMIT]    = '{-1, 0, -2, 1};
    targets[START_CTRL]      = '{-1, 0};
    targets[START_ABORT_NEW] = '{0, 1, -1};
    targets[START_ABORT_OLD] = '{0, 1};
    targets[START_BANK]      = '{0, 1, -2};
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(1);
    env.fw.load(1, new_cfg(0, 4, 1, 30));
    env.send(tq_stim::picture(1, env.next_tag(1), new_cfg(0, 4, 1, 30), CONTENT_MIXED));
    env.drain();
    for (int kind = 0; kind < 5; kind++)
      for (int i = 0; i < targets[kind].size(); i++) begin
        int target = targets[kind][i];
        int shift = 0;
        start_reached[kind][target] = 0;
        for (int attempt = 0; attempt < 3 && start_reached[kind][target] == 0; attempt++) begin
          int offset;
          start_round(kind, target + shift, offset);
          if (offset == target) start_reached[kind][target]++;
          else if (offset > -20 && offset < 20) shift += target - offset;
        end
        offsets_aimed++;
        if (start_reached[kind][target] > 0) offsets_reached++;
        tq_tb_report::check(start_reached[kind][target] > 0, $sformatf(
                            "start race %0d: offset %0d not reached", kind, target));
      end
  endtask

  // ---------------------------------------------------------------------------
  // 6. An ABORT write or a stray descriptor against the picture close
  // ---------------------------------------------------------------------------
  // The pixel output is opened one cycle at a time until the last MB of the
  // picture has 24 beats out and its TLAST beat waits. One more ready cycle
  // then lets the TLAST transfer on an edge chosen against the write or the
  // stray descriptor. A ready cycle set up at the n-th falling edge after the
  // fork edge transfers the beat on edge n + 1.
  // The stray repeats MB (1,0), so it is the second packet of that position.
  function int stray_taken(tq_mb_in stray, longint from);
    int s = find_src_last(stray, from);
    return (s >= 0 && s != find_src(stray, from)) ? s : -1;
  endfunction

  task pulse_pixel(int falls);
    repeat (falls) @(negedge sys.clk);
    env.pix_mon.force_stall = 1'b0;
    @(negedge sys.clk);
    env.pix_mon.force_stall = 1'b1;
  endtask

  task close_round(int kind, int aim, output int offset);
    int                stream = 2;
    tq_bank_cfg        active = env.sb.bank_cfg[env.sb.st[stream].active_bank];
    tq_picture         pic = tq_stim::picture(stream, env.next_tag(stream), active, CONTENT_MIXED);
    tq_mb_in           stray = stray_mb(stream, pic.tag, 1, 0);
    int                key = 16 * stream + pic.tag;
    longint            recs = env.sb.recs_checked;
    longint            from = sys.cycle;
    longint            event_edge;
    longint            close_edge;
    int                falls;
    int                a_wait;
    int                b_wait;
    int                guard = 0;
    int                markers;
    bit                marked;
    bit         [31:0] unused;
    bit         [31:0] value;
    bit                err;
    string             what;

    clear_err();
    env.pix_mon.force_stall = 1'b1;
    env.send(pic);
    while (env.sb.recs_checked < recs + 4 && guard < 3000) begin
      @(posedge sys.clk);
      guard++;
    end
    guard = 0;
    while (!(pix_key == key && pix_pos == 3 && pix_beats >= 24) && guard < 400) begin
      pulse_pixel(1);
      @(negedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 400, "last pixel packet never reached its TLAST beat");
    guard = 0;
    while (env.sb.recs_checked < recs + 4 && guard < 3000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 3000, "records of the picture not out before the close race");
    env.cycles(5);

    if (kind == CLOSE_ABORT) begin
      // write completes at 4 + a_wait, TLAST at falls + 1
      a_wait = (aim >= 2) ? aim - 2 : 0;
      falls  = (aim >= 2) ? 1 : 3 - aim;
      @(env.apb.vif.drv_cb);
      fork
        begin
          repeat (a_wait) @(env.apb.vif.drv_cb);
          env.apb.access(1'b1, 17'h00014, {24'h0, 4'(pic.tag), 1'b0, 3'(stream)}, 4'hF, unused, err,
                         1'b1);
        end
        pulse_pixel(falls);
      join
    end else begin
      // descriptor at 2 + b_wait, TLAST at falls + 1
      env.src.hold = 1'b1;
      env.sb.malformed_planned++;
      env.send_source(stray);
      b_wait = (aim >= 0) ? aim : 0;
      falls  = (aim >= 0) ? 1 : 1 - aim;
      @(env.apb.vif.drv_cb);
      fork
        begin
          repeat (b_wait) @(env.apb.vif.drv_cb);
          #2 env.src.hold = 1'b0;
        end
        pulse_pixel(falls);
      join
      guard = 0;
      while (stray_taken(
          stray, from
      ) < 0 && guard < 2000) begin
        @(posedge sys.clk);
        guard++;
      end
    end
    env.cycles(30);
    env.pix_mon.force_stall = 1'b0;
    env.drain();
    settle_abort(stream, pic.tag);
    env.cycles(20);

    // offset of the write or the stray against the later TLAST
    close_edge = -1;
    foreach (pix_log[i])
      if (pix_log[i].head[1:0] == 0 && 16 * pix_log[i].head[4:2] + pix_log[i].head[8:5] == key &&
          pix_log[i].head[24:9] == 3)
        close_edge = pix_log[i].tlast_edge;
    if (kind == CLOSE_ABORT) begin
      event_edge = write_edge(17'h00014, from);
    end else begin
      int s = stray_taken(stray, from);
      event_edge = (s >= 0) ? src_log[s].desc_edge : -1;
    end
    offset = (close_edge < 0 || event_edge < 0) ? -1000 : int'(event_edge - close_edge);

    // A write accepted WRITE_ACTS after it completes, or a stray's abort
    // STRAY_RAISE after its descriptor, still marks a picture that closes
    // CLOSE_LAG after its TLAST in that cycle.
    marked = (kind == CLOSE_ABORT) ? (offset + WRITE_ACTS <= CLOSE_LAG) :
        (offset + STRAY_RAISE <= CLOSE_LAG);
    markers = count_out(rec_log, 1, stream, pic.tag, from) +
        count_out(pix_log, 1, stream, pic.tag, from);
    read_err(value);
    what = $sformatf(
        "close race %0d, %s %0d edges after the last TLAST (aimed %0d)",
        kind,
        (kind == CLOSE_ABORT) ? "ABORT write" : "stray descriptor",
        offset,
        aim
    );
    $display("port_cycles: %s, %0d markers, ERR 0x%03h", what, markers, value);
    tq_tb_report::check(markers == (marked ? 2 : 0) && count_out(rec_log, 0, stream, pic.tag, from
                        ) == 4, $sformatf(
                        "%s: %0d markers and %0d records, expected %0d markers and 4 records",
                        what,
                        markers,
                        count_out(
                            rec_log, 0, stream, pic.tag, from
                        ),
                        marked ? 2 : 0
                        ));
    if (kind == CLOSE_ABORT)
      tq_tb_report::check(value[TB_ERR_ABORT_IGNORED] == !marked, $sformatf(
                          "%s: ERR 0x%03h, ABORT_IGNORED expected %0d", what, value, !marked));
    else
      tq_tb_report::check(value[TB_ERR_SRC_MALFORMED] == 1'b1, $sformatf(
                          "%s: ERR 0x%03h without SRC_MALFORMED", what, value));
    clear_err();
  endtask

  task close_races();
    int targets[2][$];
    targets[CLOSE_ABORT] = '{0, 1, -1};
    targets[CLOSE_STRAY] = '{-1, 0, -2};
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(2);
    env.fw.load(2, new_cfg(1, 4, 1, 27));
    env.send(tq_stim::picture(2, env.next_tag(2), new_cfg(1, 4, 1, 27), CONTENT_MIXED));
    env.drain();
    for (int kind = 0; kind < 2; kind++)
      for (int i = 0; i < targets[kind].size(); i++) begin
        int target = targets[kind][i];
        int shift = 0;
        close_reached[kind][target] = 0;
        for (int attempt = 0; attempt < 3 && close_reached[kind][target] == 0; attempt++) begin
          int offset;
          close_round(kind, target + shift, offset);
          if (offset == target) close_reached[kind][target]++;
          else if (offset > -20 && offset < 20) shift += target - offset;
        end
        offsets_aimed++;
        if (close_reached[kind][target] > 0) offsets_reached++;
        tq_tb_report::check(close_reached[kind][target] > 0, $sformatf(
                            "close race %0d: offset %0d not reached", kind, target));
      end
  endtask

  // ---------------------------------------------------------------------------
  // 7. A misplaced descriptor of the picture that an ABORT write names
  // ---------------------------------------------------------------------------
  // The round of abort_stray_race naming the stray's own picture, held to the
  // rule of the Abort section at the edge after the write completes: the
  // descriptor is discarded there and sets no SRC_MALFORMED.
  task own_stray();
    int targets[$] = '{-1, 0};
    strict_own = 1'b1;
    env.knobs.src_gap_pct = 0;
    env.knobs.cand_gap_pct = 0;
    env.apply_knobs();
    cfg[0] = new_cfg(1, 4, 1, 28, 0);
    cfg[1] = new_cfg(0, 4, 1, 33, 0);
    setup_stream(0);
    setup_stream(1);
    env.fw.load(0, cfg[0]);
    env.fw.load(1, cfg[1]);
    fork
      watch_source();
      watch_apb();
      watch_output(1'b0);
      watch_output(1'b1);
    join_none
    foreach (targets[i]) begin
      int target = targets[i];
      int shift = 0;
      own_reached[target] = 0;
      for (int attempt = 0; attempt < 3 && own_reached[target] == 0; attempt++) begin
        int offset;
        race_round(NAMES_OWN, target, shift, offset);
        if (offset == target) own_reached[target]++;
        else if (offset > -20 && offset < 20) shift += target - offset;
      end
      offsets_aimed++;
      if (own_reached[target] > 0) offsets_reached++;
      tq_tb_report::check(own_reached[target] > 0, $sformatf(
                          "own stray: offset %0d not reached", target));
    end
  endtask

  // ---------------------------------------------------------------------------
  // 8. The abort of a short source packet against an ABORT write
  // ---------------------------------------------------------------------------
  // Picture A of stream 3 keeps its last MB in stage 3 behind the stalled
  // pixel output, with its pixel header up, and MB (0,0) of picture B of
  // stream 4 waits in stage 2 behind it. MB (1,0) of B then arrives 21 beats
  // long, and an ABORT write names A. The markers leave in the order in which
  // the two aborts are accepted, and the write wins a meet, so A's marker
  // leads exactly when the write is accepted no later than B's abort. In the
  // second kind the group of (1,0) is held until well after the packet, so
  // that the group's edge sets the abort.
  task length_round(bit group_last, int aim, output int offset);
    tq_bank_cfg        cfg_a = env.sb.bank_cfg[env.sb.st[3].active_bank];
    tq_bank_cfg        cfg_b = env.sb.bank_cfg[env.sb.st[4].active_bank];
    tq_picture         a = tq_stim::picture(3, env.next_tag(3), cfg_a, CONTENT_MIXED);
    tq_picture         b = tq_stim::picture(4, env.next_tag(4), cfg_b, CONTENT_MIXED);
    int                a_key = 16 * 3 + a.tag;
    int                b_key = 16 * 4 + b.tag;
    longint            recs = env.sb.recs_checked;
    longint            pixs = env.sb.pix_checked;
    longint            from = sys.cycle;
    longint            short_tlast;
    longint            group_tlast;
    longint            abort_done;
    longint            accepted;
    int                a_wait;
    int                c_wait;
    int                guard = 0;
    int                s;
    int                g;
    bit                a_first;
    bit         [31:0] unused;
    bit         [31:0] value;
    bit                err;
    string             what;

    clear_err();
    env.send(a);
    env.send_mb(b.mbs[0]);
    while ((env.sb.recs_checked < recs + 3 || env.sb.pix_checked < pixs + 3) && guard < 40000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.pix_mon.force_stall = 1'b1;
    guard = 0;
    while (!(pix_head_key == a_key && pix_head_pos == 3) && guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    while (!env.src.idle() || !env.cand.idle()) @(posedge sys.clk);
    env.cycles(300);
    tq_tb_report::check(pix_head_key == a_key && pix_head_pos == 3 && env.sb.is_open(3, a.tag
                        ) && env.sb.is_open(4, b.tag),
                        "A's last MB not held in stage 3 before the race");

    // short packet, its group, and the ABORT write
    env.src.hold  = 1'b1;
    env.cand.hold = group_last;
    env.sb.malformed_planned++;
    env.src.push(source_packet(b.mbs[1], 21));
    env.send_group(b.mbs[1]);
    c_wait = 30;
    a_wait = group_last ? aim + c_wait - 2 : aim + 18;
    if (a_wait < 0) a_wait = 0;
    @(env.apb.vif.drv_cb);
    fork
      begin
        repeat (a_wait) @(env.apb.vif.drv_cb);
        env.apb.access(1'b1, 17'h00014, {24'h0, 4'(a.tag), 1'b0, 3'(3)}, 4'hF, unused, err, 1'b1);
      end
      begin
        #2 env.src.hold = 1'b0;
      end
      if (group_last) begin
        repeat (c_wait) @(env.apb.vif.drv_cb);
        #2 env.cand.hold = 1'b0;
      end
    join
    env.cycles(40);
    env.pix_mon.force_stall = 1'b0;
    env.drain();
    settle_abort(3, a.tag);
    settle_abort(4, b.tag);
    env.cycles(20);

    // edges at the ports
    s = -1;
    foreach (src_log[i])
      if (src_log[i].word[23:0] == desc_key(b.mbs[1]) && src_log[i].desc_edge >= from) s = i;
    g = -1;
    foreach (cand_log[i])
      if (cand_log[i].head[23:0] == desc_key(b.mbs[1]) && cand_log[i].head_edge >= from) g = i;
    abort_done = write_edge(17'h00014, from);
    if (s < 0 || g < 0 || abort_done < 0) begin
      tq_tb_report::note_fail("short packet, its group or the ABORT write not seen at the ports");
      offset = -1000;
      return;
    end
    short_tlast = src_log[s].tlast_edge;
    group_tlast = cand_log[g].tlast_edge;
    offset = int'(abort_done - (group_last ? group_tlast : short_tlast));
    accepted = (short_tlast + LENGTH_LAG > group_tlast + GROUP_LAG) ? short_tlast + LENGTH_LAG :
        group_tlast + GROUP_LAG;
    a_first = abort_done + WRITE_ACTS <= accepted;

    // marker order on both outputs
    begin
      int rec_order[$];
      int pix_order[$];
      foreach (rec_log[i])
      if (rec_log[i].first_valid >= from && rec_log[i].head[1:0] == 1)
        rec_order.push_back(16 * rec_log[i].head[4:2] + rec_log[i].head[8:5]);
      foreach (pix_log[i])
      if (pix_log[i].first_valid >= from && pix_log[i].head[1:0] == 1)
        pix_order.push_back(16 * pix_log[i].head[4:2] + pix_log[i].head[8:5]);
      read_err(value);
      what = $sformatf(
          "short packet round (%s last), ABORT write %0d edges after it (aimed %0d), short TLAST %0d, group %0d, write %0d",
          group_last ? "group" : "packet",
          offset,
          aim,
          short_tlast,
          group_tlast,
          abort_done
      );
      $display("port_cycles: %s, record markers %s, pixel markers %s, ERR 0x%03h", what, list_name(
               rec_order), list_name(pix_order), value);
      tq_tb_report::check(
          rec_order.size() == 2 && pix_order.size() == 2 &&
                          rec_order[0] == (a_first ? a_key : b_key) && rec_order == pix_order,
          $sformatf(
          "%s: record markers %s, pixel markers %s, expected %s first",
          what,
          list_name(
              rec_order
          ),
          list_name(
              pix_order
          ),
          key_name(
              a_first ? a_key : b_key
          )
          ));
      tq_tb_report::check(value[TB_ERR_SRC_MALFORMED] && !value[TB_ERR_ABORT_IGNORED] && count_out(
                          rec_log, 0, 3, a.tag, from) == 4, $sformatf(
                          "%s: ERR 0x%03h and %0d records of A, expected SRC_MALFORMED and 4",
                          what,
                          value,
                          count_out(
                              rec_log, 0, 3, a.tag, from
                          )
                          ));
    end
    clear_err();
  endtask

  // Two ABORT writes back to back, the second setup phase in the cycle after
  // the first completes, name A and B in either order. Their markers must
  // leave in the order of the writes.
  task abort_pair(bit b_first);
    tq_bank_cfg cfg_a = env.sb.bank_cfg[env.sb.st[3].active_bank];
    tq_bank_cfg cfg_b = env.sb.bank_cfg[env.sb.st[4].active_bank];
    tq_picture a = tq_stim::picture(3, env.next_tag(3), cfg_a, CONTENT_MIXED);
    tq_picture b = tq_stim::picture(4, env.next_tag(4), cfg_b, CONTENT_MIXED);
    int a_key = 16 * 3 + a.tag;
    int b_key = 16 * 4 + b.tag;
    int order[2] = b_first ? '{b_key, a_key} : '{a_key, b_key};
    int rec_order[$];
    int pix_order[$];
    longint recs = env.sb.recs_checked;
    longint pixs = env.sb.pix_checked;
    longint from = sys.cycle;
    longint first_done;
    int guard = 0;
    bit [31:0] unused;
    bit err;

    env.send(a);
    env.send_mb(b.mbs[0]);
    while ((env.sb.recs_checked < recs + 3 || env.sb.pix_checked < pixs + 3) && guard < 40000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.pix_mon.force_stall = 1'b1;
    while (!env.src.idle() || !env.cand.idle()) @(posedge sys.clk);
    env.cycles(300);
    tq_tb_report::check(env.sb.is_open(3, a.tag) && env.sb.is_open(4, b.tag),
                        "pictures A and B not both open before the two aborts");
    @(env.apb.vif.drv_cb);
    foreach (order[i])
      env.apb.access(1'b1, 17'h00014, {24'h0, 4'(order[i] % 16), 1'b0, 3'(order[i] / 16)}, 4'hF,
                     unused, err, 1'b1);
    env.cycles(40);
    env.pix_mon.force_stall = 1'b0;
    env.drain();
    settle_abort(3, a.tag);
    settle_abort(4, b.tag);
    first_done = -1;
    foreach (apb_log[i])
      if (apb_log[i].write && apb_log[i].addr == 17'h00014 && apb_log[i].done_edge >= from && first_done < 0)
        first_done = apb_log[i].done_edge;
    foreach (rec_log[i])
      if (rec_log[i].first_valid >= from && rec_log[i].head[1:0] == 1)
        rec_order.push_back(16 * rec_log[i].head[4:2] + rec_log[i].head[8:5]);
    foreach (pix_log[i])
      if (pix_log[i].first_valid >= from && pix_log[i].head[1:0] == 1)
        pix_order.push_back(16 * pix_log[i].head[4:2] + pix_log[i].head[8:5]);
    $display(
        "port_cycles: ABORT writes naming %s then %s completed at %0d and %0d, record markers %s, pixel markers %s",
        key_name(order[0]), key_name(order[1]), first_done, write_edge(17'h00014, from), list_name(
        rec_order), list_name(pix_order));
    tq_tb_report::check(write_edge(17'h00014, from) - first_done == 4, $sformatf(
                        "the two ABORT writes completed %0d edges apart, 4 expected back to back",
                        write_edge(
                            17'h00014, from
                        ) - first_done
                        ));
    tq_tb_report::check(
        rec_order.size() == 2 && rec_order[0] == order[0] && rec_order[1] == order[1] &&
                        rec_order == pix_order,
        $sformatf(
        "back-to-back aborts of %s then %s: record markers %s, pixel markers %s",
        key_name(
            order[0]
        ),
        key_name(
            order[1]
        ),
        list_name(
            rec_order
        ),
        list_name(
            pix_order
        )
        ));
  endtask

  task length_races();
    int targets[2][$];
    targets[0] = '{2, 3};
    targets[1] = '{3, 4};
    env.knobs.no_pressure();
    env.apply_knobs();
    setup_stream(3);
    setup_stream(4);
    env.fw.load(3, new_cfg(0, 4, 1, 29));
    env.fw.load(4, new_cfg(1, 4, 1, 31));
    env.send(tq_stim::picture(3, env.next_tag(3), new_cfg(0, 4, 1, 29), CONTENT_MIXED));
    env.send(tq_stim::picture(4, env.next_tag(4), new_cfg(1, 4, 1, 31), CONTENT_MIXED));
    env.drain();
    for (int kind = 0; kind < 2; kind++)
      for (int i = 0; i < targets[kind].size(); i++) begin
        int target = targets[kind][i];
        int shift = 0;
        length_reached[kind][target] = 0;
        for (int attempt = 0; attempt < 3 && length_reached[kind][target] == 0; attempt++) begin
          int offset;
          length_round(kind, target + shift, offset);
          if (offset == target) length_reached[kind][target]++;
          else if (offset > -40 && offset < 40) shift += target - offset;
        end
        offsets_aimed++;
        if (length_reached[kind][target] > 0) offsets_reached++;
        tq_tb_report::check(length_reached[kind][target] > 0, $sformatf(
                            "short packet race %0d: offset %0d not reached", kind, target));
      end
    abort_pair(1'b1);
    abort_pair(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // 9. A descriptor, a group header and an APB access in the first cycle after reset
  // ---------------------------------------------------------------------------
  task first_cycle();
    tq_mb_in        lone;
    bit      [31:0] value;
    bit             err;
    longint         from;
    longint         first_end;
    longint         dropped;
    int             s;
    int             g;

    env.src.hold_in_reset  = 1'b1;
    env.cand.hold_in_reset = 1'b1;
    @(posedge sys.clk);
    assert_reset(6);

    // The engine leaves reset at the second edge after rst_n rises, so its
    // first cycle ends at the third.
    first_end = -1;
    fork
      begin
        @(posedge sys.clk);
        first_end = sys.cycle + 2;
      end
    join_none
    from = sys.cycle;
    lone = tq_stim::new_mb(0, env.next_tag(0), 0, 0);
    tq_stim::fill(lone, CONTENT_FLAT);
    env.send_mb(lone);
    do @(env.apb.vif.drv_cb); while (!sys.up_next());
    dropped = env.sb.mbs_dropped;
    env.apb.access(1'b0, 17'h00000, 32'h0, 4'h0, value, err, 1'b1);
    tq_tb_report::check(!err && value == 32'h54514D44 && env.apb.last_waits == 3, $sformatf(
                        "APB read with its setup phase in the first cycle after reset: 0x%08h, PSLVERR %0d, %0d access cycles, expected the ID in 3",
                        value,
                        err,
                        env.apb.last_waits
                        ));
    env.drain_dropped("MB after reset");

    s = find_src(lone, from);
    g = -1;
    foreach (cand_log[j])
      if (cand_log[j].head[23:0] == desc_key(lone) && cand_log[j].head_edge >= from) g = j;
    if (s < 0 || g < 0) begin
      tq_tb_report::note_fail("descriptor or group header after reset not seen at the ports");
      return;
    end
    // The interface fixes no edge at which TREADY first rises after reset, so
    // the wait is printed beside that of an idle engine and not judged.
    $display(
        "port_cycles: after reset a descriptor is taken %0d and a group header %0d edges after TVALID (idle engine %0d and %0d)",
        src_log[s].desc_edge - src_log[s].first_valid,
        cand_log[g].head_edge - cand_log[g].first_valid, src_wait_idle, cand_wait_idle);
    tq_tb_report::check(src_log[s].first_valid == first_end && cand_log[g].first_valid == first_end,
                        $sformatf(
                        "descriptor and group header first valid at edges %0d and %0d, the first cycle after reset ends at %0d",
                        src_log[s].first_valid,
                        cand_log[g].first_valid,
                        first_end
                        ));
    tq_tb_report::check(src_log[s].word[23:0] == desc_key(lone
                        ) && cand_log[g].beats == 1 && env.sb.mbs_dropped == dropped + 1, $sformatf(
                        "beats presented in the first cycle after reset not taken as a descriptor and a group header (%0d MBs dropped)",
                        env.sb.mbs_dropped - dropped
                        ));
    rate_packets++;
    tq_tb_report::check(src_log[s].steady && src_log[s].beats == PIX_BEATS_SRC + 1,
                        "MB after reset: pixel beats not on consecutive edges");
  endtask

  // ---------------------------------------------------------------------------
  // port_cycles
  // ---------------------------------------------------------------------------
  task port_cycles();
    env.knobs.no_pressure();
    env.apply_knobs();
    fork
      watch_src();
      watch_cand();
      watch_out(1'b0);
      watch_out(1'b1);
      watch_bus();
      watch_irq();
    join_none
    watch_ready(1'b0);
    watch_ready(1'b1);
    env.cycles(2);

    idle_mbs();
    irq_timing();
    cand_ahead();
    dropped_rate();
    start_races();
    close_races();
    own_stray();
    length_races();
    first_cycle();

    $display(
        "port_cycles: %0d source packets, %0d groups, %0d records, %0d pixel packets, %0d APB transfers seen",
        src_log.size(), cand_log.size(), rec_log.size(), pix_log.size(), apb_log.size());
    $display("port_cycles: fewest edges from a source TLAST to the next descriptor: %0d",
             idle_least);
    $display(
        "port_cycles: %0d source packets held to one beat a cycle, %0d of %0d race offsets reached",
        rate_packets, offsets_reached, offsets_aimed);
    tq_tb_report::check(src_log.size() > 50 && idle_breaks == 0 && ready_moves == 0, $sformatf(
                        "%0d source packets, %0d with fewer idle cycles, %0d TREADY moves between edges",
                        src_log.size(),
                        idle_breaks,
                        ready_moves
                        ));
  endtask

endclass
