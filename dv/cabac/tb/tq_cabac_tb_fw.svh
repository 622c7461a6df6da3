// =============================================================================
// tq_cabac_tb_fw.svh : firmware of the coder testbench
// =============================================================================

localparam bit [8:0] TQC_R_ID         = 9'h000;
localparam bit [8:0] TQC_R_VERSION    = 9'h004;
localparam bit [8:0] TQC_R_STATUS     = 9'h008;
localparam bit [8:0] TQC_R_ERR        = 9'h00C;
localparam bit [8:0] TQC_R_IRQ_EN     = 9'h010;
localparam bit [8:0] TQC_R_ABORT      = 9'h014;
localparam bit [8:0] TQC_R_Q_LEVEL    = 9'h018;
localparam bit [8:0] TQC_R_SLICE_A    = 9'h020;
localparam bit [8:0] TQC_R_SLICE_B    = 9'h024;
localparam bit [8:0] TQC_R_SLICE_C    = 9'h028;
localparam bit [8:0] TQC_R_PUSH       = 9'h02C;
localparam bit [8:0] TQC_R_LAST_PIC   = 9'h030;
localparam bit [8:0] TQC_R_LAST_BINS  = 9'h034;
localparam bit [8:0] TQC_R_LAST_BYTES = 9'h038;
localparam bit [8:0] TQC_R_PIC_COUNT  = 9'h03C;
localparam bit [8:0] TQC_R_HDR0       = 9'h100;

localparam int TQC_PUSH_WAITS = 20;

