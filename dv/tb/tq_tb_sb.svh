// =============================================================================
// tq_tb_sb.svh : bank and generation mirror, output scoreboard
// =============================================================================

// -----------------------------------------------------------------------------
// Address decode of the register map
// -----------------------------------------------------------------------------
typedef enum int {
  AC_RW,
  AC_RO,
  AC_WO,
  AC_W1C,
  AC_UNMAPPED,
  AC_S_CTRL,
  AC_S_COMMIT,
  AC_S_STATUS,
  AC_S_ERR,
  AC_BANK_SCALAR,
  AC_TABLE
} tq_addr_class_e;

class tq_regmap;
  static function tq_addr_class_e decode(bit [16:0] addr, output int index, output int word);
    index = 0;
    word  = 0;
    if (addr[1:0] != 2'b00) return AC_UNMAPPED;
    if (addr >= 17'h10000 && addr < 17'h18000) begin
      index = (addr - 17'h10000) / 17'h800;
      word  = ((addr - 17'h10000) % 17'h800) / 4;
      return AC_TABLE;
    end
    if (addr >= 17'h01000 && addr < 17'h01400) begin
      index = (addr - 17'h01000) / 17'h40;
      word  = ((addr - 17'h01000) % 17'h40) / 4;
      return (word <= 8) ? AC_BANK_SCALAR : AC_UNMAPPED;
    end
    if (addr >= 17'h00100 && addr < 17'h00200) begin
      index = (addr - 17'h00100) / 17'h20;
      case ((addr - 17'h00100) % 17'h20)
        'h00: return AC_S_CTRL;
        'h04: return AC_S_COMMIT;
        'h08: return AC_S_STATUS;
        'h0C: return AC_S_ERR;
        default: return AC_UNMAPPED;
      endcase
    end
    case (addr)
      17'h00000, 17'h00004, 17'h00008: return AC_RO;
      17'h0000C: return AC_W1C;
      17'h00010: return AC_RW;
      17'h00014, 17'h00030: return AC_WO;
      17'h00020, 17'h00024, 17'h00028, 17'h0002C: return AC_RO;
      default: return AC_UNMAPPED;
    endcase
  endfunction

  static function bit [16:0] stream_reg(int stream, int offset);
    return 17'h00100 + 17'(32 * stream + offset);
  endfunction

  static function bit [16:0] bank_reg(int bank, int word);
    return 17'h01000 + 17'(64 * bank + 4 * word);
  endfunction

  static function bit [16:0] table_word(int bank, int word);
    return 17'h10000 + 17'(2048 * bank + 4 * word);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Record decode for reports
// -----------------------------------------------------------------------------
class tq_decode;
  static function string header(bit [127:0] h);
    return $sformatf(
        "kind %0d stream %0d tag %0d mb (%0d,%0d) id %0d gen %0d type %0d qp %0d slice %0d ptype %0d cbp 0x%02h cmode %0d i16 %0d flags 0x%02h cidx %0d ncand %0d cost %0d",
        h[1:0],
        h[4:2],
        h[8:5],
        h[16:9],
        h[24:17],
        h[27:25],
        h[35:28],
        h[38:36],
        h[44:39],
        h[45],
        h[46],
        h[52:47],
        h[54:53],
        h[56:55],
        h[63:57],
        h[65:64],
        h[68:66],
        h[103:72]
    );
  endfunction

  static function string rec_beat_name(int beat);
    if (beat == 0) return "header";
    if (beat == 1) return "I4 modes, MPM flags, rem modes";
    if (beat == 2) return "total_coeff";
    if (beat == 3) return "MVs";
    if (beat == 4) return "MVDs";
    if (beat <= 6) return $sformatf("luma DC levels %0d-%0d", 8 * (beat - 5), 8 * (beat - 5) + 7);
    if (beat <= 38) return $sformatf("luma block %0d half %0d", (beat - 7) / 2, (beat - 7) % 2);
    if (beat == 39) return "chroma DC";
    if (beat <= 47) return $sformatf("Cb block %0d half %0d", (beat - 40) / 2, (beat - 40) % 2);
    return $sformatf("Cr block %0d half %0d", (beat - 48) / 2, (beat - 48) % 2);
  endfunction

  static function string pix_beat_name(int beat);
    if (beat == 0) return "header";
    if (beat <= 16) return $sformatf("luma row %0d", beat - 1);
    if (beat <= 20) return $sformatf("Cb rows %0d-%0d", 2 * (beat - 17), 2 * (beat - 17) + 1);
    return $sformatf("Cr rows %0d-%0d", 2 * (beat - 21), 2 * (beat - 21) + 1);
  endfunction

  // 16-bit levels of a beat, first in bits 15:0
  static function string levels(bit [127:0] b);
    string s = "";
    for (int i = 0; i < 8; i++) s = {s, $sformatf(" %0d", $signed(b[16*i+:16]))};
    return s;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Bank references of the descriptor queue
// -----------------------------------------------------------------------------
// tq_tb_bank_mon feeds this from the descriptor answers and the queue releases
// (pre_dq_drop, out_dq_retire) inside tq_top. The scoreboard gives the bank
// that each descriptor taken at the source port must reference. Edges are
// counted by the monitor, and the first access cycle of every APB transfer is
// kept in the same count, so that a bank write is judged by the references of
// the cycle in which the engine decides it.
class tq_bank_probe;
  static bit     bound;
  static int     desc_key     [$];  // descriptors taken, oldest first
  static int     desc_bank    [$];  // bank they must reference, -1 for none
  static int     asked_bank   [$];  // presented to the register file, not answered
  static int     entry_bank   [4];  // bank of each queue entry, -1 when free
  static longint event_edge   [16][$];
  static int     event_delta  [16][$];
  static int     base_refs    [16];  // references before the oldest kept event
  static longint access_start;  // edge of the first access cycle of the current transfer
  static bit     in_access;
  static int     allocs;
  static int     releases;
  static int     skipped;  // descriptors taken that were never presented
  static longint last_release [16];
  static bit     last_retire  [16];  // the latest release of a bank was a retire

  static function int key(int stream, int tag, int mbx, int mby);
    return ((stream * 16 + tag) * 256 + mby) * 256 + mbx;
  endfunction

  static function void reset();
    desc_key.delete();
    desc_bank.delete();
    asked_bank.delete();
    foreach (entry_bank[i]) entry_bank[i] = -1;
    for (int b = 0; b < 16; b++) begin
      event_edge[b].delete();
      event_delta[b].delete();
      base_refs[b]    = 0;
      last_release[b] = -100;
    end
    in_access = 1'b0;
  endfunction

  // scoreboard: a descriptor taken at the port
  static function void taken(int stream, int tag, int mbx, int mby, int bank);
    desc_key.push_back(key(stream, tag, mbx, mby));
    desc_bank.push_back(bank);
  endfunction

  // monitor: pre_desc_valid
  static function void present(int stream, int tag, int mbx, int mby);
    int wanted = key(stream, tag, mbx, mby);
    while (desc_key.size() > 0 && desc_key[0] != wanted) begin
      void'(desc_key.pop_front());
      void'(desc_bank.pop_front());
      skipped++;
    end
    if (desc_key.size() == 0) begin
      tq_tb_report::note_fail($sformatf(
                              "descriptor of stream %0d tag %0d (%0d,%0d) presented but never taken at the port",
                              stream, tag, mbx, mby));
      asked_bank.push_back(-1);
      return;
    end
    void'(desc_key.pop_front());
    asked_bank.push_back(desc_bank.pop_front());
  endfunction

  static function void note(int bank, longint at, int delta);
    event_edge[bank].push_back(at);
    event_delta[bank].push_back(delta);
    while (event_edge[bank].size() > 0 && event_edge[bank][0] < at - 256) begin
      base_refs[bank] += event_delta[bank].pop_front();
      void'(event_edge[bank].pop_front());
    end
  endfunction

  // monitor: regs_rsp_valid
  static function void answer(bit drop, int qid, longint at);
    int bank;
    if (asked_bank.size() == 0) begin
      tq_tb_report::note_fail("descriptor answer with no descriptor presented");
      return;
    end
    bank = asked_bank.pop_front();
    if (drop) return;
    if (bank < 0) begin
      tq_tb_report::note_fail($sformatf(
                              "queue entry %0d taken by an MB of a stream without an enabled bank",
                              qid));
      return;
    end
    if (entry_bank[qid] >= 0)
      tq_tb_report::note_fail($sformatf("queue entry %0d taken while it holds bank %0d", qid,
                                        entry_bank[qid]));
    entry_bank[qid] = bank;
    allocs++;
    note(bank, at, 1);
  endfunction

  // monitor: pre_dq_drop or out_dq_retire
  static function void release_entry(int qid, longint at, bit retire);
    int bank = entry_bank[qid];
    if (bank < 0) begin
      tq_tb_report::note_fail($sformatf("queue entry %0d released while free", qid));
      return;
    end
    entry_bank[qid] = -1;
    releases++;
    last_release[bank] = at;
    last_retire[bank]  = retire;
    note(bank, at, -1);
  endfunction

  // monitor: APB access phase
  static function void apb(bit access, bit ready, longint at);
    if (access && !in_access) access_start = at;
    in_access = access && !ready;
  endfunction

  // MBs holding a bank in the cycle that ends at an edge. An entry taken at
  // the answer's edge counts from that cycle. A release pulse marks the cycle
  // in which its MB is sent or dropped, so the MB no longer counts in it.
  static function int refs_at(int bank, longint at);
    int count = base_refs[bank];
    for (int i = 0; i < event_edge[bank].size(); i++) begin
      if (event_delta[bank][i] > 0 && event_edge[bank][i] <= at) count++;
      if (event_delta[bank][i] < 0 && event_edge[bank][i] <= at) count--;
    end
    return count;
  endfunction

  static function int refs(int bank);
    int count = base_refs[bank];
    for (int i = 0; i < event_delta[bank].size(); i++) count += event_delta[bank][i];
    return count;
  endfunction

  // the edge of the latest reference change of a bank
  static function longint last_change(int bank);
    return (event_edge[bank].size() > 0) ? event_edge[bank][$] : -1000;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Per-MB entry and per-stream mirror
// -----------------------------------------------------------------------------
typedef enum int {
  PAIR_BOUND,
  PAIR_MISSING,
  PAIR_FRAMING
} tq_pair_e;

class tq_sb_entry;
  tq_mb_in  mb;
  int       stream;
  int       tag;
  int       bank;
  int       gen;
  longint   seq;  // order of acceptance
  tq_pair_e pairing;
  int       ncand;  // candidates of the bound group
  tq_mb_out exp;
  bit       rec_done;
  bit       pix_done;
  bit       rec_sent;
  bit       pix_sent;
  bit       rec_dropped;  // removed by an abort marker on the record output
  bit       pix_dropped;
endclass

class tq_stream_mirror;
  int     active_bank;
  int     shadow_bank;
  bit     active_valid;
  bit     pending;
  int     gen;
  bit     enable;
  bit     sampled_enable;
  bit     pic_started;
  int     tag;
  int     dropped;
  bit     reject_seen;
  bit     ignored_seen;
  int     open_tags                                                            [$];
  bit     open_unknown;  // a dropped picture started, whose end is not defined
  longint changed;  // cycle of the last mirrored change
  longint switched;  // cycle of the last commit write or commit taken
  longint started;  // cycle of the latest picture start

  function new(int stream);
    active_bank = 2 * stream + 1;
    shadow_bank = 2 * stream;
    changed     = -100;
    switched    = -100;
    started     = -100;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
class tq_scoreboard;
  virtual tq_apb_if apb_vif;
  virtual tq_axis_tx_if #(64) src_vif;
  virtual tq_sys_if sys;
  tq_stream_driver #(64) src_drv;
  tq_stream_driver #(128) cand_drv;
  tq_model model;
  int instance_id;

  tq_stream_mirror st[8];
  tq_bank_cfg bank_cfg[16];
  bit [31:0] bank_scalar[16][9];
  bit [31:0] bank_table[16][512];
  int bank_inflight[16];
  longint bank_free[16];

  tq_sb_entry cur_src;
  int src_beat;
  tq_sb_entry rec_q[$];
  tq_sb_entry pix_q[$];

  int pic_gen[int];  // stream x 16 + tag
  longint last_progress;
  longint mbs_accepted;
  longint mbs_dropped;
  longint recs_checked;
  longint pix_checked;

  // sticky flags that an event has set and no clear has removed since
  bit [8:0] err_must;
  bit ignored_sent;  // candidates sent with an I-picture MB
  longint err_must_cycle[9];

  // observations for the tests
  int starts_gen[$];  // generation of every picture start
  tq_sb_entry last_desc;
  longint last_desc_cycle;
  int races_abort;
  bit trace;  // print every MB taken and every packet seen
  int races_commit;
  int races_ctrl;
  int mb_types[8];
  int type_at[int];  // mb_type of the latest record at pos_key()
  int qp_seen[64];
  int i16_plane;
  int chroma_plane;

  // per policy (0 full, 1 pruned): record costs as sent, RD evaluations and
  // costs of the model, and how the pruned decisions went
  longint policy_mbs[2];
  longint policy_cost[2];
  longint policy_rd_evals[2];
  longint policy_model_cost[2];
  int rule_blocks[8];
  int rule_decisive[8];  // the list left out the best mode of an I_NxN MB
  int early_stops[17];  // by blocks decided when the chain stopped
  int satd_decisive;  // I_16x16 chosen by SATD away from the RD-best mode
  int p_to_dc_blocks;  // rule-7 lists that took DC for an unavailable MPM
  int no_corner_mbs;  // MBs with the left and top neighbors but not the top-left

  // accepted aborts, by stream x 16 + tag
  int abort_gen[int];
  bit rec_marker_seen[int];
  bit pix_marker_seen[int];
  int rec_done_count[int];
  int pix_done_count[int];
  longint abort_seq[int];  // MBs accepted when the abort was taken
  longint closed_cycle[int];  // cycle the last MB of a picture left, by stream x 16 + tag
  int aborts_ignored;
  bit abort_ignored_sent;

  // candidate groups in input order, for the pairing mirror
  tq_group_info groups[$];
  bit resync_groups;
  longint seq;
  int groups_bound;
  int groups_stale;
  int pair_missing;
  int pair_framing;
  bit missing_sent;
  bit framing_sent;

  // picture whose MBs are still entering, for the malformed-source rules
  bit entering;
  int ent_stream;
  int ent_tag;
  int ent_next;
  int malformed_seen;
  int malformed_planned;
  bit malformed_sent;
  bit pending_edge[8];  // commit pending before this edge's picture start
  int gen_edge[8];  // generation before this edge's picture start
  int stray_stream[$];  // aborts of misplaced descriptors not yet raised
  int stray_tag[$];
  longint stray_due[$];
  int races_bank;

  function new(virtual tq_apb_if apb_vif, virtual tq_axis_tx_if #(64) src_vif,
               virtual tq_sys_if sys, tq_stream_driver#(64) src_drv, tq_model model);
    this.apb_vif = apb_vif;
    this.src_vif = src_vif;
    this.sys     = sys;
    this.src_drv = src_drv;
    this.model   = model;
    trace        = $test$plusargs("SB_TRACE");
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < 8; s++) st[s] = new(s);
    for (int b = 0; b < 16; b++) begin
      bank_inflight[b] = 0;
      bank_free[b] = -100;
    end
    cur_src  = null;
    src_beat = 0;
    rec_q.delete();
    pix_q.delete();
    pic_gen.delete();
    err_must = '0;
    ignored_sent = 1'b0;
    abort_gen.delete();
    rec_marker_seen.delete();
    pix_marker_seen.delete();
    rec_done_count.delete();
    pix_done_count.delete();
    abort_ignored_sent = 1'b0;
    abort_seq.delete();
    closed_cycle.delete();
    groups.delete();
    resync_groups = 1'b1;
    entering = 1'b0;
    foreach (pending_edge[i]) pending_edge[i] = 1'b0;
    stray_stream.delete();
    stray_tag.delete();
    stray_due.delete();
    tq_bank_probe::reset();
    model.reset();
  endfunction

  // After a reset the candidate input restarts with the groups the driver
  // still holds, none of whose beats has transferred.
  function void resync();
    groups.delete();
    if (cand_drv != null) begin
      if (cand_drv.cur != null && cand_drv.beat == 0 && cand_drv.cur.group != null)
        groups.push_back(cand_drv.cur.group);
      foreach (cand_drv.pkt_q[i])
      if (cand_drv.pkt_q[i].group != null) groups.push_back(cand_drv.pkt_q[i].group);
    end
    resync_groups = 1'b0;
  endfunction

  function void note_group(tq_group_info group);
    if (!resync_groups) groups.push_back(group);
  endfunction

  static function int pos_key(int stream, int tag, int mbx, int mby);
    return ((16 * stream + tag) * 256 + mby) * 256 + mbx;
  endfunction

  function void progress();
    last_progress = sys.cycle;
  endfunction

  function int outstanding();
    return rec_q.size() + pix_q.size() + (cur_src != null);
  endfunction

  // Firmware tells which configuration it wrote into a bank. The mirror
  // checks it against the words it saw accepted when the bank is committed.
  function void note_bank(int bank, tq_bank_cfg cfg);
    bank_cfg[bank] = cfg;
  endfunction

  function void check_image(int bank);
    bit [31:0] sw[9];
    bit [31:0] tw[512];
    int bad = 0;
    if (bank_cfg[bank] == null) begin
      tq_tb_report::note_fail($sformatf("bank %0d committed without a known configuration", bank));
      return;
    end
    bank_cfg[bank].scalar_words(sw);
    bank_cfg[bank].table_words(tw);
    for (int i = 0; i < 9; i++) if (sw[i] !== bank_scalar[bank][i]) bad++;
    for (int i = 0; i < 512; i++) if (tw[i] !== bank_table[bank][i]) bad++;
    tq_tb_report::check(bad == 0, $sformatf(
                        "bank %0d committed with %0d words not as written", bank, bad));
  endfunction

  // ---------------------------------------------------------------------------
  // Observed events, one clock edge at a time
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(src_vif.mon_cb);
      if (!sys.rst_n) begin
        reset();
        continue;
      end
      if (resync_groups) resync();
      foreach (pending_edge[i]) begin
        pending_edge[i] = st[i].pending;
        gen_edge[i] = st[i].gen;
      end

      // Aborts of misplaced descriptors due at this edge. An ABORT write is
      // taken here at its completing edge, a cycle ahead of the engine, so one
      // that completes before this edge goes first, as it does in the engine.
      while (stray_due.size() > 0 && stray_due[0] <= sys.cycle) begin
        int stream = stray_stream.pop_front();
        int tag = stray_tag.pop_front();
        void'(stray_due.pop_front());
        if (open_for_abort(stream, tag, 1) && !abort_gen.exists(16 * stream + tag))
          take_abort(stream, tag);
      end

      // The descriptor is handled ahead of the APB transfer of the same edge:
      // a picture start does not see a commit or S_CTRL write completing with it.
      if (src_vif.mon_cb.tvalid && src_vif.mon_cb.tready) begin
        bit [63:0] d = src_vif.mon_cb.tdata;
        bit head = src_beat == 0;
        if (head && d[23:8] == 0) note_race(d[2:0]);
        source_beat(d, src_vif.mon_cb.tlast);
        if (head) begin
          tq_stream_mirror m = st[d[2:0]];
          tq_bank_probe::taken(d[2:0], d[7:4], d[15:8], d[23:16],
                               (m.active_valid && m.sampled_enable) ? m.active_bank : -1);
        end
      end
      if (apb_vif.mon_cb.psel && apb_vif.mon_cb.penable && apb_vif.mon_cb.pready)
        apb_transfer(apb_vif.mon_cb.pwrite, apb_vif.mon_cb.paddr, apb_vif.mon_cb.pwdata,
                     apb_vif.mon_cb.pstrb, apb_vif.mon_cb.prdata, apb_vif.mon_cb.pslverr);
    end
  endtask

  // picture start meeting an S_COMMIT or S_CTRL write of its stream
  function void note_race(int stream);
    if (!(apb_vif.mon_cb.psel && apb_vif.mon_cb.penable && apb_vif.mon_cb.pready && apb_vif.mon_cb.pwrite))
      return;
    if (apb_vif.mon_cb.paddr == tq_regmap::stream_reg(stream, 'h04)) races_commit++;
    if (apb_vif.mon_cb.paddr == tq_regmap::stream_reg(stream, 'h00)) races_ctrl++;
    if (apb_vif.mon_cb.paddr == 17'h00014 && apb_vif.mon_cb.pwdata[2:0] == stream) races_abort++;
    if (st[stream].pending && ((apb_vif.mon_cb.paddr >= tq_regmap::bank_reg(
            2 * stream, 0
        ) && apb_vif.mon_cb.paddr < tq_regmap::bank_reg(
            2 * stream + 2, 0
        )) || (apb_vif.mon_cb.paddr >= tq_regmap::table_word(
            2 * stream, 0
        ) && apb_vif.mon_cb.paddr < tq_regmap::table_word(
            2 * stream + 2, 0
        ))))
      races_bank++;
  endfunction

  function void source_beat(bit [63:0] data, bit last);
    if (src_beat == 0) descriptor(data);
    if (last) begin
      if (src_beat != 48) wrong_length();
      else if (cur_src != null) decide(cur_src);
      cur_src  = null;
      src_beat = 0;
    end else begin
      src_beat++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Malformed source packets
  // ---------------------------------------------------------------------------
  // A malformed packet aborts the picture it falls into, as an ABORT command
  // would, and its own MB is dropped.
  function void malformed_abort(int stream, int tag);
    malformed_seen++;
    malformed_sent = 1'b1;
    must_set(TB_ERR_SRC_MALFORMED);
    if (is_open(stream, tag) && !abort_gen.exists(16 * stream + tag)) take_abort(stream, tag);
    if (entering && ent_stream == stream && ent_tag == tag) entering = 1'b0;
  endfunction

  // A misplaced descriptor raises its abort two cycles after it is taken.
  function void misplaced(int stream, int tag);
    malformed_seen++;
    malformed_sent = 1'b1;
    must_set(TB_ERR_SRC_MALFORMED);
    if (entering && ent_stream == stream && ent_tag == tag) entering = 1'b0;
    stray_stream.push_back(stream);
    stray_tag.push_back(tag);
    stray_due.push_back(sys.cycle + 2);
  endfunction

  function void wrong_length();
    malformed_sent = 1'b1;
    if (cur_src == null) return;
    malformed_abort(cur_src.stream, cur_src.tag);
    cur_src.rec_done = 1'b1;
    cur_src.pix_done = 1'b1;
    retire(cur_src);
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate pairing mirror
  // ---------------------------------------------------------------------------
  function bit group_stale(tq_group_info g, int stream, int tag, int addr, int width);
    tq_stream_mirror m = st[g.stream];
    if (abort_gen.exists(16 * g.stream + g.tag)) return 1'b1;
    if (g.stream == stream && g.tag == tag) return g.mby * width + g.mbx < addr;
    return m.pic_started && ((m.tag - g.tag + 16) % 16) <= 7;
  endfunction

  // Pairs the head of the candidate input with an MB in arrival order.
  function tq_pair_e pair(int stream, int tag, int mbx, int mby, int width, output int ncand,
                          output tq_group_info bound);
    int addr = mby * width + mbx;
    ncand = 0;
    bound = null;
    forever begin
      tq_group_info g;
      if (groups.size() == 0) begin
        tq_tb_report::note_fail($sformatf(
                                "MB of stream %0d tag %0d (%0d,%0d) accepted with no group queued",
                                stream,
                                tag,
                                mbx,
                                mby
                                ));
        return PAIR_MISSING;
      end
      g = groups[0];
      if (g.stream == stream && g.tag == tag && g.mbx == mbx && g.mby == mby) begin
        void'(groups.pop_front());
        groups_bound++;
        bound = g;
        if (!g.framing_ok) return PAIR_FRAMING;
        ncand = g.count;
        return PAIR_BOUND;
      end
      if (!group_stale(g, stream, tag, addr, width)) return PAIR_MISSING;
      void'(groups.pop_front());
      groups_stale++;
    end
  endfunction

  function void descriptor(bit [63:0] d);
    int              stream = d[2:0];
    int              tag = d[7:4];
    int              mbx = d[15:8];
    int              mby = d[23:16];
    tq_mb_in         mb;
    tq_stream_mirror m = st[stream];
    tq_sb_entry      e;

    if (src_drv.sent.size() == 0) begin
      tq_tb_report::note_fail("descriptor accepted that the driver did not send");
      return;
    end
    mb = src_drv.sent.pop_front();
    last_desc_cycle = sys.cycle;
    tq_tb_report::check(mb.stream == stream && mb.tag == tag && mb.mbx == mbx && mb.mby == mby,
                        "accepted descriptor differs from the one sent");

    // MBs of an aborted picture that still arrive are taken and discarded
    if (!(mbx == 0 && mby == 0) && abort_gen.exists(16 * stream + tag)) begin
      if (trace)
        $display("%0d: MB of stream %0d tag %0d (%0d,%0d) of an aborted picture taken", sys.cycle,
                 stream, tag, mbx, mby);
      cur_src = null;
      return;
    end

    // a picture start, another stream or a wrong position inside a picture
    if (entering) begin
      int width = bank_cfg[st[ent_stream].active_bank].width_mbs;
      bit in_order = stream == ent_stream && tag == ent_tag && mby * width + mbx == ent_next;
      if (!in_order && mbx == 0 && mby == 0) begin
        malformed_abort(ent_stream, ent_tag);
      end else if (!in_order) begin
        // A misplaced MB is dropped without a group and never sets CAND_MISSING.
        misplaced(ent_stream, ent_tag);
        cur_src = null;
        return;
      end
    end else if (!(mbx == 0 && mby == 0) && m.pic_started && m.active_valid && m.sampled_enable) begin
      // No picture entering: the packet aborts its own picture if still open.
      misplaced(stream, tag);
      cur_src = null;
      return;
    end

    // picture start
    if (mbx == 0 && mby == 0) begin
      // stimulus rule of the interface (Section 1): after a stream's first
      // picture since reset, each picture takes the tag one ahead
      tq_tb_report::check(!m.pic_started || tag == (m.tag + 1) % 16, $sformatf(
                          "stimulus: stream %0d picture tag %0d started after tag %0d, not one ahead",
                          stream, tag, m.tag));
      if (m.pending) begin
        int old_active = m.active_bank;
        m.active_bank = m.shadow_bank;
        m.shadow_bank = m.active_valid ? old_active : (m.shadow_bank ^ 1);
        m.active_valid = 1'b1;
        m.pending = 1'b0;
        m.gen = (m.gen + 1) % 256;
        m.switched = sys.cycle;
        check_image(m.active_bank);
      end
      m.sampled_enable = m.enable;
      m.pic_started = 1'b1;
      m.tag = tag;
      m.changed = sys.cycle;
      m.started = sys.cycle;
      pic_gen.delete(16 * stream + tag);
      starts_gen.push_back(m.gen);
      if (m.active_valid && m.sampled_enable) m.open_tags.push_back(tag);
      else m.open_unknown = 1'b1;
      forget_abort(16 * stream + tag);
    end

    // MBs of an aborted picture that still arrive are taken and discarded
    if (abort_gen.exists(16 * stream + tag)) begin
      cur_src = null;
      return;
    end

    if (!m.pic_started || !m.active_valid || !m.sampled_enable) begin
      int           unused_count;
      tq_group_info unused_group;
      m.dropped++;
      mbs_dropped++;
      err_must[TB_ERR_MB_DROPPED] = 1'b1;
      err_must_cycle[TB_ERR_MB_DROPPED] = sys.cycle;
      cur_src = null;

      // its group is consumed like that of any MB
      if (m.active_valid)
        void'(pair(
            stream, tag, mbx, mby, bank_cfg[m.active_bank].width_mbs, unused_count, unused_group
        ));
      else void'(pair(stream, tag, mbx, mby, 256, unused_count, unused_group));
      return;
    end

    e        = new();
    e.mb     = mb;
    e.stream = stream;
    e.tag    = tag;
    e.bank   = m.active_bank;
    e.gen    = m.gen;
    e.seq    = ++seq;
    begin
      tq_group_info g;
      int width = bank_cfg[e.bank].width_mbs;
      e.pairing = pair(stream, tag, mbx, mby, width, e.ncand, g);
      if (e.pairing == PAIR_BOUND && g.mb != mb)
        tq_tb_report::note_fail("bound group carries another MB's candidates");
      if (e.pairing == PAIR_MISSING) begin
        pair_missing++;
        missing_sent = 1'b1;
      end
      if (e.pairing == PAIR_FRAMING) begin
        pair_framing++;
        framing_sent = 1'b1;
      end
      entering   = (mby * width + mbx) < width * bank_cfg[e.bank].height_mbs - 1;
      ent_stream = stream;
      ent_tag    = tag;
      ent_next   = mby * width + mbx + 1;
    end
    if (trace)
      $display(
          "%0d: MB of stream %0d tag %0d (%0d,%0d) accepted", sys.cycle, stream, tag, mbx, mby
      );
    bank_inflight[e.bank]++;
    cur_src   = e;
    last_desc = e;
    mbs_accepted++;
  endfunction

  // Source packet complete: the model decides the MB in arrival order.
  function void decide(tq_sb_entry e);
    tq_bank_cfg cfg = bank_cfg[e.bank];
    bit         bound = e.pairing == PAIR_BOUND;
    int         ncand = (cfg.pic_type == 1 && bound) ? e.ncand : 0;
    int         flags = (cfg.pic_type == 0 && bound && e.ncand > 0) ? (1 << TB_FLAG_IGNORED) : 0;
    if (!bound) flags = 1 << TB_FLAG_NOCAND;

    // aborted while in stage 1
    if (abort_gen.exists(16 * e.stream + e.tag)) begin
      e.rec_done = 1'b1;
      e.pix_done = 1'b1;
      retire(e);
      return;
    end

    if (flags[TB_FLAG_IGNORED]) begin
      ignored_sent = 1'b1;
      must_set(TB_ERR_CAND_IGNORED);
    end
    e.exp = model.process(e.mb, cfg, e.gen, instance_id, flags, ncand);
    if (e.exp == null) begin
      tq_tb_report::note_fail("model returned no result");
      return;
    end
    tq_tb_report::check(
        e.exp.rec.size() == 56 && e.exp.pix.size() == 25, $sformatf(
        "model gave %0d record and %0d pixel beats", e.exp.rec.size(), e.exp.pix.size()));
    rec_q.push_back(e);
    pix_q.push_back(e);
  endfunction

  // ---------------------------------------------------------------------------
  // APB transfers
  // ---------------------------------------------------------------------------
  function void must_set(int bit_index);
    err_must[bit_index] = 1'b1;
    err_must_cycle[bit_index] = sys.cycle;
  endfunction

  function bit bank_write_rejected(int bank);
    tq_stream_mirror m = st[bank/2];
    return (m.active_valid && m.active_bank == bank) || m.pending || pending_edge[bank/2] ||
        bank_inflight[bank] > 0;
  endfunction

  // Near the cycle an MB leaves, the engine may still count it in flight.
  function bit bank_settled(int bank);
    return sys.cycle - bank_free[bank] > 8;
  endfunction

  // MBs of aborted pictures that still hold a bank in the mirror. The engine
  // drops them in stage 1 or 2 at a cycle the ports do not show, while the
  // mirror keeps them until the markers pass, so a bank held only by them
  // may already be free.
  function int aborted_inflight(int bank);
    bit counted[longint];
    int count = 0;
    foreach (rec_q[i])
    if (rec_q[i].bank == bank && abort_gen.exists(16 * rec_q[i].stream + rec_q[i].tag)) begin
      counted[rec_q[i].seq] = 1'b1;
      count++;
    end
    foreach (pix_q[i])
    if (pix_q[i].bank == bank && abort_gen.exists(16 * pix_q[i].stream + pix_q[i].tag) &&
        !counted.exists(pix_q[i].seq))
      count++;
    return count;
  endfunction

  function bit bank_loose(int bank);
    return bank_inflight[bank] > 0 && aborted_inflight(bank) == bank_inflight[bank];
  endfunction

  // The queue probe gives the references of the cycle in which the engine
  // decides the write, the first cycle of its access phase, so a write to a
  // bank that only aborted MBs hold is judged like any other. Only a commit
  // written or taken within a few cycles leaves the outcome open, because
  // the mirror sees those at the port and the engine a cycle later.
  int bank_writes_exact;
  int bank_writes_open;
  int bank_races[int];  // first access cycle minus last release, by value

  function void bank_write_exact(string where, int bank, bit err);
    tq_stream_mirror m = st[bank/2];
    longint decided = tq_bank_probe::access_start;
    int held = tq_bank_probe::refs_at(bank, decided);
    bit role = (m.active_valid && m.active_bank == bank) || m.pending || pending_edge[bank/2];
    bit predicted = role || held > 0;
    longint since = decided - tq_bank_probe::last_release[bank];
    if (!predicted && sys.cycle - m.switched <= 6) begin
      bank_writes_open++;
      return;
    end
    bank_writes_exact++;
    if (since >= -4 && since <= 8) begin
      if (!bank_races.exists(int'(since))) bank_races[int'(since)] = 0;
      bank_races[int'(since)]++;
    end
    tq_tb_report::check(err == predicted, $sformatf(
                        "%s: bank %0d write %s, expected %s (active %0d valid %0d pending %0d, %0d MBs hold it in the first access cycle, last release %0d cycles before it)",
                        where, bank, tq_tb_report::choose(err, "rejected", "accepted"),
                        tq_tb_report::choose(predicted, "rejected", "accepted"), m.active_bank,
                        m.active_valid, m.pending, held, since));

    // An MB that is not aborted holds its bank until both its packets have left.
    tq_tb_report::check(held > 0 || live_inflight(bank) == 0, $sformatf(
                        "%s: bank %0d free in the engine while %0d MBs that use it have not left",
                        where, bank, live_inflight(bank)));
  endfunction

  function bit missing_in_flight();
    if (cur_src != null && cur_src.pairing == PAIR_MISSING) return 1'b1;
    foreach (rec_q[i]) if (rec_q[i].pairing == PAIR_MISSING) return 1'b1;
    foreach (pix_q[i]) if (pix_q[i].pairing == PAIR_MISSING) return 1'b1;
    return 1'b0;
  endfunction

  // MBs not aborted that use a bank, leaving out one whose descriptor came
  // after the first access cycle of the write being judged
  function int live_inflight(int bank);
    int count = bank_inflight[bank] - aborted_inflight(bank);
    if (cur_src != null && cur_src.bank == bank &&
        (abort_gen.exists(16 * cur_src.stream + cur_src.tag) || sys.cycle - last_desc_cycle <= 4))
      count--;
    return count;
  endfunction

  function void apb_transfer(bit write, bit [16:0] addr, bit [31:0] wdata, bit [3:0] strb,
                             bit [31:0] rdata, bit err);
    int index;
    int word;
    tq_addr_class_e ac = tq_regmap::decode(addr, index, word);
    string where = $sformatf("%s 0x%05h", tq_tb_report::choose(write, "write", "read"), addr);

    if (!write) begin
      read_check(ac, index, addr, rdata, err);
      return;
    end

    // bad address, read-only target or partial strobes
    if (ac == AC_UNMAPPED || ac == AC_RO || ac == AC_S_STATUS || strb != 4'hF) begin
      tq_tb_report::check(
          err, {where, ": no PSLVERR on a bad address, read-only target or partial strobe"});
      must_set(TB_ERR_BAD_ADDRESS);
      return;
    end

    case (ac)
      AC_S_CTRL: begin
        tq_tb_report::check(!err, {where, ": PSLVERR on S_CTRL"});
        st[index].enable = wdata[0];
      end
      AC_S_COMMIT: begin
        if (wdata[0]) begin
          if (st[index].pending) begin
            st[index].ignored_seen = 1'b1;
            must_set(TB_ERR_COMMIT_IGNORED);
          end else begin
            st[index].pending = 1'b1;
            st[index].changed = sys.cycle;
            st[index].switched = sys.cycle;
          end
        end
      end
      AC_S_ERR: begin
        tq_tb_report::check(!err, {where, ": PSLVERR on S_ERR"});
        if (wdata[0]) st[index].reject_seen = 1'b0;
        if (wdata[2]) st[index].ignored_seen = 1'b0;
      end
      AC_W1C: begin
        tq_tb_report::check(!err, {where, ": PSLVERR on ERR"});
        for (int b = 0; b < 9; b++) if (wdata[b]) err_must[b] = 1'b0;

        // CAND_MISSING may come back only for an MB without a group that is
        // still in the engine.
        if (wdata[TB_ERR_CAND_MISSING]) missing_sent = missing_in_flight();
      end
      AC_BANK_SCALAR, AC_TABLE: begin
        bit predicted = bank_write_rejected(index);
        tq_stream_mirror m = st[index/2];
        bit loose = bank_loose(index) && !(m.active_valid && m.active_bank == index) &&
            !m.pending && !pending_edge[index/2];
        if (tq_bank_probe::bound) begin
          bank_write_exact(where, index, err);
        end else if (!loose && (predicted || bank_settled(index)))
          tq_tb_report::check(err == predicted, $sformatf(
                              "%s: bank %0d write %s, expected %s (active %0d valid %0d pending %0d in flight %0d)",
                              where,
                              index,
                              tq_tb_report::choose(
                                  err, "rejected", "accepted"
                              ),
                              tq_tb_report::choose(
                                  predicted, "rejected", "accepted"
                              ),
                              st[index/2].active_bank,
                              st[index/2].active_valid,
                              st[index/2].pending,
                              bank_inflight[index]
                              ));
        if (err) begin
          st[index/2].reject_seen = 1'b1;
          must_set(TB_ERR_WRITE_REJECT);
        end else if (ac == AC_TABLE) begin
          bank_table[index][word] = wdata;
        end else begin
          bank_scalar[index][word] = wdata;
        end
      end
      AC_WO: begin
        if (addr == 17'h00014) abort(wdata[2:0], wdata[7:4]);
        tq_tb_report::check(!err, {where, ": PSLVERR on a write-only register"});
      end
      default: tq_tb_report::check(!err, {where, ": PSLVERR on a writable register"});
    endcase
  endfunction

  function void read_check(tq_addr_class_e ac, int index, bit [16:0] addr, bit [31:0] rdata,
                           bit err);
    string where = $sformatf("read 0x%05h", addr);
    if (ac == AC_UNMAPPED) begin
      tq_tb_report::check(err && rdata == 0, {where, ": unmapped read not zero with PSLVERR"});
      must_set(TB_ERR_BAD_ADDRESS);
      return;
    end
    if (ac == AC_WO) return;
    tq_tb_report::check(!err, {where, ": PSLVERR on a read"});
    if (addr == 17'h00000) tq_tb_report::check(rdata == 32'h54514D44, {where, ": ID"});
    if (addr == 17'h00004) tq_tb_report::check(rdata == 32'h00010000, {where, ": VERSION"});
    if (ac == AC_W1C) begin
      for (int b = 0; b < 9; b++)
      if (err_must[b] && sys.cycle - err_must_cycle[b] > 4)
        tq_tb_report::check(rdata[b], $sformatf("%s: ERR bit %0d clear after its event", where, b));
      tq_tb_report::check(
          (rdata[1] == 0 || missing_sent) && (rdata[2] == 0 || framing_sent) &&
          (rdata[3] == 0 || malformed_sent) && (rdata[5] == 0 || abort_ignored_sent) &&
          (rdata[0] == 0 || ignored_sent),
          $sformatf("%s: ERR 0x%03h shows a flag that no event set", where, rdata));
    end
    if (ac == AC_S_STATUS) status_check(index, rdata);
    if (addr == 17'h00008)
      for (int stream = 0; stream < 8; stream++)
      if (!st[stream].open_unknown && sys.cycle - st[stream].changed > 4)
        tq_tb_report::check(rdata[stream] == (st[stream].open_tags.size() > 0), $sformatf(
                            "%s: STATUS 0x%03h, stream %0d has %0d pictures open",
                            where,
                            rdata,
                            stream,
                            st[stream].open_tags.size()
                            ));
    if (ac == AC_S_ERR && sys.cycle - st[index].changed > 4) begin
      if (st[index].reject_seen) tq_tb_report::check(rdata[0], {where, ": WRITE_REJECT clear"});
      if (st[index].ignored_seen) tq_tb_report::check(rdata[2], {where, ": COMMIT_IGNORED clear"});
    end
  endfunction

  function void status_check(int stream, bit [31:0] r);
    tq_stream_mirror m = st[stream];
    string where = $sformatf("S_STATUS of stream %0d", stream);
    bit writable;
    if (sys.cycle - m.changed <= 4) return;
    tq_tb_report::check(r[1] == m.active_valid, $sformatf("%s: ACTIVE_VALID %0d", where, r[1]));
    tq_tb_report::check(r[2] == m.pending, $sformatf("%s: COMMIT_PENDING %0d", where, r[2]));
    tq_tb_report::check(r[15:8] == m.gen[7:0], $sformatf(
                        "%s: GENERATION %0d, mirror %0d", where, r[15:8], m.gen));
    tq_tb_report::check(r[4] == (m.pic_started && m.sampled_enable), $sformatf(
                        "%s: ENABLED %0d", where, r[4]));
    if (m.active_valid)
      tq_tb_report::check(r[0] == m.active_bank[0], $sformatf("%s: ACTIVE_BANK %0d", where, r[0]));
    if (m.pic_started)
      tq_tb_report::check(r[23:20] == m.tag[3:0], $sformatf("%s: PIC_TAG %0d", where, r[23:20]));
    if (!m.open_unknown)
      tq_tb_report::check(
          r[16] == (m.open_tags.size() > 0), $sformatf(
          "%s: PIC_OPEN %0d with %0d pictures open", where, r[16], m.open_tags.size()));
    writable = !m.pending && bank_inflight[m.shadow_bank] == 0;
    if (tq_bank_probe::bound) begin
      // judged by the engine's references once they have been still for a while
      writable = !m.pending && tq_bank_probe::refs(m.shadow_bank) == 0;
      if (tq_bank_probe::last_change(m.shadow_bank) < tq_bank_probe::access_start - 4 &&
          sys.cycle - m.switched > 6)
        tq_tb_report::check(r[3] == writable, $sformatf(
                            "%s: SHADOW_WRITABLE %0d, expected %0d (shadow bank %0d, pending %0d, %0d MBs hold it)",
                            where, r[3], writable, m.shadow_bank, m.pending,
                            tq_bank_probe::refs(m.shadow_bank)));
    end else if (bank_settled(m.shadow_bank) && (m.pending || !bank_loose(m.shadow_bank)))
      tq_tb_report::check(r[3] == writable, $sformatf(
                          "%s: SHADOW_WRITABLE %0d, mirror %0d (shadow bank %0d, pending %0d, %0d MBs in flight)",
                          where,
                          r[3],
                          writable,
                          m.shadow_bank,
                          m.pending,
                          bank_inflight[m.shadow_bank]
                          ));
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures open and aborts
  // ---------------------------------------------------------------------------
  function void close_picture(int stream, int tag);
    foreach (st[stream].open_tags[i])
    if (st[stream].open_tags[i] == tag) begin
      st[stream].open_tags.delete(i);
      break;
    end
  endfunction

  function bit is_open(int stream, int tag);
    foreach (st[stream].open_tags[i]) if (st[stream].open_tags[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // The engine accepts an abort while the picture is open and also in the
  // cycle its last MB leaves, one cycle after the edge of the later TLAST.
  // The mirror closes the picture at that edge, so an abort taken up to slack
  // edges after it still finds the picture.
  function bit open_for_abort(int stream, int tag, int slack);
    int key = 16 * stream + tag;
    if (is_open(stream, tag)) return 1'b1;
    return closed_cycle.exists(key) && closed_cycle[key] >= sys.cycle - slack;
  endfunction

  // An ABORT write is taken at its completing edge, a cycle ahead of the
  // engine. One completing at the edge of a picture start of its stream is
  // taken before that start, so it cannot name the new picture.
  function void abort(int stream, int tag);
    if (!open_for_abort(stream, tag, 0) ||
        (st[stream].started == sys.cycle && st[stream].tag == tag)) begin
      aborts_ignored++;
      abort_ignored_sent = 1'b1;
      must_set(TB_ERR_ABORT_IGNORED);
      return;
    end
    take_abort(stream, tag);
  endfunction

  function void take_abort(int stream, int tag);
    int key = 16 * stream + tag;
    if (trace) $display("%0d: abort of stream %0d tag %0d taken", sys.cycle, stream, tag);
    if (entering && ent_stream == stream && ent_tag == tag) entering = 1'b0;
    abort_seq[key] = seq;
    close_picture(stream, tag);
    st[stream].changed = sys.cycle;

    // An abort completing with a picture start of its stream carries the
    // generation from before that start.
    abort_gen[key] = gen_edge[stream];
    rec_marker_seen[key] = 1'b0;
    pix_marker_seen[key] = 1'b0;
    rec_done_count[key] = 0;
    pix_done_count[key] = 0;
  endfunction

  function void forget_abort(int key);
    if (!abort_gen.exists(key)) return;
    abort_gen.delete(key);
    rec_marker_seen.delete(key);
    pix_marker_seen.delete(key);
    rec_done_count.delete(key);
    pix_done_count.delete(key);
    abort_seq.delete(key);
  endfunction

  // An abort marker ends the picture on one output. Every MB of the picture
  // still expected there was dropped by the engine.
  function void marker(bit [127:0] beats[$], bit is_pix);
    tq_sb_entry q                                                             [$];

    int         key = 16 * beats[0][4:2] + beats[0][8:5];
    string      output_name = tq_tb_report::choose(is_pix, "pixel", "record");
    string      what;
    tq_mb_out   exp;

    what = {"abort marker on the ", output_name, " output: ", tq_decode::header(beats[0])};
    if (!abort_gen.exists(key) || (is_pix ? pix_marker_seen[key] : rec_marker_seen[key])) begin
      tq_tb_report::note_fail({"unexpected ", what});
      return;
    end
    exp = model.abort_marker(beats[0][4:2], beats[0][8:5], abort_gen[key], instance_id);
    if (is_pix) begin
      tq_tb_report::check(compare(what, beats, exp.pix, 1'b1), {what, " differs from the model"});
      q = pix_q;
    end else begin
      tq_tb_report::check(compare(what, beats, exp.rec, 1'b0), {what, " differs from the model"});
      q = rec_q;
    end
    // An MB dropped on this output must not have a packet on the other one.
    for (int i = q.size() - 1; i >= 0; i--) begin
      if (16 * q[i].stream + q[i].tag == key) begin
        tq_tb_report::check(!(is_pix ? q[i].rec_sent : q[i].pix_sent), $sformatf(
                            "MB (%0d,%0d) of aborted stream %0d tag %0d sent on the %s output only",
                            q[i].mb.mbx,
                            q[i].mb.mby,
                            q[i].stream,
                            q[i].tag,
                            tq_tb_report::choose(
                                is_pix, "record", "pixel"
                            )
                            ));
        if (is_pix) begin
          q[i].pix_done = 1'b1;
          q[i].pix_dropped = 1'b1;
        end else begin
          q[i].rec_done = 1'b1;
          q[i].rec_dropped = 1'b1;
        end
        if (q[i].rec_done && q[i].pix_done) retire(q[i]);
        q.delete(i);
      end
    end
    if (is_pix) begin
      pix_q = q;
      pix_marker_seen[key] = 1'b1;
    end else begin
      rec_q = q;
      rec_marker_seen[key] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  function void retire(tq_sb_entry e);
    bank_inflight[e.bank]--;
    bank_free[e.bank] = sys.cycle;
    if (e.mb.mbx == bank_cfg[e.bank].width_mbs - 1 && e.mb.mby == bank_cfg[e.bank].height_mbs - 1) begin
      close_picture(e.stream, e.tag);
      closed_cycle[16*e.stream+e.tag] = sys.cycle;
      st[e.stream].changed = sys.cycle;
    end
  endfunction

  function bit compare(string what, bit [127:0] got[$], bit [127:0] exp[$], bit is_pix);
    int n = (got.size() < exp.size()) ? got.size() : exp.size();
    for (int i = 0; i < n; i++) begin
      if (got[i] !== exp[i]) begin
        string name = is_pix ? tq_decode::pix_beat_name(i) : tq_decode::rec_beat_name(i);
        $display("ERROR: %s beat %0d (%s) differs", what, i, name);
        $display("  expected %032h", exp[i]);
        $display("  seen     %032h", got[i]);
        if (i == 0 || is_pix) begin
          $display("  expected %s", tq_decode::header(exp[0]));
          $display("  seen     %s", tq_decode::header(got[0]));
        end else if (i >= 5) begin
          $display("  expected levels%s", tq_decode::levels(exp[i]));
          $display("  seen     levels%s", tq_decode::levels(got[i]));
        end
        return 1'b0;
      end
    end
    if (got.size() != exp.size()) begin
      $display("ERROR: %s has %0d beats, expected %0d", what, got.size(), exp.size());
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Index of the queued MB that an output packet must be. MBs ahead of it
  // belong to aborted pictures whose marker has not yet passed on this output,
  // and the engine may have dropped them.
  function int match_index(ref tq_sb_entry q[$], input bit [127:0] h, input bit is_pix);
    foreach (q[i]) begin
      int key = 16 * q[i].stream + q[i].tag;
      bit pending = abort_gen.exists(
          key
      ) && !(is_pix ? pix_marker_seen[key] : rec_marker_seen[key]);
      if (q[i].stream == h[4:2] && q[i].tag == h[8:5] && q[i].mb.mbx == h[16:9] &&
          q[i].mb.mby == h[24:17])
        return i;
      if (!pending) return i;
    end
    return 0;
  endfunction

  // Nothing of an aborted picture follows its marker, and no MB accepted after
  // an abort overtakes the marker.
  function void abort_order(string what, bit [127:0] h, tq_sb_entry e, bit is_pix);
    int key = 16 * h[4:2] + h[8:5];
    if (abort_gen.exists(key))
      tq_tb_report::check(!(is_pix ? pix_marker_seen[key] : rec_marker_seen[key]), {
                          what, " of an aborted picture after its marker"});
    foreach (abort_gen[k]) begin
      bit seen = is_pix ? pix_marker_seen[k] : rec_marker_seen[k];
      if (!seen && k != 16 * e.stream + e.tag)
        tq_tb_report::check(e.seq <= abort_seq[k], $sformatf(
                            "%s, accepted after the abort of stream %0d tag %0d, ahead of its marker",
                            what,
                            k / 16,
                            k % 16
                            ));
    end
  endfunction

  function void got_rec(bit [127:0] beats[$]);
    tq_sb_entry e;
    string      what;
    int         index;
    if (trace) $display("%0d: record %s", sys.cycle, tq_decode::header(beats[0]));
    if (beats[0][1:0] == 2'd1) begin
      marker(beats, 1'b0);
      return;
    end
    if (rec_q.size() == 0) begin
      tq_tb_report::note_fail({"record with no MB outstanding: ", tq_decode::header(beats[0])});
      return;
    end
    index = match_index(rec_q, beats[0], 1'b0);
    e = rec_q[index];
    rec_q.delete(index);
    what =
        $sformatf("record of stream %0d tag %0d mb (%0d,%0d)", e.stream, e.tag, e.mb.mbx, e.mb.mby);
    tq_tb_report::check(compare(what, beats, e.exp.rec, 1'b0), {what, " differs from the model"});
    recs_checked++;
    abort_order(what, beats[0], e, 1'b0);
    if (e.pairing == PAIR_MISSING) must_set(TB_ERR_CAND_MISSING);
    if (e.pairing == PAIR_FRAMING) must_set(TB_ERR_CAND_FRAMING);
    mb_types[beats[0][38:36]]++;
    type_at[pos_key(e.stream, e.tag, e.mb.mbx, e.mb.mby)] = beats[0][38:36];
    qp_seen[beats[0][44:39]]++;
    if (beats[0][38:36] == 3'd5 && beats[0][56:55] == 2'd3) i16_plane++;
    if (beats[0][38:36] >= 3'd4 && beats[0][54:53] == 2'd3) chroma_plane++;
    cost_invariant(what, beats, e.exp);
    policy_stats(beats[0], e.exp);
    generation_invariant(what, beats[0], e);
    e.rec_done = 1'b1;
    e.rec_sent = 1'b1;
    tq_tb_report::check(!e.pix_dropped, {what, " sent after its pixel packet was dropped"});
    if (rec_done_count.exists(16 * e.stream + e.tag)) rec_done_count[16*e.stream+e.tag]++;
    if (e.pix_done) retire(e);
  endfunction

  function void got_pix(bit [127:0] beats[$]);
    tq_sb_entry e;
    string      what;
    int         index;
    if (trace) $display("%0d: pixel packet %s", sys.cycle, tq_decode::header(beats[0]));
    if (beats[0][1:0] == 2'd1) begin
      marker(beats, 1'b1);
      return;
    end
    if (pix_q.size() == 0) begin
      tq_tb_report::note_fail({"pixel packet with no MB outstanding: ", tq_decode::header(beats[0])
                              });
      return;
    end
    index = match_index(pix_q, beats[0], 1'b1);
    e = pix_q[index];
    pix_q.delete(index);
    what = $sformatf("pixel packet of stream %0d tag %0d mb (%0d,%0d)", e.stream, e.tag, e.mb.mbx,
                     e.mb.mby);
    tq_tb_report::check(compare(what, beats, e.exp.pix, 1'b1), {
                        what, " differs from the model reconstruction"});
    pix_checked++;
    abort_order(what, beats[0], e, 1'b1);
    e.pix_done = 1'b1;
    e.pix_sent = 1'b1;
    tq_tb_report::check(!e.rec_dropped, {what, " sent after its record was dropped"});
    if (pix_done_count.exists(16 * e.stream + e.tag)) pix_done_count[16*e.stream+e.tag]++;
    if (e.rec_done) retire(e);
  endfunction

  // The chosen cost is the least of the alternatives that the active policy
  // evaluated, and a tie goes to the lowest mb_type. A stopped I_NxN chain
  // only bounds its cost from below and never wins. The block, I16 and
  // chroma modes of the record must each be a least-cost mode of the model's
  // evaluated list, the lowest mode on a tie. I4 blocks are checked up to the
  // first block where the record leaves the model, since later costs depend
  // on that block's reconstruction.
  function void cost_invariant(string what, bit [127:0] beats[$], tq_mb_out exp);
    bit [127:0] h = beats[0];
    bit [127:0] modes = beats[1];
    bit [127:0] exp_modes = exp.rec[1];
    longint unsigned best = 0;
    int best_type = -1;
    int mb_type = h[38:36];
    if (exp.alt_cost.size() == 0 || exp.alt_cost.size() != exp.alt_type.size() ||
        exp.alt_cost.size() != exp.alt_stopped.size()) begin
      tq_tb_report::note_fail({what, ": the model listed no alternatives"});
      return;
    end
    foreach (exp.alt_cost[i])
    if (!exp.alt_stopped[i] && (best_type < 0 || exp.alt_cost[i] < best ||
          (exp.alt_cost[i] == best && exp.alt_type[i] < best_type))) begin
      best = exp.alt_cost[i];
      best_type = exp.alt_type[i];
    end
    if (best > 64'hFFFF_FFFF) best = 64'hFFFF_FFFF;
    tq_tb_report::check(h[103:72] == best[31:0] && mb_type == best_type, $sformatf(
                        "%s: cost %0d type %0d, least alternative %0d type %0d",
                        what,
                        h[103:72],
                        h[38:36],
                        best,
                        best_type
                        ));
    if (exp.early_stop != 0)
      tq_tb_report::check(mb_type != 4, $sformatf(
                          "%s: I_NxN chosen although its chain stopped after block %0d",
                          what,
                          exp.early_stop
                          ));

    if (mb_type == 4)
      for (int blk = 0; blk < 16; blk++) begin
        int mode = modes[4*blk+:4];
        if (!least_listed(exp.i4_blk, exp.i4_mode, exp.i4_cost, blk, mode, $sformatf(
                          "%s: block %0d I4 mode %0d", what, blk, mode)))
          break;
        if (mode != exp_modes[4*blk+:4]) break;
      end
    if (mb_type == 5)
      void'(least_listed(exp.i16_mode_eval, exp.i16_mode_eval, exp.i16_cost_eval, -1,
                         int'(h[56:55]), $sformatf("%s: I16 mode %0d", what, h[56:55])));
    if (mb_type >= 4)
      void'(least_listed(exp.chroma_mode_eval, exp.chroma_mode_eval, exp.chroma_cost_eval, -1,
                         int'(h[54:53]), $sformatf("%s: chroma mode %0d", what, h[54:53])));
  endfunction

  // mode must be among the entries of group (all entries when group is -1)
  // and be the first least cost of them in mode order
  function bit least_listed(int groups[$], int modes[$], longint unsigned costs[$], int group,
                            int mode, string what);
    int found = -1;
    foreach (modes[i]) if ((group < 0 || groups[i] == group) && modes[i] == mode) found = i;
    if (found < 0) begin
      tq_tb_report::note_fail({what, " is not among the modes the policy evaluated"});
      return 1'b0;
    end
    foreach (modes[i])
    if ((group < 0 || groups[i] == group) && (costs[i] < costs[found] ||
          (costs[i] == costs[found] && modes[i] < mode))) begin
      tq_tb_report::note_fail($sformatf(
                              "%s costs %0d, mode %0d of the evaluated list costs %0d",
                              what,
                              costs[found],
                              modes[i],
                              costs[i]
                              ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void policy_stats(bit [127:0] h, tq_mb_out exp);
    int policy = exp.policy;
    policy_mbs[policy]++;
    policy_cost[policy] += h[103:72];
    policy_rd_evals[policy] += exp.rd_evals;
    policy_model_cost[policy] += exp.cost;
    if (policy == 0) return;
    for (int blk = 0; blk < exp.i4_blocks; blk++) begin
      rule_blocks[exp.i4_rule[blk]]++;
      if (exp.mb_type == 4 && exp.i4_outside[blk]) rule_decisive[exp.i4_rule[blk]]++;
      if (exp.i4_p_to_dc[blk]) p_to_dc_blocks++;
    end
    early_stops[exp.early_stop]++;
    if (exp.satd[0] >= 0 && exp.satd[1] >= 0 && exp.satd[3] < 0) no_corner_mbs++;
    if (exp.mb_type == 5 && exp.satd_mode != exp.i16_rd_best) satd_decisive++;
  endfunction

  function void policy_report();
    string names[2] = '{"full", "pruned"};
    for (int policy = 0; policy < 2; policy++) begin
      if (policy_mbs[policy] == 0) continue;
      $display("COST_TOTAL policy=%s mbs=%0d cost=%0d rd_evals=%0d model_cost=%0d",
               names[policy], policy_mbs[policy], policy_cost[policy], policy_rd_evals[policy],
               policy_model_cost[policy]);
    end
    if (policy_mbs[1] == 0) return;
    $display("pruned blocks by rule 1 to 7: %0d %0d %0d %0d %0d %0d %0d", rule_blocks[1],
             rule_blocks[2], rule_blocks[3], rule_blocks[4], rule_blocks[5], rule_blocks[6],
             rule_blocks[7]);
    $display("pruned blocks that left out the best mode of an I_NxN MB, by rule: %0d %0d %0d %0d %0d %0d %0d",
             rule_decisive[1], rule_decisive[2], rule_decisive[3], rule_decisive[4],
             rule_decisive[5], rule_decisive[6], rule_decisive[7]);
    $display("pruned early stops after block 1: %0d, after block 16: %0d, elsewhere: %0d",
             early_stops[1], early_stops[16], policy_mbs[1] - early_stops[0] - early_stops[1] -
             early_stops[16]);
    $display("pruned I_16x16 MBs whose SATD mode is not the RD-best: %0d", satd_decisive);
    $display("pruned blocks whose MPM was unavailable and replaced by DC: %0d", p_to_dc_blocks);
    $display("pruned MBs with left and top neighbors but no top-left: %0d", no_corner_mbs);
  endfunction

  function void generation_invariant(string what, bit [127:0] h, tq_sb_entry e);
    int key = 16 * e.stream + e.tag;
    int gen = h[35:28];
    tq_tb_report::check(gen == e.gen, $sformatf("%s: generation %0d, mirror %0d", what, gen, e.gen
                        ));
    if (!pic_gen.exists(key)) pic_gen[key] = gen;
    else
      tq_tb_report::check(
          pic_gen[key] == gen, $sformatf(
          "%s: generation %0d inside a picture of generation %0d", what, gen, pic_gen[key]));
  endfunction

  function void final_check();
    policy_report();
    tq_tb_report::check(rec_q.size() == 0, $sformatf(
                        "%0d records outstanding at the end", rec_q.size()));
    tq_tb_report::check(pix_q.size() == 0, $sformatf(
                        "%0d pixel packets outstanding at the end", pix_q.size()));
    tq_tb_report::check(cur_src == null, "source packet incomplete at the end");
    foreach (abort_gen[key])
    tq_tb_report::check(rec_marker_seen[key] && pix_marker_seen[key], $sformatf(
                        "aborted picture of stream %0d tag %0d: record marker %0d, pixel marker %0d",
                        key / 16,
                        key % 16,
                        rec_marker_seen[key],
                        pix_marker_seen[key]
                        ));
    tq_tb_report::check(
        malformed_seen == malformed_planned, $sformatf(
        "%0d malformed source packets seen, %0d sent", malformed_seen, malformed_planned));
  endfunction
endclass
