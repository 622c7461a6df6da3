// =============================================================================
// tq_tb_tests_table.svh : table RAM traffic against working-set fetches
// =============================================================================

// -----------------------------------------------------------------------------
// Fetch probe
// -----------------------------------------------------------------------------
// Filled by tq_tb_fetch_mon, which is bound into tq_top and follows each
// slot's working-set fetch from pre_s1_start to regs_ws_done.
class tq_fetch_probe;
  static bit     bound;
  static bit     pending      [2];
  static longint started_at   [2];
  static longint busy_cycles;
  static int     fetches;
  static int     overlapped;  // starts while the other slot's fetch ran
  static int     restarted;  // starts on a slot whose fetch had not ended
  static bit     beside       [2];
  static int     alone_count;
  static longint alone_sum;
  static int     alone_max;
  static int     beside_count;
  static longint beside_sum;
  static int     beside_max;
  static longint start_cycles [$];
  static int     start_slots  [$];

  static function void reset();
    pending[0] = 1'b0;
    pending[1] = 1'b0;
  endfunction

  static function bit busy();
    return pending[0] || pending[1];
  endfunction

  static function void start(int slot, longint cycle);
    if (pending[slot]) restarted++;
    if (pending[1-slot]) overlapped++;
    beside[slot]     = pending[1-slot];
    pending[slot]    = 1'b1;
    started_at[slot] = cycle;
    start_cycles.push_back(cycle);
    start_slots.push_back(slot);
  endfunction

  // Index of the first start at or after a cycle, or -1.
  static function int first_start(longint cycle);
    foreach (start_cycles[i]) if (start_cycles[i] >= cycle) return i;
    return -1;
  endfunction

  static function void done(int slot, longint cycle);
    int length = int'(cycle - started_at[slot]);
    pending[slot] = 1'b0;
    fetches++;
    if (beside[slot]) begin
      beside_count++;
      beside_sum += length;
      if (length > beside_max) beside_max = length;
    end else begin
      alone_count++;
      alone_sum += length;
      if (length > alone_max) alone_max = length;
    end
  endfunction

  static function real mean(longint sum, int count);
    return (count == 0) ? 0.0 : real'(sum) / count;
  endfunction
endclass

// -----------------------------------------------------------------------------
// One APB transfer of the table test
// -----------------------------------------------------------------------------
typedef enum int {
  TOP_READ,    // table read, checked against the words written
  TOP_SHADOW,  // shadow word of a running stream, skipped when it already holds the value
  TOP_ACCEPT,  // write that must be accepted: a bank no stream uses, or the setup
  TOP_REJECT,  // write aimed at an active or referenced bank
  TOP_REG      // register access
} tq_table_op_e;

class tq_table_op;
  tq_table_op_e        kind;
  bit                  write;
  bit           [16:0] addr;
  bit           [31:0] wdata;
  int                  gap;  // idle cycles before the setup phase
  tq_table_op          after;  // a read of the address that this earlier write used
  bit                  issued;
  bit                  predicted;  // rejection predicted by the bank mirror
  bit           [31:0] expected;  // word of the mirror when the read completed
  bit           [31:0] rdata;
  bit                  err;
  int                  waits;
  bit                  met_fetch;
  bit                  reset_hit;  // a reset fell in the transfer, which then only has to complete
endclass

// -----------------------------------------------------------------------------
// One planned picture
// -----------------------------------------------------------------------------
class tq_table_pic;
  int         index;
  int         stream;
  bit         commit;
  bit         first;
  int         prev_same;
  int         prev_commit;
  bit         programmed;
  bit         ready;
  int         writes;
  tq_bank_cfg cfg;