// -----------------------------------------------------------------------------
// Firmware
// -----------------------------------------------------------------------------
// Pushes queue entries (written through the staging registers, whose values
// it remembers so that only changed words are written), aborts pictures,
// reads and clears ERR, and reads LAST_* at each picture end.
class tqc_firmware;
  tqc_apb_master apb;
  tqc_scoreboard sb;
  virtual tqc_sys_if sys;
  tqc_entry_t pending[8][$];
  bit feeding = 1;
  bit read_last = 1;
  int feed_gap = 40;
  int pushes;
  int staged_words_written;
  bit pushing;

  protected bit [31:0] staged[int];

  function new(tqc_apb_master apb, tqc_scoreboard sb, virtual tqc_sys_if sys);
    this.apb = apb;
    this.sb  = sb;
    this.sys = sys;
  endfunction

  function void on_reset();
    staged.delete();
    for (int s = 0; s < 8; s++) pending[s].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Accesses with their wait states checked
  // ---------------------------------------------------------------------------
  task write(bit [8:0] addr, bit [31:0] data, bit expect_err = 0, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    int waits;
    apb.access(1, addr, data, strb, rdata, err, waits);
    tqc_report::check(waits == 2, $sformatf("write 0x%03h took %0d wait states", addr, waits));
    tqc_report::check(err == expect_err, $sformatf("write 0x%03h PSLVERR %0d, expected %0d", addr,
                                                   err, expect_err));
    if (expect_err) sb.extra_err[9] = 1;
  endtask

  task read(bit [8:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    int waits;
    apb.access(0, addr, 0, 0, data, err, waits);
    tqc_report::check(waits == 2, $sformatf("read 0x%03h took %0d wait states", addr, waits));
    tqc_report::check(err == expect_err, $sformatf("read 0x%03h PSLVERR %0d, expected %0d", addr,
                                                   err, expect_err));
    if (expect_err) sb.extra_err[9] = 1;
  endtask

  task stage(bit [8:0] addr, bit [31:0] data);
    if (staged.exists(int'(addr)) && staged[int'(addr)] == data) return;
    write(addr, data);
    staged[int'(addr)] = data;
    staged_words_written++;
  endtask

  // ---------------------------------------------------------------------------
  // Slice queue
  // ---------------------------------------------------------------------------
  // Returns -1, or the ERR bit that the model expects to reject the push.
  task push(int stream, tqc_entry_t e, output int result);
    bit [31:0] rdata;
    bit err;
    int waits;
    stage(TQC_R_SLICE_A, e.slice_a());
    stage(TQC_R_SLICE_B, e.slice_b());
    stage(TQC_R_SLICE_C, e.slice_c());
    for (int w = 0; w < (e.hdr_bits + 31) / 32 && w < 32; w++)
      stage(TQC_R_HDR0 + 9'(4 * w), e.hdr_word(w));
    apb.access(1, TQC_R_PUSH, 32'(stream), 4'hF, rdata, err, waits);
    result = sb.on_push(stream, e);
    pushes++;
    tqc_report::check(!err, "PUSH completed with PSLVERR");
    if (result == -1 || result == 1) tqc_report::check(waits <= TQC_PUSH_WAITS, $sformatf(
                                                      "PUSH took %0d wait states", waits));
    else tqc_report::check(waits == 2, $sformatf(
                           "PUSH rejected with ERR bit %0d took %0d wait states, not 2", result,
                           waits));
  endtask

  task abort(int stream, int tag);
    write(TQC_R_ABORT, {24'd0, 4'(tag), 1'b0, 3'(stream)});
    sb.on_abort(stream, tag);
  endtask

  function void queue_entries(int stream, tqc_entry_t entries[$]);
    foreach (entries[i]) pending[stream].push_back(entries[i]);
  endfunction

  function bit entries_pending();
    if (pushing) return 1;
    for (int s = 0; s < 8; s++) if (pending[s].size() > 0) return 1;
    return 0;
  endfunction

  // Pushes queued entries while the coder's queue has room. Q_LEVEL only
  // falls between the read and the push, so an accepted push is certain.
  task feeder();
    forever begin
      bit [31:0] level;
      if (!feeding || !entries_pending() || !sys.rst_n) begin
        @(posedge sys.clk);
        continue;
      end
      read(TQC_R_Q_LEVEL, level);

      for (int s = 0; s < 8; s++) begin
        int room = 4 - int'(level[4*s+:3]);
        while (room > 0 && pending[s].size() > 0 && feeding && sys.rst_n) begin
          int result;
          pushing = 1;
          push(s, pending[s].pop_front(), result);
          pushing = 0;
          tqc_report::check(result == -1, $sformatf("stream %0d: feeder push rejected by ERR bit %0d",
                                                   s, result));
          room--;
        end
      end
      repeat (urange(1, feed_gap)) @(posedge sys.clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Picture ends
  // ---------------------------------------------------------------------------
  // PIC_COUNT read before and after LAST_* tells which picture they belong to.
  task last_reader();
    forever begin
      bit [31:0] count_before, count_after, pic, bin_count, bytes;
      @(sb.pic_end);
      if (!read_last) continue;
      read(TQC_R_PIC_COUNT, count_before);
      read(TQC_R_LAST_PIC, pic);
      read(TQC_R_LAST_BINS, bin_count);
      read(TQC_R_LAST_BYTES, bytes);
      read(TQC_R_PIC_COUNT, count_after);
      if (count_before == count_after && sys.rst_n) sb.on_last(count_before, pic, bin_count, bytes);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of a quiescent coder
  // ---------------------------------------------------------------------------
  task check_idle(string where, bit clear = 1);
    bit [31:0] status, level, pic, bin_count, bytes, count, err, enable;
    read(TQC_R_STATUS, status);
    read(TQC_R_Q_LEVEL, level);
    read(TQC_R_LAST_PIC, pic);
    read(TQC_R_LAST_BINS, bin_count);
    read(TQC_R_LAST_BYTES, bytes);
    read(TQC_R_PIC_COUNT, count);
    read(TQC_R_IRQ_EN, enable);
    read(TQC_R_ERR, err);
    sb.check_idle(status, level, pic, bin_count, bytes, count, where);
    sb.check_err(err[10:0], where);
    tqc_report::check(sys.irq == |(err[10:0] & enable[10:0]), $sformatf(
                      "%s: irq %0d with ERR 0x%03h and IRQ_EN 0x%03h", where, sys.irq, err,
                      enable));
    if (clear && err != 0) begin
      write(TQC_R_ERR, err);
      sb.clear_err(err[10:0]);
    end
  endtask

  // reads ERR, checks it against the model and clears it
  task check_err(string where);
    bit [31:0] err;
    read(TQC_R_ERR, err);
    sb.check_err(err[10:0], where);
    if (err != 0) begin
      write(TQC_R_ERR, err);
      sb.clear_err(err[10:0]);
    end
  endtask
endclass
