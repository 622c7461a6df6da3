// =============================================================================
// tq_cabac_tb_env.svh : environment and cycle figures of the coder testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Cycle figures
// -----------------------------------------------------------------------------
// Bins are counted at the sequencer's token output. An MB ends at its
// end_of_slice_flag bin, which is the terminate bin followed by the first
// bin of the next MB (mb_type bin 0 in I slices, ctxIdx 3 to 5, or
// mb_skip_flag in P slices, ctxIdx 11 to 13) or the terminate bin of value 1.
// An MB after the first of its slice is timed from the previous MB's end, so
// its figure includes the wait for its record. A slice start is timed from
// the later of the previous slice's last bin and the last beat of the
// slice's first record to the first bin. With +TARGETS the per-MB cycle
// targets are counted apart from the other checks and reported on a line of
// their own, which the runner turns into a result of its own.
class tqc_perf;
  virtual tqc_sys_if sys;
  tqc_rec_monitor rmon;
  bit enabled;
  int hdr_bits[$];
  int slice_index;
  bit separate_targets;
  bit complete;
  int target_passed;
  int target_failed;

  int mbs;
  int mb_fails;
  longint bins_sum;
  longint cycles_sum;
  int worst_margin;
  int slices;
  int slice_fails;
  int worst_slice_margin;
  int worst_slice_cycles;

  protected bit slice_pending;
  protected bit in_mb;
  protected bit first_in_slice;
  protected bit prev_term;
  protected longint prev_term_at;
  protected longint mb_first_at;
  protected longint prev_end_at;
  protected longint slice_end_at;
  protected int mb_bins;
  protected int mb_in_slice;

  function new(virtual tqc_sys_if sys, tqc_rec_monitor rmon);
    this.sys  = sys;
    this.rmon = rmon;
    separate_targets = $test$plusargs("TARGETS");
    clear();
  endfunction

  function void clear();
    mbs = 0;
    mb_fails = 0;
    bins_sum = 0;
    cycles_sum = 0;
    worst_margin = -1000000;
    slices = 0;
    slice_fails = 0;
    worst_slice_margin = -1000000;
    worst_slice_cycles = 0;
  endfunction

  protected function void close_mb(longint end_at);
    longint cycles = first_in_slice ? end_at - mb_first_at + 1 : end_at - prev_end_at;
    int target = (mb_bins > 112 ? mb_bins : 112) + 16;
    mbs++;
    bins_sum += mb_bins;
    cycles_sum += cycles;
    if (int'(cycles) - target > worst_margin) worst_margin = int'(cycles) - target;
    if (cycles > target) begin
      mb_fails++;
      if (mb_fails <= 8)
        $display("perf: MB %0d of slice %0d, %0d bins, took %0d cycles, target %0d", mb_in_slice,
                 slice_index - 1, mb_bins, cycles, target);
    end
    prev_end_at = end_at;
    mb_in_slice++;
    first_in_slice = 0;
    in_mb = 0;
    mb_bins = 0;
  endfunction

  task run();
    forever begin
      @(sys.mon_cb);
      if (!enabled || !sys.mon_cb.rst_n) begin
        slice_pending = 0;
        in_mb = 0;
        prev_term = 0;
        continue;
      end
      if (!(sys.mon_cb.tok_valid && sys.mon_cb.tok_ready)) continue;
      case (sys.mon_cb.tok_kind)
        2'd1: begin
          slice_pending = 1;
          in_mb = 0;
          prev_term = 0;
        end
        2'd2: begin
          slice_pending = 0;
          in_mb = 0;
          prev_term = 0;
        end
        2'd0: begin
          bit value = sys.mon_cb.tok_data[0];
          int mode = sys.mon_cb.tok_data[2:1];
          int ctx = sys.mon_cb.tok_data[11:3];
          if (slice_pending) begin
            longint ready_at = slice_end_at;
            int target;
            int cycles;
            if (slice_index < rmon.slice_done_at.size() && rmon.slice_done_at[slice_index] > ready_at)
              ready_at = rmon.slice_done_at[slice_index];
            cycles = int'(sys.cycle - ready_at);
            target = (slice_index < hdr_bits.size() ? (hdr_bits[slice_index] + 31) / 32 : 0) + 64;
            slices++;
            if (cycles > worst_slice_cycles) worst_slice_cycles = cycles;
            if (cycles - target > worst_slice_margin) worst_slice_margin = cycles - target;
            if (cycles > target || slice_index >= hdr_bits.size()) begin
              slice_fails++;
              if (slice_fails <= 5)
                $display("perf: slice %0d started its first bin after %0d cycles, target %0d",
                         slice_index, cycles, target);
            end
            slice_index++;
            slice_pending = 0;
            first_in_slice = 1;
            mb_in_slice = 0;
            in_mb = 1;
            mb_first_at = sys.cycle;
          end else if (prev_term && (ctx inside {[3 : 5], [11 : 13]}) && mode != 2) begin
            close_mb(prev_term_at);
            in_mb = 1;
          end
          mb_bins++;
          prev_term = mode == 2;
          if (prev_term) prev_term_at = sys.cycle;
          if (mode == 2 && value) begin
            close_mb(sys.cycle);
            slice_end_at = sys.cycle;
            prev_term = 0;
          end
        end
        default: ;
      endcase
    end
  endtask

  function void report(string name, longint bytes, int pictures);
    $display("perf %s: %0d pictures, %0d MBs, %.1f bins/MB, %.1f bytes/MB, %.1f cycles/MB, worst MB %0d cycles from its target, %0d MBs over; %0d slice starts, worst %0d cycles (%0d from target), %0d over",
             name, pictures, mbs, mbs > 0 ? real'(bins_sum) / mbs : 0.0,
             mbs > 0 ? real'(bytes) / mbs : 0.0, mbs > 0 ? real'(cycles_sum) / mbs : 0.0,
             worst_margin, mb_fails, slices, worst_slice_cycles, worst_slice_margin, slice_fails);
    tqc_report::check(mbs > 0 && slices > 0, {"perf ", name, ": nothing measured"});
    if (separate_targets) begin
      target_passed += mbs - mb_fails;
      target_failed += mb_fails;
    end else begin
      tqc_report::check(mb_fails == 0, $sformatf("perf %s: %0d MBs over the cycle target", name,
                                                 mb_fails));
    end
    tqc_report::check(slice_fails == 0, $sformatf("perf %s: %0d slice starts over the target",
                                                  name, slice_fails));
    clear();
  endfunction
endclass

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
class tqc_env;
  virtual tqc_sys_if sys;
  virtual tqc_apb_if apb_vif;
  virtual tqc_rec_if rec_vif;
  virtual tqc_nal_if nal_vif;
  tqc_apb_master apb;
  tqc_rec_driver drv;
  tqc_rec_monitor rmon;
  tqc_nal_monitor nmon;
  tqc_scoreboard sb;
  tqc_firmware fw;
  tqc_perf perf;
  string run_dir = "build/cabac_tb";
  protected bit finished;

  function new(virtual tqc_sys_if sys, virtual tqc_apb_if apb_vif, virtual tqc_rec_if rec_vif,
               virtual tqc_nal_if nal_vif);
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.rec_vif = rec_vif;
    this.nal_vif = nal_vif;
    sb   = new();
    apb  = new(apb_vif);
    drv  = new(rec_vif);
    rmon = new(rec_vif, sys, sb);
    nmon = new(nal_vif, sys, sb);
    fw   = new(apb, sb, sys);
    perf = new(sys, rmon);
    void'($value$plusargs("RUNDIR=%s", run_dir));
    void'($system({"mkdir -p ", run_dir}));
  endfunction

  task start();
    apb.init();
    fork
      drv.run();
      rmon.run();
      nmon.run();
      fw.feeder();
      fw.last_reader();
      perf.run();
    join_none
  endtask

  task cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  // Waits until every queued beat and entry has gone in and the output is
  // idle, then checks registers against the model. With allow_wait a record
  // waiting for an entry also ends the drain.
  task drain(string where, bit allow_wait = 0, int limit = 400000);
    longint start = sys.cycle;
    bit [31:0] status;
    $display("%0d: drain, %s", sys.cycle, where);
    while (!drv.idle() || (fw.entries_pending() && !allow_wait)) begin
      @(posedge sys.clk);
      if (sys.cycle - start > limit) begin
        tqc_report::fail($sformatf("%s: watchdog, input not taken in %0d cycles (%0d beats left)",
                                   where, limit, drv.beats.size()));
        return;
      end
    end
    forever begin
      cycles(16);
      fw.read(TQC_R_STATUS, status);
      if (!nmon.unit_open() && !nal_vif.tvalid && sys.cycle - nmon.last_beat_at > 24
          && (!status[16] || (allow_wait && status[0])))
        break;
      if (sys.cycle - start > limit) begin
        tqc_report::fail($sformatf("%s: watchdog, coder not idle in %0d cycles (STATUS 0x%05h)",
                                   where, limit, status));
        return;
      end
    end
    cycles(8);
    fw.check_idle(where);
  endtask

  // asserts rst_n for a few cycles; every queued beat and entry is dropped
  task reset_pulse(int low_cycles = 4);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    drv.flush();
    fw.on_reset();
    sb.on_reset();
    repeat (low_cycles) begin
      @(negedge sys.clk);
      tqc_report::check(!rec_vif.tready && !nal_vif.tvalid && !apb_vif.pready && !sys.irq,
                        "an output other than zero in reset");
    end
    #2 sys.rst_n = 1'b1;
  endtask

  task finish();
    if (finished) return;
    finished = 1;
    sb.final_check();
    sb.decode_all(run_dir);
    $display("%0d units compared (%0d bytes), %0d pictures with zero words, longest 0xFF run %0d",
             sb.compared_units, sb.compared_bytes, sb.zero_word_pics, sb.longest_ff_run);
    $display("model coded %0d MBs, %0d of them skipped, in %0d slices", sb.model.mbs_coded,
             sb.model.mbs_skipped, sb.model.slices_coded);
    if (perf.separate_targets) begin
      if (perf.complete)
        $display("target: %0d passed, %0d failed", perf.target_passed, perf.target_failed);
      else $display("cycle targets not reported, the run ended before its last picture group");
    end
    $display("%0d passed, %0d failed", tqc_report::passed, tqc_report::failed);
    if (tqc_report::failed != 0) $error("tb_cabac failed");
    $finish;
  endtask
endclass
