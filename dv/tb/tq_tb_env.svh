// =============================================================================
// tq_tb_env.svh : firmware model and environment
// =============================================================================

// -----------------------------------------------------------------------------
// Firmware
// -----------------------------------------------------------------------------
class tq_firmware;
  tq_apb_master     apb;
  tq_scoreboard     sb;
  virtual tq_sys_if sys;
  int               poll_limit = 20000;

  function new(tq_apb_master apb, tq_scoreboard sb, virtual tq_sys_if sys);
    this.apb = apb;
    this.sb  = sb;
    this.sys = sys;
  endfunction

  task write(input bit [16:0] addr, input bit [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb.write(addr, data, err);
    tq_tb_report::check(
        err == expect_err, $sformatf(
        "write 0x%05h = 0x%08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
  endtask

  task read(input bit [16:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb.read(addr, data, err);
    tq_tb_report::check(err == expect_err, $sformatf(
                        "read 0x%05h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task status(input int stream, output bit [31:0] value);
    read(tq_regmap::stream_reg(stream, 'h08), value);
  endtask

  // SHADOW_WRITABLE rises once no commit is pending and no MB uses the shadow.
  task wait_writable(int stream);
    bit [31:0] value;
    int polls = 0;
    do begin
      bit [31:0] overall;
      read(17'h00008, overall);
      status(stream, value);
      polls++;
      if (!value[3]) repeat (20) @(posedge sys.clk);
    end while (!value[3] && polls < poll_limit);
    tq_tb_report::check(value[3], $sformatf("stream %0d shadow never became writable", stream));
  endtask

  task shadow_bank(input int stream, output int bank);
    bit [31:0] value;
    status(stream, value);
    bank = 2 * stream + ((value[1] && !value[0]) ? 1 : 0);
    tq_tb_report::check(bank == sb.st[stream].shadow_bank, $sformatf(
                        "stream %0d: S_STATUS 0x%08h names shadow bank %0d, mirror %0d",
                        stream,
                        value,
                        bank,
                        sb.st[stream].shadow_bank
                        ));
  endtask

  task program_bank(int bank, tq_bank_cfg cfg);
    bit [31:0] scalars[  9];
    bit [31:0] words  [512];
    cfg.scalar_words(scalars);
    cfg.table_words(words);
    for (int i = 0; i < 9; i++) write(tq_regmap::bank_reg(bank, i), scalars[i]);
    for (int i = 0; i < 512; i++) write(tq_regmap::table_word(bank, i), words[i]);
    sb.note_bank(bank, cfg);
  endtask

  task readback_bank(int bank, tq_bank_cfg cfg);
    bit [31:0] scalars[9];
    bit [31:0] words[512];
    bit [31:0] value;
    int bad = 0;
    cfg.scalar_words(scalars);
    cfg.table_words(words);
    for (int i = 0; i < 9; i++) begin
      read(tq_regmap::bank_reg(bank, i), value);
      if (value !== scalars[i]) bad++;
    end
    for (int i = 0; i < 512; i++) begin
      read(tq_regmap::table_word(bank, i), value);
      if (value !== words[i]) bad++;
    end
    tq_tb_report::check(bad == 0, $sformatf("bank %0d: %0d words read back differ", bank, bad));
  endtask

  task commit(int stream);
    write(tq_regmap::stream_reg(stream, 'h04), 32'h1);
  endtask

  task enable(int stream, bit on);
    write(tq_regmap::stream_reg(stream, 'h00), {31'h0, on});
  endtask

  // Writes the shadow bank of a stream and commits it.
  task load(int stream, tq_bank_cfg cfg, bit readback = 1'b0);
    int bank;
    wait_writable(stream);
    shadow_bank(stream, bank);
    program_bank(bank, cfg);
    if (readback) readback_bank(bank, cfg);
    commit(stream);
  endtask
endclass

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
class tq_env;
  virtual tq_sys_if       sys;
  tq_tb_knobs             knobs;
  tq_model                model;
  tq_apb_master           apb;
  tq_firmware             fw;
  tq_stream_driver #(64)  src;
  tq_stream_driver #(128) cand;
  tq_out_monitor          rec_mon;
  tq_out_monitor          pix_mon;
  tq_scoreboard           sb;
  string                  test_name;
  int                     tags      [8];

  function new(string test_name, virtual tq_sys_if sys, virtual tq_apb_if apb_vif,
               virtual tq_axis_tx_if #(64) src_vif, virtual tq_axis_tx_if #(128) cand_vif,
               virtual tq_axis_rx_if #(128) rec_vif, virtual tq_axis_rx_if #(128) pix_vif);
    this.test_name = test_name;
    this.sys = sys;
    knobs = new();
    knobs.from_plusargs();
    model          = new();
    apb            = new(apb_vif, sys);
    src            = new("source", src_vif, sys);
    cand           = new("candidate", cand_vif, sys);
    sb             = new(apb_vif, src_vif, sys, src, model);
    sb.instance_id = sys.instance_id;
    sb.cand_drv    = cand;
    fw             = new(apb, sb, sys);
    rec_mon        = new(1'b0, rec_vif, sys, sb, knobs);
    pix_mon        = new(1'b1, pix_vif, sys, sb, knobs);
    apply_knobs();
    foreach (tags[s]) tags[s] = $urandom % 16;
  endfunction

  function void apply_knobs();
    src.gap_pct  = knobs.src_gap_pct;
    cand.gap_pct = knobs.cand_gap_pct;
  endfunction

  task start();
    apb.idle();
    fork
      src.run();
      cand.run();
      rec_mon.run();
      pix_mon.run();
      sb.run();
      watchdog();
    join_none
  endtask

  function int next_tag(int stream);
    tags[stream] = (tags[stream] + 1) % 16;
    return tags[stream];
  endfunction

  // Group header beat and pairing record of an MB's own group
  static function tq_group_info group_of(tq_mb_in mb);
    tq_group_info g = new();
    g.stream     = mb.stream;
    g.tag        = mb.tag;
    g.mbx        = mb.mbx;
    g.mby        = mb.mby;
    g.count      = mb.ncand;
    g.framing_ok = 1'b1;
    g.mb         = mb;
    return g;
  endfunction

  function void send_source(tq_mb_in mb);
    tq_packet #(64) sp = new();
    mb.src_beats(sp.beats);
    sp.mb = mb;
    src.push(sp);
  endfunction

  function void send_group(tq_mb_in mb);
    tq_packet #(128) cp = new();
    mb.cand_beats(cp.beats);
    cp.group = group_of(mb);
    send_group_packet(cp);
  endfunction

  // A group as built by the caller, framing included
  function void send_group_packet(tq_packet#(128) cp);
    cand.push(cp);
    sb.note_group(cp.group);
  endfunction

  function void send_mb(tq_mb_in mb);
    send_source(mb);
    send_group(mb);
  endfunction

  function void send(tq_picture pic);
    foreach (pic.mbs[i]) send_mb(pic.mbs[i]);
  endfunction

  function bit busy();
    return !src.idle() || !cand.idle() || sb.outstanding() > 0;
  endfunction

  task wait_sent();
    while (!src.idle() || !cand.idle()) @(posedge sys.clk);
  endtask

  task drain();
    while (busy()) @(posedge sys.clk);
    repeat (100) @(posedge sys.clk);
  endtask

  // After dropped MBs: their groups must leave the candidate input without
  // waiting for a later MB.
  task drain_dropped(string what, int limit = 2000);
    int waited = 0;
    while (!src.idle() || sb.outstanding() > 0) @(posedge sys.clk);
    while (!cand.idle() && waited < limit) begin
      @(posedge sys.clk);
      waited++;
    end
    tq_tb_report::check(
        cand.idle(), $sformatf(
        "%s: candidate groups of dropped MBs still waiting after %0d cycles", what, limit));
  endtask

  task cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  // A test that moves no beat on any stream while work is outstanding fails.
  task watchdog();
    longint src_seen = 0;
    longint cand_seen = 0;
    forever begin
      @(posedge sys.clk);
      if (src.handshakes != src_seen || cand.handshakes != cand_seen || !busy()) begin
        src_seen  = src.handshakes;
        cand_seen = cand.handshakes;
        sb.progress();
      end
      if (sys.cycle - sb.last_progress > knobs.watchdog_cycles) begin
        tq_tb_report::note_fail($sformatf(
                                "watchdog: no progress for %0d cycles (source %0d queued, beat %0d of the current; candidates %0d queued, beat %0d of the current; %0d records and %0d pixel packets outstanding)",
                                knobs.watchdog_cycles,
                                src.pkt_q.size(),
                                (src.cur == null) ? -1 : src.beat,
                                cand.pkt_q.size(),
                                (cand.cur == null) ? -1 : cand.beat,
                                sb.rec_q.size(),
                                sb.pix_q.size()
                                ));
        if (cand.cur != null && cand.cur.group != null)
          $display("watchdog: candidate group on the input: stream %0d tag %0d (%0d,%0d) count %0d",
                   cand.cur.group.stream, cand.cur.group.tag, cand.cur.group.mbx,
                   cand.cur.group.mby, cand.cur.group.count);
        foreach (cand.pkt_q[i])
        if (cand.pkt_q[i].group != null)
          $display("watchdog: candidate group queued: stream %0d tag %0d (%0d,%0d) count %0d",
                   cand.pkt_q[i].group.stream, cand.pkt_q[i].group.tag, cand.pkt_q[i].group.mbx,
                   cand.pkt_q[i].group.mby, cand.pkt_q[i].group.count);
        finish();
      end
    end
  endtask

  function void finish();
    sb.final_check();
    $display("%s: %0d MBs decided, %0d dropped, %0d records and %0d pixel packets compared",
             test_name, sb.mbs_accepted, sb.mbs_dropped, sb.recs_checked, sb.pix_checked);
    $display("%s: MB types P_16x16 %0d, P_16x8 %0d, P_8x16 %0d, P_8x8 %0d, I_NxN %0d, I_16x16 %0d",
             test_name, sb.mb_types[0], sb.mb_types[1], sb.mb_types[2], sb.mb_types[3],
             sb.mb_types[4], sb.mb_types[5]);
    $display("%0d passed, %0d failed", tq_tb_report::passed, tq_tb_report::failed);
    if (tq_tb_report::failed > 0 || tq_tb_report::passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction
endclass
