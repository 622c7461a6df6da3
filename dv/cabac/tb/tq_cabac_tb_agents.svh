// =============================================================================
// tq_cabac_tb_agents.svh : APB master, record driver and stream monitors
// =============================================================================

// -----------------------------------------------------------------------------
// Results
// -----------------------------------------------------------------------------
class tqc_report;
  static int passed;
  static int failed;
  static int shown;

  static function void check(bit condition, string what);
    if (condition) passed++;
    else fail(what);
  endfunction

  static function void fail(string what);
    failed++;
    if (shown < 40) $display("ERROR: %s", what);
    shown++;
  endfunction

  static function void note(string what);
    $display("%s", what);
  endfunction
endclass

function automatic int urange(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int percent);
  return int'($urandom % 100) < percent;
endfunction

// -----------------------------------------------------------------------------
// APB4 master
// -----------------------------------------------------------------------------
// One access at a time. waits counts the cycles of the access phase before
// the one in which PREADY was high.
class tqc_apb_master;
  virtual tqc_apb_if vif;
  semaphore lock;
  int limit = 200;

  function new(virtual tqc_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task init();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endtask

  task access(bit write, bit [8:0] addr, bit [31:0] wdata, bit [3:0] strb,
              output bit [31:0] rdata, output bit slverr, output int waits);
    lock.get();
    @(vif.drv_cb);
    vif.drv_cb.psel    <= 1'b1;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite  <= write;
    vif.drv_cb.paddr   <= addr;
    vif.drv_cb.pwdata  <= write ? wdata : 32'($urandom);
    vif.drv_cb.pstrb   <= write ? strb : 4'b0000;
    vif.drv_cb.pprot   <= 3'($urandom);
    @(vif.drv_cb);
    vif.drv_cb.penable <= 1'b1;
    waits = 0;
    forever begin
      @(vif.drv_cb);
      if (vif.drv_cb.pready) break;
      waits++;
      if (waits > limit) begin
        tqc_report::fail($sformatf("APB access to 0x%03h got no PREADY in %0d cycles", addr,
                                   limit));
        break;
      end
    end
    rdata  = vif.drv_cb.prdata;
    slverr = vif.drv_cb.pslverr;
    vif.drv_cb.psel    <= 1'b0;
    vif.drv_cb.penable <= 1'b0;
    lock.put();
  endtask
endclass

// -----------------------------------------------------------------------------
// Record driver
// -----------------------------------------------------------------------------
// Beats wait in a queue with their TLAST. gap_pct is the chance of an idle
// cycle before each beat; hold stops the driver at the next beat boundary.
class tqc_rec_driver;
  virtual tqc_rec_if vif;
  bit [127:0] beats[$];
  bit lasts[$];
  int gap_pct;
  bit hold;
  bit presenting;
  longint sent;

  function new(virtual tqc_rec_if vif);
    this.vif = vif;
  endfunction

  function void put(bit [127:0] data[$], bit last[$]);
    foreach (data[i]) begin
      beats.push_back(data[i]);
      lasts.push_back(last[i]);
    end
  endfunction

  function void put_record(bit [127:0] data[$]);
    foreach (data[i]) begin
      beats.push_back(data[i]);
      lasts.push_back(i == data.size() - 1);
    end
  endfunction

  function bit idle();
    return beats.size() == 0 && !presenting;
  endfunction

  // reset: the beat on the bus is withdrawn
  function void flush();
    beats.delete();
    lasts.delete();
    presenting = 0;
  endfunction

  task run();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tlast  = 1'b0;
    forever begin
      @(vif.drv_cb);
      if (presenting && vif.drv_cb.tready) begin
        presenting = 0;
        sent++;
        void'(beats.pop_front());
        void'(lasts.pop_front());
      end
      if (!presenting) begin
        if (beats.size() > 0 && !hold && !chance(gap_pct)) begin
          vif.drv_cb.tvalid <= 1'b1;
          vif.drv_cb.tdata  <= beats[0];
          vif.drv_cb.tlast  <= lasts[0];
          presenting = 1;
        end else begin
          vif.drv_cb.tvalid <= 1'b0;
          vif.drv_cb.tdata  <= {$urandom, $urandom, $urandom, $urandom};
          vif.drv_cb.tlast  <= 1'($urandom);
        end
      end
    end
  endtask
endclass

typedef class tqc_scoreboard;

// -----------------------------------------------------------------------------
// Record input monitor
// -----------------------------------------------------------------------------
// Every beat the coder takes goes to the scoreboard in the cycle it
// transfers. The time of each record's last beat is kept for the cycle
// figures.
class tqc_rec_monitor;
  virtual tqc_rec_if vif;
  virtual tqc_sys_if sys;
  tqc_scoreboard sb;
  int beat_index;
  longint slice_done_at[$];
  longint beats;

  function new(virtual tqc_rec_if vif, virtual tqc_sys_if sys, tqc_scoreboard sb);
    this.vif = vif;
    this.sys = sys;
    this.sb  = sb;
  endfunction

  task run();
    bit start_slice;
    forever begin
      @(vif.mon_cb);
      if (!sys.mon_cb.rst_n) begin
        if (vif.mon_cb.tready) tqc_report::fail("s_rec_tready high in reset");
        beat_index = 0;
        continue;
      end
      if (vif.mon_cb.tvalid && vif.mon_cb.tready) begin
        if (beat_index == 0)
          start_slice = vif.mon_cb.tdata[1:0] == 2'd0 && vif.mon_cb.tdata[45];
        if (beat_index == 55 && vif.mon_cb.tlast && start_slice)
          slice_done_at.push_back(sys.cycle);
        beats++;
        sb.on_beat(vif.mon_cb.tdata, vif.mon_cb.tlast);
        beat_index = vif.mon_cb.tlast ? 0 : beat_index + 1;
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// NAL monitor
// -----------------------------------------------------------------------------
// Drives TREADY (ready_pct per cycle, none while stall is set), checks the
// AXI4-Stream rules and the TKEEP and TUSER rules of the output, and hands
// each complete NAL unit to the scoreboard.
class tqc_nal_monitor;
  virtual tqc_nal_if vif;
  virtual tqc_sys_if sys;
  tqc_scoreboard sb;
  int ready_pct = 100;
  bit stall;
  longint beats;
  longint units;
  longint last_beat_at;

  protected bit ready_q;
  protected bit pending;
  protected bit [31:0] pend_data;
  protected bit [3:0] pend_keep;
  protected bit pend_last;
  protected bit [8:0] pend_user;
  protected bit in_unit;
  protected int unit_stream;
  protected int unit_tag;
  protected byte unsigned bytes[$];

  function new(virtual tqc_nal_if vif, virtual tqc_sys_if sys, tqc_scoreboard sb);
    this.vif = vif;
    this.sys = sys;
    this.sb  = sb;
  endfunction

  function bit unit_open();
    return in_unit;
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      @(vif.rcv_cb);
      if (!sys.mon_cb.rst_n) begin
        if (vif.rcv_cb.tvalid) tqc_report::fail("m_nal_tvalid high in reset");
        pending = 0;
        in_unit = 0;
        bytes.delete();
      end else begin
        if (pending && !(vif.rcv_cb.tvalid && vif.rcv_cb.tdata == pend_data
                         && vif.rcv_cb.tkeep == pend_keep && vif.rcv_cb.tlast == pend_last
                         && vif.rcv_cb.tuser == pend_user))
          tqc_report::fail("output beat changed or withdrawn before it transferred");
        pending = 0;
        if (vif.rcv_cb.tvalid && ready_q) take_beat();
        else if (vif.rcv_cb.tvalid) begin
          pending   = 1;
          pend_data = vif.rcv_cb.tdata;
          pend_keep = vif.rcv_cb.tkeep;
          pend_last = vif.rcv_cb.tlast;
          pend_user = vif.rcv_cb.tuser;
        end
      end
      ready_q = !stall && chance(ready_pct);
      vif.rcv_cb.tready <= ready_q;
    end
  endtask

  protected function void take_beat();
    bit [31:0] data = vif.rcv_cb.tdata;
    bit [3:0] keep = vif.rcv_cb.tkeep;
    bit last = vif.rcv_cb.tlast;
    bit [8:0] user = vif.rcv_cb.tuser;
    int count;

    beats++;
    last_beat_at = sys.cycle;
    if (!in_unit) begin
      in_unit = 1;
      unit_stream = user[2:0];
      unit_tag = user[6:3];
    end
    if (user[2:0] != unit_stream || user[6:3] != unit_tag)
      tqc_report::fail($sformatf("TUSER stream/tag changed inside a NAL unit (%0d/%0d to %0d/%0d)",
                                 unit_stream, unit_tag, user[2:0], user[6:3]));
    if (!last) begin
      if (keep != 4'b1111) tqc_report::fail($sformatf("TKEEP %b on a beat without TLAST", keep));
      if (user[8:7] != 0) tqc_report::fail("eop or discard on a beat without TLAST");
    end else begin
      if (!(keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
        tqc_report::fail($sformatf("TKEEP %b on a last beat", keep));
      if (user[8] && !user[7]) tqc_report::fail("discard without eop");
    end
    count = keep[3] ? 4 : keep[2] ? 3 : keep[1] ? 2 : 1;
    for (int i = 0; i < count; i++) bytes.push_back(data[8*i+:8]);
    if (last) begin
      tqc_nal_t nal = new();
      nal.stream = unit_stream;
      nal.tag = unit_tag;
      nal.eop = user[7];
      nal.discard = user[8];
      nal.data = bytes;
      bytes.delete();
      in_unit = 0;
      units++;
      sb.on_nal(nal);
    end
  endfunction
endclass
