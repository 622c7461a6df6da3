// =============================================================================
// tq_tb_tests_race.svh : aborts that meet in consecutive cycles
// =============================================================================

class tq_race_tests extends tq_err_tests;

  // round kinds: the picture that the ABORT write names
  localparam int NAMES_OTHER = 0;  // the open picture of the other stream (A)
  localparam int NAMES_OWN = 1;  // the stray's own picture (B)
  localparam int NAMES_CLOSED = 2;  // a picture that is not open

  tq_bank_cfg cfg         [2];
  int         rounds;

  // port events of the current round
  bit  [63:0] stray_word;
  longint     stray_edge;
  longint     abort_edge;
  int         head_key;  // stream x 16 + tag of the MB whose pixel header is awaited
  int         head_mbx;
  bit         head_seen;
  int         rec_markers [$];  // stream x 16 + tag, in transfer order
  int         pix_markers [$];

  // sweep tallies
  int         reached     [3]      [int];
  int         tries       [3]      [int];
  int         orders      [2];  // rounds with A's marker first, with B's first
  bit         strict_own;  // judge SRC_MALFORMED at d = -1 too

  function new(tq_env env);
    super.new(env);
  endfunction

  static task launch(tq_env env, string name);
    tq_race_tests t = new(env);
    case (name)
      "abort_stray_race": t.abort_stray_race();
      default:            tq_tb_report::note_fail({"unknown race test '", name, "'"});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Port watchers
  // ---------------------------------------------------------------------------
  // Each watcher reads the cycle count at the edge it samples, so the source
  // and APB edges of a round are on one scale.
  task watch_source();
    bit head = 1'b1;
    forever begin
      @(env.src.vif.mon_cb);
      if (!sys.rst_n) begin
        head = 1'b1;
        continue;
      end
      if (env.src.vif.mon_cb.tvalid && env.src.vif.mon_cb.tready) begin
        if (head && env.src.vif.mon_cb.tdata == stray_word && stray_edge < 0)
          stray_edge = sys.cycle;
        head = env.src.vif.mon_cb.tlast;
      end
    end
  endtask

  task watch_apb();
    forever begin
      @(env.apb.vif.mon_cb);
      if (env.apb.vif.mon_cb.psel && env.apb.vif.mon_cb.penable && env.apb.vif.mon_cb.pready &&
          env.apb.vif.mon_cb.pwrite && env.apb.vif.mon_cb.paddr == 17'h00014 && abort_edge < 0)
        abort_edge = sys.cycle;
    end
  endtask

  // TREADY is read straight from the interface: the monitor drives it one
  // time unit after the edge, so at the edge it still holds the cycle's value.
  task watch_output(bit is_pix);
    virtual tq_axis_rx_if #(128) vif = is_pix ? env.pix_mon.vif : env.rec_mon.vif;
    bit head = 1'b1;
    forever begin
      bit [127:0] h;
      @(vif.rcv_cb);
      if (!sys.rst_n) begin
        head = 1'b1;
        continue;
      end
      if (!vif.rcv_cb.tvalid) continue;
      h = vif.rcv_cb.tdata;
      if (head && is_pix && h[1:0] == 2'd0 && 16 * h[4:2] + h[8:5] == head_key &&
          h[16:9] == head_mbx && h[24:17] == 0)
        head_seen = 1'b1;
      if (vif.tready) begin
        if (head && h[1:0] == 2'd1) begin
          if (is_pix) pix_markers.push_back(16 * h[4:2] + h[8:5]);
          else rec_markers.push_back(16 * h[4:2] + h[8:5]);
        end
        head = vif.rcv_cb.tlast;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function string key_name(int key);
    return $sformatf("%0d/%0d", key / 16, key % 16);
  endfunction

  function string list_name(int keys[$]);
    string s = "";
    foreach (keys[i]) s = {s, (i > 0) ? " " : "", key_name(keys[i])};
    return (keys.size() == 0) ? "none" : s;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected outcome
  // ---------------------------------------------------------------------------
  // d is the ABORT write's completing edge minus the stray descriptor's
  // transfer edge. The write is accepted at d + 1, and the stray's abort is
  // raised at 2, or accepted at 3 when the write is accepted at 2. Markers
  // leave in the order in which their aborts are accepted, so the meet at
  // d = 1 still sends A's marker first. An outcome of -1 is left free.
  //
  // Naming the stray's own picture, a write accepted before the transfer
  // (d <= -2) leaves the stray an MB of an aborted picture, discarded and not
  // malformed, and one accepted after it (d >= 0) finds the stray misplaced.
  // A write accepted in the transfer cycle (d = -1) may go either way here,
  // so SRC_MALFORMED is not checked there unless strict_own is set. The
  // interface discards a descriptor taken at a later edge than the one that
  // completes the write, and port_cycles holds d = -1 to that.
  function void expect_outcome(int kind, int d, int a_key, int b_key, output int markers[$],
                               output int malformed, output int ignored);
    markers.delete();
    case (kind)
      NAMES_OTHER: begin
        if (d <= 1) markers = '{a_key, b_key};
        else markers = '{b_key, a_key};
        malformed = 1;
        ignored   = 0;
      end
      NAMES_OWN: begin
        markers   = '{b_key};
        malformed = (d <= -2 || (d == -1 && strict_own)) ? 0 : (d == -1) ? -1 : 1;
        ignored   = (d >= 2);
      end
      default: begin
        markers   = '{b_key};
        malformed = 1;
        ignored   = 1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // One round
  // ---------------------------------------------------------------------------
  // Stream A's 4 x 1 picture sends its first three MBs, then its last MB is
  // held in stage 3 by the stalled pixel output with its pixel header up.
  // Stream B's (0,0) is taken with its group. The descriptor of B at (2,0)
  // and an ABORT write are then timed against each other, and both edges are
  // measured at the ports. The outputs run again only after both.
  task race_round(int kind, int target, int shift, output int offset);
    int         sa = rounds % 2;
    int         sb = 1 - sa;
    tq_picture  a = new_picture(sa, cfg[sa]);
    tq_picture  b = new_picture(sb, cfg[sb]);
    tq_mb_in    stray = stray_mb(sb, b.tag, 2, 0);
    int         a_key = 16 * sa + a.tag;
    int         b_key = 16 * sb + b.tag;
    int         named = (kind == NAMES_OTHER) ? a_key : (kind == NAMES_OWN) ? b_key :
        16 * sa + (a.tag + 15) % 16;
    int         aim = target + shift;
    int         a_wait = (aim > 2) ? aim - 2 : 0;
    int         b_wait = (aim > 2) ? 0 : 2 - aim;
    longint     recs_before = env.sb.recs_checked;
    longint     pix_before = env.sb.pix_checked;
    int         seen_before = env.sb.malformed_seen;
    int         ignored_before = env.sb.aborts_ignored;
    int         markers[$];
    int         malformed;
    int         ignored;
    bit [ 63:0] beats[$];
    bit [ 31:0] unused;
    bit [ 31:0] value;
    bit         err;
    int         guard;
    string      what;

    rounds++;
    clear_err();
    stray.src_beats(beats);
    stray_word = beats[0];
    stray_edge = -1;
    abort_edge = -1;
    rec_markers.delete();
    pix_markers.delete();
    head_key  = a_key;
    head_mbx  = 3;
    head_seen = 1'b0;

    // A enters, B starts behind it
    env.send(a);
    env.send_mb(b.mbs[0]);
    guard = 0;
    while ((env.sb.recs_checked < recs_before + 3 || env.sb.pix_checked < pix_before + 3) &&
           guard < 40000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.pix_mon.force_stall = 1'b1;
    guard = 0;
    while (!head_seen && guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(head_seen, $sformatf("round %0d: no pixel header of A's last MB", rounds));
    guard = 0;
    while (!(env.sb.st[sb].pic_started && env.sb.st[sb].tag == b.tag && env.src.idle()) &&
           guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    env.cycles(4);
    tq_tb_report::check(env.sb.pix_checked == pix_before + 3 && env.sb.is_open(sa, a.tag) &&
                        env.sb.is_open(sb, b.tag), $sformatf(
                        "round %0d: A's last MB not held in stage 3 before the race", rounds));

    // stray descriptor and ABORT write
    env.src.hold = 1'b1;
    env.send_source(stray);
    @(env.apb.vif.drv_cb);
    fork
      begin
        repeat (a_wait) @(env.apb.vif.drv_cb);
        env.apb.access(1'b1, 17'h00014, {24'h0, 4'(named % 16), 1'b0, 3'(named / 16)}, 4'hF,
                       unused, err, 1'b1);
      end
      begin
        repeat (b_wait) @(env.apb.vif.drv_cb);
        #2 env.src.hold = 1'b0;
      end
    join
    tq_tb_report::check(!err, "PSLVERR on ABORT");

    // A descriptor may wait while a marker is held back, so the stall ends
    // if the stray has not transferred after 200 cycles. Such a round misses
    // its offset and is judged by the offset it reached.
    guard = 0;
    while (stray_edge < 0 && guard < 200) begin
      @(posedge sys.clk);
      guard++;
    end
    if (stray_edge < 0) $display("abort_stray_race: round %0d: stray held back", rounds);
    env.cycles(30);
    env.pix_mon.force_stall = 1'b0;
    while (stray_edge < 0 && guard < 20000) begin
      @(posedge sys.clk);
      guard++;
    end
    offset = int'(abort_edge - stray_edge);
    if (stray_edge < 0) offset = -1000;

    // outcome
    expect_outcome(kind, offset, a_key, b_key, markers, malformed, ignored);
    if (malformed >= 0) begin
      env.sb.malformed_planned += malformed;
    end else begin
      // either outcome stands, so the scoreboard's ERR checks allow both
      env.sb.malformed_planned += env.sb.malformed_seen - seen_before;
      env.sb.err_must[TB_ERR_SRC_MALFORMED] = 1'b0;
      env.sb.malformed_sent = 1'b1;
    end
    env.drain();
    foreach (markers[i]) settle_abort(markers[i] / 16, markers[i] % 16);
    env.cycles(20);

    read_err(value);
    what = $sformatf("round %0d (%s, offset %0d, aimed %0d)", rounds,
                     (kind == NAMES_OTHER) ? "names A" : (kind == NAMES_OWN) ? "names B" :
                     "names a closed picture", offset, target);
    $display("abort_stray_race: %s: A %s B %s, stray edge %0d, ABORT edge %0d, record markers %s, pixel markers %s, expected %s, ERR 0x%03h",
             what, key_name(a_key), key_name(b_key), stray_edge, abort_edge, list_name(rec_markers),
             list_name(pix_markers), list_name(markers), value);
    tq_tb_report::check(rec_markers == markers, $sformatf(
                        "%s: record markers %s, expected %s", what, list_name(rec_markers),
                        list_name(markers)));
    tq_tb_report::check(pix_markers == markers, $sformatf(
                        "%s: pixel markers %s, expected %s", what, list_name(pix_markers),
                        list_name(markers)));
    tq_tb_report::check(env.sb.recs_checked - recs_before == 4 &&
                        env.sb.pix_checked - pix_before == 4, $sformatf(
                        "%s: %0d records and %0d pixel packets, expected the 4 of A", what,
                        env.sb.recs_checked - recs_before, env.sb.pix_checked - pix_before));
    if (malformed >= 0)
      tq_tb_report::check(env.sb.malformed_seen - seen_before == malformed, $sformatf(
                          "%s: scoreboard took %0d malformed packets, expected %0d", what,
                          env.sb.malformed_seen - seen_before, malformed));
    tq_tb_report::check(env.sb.aborts_ignored - ignored_before == ignored, $sformatf(
                        "%s: scoreboard ignored %0d aborts, expected %0d", what,
                        env.sb.aborts_ignored - ignored_before, ignored));
    if (markers.size() == 2) orders[(markers[0] == a_key) ? 0 : 1]++;

    // ERR
    if (malformed >= 0)
      tq_tb_report::check(value[TB_ERR_SRC_MALFORMED] == malformed, $sformatf(
                          "%s: ERR 0x%03h, SRC_MALFORMED expected %0d", what, value, malformed));
    tq_tb_report::check(value[TB_ERR_ABORT_IGNORED] == ignored, $sformatf(
                        "%s: ERR 0x%03h, ABORT_IGNORED expected %0d", what, value, ignored));
    value[TB_ERR_SRC_MALFORMED] = 1'b0;
    value[TB_ERR_ABORT_IGNORED] = 1'b0;
    tq_tb_report::check(value[8:0] == 0, $sformatf("%s: other ERR flags 0x%03h", what, value));
    clear_err();

    // clean pictures of both streams after the round
    recs_before = env.sb.recs_checked;
    pix_before  = env.sb.pix_checked;
    rec_markers.delete();
    pix_markers.delete();
    env.send(new_picture(sa, cfg[sa]));
    env.send(new_picture(sb, cfg[sb]));
    env.drain();
    read_err(value);
    tq_tb_report::check(env.sb.recs_checked - recs_before == 8 &&
                        env.sb.pix_checked - pix_before == 8 && rec_markers.size() == 0 &&
                        pix_markers.size() == 0 && value[8:0] == 0, $sformatf(
                        "%s: clean pictures after it gave %0d records, %0d pixel packets, %0d markers and ERR 0x%03h, expected 8, 8, 0 and 0",
                        what, env.sb.recs_checked - recs_before, env.sb.pix_checked - pix_before,
                        rec_markers.size() + pix_markers.size(), value));
  endtask

  // ---------------------------------------------------------------------------
  // abort_stray_race: a misplaced descriptor's abort against an ABORT write
  // ---------------------------------------------------------------------------
  // Offsets run from -3 to +4 for the write naming A and naming B, and over a
  // few offsets for a write naming no open picture. Offset +1 naming A is the
  // meet: the write is accepted in the cycle the stray raises its abort. An
  // offset missed because the descriptor waited is tried again, aimed by the
  // slip, up to three times in all.
  task abort_stray_race();
    int offsets[3][$];
    offsets[NAMES_OTHER]  = '{1, -3, -2, -1, 0, 2, 3, 4};
    offsets[NAMES_OWN]    = '{1, -3, -2, -1, 0, 2, 3, 4};
    offsets[NAMES_CLOSED] = '{-3, 0, 1, 2};

    env.knobs.src_gap_pct  = 0;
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

    for (int kind = 0; kind < 3; kind++)
    for (int i = 0; i < offsets[kind].size(); i++) begin
      int target = offsets[kind][i];
      int shift = 0;
      int offset;
      reached[kind][target] = 0;
      tries[kind][target]   = 0;
      for (int attempt = 0; attempt < 3 && reached[kind][target] == 0; attempt++) begin
        race_round(kind, target, shift, offset);
        tries[kind][target]++;
        if (offset == target) reached[kind][target]++;
        else if (offset > -20 && offset < 20) shift += target - offset;
      end
    end

    // every offset reached
    for (int kind = 0; kind < 3; kind++)
    for (int i = 0; i < offsets[kind].size(); i++) begin
      int target = offsets[kind][i];
      tq_tb_report::check(reached[kind][target] > 0, $sformatf(
                          "kind %0d: offset %0d not reached in %0d rounds", kind, target,
                          tries[kind][target]));
      $display("abort_stray_race: kind %0d offset %0d reached in %0d of %0d rounds", kind, target,
               reached[kind][target], tries[kind][target]);
    end
    $display("abort_stray_race: %0d rounds, A's marker first in %0d and B's first in %0d",
             rounds, orders[0], orders[1]);
    tq_tb_report::check(orders[0] > 0 && orders[1] > 0, "both marker orders not seen");
  endtask

endclass
