// =============================================================================
// tq_tb_agents.svh : APB master, stream drivers and output monitors
// =============================================================================

// -----------------------------------------------------------------------------
// APB4 master
// -----------------------------------------------------------------------------
class tq_apb_master;
  virtual tq_apb_if vif;
  virtual tq_sys_if sys;
  bit               busy;
  int               max_wait                                                 = 200;
  longint           accesses;
  int               last_waits;  // access-phase cycles of the last transfer
  int               urgent_waiting;  // urgent transfers queued for the bus

  function new(virtual tq_apb_if vif, virtual tq_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task idle();
    vif.drv_cb.psel    <= 1'b0;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite  <= 1'b0;
    vif.drv_cb.paddr   <= '0;
    vif.drv_cb.pwdata  <= '0;
    vif.drv_cb.pstrb   <= '0;
    vif.drv_cb.pprot   <= '0;
  endtask

  // One transfer. With aligned set the caller has just been woken by the
  // clock, and the setup phase starts in the cycle that edge began. An
  // urgent transfer takes the bus after the one in progress, ahead of every
  // ordinary transfer that waits.
  task access (input bit write, input bit [16:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
               output bit [31:0] rdata, output bit err, input bit aligned = 1'b0,
               input bit urgent = 1'b0);
    int waits;
    if (urgent) begin
      urgent_waiting++;
      while (busy) @(vif.drv_cb);
      urgent_waiting--;
    end else begin
      while (busy || urgent_waiting > 0) @(vif.drv_cb);
    end
    busy = 1'b1;
    if (!aligned) @(vif.drv_cb);

    // setup phase
    vif.drv_cb.psel    <= 1'b1;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite  <= write;
    vif.drv_cb.paddr   <= addr;
    vif.drv_cb.pwdata  <= write ? wdata : 32'($urandom);
    vif.drv_cb.pstrb   <= write ? strb : 4'h0;
    vif.drv_cb.pprot   <= 3'($urandom);
    @(vif.drv_cb);

    // access phase
    vif.drv_cb.penable <= 1'b1;
    waits = 0;
    do begin
      @(vif.drv_cb);
      waits++;
    end while (!vif.drv_cb.pready && waits < max_wait);
    if (!vif.drv_cb.pready)
      tq_tb_report::note_fail($sformatf("APB access to 0x%05h never completed", addr));
    rdata      = vif.drv_cb.prdata;
    err        = vif.drv_cb.pslverr;
    last_waits = waits;
    idle();
    accesses++;
    busy = 1'b0;
  endtask

  task write(input bit [16:0] addr, input bit [31:0] data, output bit err,
             input bit urgent = 1'b0);
    bit [31:0] unused;
    access (1'b1, addr, data, 4'hF, unused, err, 1'b0, urgent);
  endtask

  task read(input bit [16:0] addr, output bit [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, 4'h0, data, err);
  endtask
endclass

// -----------------------------------------------------------------------------
// Stream packet
// -----------------------------------------------------------------------------
class tq_group_info;
  int stream;
  int tag;
  int mbx;
  int mby;
  int count;
  bit framing_ok;
  tq_mb_in mb;  // MB whose candidates the group carries
endclass

class tq_packet #(
    int W = 64
);
  bit           [W-1:0] beats                                                       [$];
  tq_mb_in              mb;
  tq_group_info         group;
  bit                   malformed;  // source packet of a length other than 49 beats
endclass

// -----------------------------------------------------------------------------
// AXI4-Stream driver with random TVALID gaps
// -----------------------------------------------------------------------------
class tq_stream_driver #(
    int W = 64
);
  virtual tq_axis_tx_if #(W) vif;
  virtual tq_sys_if sys;
  string name;
  int gap_pct;
  bit hold_in_reset = 1'b1;
  tq_packet #(W) pkt_q[$];
  tq_mb_in sent[$];  // presented, descriptor not yet taken
  tq_packet #(W) cur;
  int beat;
  bit valid_q;
  longint handshakes;
  longint packets_done;
  int packets_lost;
  bit flush_req;  // drop the queue at the next reset
  bit hold;  // test holds the next packet back

  function new(string name, virtual tq_axis_tx_if #(W) vif, virtual tq_sys_if sys);
    this.name = name;
    this.vif  = vif;
    this.sys  = sys;
  endfunction

  function void push(tq_packet#(W) pkt);
    pkt_q.push_back(pkt);
  endfunction

  function bit idle();
    return pkt_q.size() == 0 && cur == null;
  endfunction

  // mid-packet: at least one beat of the current packet has transferred
  function bit mid_packet();
    return cur != null && beat > 0;
  endfunction

  task run();
    vif.drv_cb.tvalid <= 1'b0;
    vif.drv_cb.tdata  <= '0;
    vif.drv_cb.tlast  <= 1'b0;
    forever begin
      @(vif.drv_cb);

      // beat of the last cycle
      if (valid_q && vif.drv_cb.tready) begin
        handshakes++;
        beat++;
        valid_q = 1'b0;
        if (beat == cur.beats.size()) begin
          cur = null;
          packets_done++;
        end
      end

      // A reset loses the packet in progress. A packet none of whose beats
      // has transferred goes back to the head of the queue.
      if (!sys.rst_n) begin
        if (cur != null && (beat > 0 || flush_req)) packets_lost++;
        else if (cur != null) pkt_q.push_front(cur);
        cur = null;
        sent.delete();
        if (flush_req) pkt_q.delete();
        flush_req = 1'b0;
        valid_q   = 1'b0;
      end

      // A raised TVALID stays until its beat transfers.
      if (valid_q) continue;

      // next beat
      if (cur == null && pkt_q.size() > 0 && !hold && (sys.up_next() || !hold_in_reset) &&
          ($urandom % 100) >= gap_pct) begin
        cur  = pkt_q.pop_front();
        beat = 0;
        if (cur.mb != null) sent.push_back(cur.mb);
        valid_q = 1'b1;
      end else if (cur != null && ($urandom % 100) >= gap_pct) begin
        valid_q = 1'b1;
      end
      if (valid_q) begin
        vif.drv_cb.tvalid <= 1'b1;
        vif.drv_cb.tdata  <= cur.beats[beat];
        vif.drv_cb.tlast  <= (beat == cur.beats.size() - 1);
      end else begin
        vif.drv_cb.tvalid <= 1'b0;
        vif.drv_cb.tdata  <= W'({$urandom, $urandom, $urandom, $urandom});
        vif.drv_cb.tlast  <= 1'($urandom);
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Output monitor with random TREADY
// -----------------------------------------------------------------------------
typedef class tq_scoreboard;

class tq_out_monitor;
  virtual tq_axis_rx_if #(128)         vif;
  virtual tq_sys_if                    sys;
  tq_scoreboard                        sb;
  tq_tb_knobs                          knobs;
  bit                                  is_pix;
  bit                          [127:0] partial     [$];
  longint                              first_cycle;
  bit                                  ready_q;
  int                                  stall_left;
  bit                                  force_stall;
  longint                              beats;
  longint                              headers     [$];  // cycle of every packet's first beat

  function new(bit is_pix, virtual tq_axis_rx_if #(128) vif, virtual tq_sys_if sys,
               tq_scoreboard sb, tq_tb_knobs knobs);
    this.is_pix = is_pix;
    this.vif    = vif;
    this.sys    = sys;
    this.sb     = sb;
    this.knobs  = knobs;
  endfunction

  task run();
    vif.rcv_cb.tready <= 1'b0;
    forever begin
      int ready_pct;
      @(vif.rcv_cb);
      if (!sys.rst_n) begin
        partial.delete();
      end else if (ready_q && vif.rcv_cb.tvalid) begin
        if (partial.size() == 0) begin
          first_cycle = sys.cycle;
          headers.push_back(first_cycle);
        end
        partial.push_back(vif.rcv_cb.tdata);
        beats++;
        sb.progress();
        if (vif.rcv_cb.tlast) begin
          if (is_pix) sb.got_pix(partial);
          else sb.got_rec(partial);
          partial.delete();
        end
      end

      // ready for the next cycle
      ready_pct = is_pix ? knobs.pix_ready_pct : knobs.rec_ready_pct;
      if (force_stall) begin
        ready_q = 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        ready_q = 1'b0;
      end else if (knobs.stall_permille > 0 && ($urandom % 1000) < knobs.stall_permille) begin
        stall_left = 1 + int'($urandom % knobs.stall_max);
        ready_q = 1'b0;
      end else begin
        ready_q = ($urandom % 100) < ready_pct;
      end
      vif.rcv_cb.tready <= ready_q;
    end
  endtask
endclass
