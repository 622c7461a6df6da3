// =============================================================================
// tq_join_pkg.sv : engine and coder joined by the record stream
// =============================================================================

package tq_join_pkg;

  import tq_model_pkg::*;
  import tq_tb_pkg::*;
  import tq_cabac_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Coder registers
  // ---------------------------------------------------------------------------
  localparam bit [16:0] CQ_ID = 17'h000;
  localparam bit [16:0] CQ_STATUS = 17'h008;
  localparam bit [16:0] CQ_ERR = 17'h00C;
  localparam bit [16:0] CQ_IRQ_EN = 17'h010;
  localparam bit [16:0] CQ_Q_LEVEL = 17'h018;
  localparam bit [16:0] CQ_SLICE_A = 17'h020;
  localparam bit [16:0] CQ_SLICE_B = 17'h024;
  localparam bit [16:0] CQ_SLICE_C = 17'h028;
  localparam bit [16:0] CQ_PUSH = 17'h02C;
  localparam bit [16:0] CQ_LAST_PIC = 17'h030;
  localparam bit [16:0] CQ_LAST_BINS = 17'h034;
  localparam bit [16:0] CQ_LAST_BYTES = 17'h038;
  localparam bit [16:0] CQ_PIC_COUNT = 17'h03C;
  localparam bit [16:0] CQ_HDR0 = 17'h100;

  localparam bit [31:0] CQ_ID_VALUE = 32'h5451_4341;
  localparam bit [31:0] CQ_ERR_ALL = 32'h0000_07FF;

  // ---------------------------------------------------------------------------
  // Coder firmware on the second APB
  // ---------------------------------------------------------------------------
  // Entries wait here per stream in slice order and go to the coder while its
  // queue has room, so that a slice's header is normally queued before its
  // first record arrives. Every push that completes is also given to the
  // coder model.
  class tqj_coder_fw;
    tq_apb_master     apb;
    virtual tq_sys_if sys;
    tqc_coder_model   model;
    tqc_entry_t       pending    [8][$];
    int               poll_gap           = 16;
    int               pushes;
    int               polls;
    int               waits_seen;
    int               max_level;

    function new(tq_apb_master apb, virtual tq_sys_if sys, tqc_coder_model model);
      this.apb   = apb;
      this.sys   = sys;
      this.model = model;
    endfunction

    function void queue_entry(int stream, tqc_entry_t e);
      pending[stream].push_back(e);
    endfunction

    function bit idle();
      foreach (pending[s]) if (pending[s].size() > 0) return 1'b0;
      return 1'b1;
    endfunction

    task write(bit [16:0] addr, bit [31:0] data);
      bit err;
      apb.write(addr, data, err);
      tq_tb_report::check(!err, $sformatf("coder write 0x%03h = 0x%08h: PSLVERR", addr, data));
    endtask

    task read(bit [16:0] addr, output bit [31:0] data);
      bit err;
      apb.read(addr, data, err);
      tq_tb_report::check(!err, $sformatf("coder read 0x%03h: PSLVERR", addr));
    endtask

    task push(int stream, tqc_entry_t e);
      int result;
      write(CQ_SLICE_A, e.slice_a());
      write(CQ_SLICE_B, e.slice_b());
      write(CQ_SLICE_C, e.slice_c());
      for (int i = 0; i < (e.hdr_bits + 31) / 32; i++) write(CQ_HDR0 + 17'(4 * i), e.hdr_word(i));
      write(CQ_PUSH, 32'(stream));
      result = model.push(stream, e);
      tq_tb_report::check(
          result == 0, $sformatf(
          "coder model rejected the push of stream %0d tag %0d with flag %0d", stream, e.tag, result
          ));
      pushes++;
    endtask

    task run();
      forever begin
        bit [31:0] value;
        read(CQ_STATUS, value);
        if (value[0]) waits_seen++;
        if (!idle()) begin
          read(CQ_Q_LEVEL, value);
          polls++;
          for (int s = 0; s < 8; s++) begin
            int level = int'((value >> (4 * s)) & 32'h7);
            if (level > max_level) max_level = level;
            while (pending[s].size() > 0 && level < 4) begin
              push(s, pending[s].pop_front());
              level++;
            end
          end
        end
        repeat (poll_gap) @(posedge sys.clk);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Expected pictures from the engine model
  // ---------------------------------------------------------------------------
  // Each record that leaves the engine carries the scoreboard entry of its
  // MB, whose model output holds the MB's reconstruction. A picture goes to
  // its stream's decode check once every MB has arrived.
  class tqj_recon;
    tqc_decode_check decode        [8];
    tq_frame         building[int];
    int              pictures;
    int              mbs;

    function void add_mb(tq_sb_entry e, int width, int height);
      int      key = 16 * e.stream + e.tag;
      int      mbx = e.mb.mbx;
      int      mby = e.mb.mby;
      tq_frame f;

      if (!building.exists(key)) building[key] = new(e.stream, e.tag, width, height);
      f = building[key];
      if (e.exp == null || e.exp.pix.size() != 25) begin
        tq_tb_report::note_fail(
            $sformatf("stream %0d tag %0d mb (%0d,%0d): no model pixels", e.stream, e.tag, mbx, mby
            ));
        return;
      end
      if (f.seen[mby*width+mbx]) begin
        tq_tb_report::note_fail(
            $sformatf(
            "stream %0d tag %0d mb (%0d,%0d): record seen twice", e.stream, e.tag, mbx, mby));
        return;
      end
      f.seen[mby*width+mbx] = 1'b1;
      f.received++;
      mbs++;

      // luma rows, then chroma row pairs
      for (int r = 0; r < 16; r++)
      for (int c = 0; c < 16; c++) f.y[(16*mby+r)*16*width+16*mbx+c] = e.exp.pix[1+r][8*c+:8];
      for (int pair = 0; pair < 4; pair++)
      for (int half = 0; half < 2; half++)
      for (int c = 0; c < 8; c++) begin
        int at = (8 * mby + 2 * pair + half) * 8 * width + 8 * mbx + c;
        f.cb[at] = e.exp.pix[17+pair][64*half+8*c+:8];
        f.cr[at] = e.exp.pix[21+pair][64*half+8*c+:8];
      end

      if (f.complete()) begin
        decode[e.stream].add_frame(f.y, f.cb, f.cr);
        building.delete(key);
        pictures++;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Record link tap
  // ---------------------------------------------------------------------------
  // The coder drives TREADY, so this tap only samples. Each record goes to
  // the engine scoreboard, to the expected pictures and to the coder model.
  class tqj_rec_tap;
    virtual tq_join_link_if #(128) vif;
    virtual tq_sys_if sys;
    tq_env env;
    tqc_coder_model model;
    tqj_recon recon;
    bit [127:0] partial[$];
    longint records;
    longint beats;
    longint stall_cycles;
    int moving_skips;  // P_16x16, zero CBP, nonzero MV equal to its predictor
    int early_records;  // records that reached the coder before their header
    int pic_records[int];  // MB records by 16 x stream + tag
    int markers;

    function new(virtual tq_join_link_if #(128) vif, tq_env env, tqc_coder_model model,
                 tqj_recon recon);
      this.vif   = vif;
      this.env   = env;
      this.sys   = env.sys;
      this.model = model;
      this.recon = recon;
    endfunction

    // The scoreboard entry of the MB that a record header names
    function tq_sb_entry entry_of(bit [127:0] h);
      foreach (env.sb.rec_q[i]) begin
        tq_sb_entry e = env.sb.rec_q[i];
        if (e.stream == h[4:2] && e.tag == h[8:5] && e.mb.mbx == h[16:9] && e.mb.mby == h[24:17])
          return e;
      end
      return null;
    endfunction

    function void take(bit [127:0] record[$]);
      bit         tl       [$];
      tq_sb_entry e = null;

      if (record[0][1:0] == 2'd1) markers++;
      if (record[0][1:0] == 2'd0) begin
        int key = 16 * record[0][4:2] + record[0][8:5];
        if (pic_records.exists(key)) pic_records[key]++;
        else pic_records[key] = 1;
        if (record[0][38:36] == 3'd0 && record[0][52:47] == 6'd0 && record[3][27:0] != 0 &&
            record[4][29:0] == 0)
          moving_skips++;
        e = entry_of(record[0]);
        if (e == null)
          tq_tb_report::note_fail({"record with no MB outstanding: ", tq_decode::header(record[0])
                                  });
        else recon.add_mb(e, env.sb.bank_cfg[e.bank].width_mbs, env.sb.bank_cfg[e.bank].height_mbs);
      end
      env.sb.got_rec(record);

      foreach (record[i]) tl.push_back(i == record.size() - 1);
      model.record(record, tl);
      records++;
      begin
        int wait_stream;
        int wait_tag;
        if (model.is_waiting(wait_stream, wait_tag)) early_records++;
      end
    endfunction

    task run();
      forever begin
        @(vif.mon_cb);
        if (!sys.rst_n) begin
          partial.delete();
        end else if (vif.mon_cb.tvalid && vif.mon_cb.tready) begin
          partial.push_back(vif.mon_cb.tdata);
          beats++;
          env.sb.progress();
          if (vif.mon_cb.tlast) begin
            take(partial);
            partial.delete();
          end
        end else if (vif.mon_cb.tvalid) begin
          stall_cycles++;
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // NAL output monitor with random TREADY
  // ---------------------------------------------------------------------------
  class tqj_nal_mon;
    virtual tq_join_nal_if vif;
    virtual tq_sys_if      sys;
    int                    ready_pct            = 70;
    int                    stall_permille       = 2;
    int                    stall_max            = 400;
    tqc_nal_t              received        [$];
    byte unsigned          bytes           [$];
    int                    stream;
    int                    tag;
    int                    stall_left;
    bit                    ready_q;
    longint                beats;
    longint                last_beat_cycle;

    function new(virtual tq_join_nal_if vif, virtual tq_sys_if sys);
      this.vif = vif;
      this.sys = sys;
      void'($value$plusargs("NAL_READY=%d", ready_pct));
      void'($value$plusargs("NAL_STALL=%d", stall_permille));
      void'($value$plusargs("NAL_STALL_MAX=%d", stall_max));
    endfunction

    function void take(bit [31:0] data, bit [3:0] keep, bit last, bit [8:0] user);
      int count = 4;
      if (bytes.size() == 0) begin
        stream = user[2:0];
        tag    = user[6:3];
      end else begin
        tq_tb_report::check(user[2:0] == stream && user[6:3] == tag, $sformatf(
                            "NAL beat of stream %0d tag %0d inside a unit of stream %0d tag %0d",
                            user[2:0],
                            user[6:3],
                            stream,
                            tag
                            ));
      end
      if (!last) begin
        tq_tb_report::check(keep == 4'b1111, $sformatf("TKEEP 0x%0h on a beat before TLAST", keep));
        tq_tb_report::check(user[8:7] == 2'b00, "eop or discard before TLAST");
      end else begin
        case (keep)
          4'b0001: count = 1;
          4'b0011: count = 2;
          4'b0111: count = 3;
          4'b1111: count = 4;
          default: begin
            tq_tb_report::note_fail($sformatf("TKEEP 0x%0h on a last beat", keep));
          end
        endcase
      end
      for (int i = 0; i < count; i++) bytes.push_back(data[8*i+:8]);
      if (last) begin
        tqc_nal_t unit = new();
        unit.stream  = stream;
        unit.tag     = tag;
        unit.eop     = user[7];
        unit.discard = user[8];
        unit.data    = bytes;
        received.push_back(unit);
        bytes.delete();
      end
    endfunction

    task run();
      vif.rcv_cb.tready <= 1'b0;
      forever begin
        @(vif.rcv_cb);
        if (!sys.rst_n) begin
          bytes.delete();
        end else if (ready_q && vif.rcv_cb.tvalid) begin
          take(vif.rcv_cb.tdata, vif.rcv_cb.tkeep, vif.rcv_cb.tlast, vif.rcv_cb.tuser);
          beats++;
          last_beat_cycle = sys.cycle;
        end

        // ready for the next cycle
        if (stall_left > 0) begin
          stall_left--;
          ready_q = 1'b0;
        end else if (stall_permille > 0 && ($urandom % 1000) < stall_permille) begin
          stall_left = 1 + int'($urandom % stall_max);
          ready_q = 1'b0;
        end else begin
          ready_q = ($urandom % 100) < ready_pct;
        end
        vif.rcv_cb.tready <= ready_q;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Clip pictures through both blocks
  // ---------------------------------------------------------------------------
  class tqj_test;
    tq_env env;
    virtual tq_sys_if sys;
    tqc_coder_model model;
    tqj_coder_fw cfw;
    tqj_recon recon;
    tqj_rec_tap tap;
    tqj_nal_mon nal;
    tq_frame_store store;
    tq_motion_estimator me;
    string run_dir = "build/cabac_join";
    string clip_dir = "build/clips";

    // streams and their clips, one stream a clip (+CLIPS=name,name,...)
    string clip_list = "testsrc2_64x48,mandelbrot_80x64,noise_80x64";
    int count;
    int streams[];
    string clip_names[$];
    int clip_w[];
    int clip_h[];
    tq_clip clips[];
    bit panned_by_index[3] = '{0, 1, 0};
    int cb_by_index[3] = '{0, 3, -4};
    int cr_by_index[3] = '{0, -2, 5};
    bit panned[];
    int cb_offset[];
    int cr_offset[];
    tqc_h264_writer writers[8];
    int frame_num[8];
    int last_tag[8];
    int qps[3] = '{22, 30, 38};
    int pics = 4;
    int slice_pct = 20;
    bit row_slices;
    longint wait_limit = 400_000;

    // sent
    int pictures_sent;
    int slices_sent;
    int mbs_sent;
    int pic_order[$];  // 16 x stream + tag in start order
    int pic_mbs[$];
    int i_pictures;
    int p_pictures;
    int qp_pictures[int];
    int stream_pictures[8];
    int row_end_slices;  // slices that start on the last MB of row 0
    int row_start_slices;  // slices that start at (0,1)
    int records_due[int];  // 16 x stream + tag

    function new(tq_env env, virtual tq_apb_if capb, virtual tq_join_link_if #(128) link,
                 virtual tq_join_nal_if nal_vif);
      tq_apb_master capb_master;
      this.env = env;
      this.sys = env.sys;
      model = new();
      capb_master = new(capb, env.sys);
      cfw = new(capb_master, env.sys, model);
      recon = new();
      tap = new(link, env, model, recon);
      nal = new(nal_vif, env.sys);
      store = new(env.pix_mon.vif, env.sys);
      me = new();
      me.from_plusargs();
      void'($value$plusargs("RUNDIR=%s", run_dir));
      void'($value$plusargs("CLIPDIR=%s", clip_dir));
      void'($value$plusargs("PICS=%d", pics));
      void'($value$plusargs("SLICES=%d", slice_pct));
      void'($value$plusargs("WAIT_LIMIT=%d", wait_limit));
      void'($value$plusargs("CLIPS=%s", clip_list));
      row_slices = $test$plusargs("ROW_SLICES");
    endfunction

    // Clip names end in _WIDTHxHEIGHT, which gives the picture size.
    function bit parse_clips();
      string item = "";
      clip_names.delete();
      for (int i = 0; i <= clip_list.len(); i++) begin
        if (i == clip_list.len() || clip_list[i] == ",") begin
          if (item.len() > 0) clip_names.push_back(item);
          item = "";
        end else begin
          item = {item, string'(clip_list[i])};
        end
      end
      count = clip_names.size();
      if (count < 1 || count > 8) begin
        tq_tb_report::note_fail($sformatf("%0d clips in '%s', 1 to 8 allowed", count, clip_list));
        return 1'b0;
      end

      streams   = new[count];
      clip_w    = new[count];
      clip_h    = new[count];
      clips     = new[count];
      panned    = new[count];
      cb_offset = new[count];
      cr_offset = new[count];
      foreach (clip_names[k]) begin
        string name = clip_names[k];
        int    at = -1;
        int    fields = 0;
        for (int i = 0; i < name.len(); i++) if (name[i] == "_") at = i;
        if (at >= 0)
          fields = $sscanf(name.substr(at + 1, name.len() - 1), "%dx%d", clip_w[k], clip_h[k]);
        if (fields != 2 || clip_w[k] % 16 != 0 || clip_h[k] % 16 != 0 ||
            !(clip_w[k] / 16 inside {[4 : 256]}) || !(clip_h[k] / 16 inside {[1 : 144]})) begin
          tq_tb_report::note_fail({"clip name ", name, " gives no picture size"});
          return 1'b0;
        end
        panned[k]    = panned_by_index[k%3];
        cb_offset[k] = cb_by_index[k%3];
        cr_offset[k] = cr_by_index[k%3];
      end
      return 1'b1;
    endfunction

    // Distinct streams in random order
    function void pick_streams();
      int all[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
      for (int i = 7; i > 0; i--) begin
        int j = $urandom % (i + 1);
        int t = all[i];
        all[i] = all[j];
        all[j] = t;
      end
      for (int k = 0; k < count; k++) streams[k] = all[k];
    endfunction

    function bit setup_clips();
      bit ok = 1'b1;
      for (int k = 0; k < count; k++) begin
        string path = {clip_dir, "/", clip_names[k], ".yuv"};
        int    s = streams[k];
        clips[k] = new();
        if (!clips[k].load(path, clip_w[k], clip_h[k])) begin
          tq_tb_report::note_fail({"clip ", path, " could not be read"});
          ok = 1'b0;
          continue;
        end
        if (clips[k].data.size() % (clip_w[k] * clip_h[k] * 3 / 2) != 0) begin
          tq_tb_report::note_fail({"clip ", path, " does not hold whole pictures"});
          ok = 1'b0;
          continue;
        end
        writers[s] = new(clip_w[k] / 16, clip_h[k] / 16, cb_offset[k], cr_offset[k]);
        recon.decode[s] =
            new($sformatf("%s/stream%0d", run_dir, s), clip_w[k] / 16, clip_h[k] / 16);
        begin
          byte unsigned ps[$];
          writers[s].sps(ps);
          recon.decode[s].add_bytes(ps);
          writers[s].pps(ps);
          recon.decode[s].add_bytes(ps);
        end
        frame_num[s] = 0;
        last_tag[s]  = -1;
        $display("join: stream %0d carries %s, Cb offset %0d, Cr offset %0d", s, path,
                 cb_offset[k], cr_offset[k]);
      end
      return ok;
    endfunction

    // First frame of a clip moved by (dx, dy) pixels, edges repeated. Whole
    // MBs then move together, so that P_16x16 MBs meet neighbors with the
    // same nonzero MV, which the clips alone rarely give.
    function tq_picture pan_picture(tq_clip clip, int dx, int dy, int stream, int tag,
                                    tq_bank_cfg cfg);
      tq_picture pic = new();
      int        w = clip.width;
      int        h = clip.height;
      pic.stream = stream;
      pic.tag    = tag;
      pic.cfg    = cfg;
      for (int mby = 0; mby < h / 16; mby++)
      for (int mbx = 0; mbx < w / 16; mbx++) begin
        tq_mb_in mb = tq_stim::new_mb(stream, tag, mbx, mby);
        for (int r = 0; r < 16; r++)
        for (int c = 0; c < 16; c++)
        mb.y[16*r+c] =
            clip.data[tq_frame::clamp(16*mby+r-dy, h-1)*w+tq_frame::clamp(16*mbx+c-dx, w-1)];
        for (int r = 0; r < 8; r++)
        for (int c = 0; c < 8; c++) begin
          int at = tq_frame::clamp(
              8 * mby + r - dy / 2, h / 2 - 1
          ) * (w / 2) + tq_frame::clamp(
              8 * mbx + c - dx / 2, w / 2 - 1
          );
          mb.cb[8*r+c] = clip.data[w*h+at];
          mb.cr[8*r+c] = clip.data[w*h+w*h/4+at];
        end
        pic.mbs.push_back(mb);
      end
      return pic;
    endfunction

    // The previous picture of the stream must have left the pixel output, so
    // that it can serve as the reference and the frame store takes the next.
    task wait_previous(int s);
      longint start = sys.cycle;
      if (last_tag[s] < 0) return;
      while ((store.last[s] == null || store.last[s].tag != last_tag[s]) &&
             sys.cycle - start < wait_limit)
        @(posedge sys.clk);
      tq_tb_report::check(store.last[s] != null && store.last[s].tag == last_tag[s], $sformatf(
                          "stream %0d: picture of tag %0d not reconstructed after %0d cycles",
                          s,
                          last_tag[s],
                          wait_limit
                          ));
    endtask

    task send_picture(int k, int n);
      int         s = streams[k];
      int         w = clip_w[k] / 16;
      int         h = clip_h[k] / 16;
      bit         p_pic = n > 0 && !(k == 0 && n == 3);
      bit         idr = n == 0;
      int         qp = qps[(k+n)%3];
      int         tag;
      int         slices = 0;
      int         seen = 0;
      tq_bank_cfg cfg = new();
      tq_picture  pic;

      wait_previous(s);
      if (store.last[s] == null && p_pic) begin
        tq_tb_report::note_fail($sformatf("stream %0d: no reference for a P picture", s));
        return;
      end

      cfg.load_defaults(0);
      cfg.width_mbs    = w;
      cfg.height_mbs   = h;
      cfg.pic_qp       = qp;
      cfg.pic_type     = p_pic;
      cfg.cb_qp_offset = cb_offset[k];
      cfg.cr_qp_offset = cr_offset[k];
      tag              = env.next_tag(s);
      if (panned[k]) pic = pan_picture(clips[k], 2 * n, -2 * n, s, tag, cfg);
      else pic = clips[k].picture(n % clips[k].frames, s, tag, cfg);

      // at least two slices, then random starts and QP steps
      tq_stim::randomize_slices(pic, slice_pct);
      pic.mbs[pic.mbs.size()/2].slice_start = 1;
      if (row_slices) begin
        pic.mbs[w-1].slice_start = 1;
        if (h > 1) pic.mbs[w].slice_start = 1;
      end
      tq_stim::randomize_qp(pic, ((k + n) % 2 == 1) ? 4 : 0);
      if (p_pic) foreach (pic.mbs[i]) me.estimate(pic.mbs[i], store.last[s], ME_RANDOM);

      // slice headers, pushed ahead of the records
      foreach (pic.mbs[i]) if (pic.mbs[i].slice_start) slices++;
      if (pic.mbs[w-1].slice_start) row_end_slices++;
      if (h > 1 && pic.mbs[w].slice_start) row_start_slices++;
      foreach (pic.mbs[i]) begin
        tq_mb_in mb = pic.mbs[i];
        if (mb.slice_start) begin
          int slice_qp = (tq_stim::urange(0, 99) < 30) ? tq_stim::urange(0, 51) : qp;
          seen++;
          cfw.queue_entry(s, writers[s].slice(
                          p_pic,
                          idr,
                          frame_num[s],
                          mb.mbx,
                          mb.mby,
                          slice_qp,
                          tq_stim::urange(
                              0, 2
                          ),
                          tag,
                          seen == slices
                          ));
        end
      end
      frame_num[s] = idr ? 1 : frame_num[s] + 1;

      store.expect_picture(s, tag, w, h);
      env.fw.load(s, cfg);
      env.send(pic);
      last_tag[s] = tag;

      pictures_sent++;
      slices_sent += slices;
      mbs_sent += w * h;
      pic_order.push_back(16 * s + tag);
      pic_mbs.push_back(w * h);
      stream_pictures[s]++;
      if (records_due.exists(16 * s + tag)) records_due[16*s+tag] += w * h;
      else records_due[16*s+tag] = w * h;
      if (p_pic) p_pictures++;
      else i_pictures++;
      if (qp_pictures.exists(qp)) qp_pictures[qp]++;
      else qp_pictures[qp] = 1;
      $display("join: %0d: stream %0d tag %0d %s picture, QP %0d, %0d slices", sys.cycle, s, tag,
               tq_tb_report::choose(p_pic, "P", "I"), qp, slices);
    endtask

    // -------------------------------------------------------------------------
    // Checks after the run
    // -------------------------------------------------------------------------
    function void compare_units();
      int pic_index = 0;
      int shown = 0;
      longint bin_total = 0;
      longint bytes = 0;
      int n = nal.received.size();

      tq_tb_report::check(n == slices_sent, $sformatf(
                          "%0d NAL units out of the coder, %0d slices", n, slices_sent));
      tq_tb_report::check(
          model.nals.size() == slices_sent, $sformatf(
          "coder model made %0d NAL units, %0d slices", model.nals.size(), slices_sent));
      if (model.nals.size() < n) n = model.nals.size();

      for (int i = 0; i < n; i++) begin
        tqc_nal_t got = nal.received[i];
        tqc_nal_t exp = model.nals[i];
        int       first = -1;
        int       length = (got.data.size() < exp.data.size()) ? got.data.size() : exp.data.size();
        for (int b = 0; b < length && first < 0; b++) if (got.data[b] != exp.data[b]) first = b;
        if (first < 0 && got.data.size() != exp.data.size()) first = length;
        tq_tb_report::check(
            got.stream == exp.stream && got.tag == exp.tag && got.eop == exp.eop
                            && !got.discard && first < 0,
            $sformatf(
            "NAL unit %0d: stream %0d tag %0d eop %0d discard %0d, %0d bytes; model stream %0d tag %0d eop %0d, %0d bytes; first byte apart %0d",
            i,
            got.stream,
            got.tag,
            got.eop,
            got.discard,
            got.data.size(),
            exp.stream,
            exp.tag,
            exp.eop,
            exp.data.size(),
            first
            ));
        if (first >= 0 && shown < 3) begin
          $display("join: unit %0d bytes from %0d, coder then model:", i, first);
          for (int b = first; b < first + 8; b++)
          $display(
              "  %0d: %s %s",
              b,
              (b < got.data.size()) ? $sformatf(
                  "%02h", got.data[b]
              ) : "--",
              (b < exp.data.size()) ? $sformatf(
                  "%02h", exp.data[b]
              ) : "--"
          );
          shown++;
        end

        // start code and the picture order
        tq_tb_report::check(
            got.data.size() > 5 && got.data[0] == 0 && got.data[1] == 0 &&
                            got.data[2] == 0 && got.data[3] == 1,
            $sformatf("NAL unit %0d does not begin with a start code", i));
        bin_total += exp.bin_count;
        bytes += got.data.size() - 4;
        if (got.eop) begin
          if (pic_index < pic_order.size()) begin
            tq_tb_report::check(16 * got.stream + got.tag == pic_order[pic_index], $sformatf(
                                "picture %0d ended as stream %0d tag %0d, sent as stream %0d tag %0d",
                                pic_index,
                                got.stream,
                                got.tag,
                                pic_order[pic_index] / 16,
                                pic_order[pic_index] % 16
                                ));
            tq_tb_report::check(3 * bin_total <= 32 * bytes + 288 * pic_mbs[pic_index], $sformatf(
                                "picture %0d: %0d bins in %0d bytes break the bin-count limit",
                                pic_index,
                                bin_total,
                                bytes
                                ));
          end
          pic_index++;
          bin_total = 0;
          bytes = 0;
        end
      end
      tq_tb_report::check(pic_index == pictures_sent, $sformatf(
                          "%0d pictures ended on the output, %0d sent", pic_index, pictures_sent));

      // every unit as the coder sent it goes to its stream's file
      foreach (nal.received[i]) begin
        tqc_nal_t u = nal.received[i];
        if (recon.decode[u.stream] == null)
          tq_tb_report::note_fail(
              $sformatf("NAL unit %0d of stream %0d, which carries no clip", i, u.stream));
        else recon.decode[u.stream].add_bytes(u.data);
      end
    endfunction

    task check_registers();
      bit [31:0] value;
      cfw.read(CQ_ERR, value);
      tq_tb_report::check(value == 0, $sformatf("coder ERR 0x%03h after the run", value));
      cfw.read(CQ_STATUS, value);
      tq_tb_report::check(!value[0] && !value[8] && !value[16], $sformatf(
                          "coder STATUS 0x%05h after the run: WAIT, OPEN or BUSY set", value));
      cfw.read(CQ_Q_LEVEL, value);
      tq_tb_report::check(value == 0, $sformatf("coder Q_LEVEL 0x%08h after the run", value));
      cfw.read(CQ_PIC_COUNT, value);
      tq_tb_report::check(value == pictures_sent, $sformatf(
                          "coder PIC_COUNT %0d, %0d pictures", value, pictures_sent));
      cfw.read(CQ_LAST_PIC, value);
      tq_tb_report::check(
          value[2:0] == model.pic_stream && value[6:3] == model.pic_tag &&
                          !value[7] && value[31:16] == model.pic_zero_words,
          $sformatf(
          "coder LAST_PIC 0x%08h, model stream %0d tag %0d zero words %0d",
          value,
          model.pic_stream,
          model.pic_tag,
          model.pic_zero_words
          ));
      cfw.read(CQ_LAST_BINS, value);
      tq_tb_report::check(value == model.pic_bins, $sformatf(
                          "coder LAST_BINS %0d, model %0d", value, model.pic_bins));
      cfw.read(CQ_LAST_BYTES, value);
      tq_tb_report::check(value == model.pic_bytes, $sformatf(
                          "coder LAST_BYTES %0d, model %0d", value, model.pic_bytes));
      tq_tb_report::check(model.err == 0, $sformatf("coder model raised ERR 0x%03h", model.err));
    endtask

    // A picture cut short shows here as a short record count, a marker or a
    // picture missing from the pixel output.
    function void check_counts();
      foreach (records_due[key]) begin
        int got = tap.pic_records.exists(key) ? tap.pic_records[key] : 0;
        tq_tb_report::check(got == records_due[key], $sformatf(
                            "stream %0d tag %0d: %0d MB records over the link, %0d MBs sent",
                            key / 16,
                            key % 16,
                            got,
                            records_due[key]
                            ));
      end
      foreach (tap.pic_records[key])
      tq_tb_report::check(
          records_due.exists(key), $sformatf(
          "stream %0d tag %0d: MB records of a picture never sent", key / 16, key % 16));
      tq_tb_report::check(tap.records == mbs_sent, $sformatf(
                          "%0d records over the link, %0d MBs sent", tap.records, mbs_sent));
      tq_tb_report::check(
          tap.markers == 0 && store.markers == 0, $sformatf(
          "abort markers: %0d records, %0d pixel packets", tap.markers, store.markers));
      tq_tb_report::check(
          store.pictures == pictures_sent, $sformatf(
          "%0d pictures on the pixel output, %0d sent", store.pictures, pictures_sent));
      tq_tb_report::check(store.packets == mbs_sent, $sformatf(
                          "%0d pixel packets, %0d MBs sent", store.packets, mbs_sent));
      for (int k = 0; k < count; k++) begin
        int s = streams[k];
        if (recon.decode[s] == null) continue;
        tq_tb_report::check(recon.decode[s].frames.size() == stream_pictures[s], $sformatf(
                            "stream %0d: %0d pictures to decode, %0d sent",
                            s,
                            recon.decode[s].frames.size(),
                            stream_pictures[s]
                            ));
      end
    endfunction

    function void run_decode();
      for (int k = 0; k < count; k++) begin
        int s = streams[k];
        if (recon.decode[s] == null) continue;
        recon.decode[s].run();
        foreach (recon.decode[s].notes[i]) tq_tb_report::note_fail(recon.decode[s].notes[i]);
        tq_tb_report::passed += recon.decode[s].passed;
        tq_tb_report::check(recon.decode[s].passed > 0, $sformatf(
                            "stream %0d: the decode check ran no comparison", s));
        $display(
            "join: stream %0d: %0d pictures expected, %0d bytes decoded by ffmpeg, %0d checks failed",
            s, recon.decode[s].frames.size(), recon.decode[s].stream_bytes.size(),
            recon.decode[s].failed);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------
    task run();
      bit [31:0] value;
      longint    start;
      longint    bin_total = 0;

      if ($system({"mkdir -p ", run_dir}) != 0) tq_tb_report::note_fail({"cannot make ", run_dir});
      if ($system("command -v ffmpeg >/dev/null 2>&1") != 0) begin
        tq_tb_report::note_fail("ffmpeg is not installed, so no stream can be decoded");
        return;
      end
      if (!parse_clips()) return;
      pick_streams();
      if (!setup_clips()) return;

      fork
        cfw.run();
        tap.run();
        nal.run();
        store.run();
      join_none

      cfw.read(CQ_ID, value);
      tq_tb_report::check(value == CQ_ID_VALUE, $sformatf("coder ID 0x%08h", value));
      cfw.write(CQ_IRQ_EN, CQ_ERR_ALL);
      for (int k = 0; k < count; k++) env.fw.enable(streams[k], 1'b1);

      // streams interleaved by picture
      for (int n = 0; n < pics; n++) for (int k = 0; k < count; k++) send_picture(k, n);
      env.drain();

      // coder output complete
      start = sys.cycle;
      while ((nal.received.size() < slices_sent || !cfw.idle()) && sys.cycle - start < wait_limit)
        @(posedge sys.clk);
      repeat (2000) @(posedge sys.clk);
      $display("join: %0d: coder output complete after %0d cycles of the drain", sys.cycle,
               sys.cycle - start);

      check_registers();
      compare_units();
      tq_tb_report::check(
          recon.pictures == pictures_sent && recon.building.num() == 0, $sformatf(
          "%0d pictures reconstructed by the model, %0d sent", recon.pictures, pictures_sent));
      tq_tb_report::check(cfw.pushes == slices_sent, $sformatf(
                          "%0d pushes for %0d slices", cfw.pushes, slices_sent));
      check_counts();
      run_decode();

      $display(
          "join: %0d pictures (%0d I, %0d P), %0d slices, %0d MBs; QP 22 %0d, QP 30 %0d, QP 38 %0d pictures",
          pictures_sent, i_pictures, p_pictures, slices_sent, mbs_sent, qp_pictures.exists(22
          ) ? qp_pictures[22] : 0, qp_pictures.exists(30) ? qp_pictures[30] : 0,
          qp_pictures.exists(38) ? qp_pictures[38] : 0);
      foreach (model.nals[i]) bin_total += model.nals[i].bin_count;
      $display(
          "join: coder model coded %0d MBs, %0d skipped, %0d bins; %0d NAL units, %0d output beats",
          model.mbs_coded, model.mbs_skipped, bin_total, nal.received.size(), nal.beats);
      $display(
          "join: %0d records over the link, %0d cycles stalled by the coder, %0d before their header; %0d pushes, queue level up to %0d, %0d status polls saw WAIT",
          tap.records, tap.stall_cycles, tap.early_records, cfw.pushes, cfw.max_level,
          cfw.waits_seen);
      $display(
          "join: %0d slices start on the last MB of row 0, %0d at (0,1); %0d MB records and %0d markers over the link; %0d pictures of %0d pixel packets",
          row_end_slices, row_start_slices, tap.records - tap.markers, tap.markers, store.pictures,
          store.packets);
      $display(
          "join: motion estimator %0d MBs, %0d candidates; %0d P_16x16 MBs with no residual and a nonzero MV equal to its predictor",
          me.mbs, me.candidates, tap.moving_skips);
    endtask
  endclass

endpackage