endclass

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
class tq_table_tests extends tq_tests;
  localparam int RUNNING = 4;  // streams 0 to 3 carry pictures, 4 to 7 never run
  localparam int LOOKAHEAD = 2;
  localparam int WRITE_WAITS = 3;  // access-phase cycles, interface Section 12
  localparam int READ_WAITS = 4;
  localparam int REG_WAITS = 3;
  localparam int MIN_MET = 100;  // table writes and reads that must meet a fetch

  tq_table_pic plan[$];
  int          free_list[$];
  int          qp_deck[$];
  bit          noise_stop;
  bit          noise_hold;
  bit          stretch_on;
  bit          stretch_idle;
  int          rec_floor;  // least TREADY chance drawn for each output, percent
  int          pix_floor;

  // figures
  int          writes_met;
  int          writes_quiet;
  int          reads_met;
  int          reads_quiet;
  int          rejects_met;
  int          rejected;
  int          reject_landed;
  int          regs_done;
  int          wrong_waits;
  int          reads_checked;
  int          shadow_writes;
  int          max_burst;
  int          changed[string];
  int          policy_pics[2];
  int          type_pics[2];
  int          map_words[2][13];
  int          map_same_word;
  int          map_same_quad;
  int          map_other_quad;
  bit          reject_streams[8];
  tq_table_op  reset_hit_ops[$];
  int          resets_in_fetch;
  int          first_reads;

  function new(tq_env env);
    super.new(env);
    foreach (reject_streams[s]) reject_streams[s] = 1'b0;
    for (int w = 'h13E; w <= 'h13F; w++) free_list.push_back(w);
    for (int w = 'h14D; w <= 'h14F; w++) free_list.push_back(w);
    for (int w = 'h16A; w <= 'h16F; w++) free_list.push_back(w);
    for (int w = 'h1C5; w <= 'h1C7; w++) free_list.push_back(w);
    for (int w = 'h1F0; w <= 'h1FF; w++) free_list.push_back(w);
  endfunction

  static task launch(tq_env env);
    tq_table_tests t = new(env);
    t.table_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // APB transfers
  // ---------------------------------------------------------------------------
  static function void shuffle_ints(ref int values[$]);
    for (int k = values.size() - 1; k > 0; k--) begin
      int j = $urandom % (k + 1);
      int t = values[k];
      values[k] = values[j];
      values[j] = t;
    end
  endfunction

  function tq_table_op table_read(int bank, int word);
    tq_table_op op = new();
    op.kind  = TOP_READ;
    op.write = 1'b0;
    op.addr  = tq_regmap::table_word(bank, word);
    return op;
  endfunction

  function tq_table_op reg_op(bit write, bit [16:0] addr, bit [31:0] data);
    tq_table_op op = new();
    op.kind  = TOP_REG;
    op.write = write;
    op.addr  = addr;
    op.wdata = data;
    return op;
  endfunction

  // Chooses a bank that must reject a write: the active bank of a committed
  // stream, or a shadow that an MB in flight still uses.
  function bit reject_target(output int bank);
    int first = $urandom % RUNNING;
    for (int k = 0; k < RUNNING; k++) begin
      tq_stream_mirror m = env.sb.st[(first+k)%RUNNING];
      if (!m.active_valid) continue;
      bank = m.active_bank;
      if (env.sb.bank_inflight[m.shadow_bank] > 0 && $urandom % 2 == 0) bank = m.shadow_bank;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Settles the address and the expected value just before the setup phase,
  // while this task holds the bus.
  function bit resolve(tq_table_op op);
    int             index;
    int             word;
    tq_addr_class_e ac;
    if (op.after != null) begin
      if (!op.after.issued) return 1'b0;
      op.addr = op.after.addr;
    end
    if (op.kind == TOP_REJECT) begin
      int bank;
      if (!reject_target(bank)) return 1'b0;
      op.addr  = tq_regmap::table_word(bank, $urandom % 512);
      op.wdata = $urandom;
    end
    ac = tq_regmap::decode(op.addr, index, word);
    if (op.kind == TOP_SHADOW) begin
      if (ac == AC_TABLE && env.sb.bank_table[index][word] === op.wdata) return 1'b0;
      if (ac == AC_BANK_SCALAR && env.sb.bank_scalar[index][word] === op.wdata) return 1'b0;
    end
    if (op.kind == TOP_REJECT) begin
      if (env.sb.bank_table[index][word] === op.wdata) op.wdata = ~op.wdata;
      op.predicted = env.sb.bank_write_rejected(index);
    end
    return 1'b1;
  endfunction

  // Checks one completed transfer.
  function void settle(tq_table_op op);
    int             index;
    int             word;
    tq_addr_class_e ac = tq_regmap::decode(op.addr, index, word);
    string          where = $sformatf(
        "%s 0x%05h", tq_tb_report::choose(op.write, "write", "read"), op.addr);

    if (op.reset_hit) begin
      reset_hit_ops.push_back(op);
      return;
    end
    if (op.kind == TOP_REG) begin
      regs_done++;
      if (ac != AC_TABLE && op.waits != REG_WAITS) begin
        wrong_waits++;
        tq_tb_report::note_fail($sformatf(
                                "%s took %0d access cycles, expected %0d", where, op.waits, REG_WAITS));
      end
      return;
    end

    if (op.write) begin
      if (op.met_fetch) writes_met++;
      else writes_quiet++;
      if (op.waits != WRITE_WAITS) begin
        wrong_waits++;
        tq_tb_report::note_fail($sformatf(
                                "%s took %0d access cycles, expected %0d (%s a fetch)",
                                where,
                                op.waits,
                                WRITE_WAITS,
                                tq_tb_report::choose(
                                    op.met_fetch, "during", "without"
                                )));
      end
    end else begin
      if (op.met_fetch) reads_met++;
      else reads_quiet++;
      if (op.waits != READ_WAITS) begin
        wrong_waits++;
        tq_tb_report::note_fail($sformatf(
                                "%s took %0d access cycles, expected %0d (%s a fetch)",
                                where,
                                op.waits,
                                READ_WAITS,
                                tq_tb_report::choose(
                                    op.met_fetch, "during", "without"
                                )));
      end
    end

    case (op.kind)
      TOP_READ: begin
        // The mirror takes a write at its completing edge, in no fixed order
        // with this task, so the expected word is read at the read's own
        // completion.
        op.expected = env.sb.bank_table[index][word];
        reads_checked++;
        tq_tb_report::check(!op.err && op.rdata === op.expected, $sformatf(
                            "%s (bank %0d word 0x%03h): 0x%08h, PSLVERR %0d, written 0x%08h (%s a fetch)",
                            where,
                            index,
                            word,
                            op.rdata,
                            op.err,
                            op.expected,
                            tq_tb_report::choose(
                                op.met_fetch, "during", "without"
                            )));
      end
      TOP_ACCEPT: begin
        tq_tb_report::check(!op.err, $sformatf(
                            "%s: bank %0d rejected a write that no rule rejects", where, index));
      end
      TOP_SHADOW: shadow_writes++;
      TOP_REJECT: begin
        tq_stream_mirror m = env.sb.st[index/2];
        bit              loose;
        if (op.met_fetch) rejects_met++;
        if (op.err) begin
          rejected++;
          reject_streams[index/2] = 1'b1;
        end else begin
          reject_landed++;
        end
        // A bank that rejects at the setup and at the completion rejects
        // throughout, because no commit can be written during the transfer.
        // A shadow held only by MBs of aborted pictures may already be free.
        loose = env.sb.bank_loose(index) && !(m.active_valid && m.active_bank == index) &&
            !m.pending;
        op.predicted = op.predicted && env.sb.bank_write_rejected(index) &&
            env.sb.bank_settled(index) && !loose;
        tq_tb_report::check(!op.predicted || op.err, $sformatf(
                            "%s: bank %0d is active or in use, but the write was accepted", where,
                            index));
      end
      default: ;
    endcase
  endfunction

  // Transfers in order, each setup phase in the cycle after the previous
  // transfer completed unless the operation asks for a gap.
  task burst(tq_table_op ops[$], bit aligned = 1'b0);
    tq_apb_master apb = env.apb;
    int           count = 0;
    while (apb.busy) @(apb.vif.drv_cb);
    apb.busy = 1'b1;
    if (!aligned) @(apb.vif.drv_cb);
    foreach (ops[i]) begin
      tq_table_op op = ops[i];
      longint     busy_before;
      bit         busy_at_setup;
      if (!resolve(op)) continue;
      if (op.gap > 0) begin
        apb.idle();
        repeat (op.gap) @(apb.vif.drv_cb);
      end

      // setup phase
      apb.vif.drv_cb.psel    <= 1'b1;
      apb.vif.drv_cb.penable <= 1'b0;
      apb.vif.drv_cb.pwrite  <= op.write;
      apb.vif.drv_cb.paddr   <= op.addr;
      apb.vif.drv_cb.pwdata  <= op.write ? op.wdata : 32'($urandom);
      apb.vif.drv_cb.pstrb   <= op.write ? 4'hF : 4'h0;
      apb.vif.drv_cb.pprot   <= 3'($urandom);
      busy_before   = tq_fetch_probe::busy_cycles;
      busy_at_setup = tq_fetch_probe::busy();
      @(apb.vif.drv_cb);
      if (!sys.rst_n) op.reset_hit = 1'b1;

      // access phase
      apb.vif.drv_cb.penable <= 1'b1;
      op.waits = 0;
      do begin
        @(apb.vif.drv_cb);
        op.waits++;
        if (!sys.rst_n) op.reset_hit = 1'b1;
      end while (!apb.vif.drv_cb.pready && op.waits < apb.max_wait);
      if (!apb.vif.drv_cb.pready)
        tq_tb_report::note_fail($sformatf("APB access to 0x%05h never completed", op.addr));
      op.rdata     = apb.vif.drv_cb.prdata;
      op.err       = apb.vif.drv_cb.pslverr;
      op.met_fetch = busy_at_setup || tq_fetch_probe::busy_cycles != busy_before;
      op.issued    = 1'b1;
      count++;
      settle(op);
    end
    apb.idle();
    apb.accesses += count;
    if (count > max_burst) max_burst = count;
    apb.busy = 1'b0;

    // Two idle edges let a waiting thread take the bus, because a waiter and
    // a thread that asks again at once would otherwise race at every edge.
    repeat (2) @(apb.vif.drv_cb);
  endtask

  // A random transfer next to the firmware's own: a table read of any bank, a
  // write that must be rejected with a read of its word behind it, a write
  // to a bank of a stream that never runs, or a status read.
  function void add_extra(ref tq_table_op ops[$]);
    int pick = tq_stim::urange(0, 99);
    if (pick < 50) begin
      ops.push_back(table_read($urandom % 16, $urandom % 512));
    end else if (pick < 70) begin
      tq_table_op wr = new();
      tq_table_op rd = new();
      wr.kind  = TOP_REJECT;
      wr.write = 1'b1;
      rd.kind  = TOP_READ;
      rd.after = wr;
      ops.push_back(wr);
      ops.push_back(rd);
    end else if (pick < 90) begin
      tq_table_op wr = new();
      wr.kind  = TOP_ACCEPT;
      wr.write = 1'b1;
      wr.addr  = tq_regmap::table_word(2 * RUNNING + $urandom % (16 - 2 * RUNNING), $urandom % 512);
      wr.wdata = $urandom;
      ops.push_back(wr);
    end else begin
      ops.push_back(reg_op(1'b0, tq_regmap::stream_reg($urandom % 8, 'h08), 0));
    end
  endfunction

  // Rejected writes must show in ERR and in the stream's S_ERR. The flags are
  // read and cleared inside one burst, so no write lands in between.
  task check_reject_flags();
    tq_table_op ops[$];
    tq_table_op err_read = reg_op(1'b0, 17'h0000C, 0);
    tq_table_op stream_reads[$];
    int         streams[$];
    foreach (reject_streams[s]) if (reject_streams[s]) streams.push_back(s);
    if (streams.size() == 0) return;
    ops.push_back(err_read);
    foreach (streams[k]) begin
      tq_table_op rd = reg_op(1'b0, tq_regmap::stream_reg(streams[k], 'h0C), 0);
      stream_reads.push_back(rd);
      ops.push_back(rd);
    end
    ops.push_back(reg_op(1'b1, 17'h0000C, 32'h1 << TB_ERR_WRITE_REJECT));
    foreach (streams[k]) ops.push_back(reg_op(1'b1, tq_regmap::stream_reg(streams[k], 'h0C), 1));
    burst(ops);
    tq_tb_report::check(err_read.rdata[TB_ERR_WRITE_REJECT], $sformatf(
                        "ERR 0x%03h without WRITE_REJECT after rejected table writes",
                        err_read.rdata));
    foreach (streams[k]) begin
      tq_tb_report::check(stream_reads[k].rdata[0], $sformatf(
                          "S_ERR of stream %0d 0x%02h without WRITE_REJECT after a rejected write",
                          streams[k], stream_reads[k].rdata));
      reject_streams[streams[k]] = 1'b0;
    end
  endtask

  // Short bursts at random times while pictures run.
  task noise();
    int rounds = 0;
    while (!noise_stop) begin
      tq_table_op ops[$];
      int         count = tq_stim::urange(1, 8);
      env.cycles(tq_stim::urange(0, 120));
      if (noise_hold || noise_stop) continue;
      repeat (count) add_extra(ops);
      foreach (ops[i]) if (tq_stim::urange(0, 99) < 10) ops[i].gap = tq_stim::urange(1, 3);
      burst(ops);
      rounds++;
      if (rounds % 12 == 0) check_reject_flags();
    end
  endtask

  // Back-to-back writes of banks that no stream uses, four at a time.
  task stretch();
    stretch_idle = 1'b0;
    while (stretch_on) begin
      tq_table_op ops[$];
      for (int k = 0; k < 4; k++) begin
        tq_table_op wr = new();
        wr.kind  = TOP_ACCEPT;
        wr.write = 1'b1;
        wr.addr  = tq_regmap::table_word(2 * RUNNING + $urandom % (16 - 2 * RUNNING), $urandom % 512);
        wr.wdata = $urandom;
        ops.push_back(wr);
      end
      burst(ops);
    end
    stretch_idle = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  // Every entry of a chosen table gets its own random value, so that a word
  // taken from the wrong lane, row or quad changes the records.
  function void stress(tq_bank_cfg cfg, int groups, bit count);
    if (groups[0]) begin
      for (int list = 0; list < 6; list++)
      for (int q = 0; q < 6; q++)
      for (int pos = 0; pos < 16; pos++)
      cfg.mf[list][q][pos] = STD_QUANT_COEF[q][pos_class(pos)] * 16 / tq_stim::urange(4, 64);
      if (count) changed["multipliers"]++;
    end
    if (groups[1]) begin
      for (int list = 0; list < 6; list++)
      for (int pos = 0; pos < 16; pos++) cfg.slist[list][pos] = tq_stim::urange(4, 64);
      if (count) changed["scaling lists"]++;
    end
    if (groups[2]) begin
      for (int q = 0; q < 6; q++) for (int c = 0; c < 3; c++) cfg.vbase[q][c] = tq_stim::urange(6, 36);
      if (count) changed["dequantizer bases"]++;
    end
    if (groups[3]) begin
      for (int i = 0; i < 52; i++) cfg.cqpmap[i] = tq_stim::urange(0, 51);
      if (count) changed["chroma QP map"]++;
    end
    if (groups[4]) begin
      for (int q = 0; q < 52; q++) cfg.lambda[q] = tq_stim::urange(0, 65535);
      if (count) changed["lambda table"]++;
    end
    if (groups[5]) begin
      for (int cat = 0; cat < 5; cat++)
      for (int ctx = 0; ctx < 4; ctx++)
      for (int tc = 0; tc < 17; tc++) cfg.token[cat][ctx][tc] = tq_stim::urange(0, 255);
      if (count) changed["token bits"]++;
    end
    if (groups[6]) begin
      for (int cat = 0; cat < 5; cat++)
      for (int m = 0; m < 16; m++) cfg.level[cat][m] = tq_stim::urange(0, 255);
      if (count) changed["level bits"]++;
    end
    if (groups[7]) begin
      for (int cat = 0; cat < 5; cat++)
      for (int m = 0; m < 16; m++) cfg.last[cat][m] = tq_stim::urange(0, 255);
      if (count) changed["last-position bits"]++;
    end
    foreach (free_list[i])
    if ($urandom % 2 == 0) cfg.free_words[free_list[i]] = $urandom;
  endfunction

  // Picture QP 26 lets the MB deltas reach every QP; 0 and 51 clip them.
  function void pick_scalars(tq_bank_cfg cfg);
    int pick = tq_stim::urange(0, 5);
    cfg.pic_qp       = (pick == 0) ? 0 : (pick == 1) ? 51 : 26;
    cfg.cb_qp_offset = tq_stim::urange(-12, 12);
    cfg.cr_qp_offset = tq_stim::urange(-12, 12);
    cfg.width_mbs    = tq_stim::urange(4, 6);
    cfg.height_mbs   = tq_stim::urange(1, 2);
    cfg.pic_type     = $urandom % 2;
    cfg.policy       = $urandom % 2;
    if (cfg.policy == 1 && $urandom % 2 == 0) cfg.recommended_thresholds();
    if ($urandom % 2 == 0) begin
      cfg.round_intra = tq_stim::urange(0, 255);
      cfg.round_inter = tq_stim::urange(0, 255);
    end
  endfunction

  function tq_bank_cfg first_cfg();
    tq_bank_cfg cfg = new_cfg(2 + $urandom % 60, 4, 1, 26);
    stress(cfg, 'hFF, 1'b0);
    pick_scalars(cfg);
    return cfg;
  endfunction

  function tq_bank_cfg next_cfg(tq_bank_cfg from);
    tq_bank_cfg cfg = new from;
    int         groups = 0;
    while (groups == 0) for (int g = 0; g < 8; g++) if ($urandom % 2 == 0) groups |= 1 << g;
    stress(cfg, groups, 1'b1);
    pick_scalars(cfg);
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // QPs
  // ---------------------------------------------------------------------------
  function int next_qp();
    if (qp_deck.size() == 0) begin
      for (int q = 0; q < 52; q++) qp_deck.push_back(q);
      shuffle_ints(qp_deck);
    end
    return qp_deck.pop_front();
  endfunction

  // MB QPs from a shuffled deck of 0 to 51, and the chroma map words they
  // select.
  function void plan_qps(tq_picture pic);
    tq_bank_cfg cfg = pic.cfg;
    foreach (pic.mbs[i]) begin
      int qp;
      int index[2];
      if (cfg.pic_qp == 26) pic.mbs[i].qp_delta = next_qp() - 26;
      else pic.mbs[i].qp_delta = tq_stim::urange(-26, 25);
      qp = cfg.pic_qp + pic.mbs[i].qp_delta;
      qp = (qp < 0) ? 0 : (qp > 51) ? 51 : qp;
      for (int comp = 0; comp < 2; comp++) begin
        int offset = (comp == 0) ? cfg.cb_qp_offset : cfg.cr_qp_offset;
        index[comp] = qp + offset;
        index[comp] = (index[comp] < 0) ? 0 : (index[comp] > 51) ? 51 : index[comp];
        map_words[comp][index[comp]/4]++;
      end
      if (index[0] / 4 == index[1] / 4) map_same_word++;
      else if (index[0] / 16 == index[1] / 16) map_same_quad++;
      else map_other_quad++;
    end
  endfunction

  function tq_picture make_picture(int stream, tq_bank_cfg cfg, tq_content_e content);
    tq_picture pic = tq_stim::picture(stream, env.next_tag(stream), cfg, content);
    tq_stim::randomize_slices(pic, 10);
    plan_qps(pic);
    if (cfg.pic_type == 1) tq_stim::add_cands(pic, -1);
    policy_pics[cfg.policy]++;
    type_pics[cfg.pic_type]++;
    return pic;
  endfunction

  // ---------------------------------------------------------------------------
  // Firmware
  // ---------------------------------------------------------------------------
  // Writes every word of a bank, back to back in bursts.
  task fill_bank(int bank, tq_bank_cfg cfg);
    bit         [31:0] scalars[  9];
    bit         [31:0] words  [512];
    tq_table_op        ops    [  $];
    cfg.scalar_words(scalars);
    cfg.table_words(words);
    for (int i = 0; i < 9; i++) begin
      tq_table_op op = reg_op(1'b1, tq_regmap::bank_reg(bank, i), scalars[i]);
      op.kind = TOP_ACCEPT;
      ops.push_back(op);
    end
    for (int i = 0; i < 512; i++) begin
      tq_table_op op = reg_op(1'b1, tq_regmap::table_word(bank, i), words[i]);
      op.kind = TOP_ACCEPT;
      ops.push_back(op);
      if (ops.size() == 64) begin
        burst(ops);
        ops.delete();
      end
    end
    burst(ops);
    env.sb.note_bank(bank, cfg);
  endtask

  // The differing words of the shadow in random order, in bursts of 1 to 24
  // with random reads and rejected writes among them.
  task program_shadow(tq_table_pic e);
    bit         [31:0] scalars[  9];
    bit         [31:0] words  [512];
    int                order  [  $];
    tq_table_op        ops    [  $];
    int                bank;
    env.fw.wait_writable(e.stream);
    env.fw.shadow_bank(e.stream, bank);
    e.cfg.scalar_words(scalars);
    e.cfg.table_words(words);
    for (int i = 0; i < 521; i++) order.push_back(i);
    shuffle_ints(order);
    foreach (order[k]) begin
      tq_table_op op = new();
      op.kind  = TOP_SHADOW;
      op.write = 1'b1;
      if (order[k] < 512) begin
        op.addr  = tq_regmap::table_word(bank, order[k]);
        op.wdata = words[order[k]];
      end else begin
        op.addr  = tq_regmap::bank_reg(bank, order[k] - 512);
        op.wdata = scalars[order[k]-512];
      end
      ops.push_back(op);
    end
    while (ops.size() > 0) begin
      tq_table_op chunk[$];
      int         count = tq_stim::urange(1, 24);
      while (count > 0 && ops.size() > 0) begin
        chunk.push_back(ops.pop_front());
        if (tq_stim::urange(0, 99) < 15) add_extra(chunk);
        count--;
      end
      burst(chunk);
      foreach (chunk[i]) if (chunk[i].kind == TOP_SHADOW && chunk[i].issued) e.writes++;
      if (tq_stim::urange(0, 99) < 25) env.cycles(tq_stim::urange(1, 40));
    end
    env.sb.note_bank(bank, e.cfg);
  endtask

  function int started();
    return env.sb.starts_gen.size();
  endfunction

  task programmer();
    foreach (plan[i]) begin
      tq_table_pic e = plan[i];
      if (!e.commit || e.first) continue;
      while (!plan[e.prev_commit].ready) @(posedge sys.clk);
      program_shadow(e);
      e.programmed = 1'b1;
    end
  endtask

  // The commit goes in once the stream's previous picture has started, so
  // that this picture takes it.
  task committer();
    foreach (plan[i]) begin
      tq_table_pic e = plan[i];
      if (e.ready) continue;
      while (!e.programmed) @(posedge sys.clk);
      while (started() <= e.prev_same) @(posedge sys.clk);
      env.fw.commit(e.stream);
      e.ready = 1'b1;
    end
  endtask

  task feeder();
    foreach (plan[i]) begin
      tq_table_pic e = plan[i];
      while (!e.ready || i - started() >= LOOKAHEAD) @(posedge sys.clk);
      env.knobs.rec_ready_pct  = tq_stim::urange(rec_floor, 100);
      env.knobs.pix_ready_pct  = tq_stim::urange(pix_floor, 100);
      env.knobs.stall_permille = tq_stim::urange(0, 1);
      env.send(make_picture(e.stream, e.cfg, CONTENT_MIXED));
    end
  endtask

  // Rounds of the running streams in random order, a stream now and then
  // twice in a row. Most pictures after a stream's first take a commit.
  function void make_plan(int count);
    int         last_pic   [RUNNING];
    int         last_commit[RUNNING];
    tq_bank_cfg last_cfg   [RUNNING];
    int         order      [      $];
    while (order.size() < count) begin
      int round[$];
      for (int s = 0; s < RUNNING; s++) round.push_back(s);
      shuffle_ints(round);
      foreach (round[k]) begin
        order.push_back(round[k]);
        if (tq_stim::urange(0, 99) < 15) order.push_back(round[k]);
      end
    end
    foreach (last_pic[s]) begin
      last_pic[s]    = -1;
      last_commit[s] = -1;
    end
    for (int i = 0; i < count; i++) begin
      tq_table_pic e = new();
      int          s = order[i];
      e.index       = i;
      e.stream      = s;
      e.prev_same   = last_pic[s];
      e.prev_commit = last_commit[s];
      if (last_pic[s] < 0) begin
        e.commit = 1'b1;
        e.first  = 1'b1;
        e.ready  = 1'b1;
        e.cfg    = first_cfg();
      end else begin
        e.commit = tq_stim::urange(0, 99) < 80;
        e.cfg    = e.commit ? next_cfg(last_cfg[s]) : last_cfg[s];
        e.ready  = !e.commit;
      end
      last_pic[s] = i;
      last_cfg[s] = e.cfg;
      if (e.commit) last_commit[s] = i;
      plan.push_back(e);
    end
  endfunction

  // Both banks of every stream get a full image, because table RAM is
  // undefined after power-up and every later read is checked against it.
  task setup_banks();
    foreach (plan[i]) begin
      tq_table_pic e = plan[i];
      if (!e.first) continue;
      setup_stream(e.stream);
      fill_bank(2 * e.stream + 1, e.cfg);
      env.fw.wait_writable(e.stream);
      fill_bank(2 * e.stream, e.cfg);
      env.fw.commit(e.stream);
    end
    for (int bank = 2 * RUNNING; bank < 16; bank++) fill_bank(bank, first_cfg());
  endtask

  // ---------------------------------------------------------------------------
  // A fetch cut short: the MB being fetched is dropped and its slot taken
  // ---------------------------------------------------------------------------
  // Picture A holds stage 2 with its last MB. Picture B sends only MB (0,0),
  // which is dropped in stage 1 by an ABORT write a few cycles after its
  // descriptor (even cases) or by picture C's (0,0) descriptor, which ends B
  // as a malformed picture (odd cases). C's first MB then takes B's slot
  // about 51 cycles after B's descriptor, while B's fetch may still run with
  // table writes stretching it. C must decide with its own working set.
  task fetch_cut(int n);
    int         a = n % RUNNING;
    int         b = (n + 1) % RUNNING;
    int         c = (n + 2) % RUNNING;
    bit         by_abort = (n % 2 == 0);
    tq_picture  pic_a;
    tq_picture  pic_b;
    tq_picture  pic_c;
    longint     desc_cycle;
    longint     abort_cycle = -1;
    int         restarted_before = tq_fetch_probe::restarted;
    int         overlapped_before = tq_fetch_probe::overlapped;
    int         guard = 0;

    env.drain();
    pic_a = make_picture(a, env.sb.bank_cfg[env.sb.st[a].active_bank], CONTENT_RANDOM);
    pic_b = make_picture(b, env.sb.bank_cfg[env.sb.st[b].active_bank], CONTENT_RANDOM);
    pic_c = make_picture(c, env.sb.bank_cfg[env.sb.st[c].active_bank], CONTENT_MIXED);
    if (pic_a.cfg.pic_type == 1) foreach (pic_a.mbs[i]) tq_stim::make_cands(pic_a.mbs[i], 4);

    // B's group is its header alone, so that C's descriptor can follow B's
    // packet at once and meet B's fetch.
    tq_stim::make_cands(pic_b.mbs[0], 0);
    stretch_on = 1'b1;
    fork
      stretch();
    join_none
    env.send(pic_a);
    env.send_mb(pic_b.mbs[0]);
    if (!by_abort) env.sb.malformed_planned++;
    env.send(pic_c);

    while (!(env.sb.last_desc != null && env.sb.last_desc.mb == pic_b.mbs[0]) && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 200000, $sformatf("fetch_cut %0d: MB (0,0) of B never taken", n));
    desc_cycle = env.sb.last_desc_cycle;
    if (by_abort) begin
      tq_table_op ops[$];
      ops.push_back(reg_op(1'b1, 17'h00014, {24'h0, 4'(pic_b.tag), 1'b0, 3'(b)}));
      burst(ops);
      abort_cycle = sys.cycle;
    end
    env.drain();
    stretch_on = 1'b0;
    while (!stretch_idle) @(posedge sys.clk);
    tq_tb_report::check(env.sb.abort_gen.exists(16 * b + pic_b.tag), $sformatf(
                        "fetch_cut %0d: picture B (stream %0d tag %0d) was not aborted", n, b,
                        pic_b.tag));
    begin
      int    first = tq_fetch_probe::first_start(desc_cycle - 2);
      string starts = "no stage-1 start of B and C seen";
      if (first >= 0 && first + 1 < tq_fetch_probe::start_cycles.size())
        starts = $sformatf(
            "B started stage 1 in slot %0d at %0d, C in slot %0d at %0d",
            tq_fetch_probe::start_slots[first],
            tq_fetch_probe::start_cycles[first],
            tq_fetch_probe::start_slots[first+1],
            tq_fetch_probe::start_cycles[first+1]
        );
      $display(
          "table_traffic: fetch_cut %0d by %s: B's descriptor at %0d, abort written at %0d, %s, %0d starts on a slot still fetching, %0d beside a running fetch",
          n, tq_tb_report::choose(by_abort, "ABORT", "C's (0,0)"), desc_cycle, abort_cycle,
          starts, tq_fetch_probe::restarted - restarted_before,
          tq_fetch_probe::overlapped - overlapped_before);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets in mid-fetch
  // ---------------------------------------------------------------------------
  function tq_table_op accept_write(int bank, int word);
    tq_table_op op = new();
    op.kind  = TOP_ACCEPT;
    op.write = 1'b1;
    op.addr  = tq_regmap::table_word(bank, word);
    op.wdata = $urandom;
    return op;
  endfunction

  // The first reset falls in the access phase of a table write, a few cycles
  // into the working-set fetch of an MB. The second ends with table transfers
  // whose setup phase is the first cycle after it. Table RAM keeps its
  // contents, while the bank scalars, the commits and the flags reset.
  task reset_case(int n);
    int         s = n % RUNNING;
    int         idle_bank = 2 * RUNNING + $urandom % (16 - 2 * RUNNING);
    int         word = $urandom % 512;
    tq_picture  pic;
    longint     accepted = env.sb.mbs_accepted;
    int         starts;
    int         guard = 0;
    bit         in_fetch;
    tq_table_op hit[$];
    tq_table_op first[$];
    tq_table_op first_read;

    pic = make_picture(s, env.sb.bank_cfg[env.sb.st[s].active_bank], CONTENT_MIXED);
    env.send(pic);
    while (env.sb.mbs_accepted < accepted + 2 && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    starts = tq_fetch_probe::start_cycles.size();
    while (tq_fetch_probe::start_cycles.size() == starts && guard < 200000) begin
      @(posedge sys.clk);
      guard++;
    end
    tq_tb_report::check(guard < 200000, $sformatf("reset case %0d: no fetch started", n));
    env.cycles(tq_stim::urange(1, 25));

    // reset in the access phase of a table write
    env.src.flush_req  = 1'b1;
    env.cand.flush_req = 1'b1;
    hit.push_back(accept_write(idle_bank, word));
    fork
      burst(hit);
      begin
        repeat (3) @(env.apb.vif.drv_cb);
        in_fetch = tq_fetch_probe::busy();
        assert_reset(tq_stim::urange(3, 8));
      end
    join
    if (in_fetch) resets_in_fetch++;
    tq_tb_report::check(hit[0].reset_hit, $sformatf(
                        "reset case %0d: the reset missed the table write", n));

    // transfers in the first cycle after a reset
    @(posedge sys.clk);
    assert_reset(tq_stim::urange(3, 6));
    do @(env.apb.vif.drv_cb); while (!sys.up_next());
    first_read = table_read($urandom % 16, $urandom % 512);
    first.push_back(first_read);
    first.push_back(accept_write(idle_bank, (word + 1) % 512));
    first.push_back(table_read(idle_bank, (word + 1) % 512));
    burst(first, 1'b1);
    first_reads++;
    $display(
        "table_traffic: reset case %0d: first reset %s a fetch, table read 0x%05h in the first cycle after the second",
        n, tq_tb_report::choose(in_fetch, "during", "outside"), first_read.addr);

    // the word written across the reset is known again once rewritten
    hit.delete();
    foreach (reset_hit_ops[i])
    if (reset_hit_ops[i].write) begin
      int index;
      int hit_word;
      void'(tq_regmap::decode(reset_hit_ops[i].addr, index, hit_word));
      hit.push_back(accept_write(index, hit_word));
    end
    reset_hit_ops.delete();
    burst(hit);

    for (int bank = 0; bank < 16; bank++) for (int i = 0; i < 9; i++) env.sb.bank_scalar[bank][i] = 0;
    foreach (reject_streams[k]) reject_streams[k] = 1'b0;
    restore_streams();
  endtask

  // Bank scalars read zero after the reset. Both banks of every running
  // stream get their scalars and any table word that differs, and a commit.
  task restore_streams();
    for (int s = 0; s < RUNNING; s++) begin
      for (int b = 1; b >= 0; b--) begin
        int                bank = 2 * s + b;
        tq_bank_cfg        cfg = env.sb.bank_cfg[bank];
        bit         [31:0] scalars[  9];
        bit         [31:0] words  [512];
        tq_table_op        ops    [  $];
        for (int i = 0; i < 9; i++) ops.push_back(reg_op(1'b0, tq_regmap::bank_reg(bank, i), 0));
        burst(ops);
        foreach (ops[i])
        tq_tb_report::check(ops[i].rdata == 0, $sformatf(
                            "bank %0d scalar %0d reads 0x%08h after reset", bank, i, ops[i].rdata));
        ops.delete();
        cfg.scalar_words(scalars);
        cfg.table_words(words);
        for (int i = 0; i < 521; i++) begin
          tq_table_op op = new();
          op.kind  = TOP_SHADOW;
          op.write = 1'b1;
          op.addr  = (i < 9) ? tq_regmap::bank_reg(bank, i) : tq_regmap::table_word(bank, i - 9);
          op.wdata = (i < 9) ? scalars[i] : words[i-9];
          ops.push_back(op);
          if (ops.size() == 32) begin
            burst(ops);
            ops.delete();
          end
        end
        burst(ops);
        env.sb.note_bank(bank, cfg);
      end
      setup_stream(s);
      env.fw.commit(s);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Final read of every bank
  // ---------------------------------------------------------------------------
  task sweep();
    for (int bank = 0; bank < 16; bank++) begin
      tq_table_op ops[$];
      for (int word = 0; word < 512; word++) begin
        ops.push_back(table_read(bank, word));
        if (ops.size() == 64) begin
          burst(ops);
          ops.delete();
        end
      end
      for (int i = 0; i < 9; i++) begin
        bit [31:0] value;
        env.fw.read(tq_regmap::bank_reg(bank, i), value);
        tq_tb_report::check(value === env.sb.bank_scalar[bank][i], $sformatf(
                            "bank %0d scalar %0d reads 0x%08h, written 0x%08h", bank, i, value,
                            env.sb.bank_scalar[bank][i]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // table_traffic
  // ---------------------------------------------------------------------------
  task table_traffic();
    int pics = 40;
    int cuts = 6;
    int resets = 2;
    int qps_missed = 0;
    int words_missed = 0;
    void'($value$plusargs("PICS=%d", pics));
    void'($value$plusargs("CUTS=%d", cuts));
    void'($value$plusargs("RESETS=%d", resets));
    tq_tb_report::check(tq_fetch_probe::bound, "the fetch probe is not bound into tq_top");
    rec_floor              = (env.knobs.rec_ready_pct < 100) ? env.knobs.rec_ready_pct : 100;
    pix_floor              = (env.knobs.pix_ready_pct < 100) ? env.knobs.pix_ready_pct : 100;
    env.knobs.src_gap_pct  = 0;
    env.knobs.cand_gap_pct = 0;
    env.apply_knobs();

    make_plan(pics);
    setup_banks();
    $display("table_traffic: banks loaded at cycle %0d", sys.cycle);
    fork
      noise();
    join_none
    fork
      programmer();
      committer();
      feeder();
    join
    env.drain();
    $display("table_traffic: %0d planned pictures done at cycle %0d", plan.size(), sys.cycle);

    noise_hold = 1'b1;
    for (int n = 0; n < cuts; n++) fetch_cut(n);
    env.drain();
    for (int n = 0; n < resets; n++) begin
      reset_case(n);
      for (int s = 0; s < RUNNING; s++)
      env.send(make_picture(s, env.sb.bank_cfg[2*s], CONTENT_MIXED));
      env.drain();
    end
    noise_hold = 1'b0;
    env.cycles(500);
    noise_stop = 1'b1;
    env.cycles(200);
    check_reject_flags();
    sweep();
    $display("table_traffic: every bank read back at cycle %0d", sys.cycle);

    // coverage of the QPs and the chroma map words
    for (int q = 0; q < 52; q++) if (env.sb.qp_seen[q] == 0) qps_missed++;
    for (int comp = 0; comp < 2; comp++)
    for (int w = 0; w < 13; w++) if (map_words[comp][w] == 0) words_missed++;
    tq_tb_report::check(qps_missed == 0, $sformatf(
                        "%0d of the QPs 0 to 51 never appeared in a record", qps_missed));
    tq_tb_report::check(words_missed == 0, $sformatf(
                        "%0d chroma QP map words never selected", words_missed));
    tq_tb_report::check(map_same_word > 0 && map_same_quad > 0 && map_other_quad > 0, $sformatf(
                        "Cb and Cr map words: same word %0d, same quad %0d, other quads %0d",
                        map_same_word, map_same_quad, map_other_quad));
    tq_tb_report::check(policy_pics[0] > 0 && policy_pics[1] > 0, $sformatf(
                        "pictures in the full policy %0d, pruned %0d", policy_pics[0],
                        policy_pics[1]));
    foreach (changed[name])
    $display("table_traffic: %0d commits changed the %s", changed[name], name);
    tq_tb_report::check(changed.num() == 8, $sformatf(
                        "only %0d of the 8 table groups changed by a commit", changed.num()));

    // wait states against interface Section 12
    tq_tb_report::check(writes_met >= MIN_MET && reads_met >= MIN_MET, $sformatf(
                        "table accesses during a fetch: %0d writes, %0d reads, at least %0d each expected",
                        writes_met, reads_met, MIN_MET));
    tq_tb_report::check(rejected > 0, "no table write was rejected");
    tq_tb_report::check(resets == 0 || resets_in_fetch > 0, $sformatf(
                        "none of the %0d first resets fell during a fetch", resets));

    $display("table_traffic: %0d pictures, %0d shadow words written, longest burst %0d transfers",
             plan.size(), shadow_writes, max_burst);
    $display(
        "table_traffic: table writes %0d during a fetch and %0d without, reads %0d and %0d, register accesses %0d, %0d with the wrong wait states",
        writes_met, writes_quiet, reads_met, reads_quiet, regs_done, wrong_waits);
    $display(
        "table_traffic: %0d table reads checked, %0d writes rejected (%0d during a fetch), %0d aimed at a bank that was freed in the same transfer",
        reads_checked, rejected, rejects_met, reject_landed);
    $display(
        "table_traffic: %0d fetches; %0d started alone, mean %0.1f and worst %0d cycles; %0d started beside a running fetch, mean %0.1f and worst %0d; %0d starts on a slot still fetching",
        tq_fetch_probe::fetches, tq_fetch_probe::alone_count,
        tq_fetch_probe::mean(tq_fetch_probe::alone_sum, tq_fetch_probe::alone_count),
        tq_fetch_probe::alone_max, tq_fetch_probe::beside_count,
        tq_fetch_probe::mean(tq_fetch_probe::beside_sum, tq_fetch_probe::beside_count),
        tq_fetch_probe::beside_max, tq_fetch_probe::restarted);
    $display(
        "table_traffic: Cb and Cr map words, same word %0d, same quad %0d, other quads %0d; pictures full %0d, pruned %0d, I %0d, P %0d",
        map_same_word, map_same_quad, map_other_quad, policy_pics[0], policy_pics[1],
        type_pics[0], type_pics[1]);
  endtask
endclass
