// =============================================================================
// tb_ratio_model.sv : model-only cost totals of both policies
// =============================================================================

module tb_ratio_model;
  import tq_model_pkg::*;
  import tq_tb_pkg::*;

  typedef struct {
    int policy;
    int mad;
    int madh;
    int madv;
    int close;
    bit early;
    bit neighbor;
  } setting_t;

  int     qps[3] = '{22, 30, 38};
  int     tag = 0;

  // Builds the bank exactly as the ratio test does, then puts the setting's
  // thresholds in place of the recommended ones.
  function automatic tq_bank_cfg bank(setting_t s, int width, int height, int qp, int ptype);
    tq_bank_cfg cfg = new();
    cfg.load_defaults(1);
    cfg.width_mbs  = width;
    cfg.height_mbs = height;
    cfg.pic_qp     = qp;
    cfg.pic_type   = ptype;
    cfg.policy     = s.policy;
    cfg.set_thresholds(s.mad, s.madh, s.madv, s.close, s.early, s.neighbor);
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // One setting over the clip at every QP
  // ---------------------------------------------------------------------------
  function automatic void run_setting(tq_clip clip, setting_t s, string name);
    tq_model            model = new();
    tq_frame_store      store = new(null, null);
    tq_motion_estimator me = new();
    longint             mbs = 0;
    longint             cost = 0;
    longint             model_cost = 0;
    longint             rd_evals = 0;
    int                 width = clip.width / 16;
    int                 height = clip.height / 16;

    foreach (qps[q]) begin
      int ref_tag = -1;
      for (int n = 0; n < clip.frames; n++) begin
        int         ptype = (n == 0) ? 0 : 1;
        tq_bank_cfg cfg = bank(s, width, height, qps[q], ptype);
        tq_picture  pic;
        tag = (tag + 1) % 16;
        pic = clip.picture(n, 0, tag, cfg);

        // motion search in the previous reconstruction
        if (ptype == 1) begin
          if (store.last[0] == null || store.last[0].tag != ref_tag) begin
            tq_tb_report::note_fail($sformatf("no reconstruction of tag %0d", ref_tag));
            return;
          end
          foreach (pic.mbs[i]) me.estimate(pic.mbs[i], store.last[0], ME_FOUR);
        end

        store.expect_picture(0, pic.tag, width, height);
        foreach (pic.mbs[i]) begin
          tq_mb_out out = model.process(pic.mbs[i], cfg, 0, 0, 0,
                                        (ptype == 1) ? pic.mbs[i].ncand : 0);
          store.take(out.pix);
          mbs++;
          cost += out.rec[0][103:72];
          model_cost += out.cost;
          rd_evals += out.rd_evals;
        end
        tq_tb_report::check(store.last[0] != null && store.last[0].tag == pic.tag, $sformatf(
                            "reconstruction of tag %0d incomplete", pic.tag));
        ref_tag = pic.tag;
      end
    end

    $display("MODEL_TOTAL clip=%s policy=%s mad=%0d madh=%0d madv=%0d close=%0d early=%0d neighbor=%0d mbs=%0d cost=%0d rd_evals=%0d model_cost=%0d",
             name, tq_tb_report::choose(s.policy != 0, "pruned", "full"), s.mad, s.madh, s.madv,
             s.close, s.early, s.neighbor, mbs, cost, rd_evals, model_cost);
    tq_tb_report::check(mbs > 0 && cost == model_cost, $sformatf(
                        "%s: record cost %0d, model cost %0d over %0d MBs", name, cost,
                        model_cost, mbs));
  endfunction

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Without +SETTINGS the run covers the full policy and the recommended
  // thresholds, with the +T_* run options applied on top. A settings file
  // holds one pruned setting a line: mad madh madv close early neighbor.
  initial begin
    automatic tq_clip     clip = new();
    automatic tq_bank_cfg defaults = new();
    setting_t   settings[$];
    setting_t   s;
    automatic string      dir = "";
    automatic string      name = "";
    automatic string      list = "";
    string      path;
    automatic int         w = 64;
    automatic int         h = 48;

    void'($value$plusargs("CLIPDIR=%s", dir));
    void'($value$plusargs("CLIP=%s", name));
    void'($value$plusargs("W=%d", w));
    void'($value$plusargs("H=%d", h));
    path = (dir == "" || name.substr(0, 0) == "/") ? name : {dir, "/", name};
    if (name == "" || !clip.load(path, w, h)) begin
      tq_tb_report::note_fail($sformatf("clip '%s' could not be read", path));
    end else begin
      s = '{0, 0, 0, 0, 0, 1'b0, 1'b0};
      settings.push_back(s);
      if ($value$plusargs("SETTINGS=%s", list)) begin
        automatic int fd = $fopen(list, "r");
        int early, neighbor;
        if (fd == 0) tq_tb_report::note_fail({"settings file '", list, "' could not be read"});
        else begin
          while ($fscanf(fd, "%d %d %d %d %d %d", s.mad, s.madh, s.madv, s.close, early,
                         neighbor) == 6) begin
            s.policy   = 1;
            s.early    = early[0];
            s.neighbor = neighbor[0];
            settings.push_back(s);
          end
          $fclose(fd);
          tq_tb_report::check(settings.size() > 1, {"no setting read from '", list, "'"});
        end
      end else begin
        defaults.recommended_thresholds();
        defaults.apply_plusargs();
        s = '{1, defaults.t_mad(), defaults.t_madh(), defaults.t_madv(), defaults.t_close(),
              defaults.early_term(), defaults.neighbor_exit()};
        settings.push_back(s);
      end

      $display("clip %s: %0dx%0d, %0d frames, %0d settings", path, w, h, clip.frames,
               settings.size());
      foreach (settings[i]) run_setting(clip, settings[i], name);
    end

    $display("%0d passed, %0d failed", tq_tb_report::passed, tq_tb_report::failed);
    $finish;
  end

endmodule
