// =============================================================================
// tb_model_selftest.sv : hand-computed checks of the reference model
// =============================================================================

module tb_model_selftest;
  import tq_model_pkg::*;

  int passed = 0;
  int failed = 0;

  function automatic void check(string name, longint seen, longint expected);
    if (seen == expected) passed++;
    else begin
      failed++;
      $error("%s: seen %0d, expected %0d", name, seen, expected);
    end
  endfunction

  function automatic void check_beat(string name, bit [127:0] seen, bit [127:0] expected);
    if (seen == expected) passed++;
    else begin
      failed++;
      $error("%s: seen %h, expected %h", name, seen, expected);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transforms
  // ---------------------------------------------------------------------------
  task automatic test_transforms();
    int r[16], w[16], d[16], res[16];
    int expected_w[16] = '{10, -7, 0, -1, 20, -14, 0, -2, 10, -7, 0, -1, 10, -7, 0, -1};
    int expected_res[4] = '{1, 1, 0, -1};

    // one non-zero residual row through Cf r Cf^T
    foreach (r[i]) r[i] = 0;
    r[0] = 1; r[1] = 2; r[2] = 3; r[3] = 4;
    fwd4x4(r, w);
    foreach (w[i]) check($sformatf("fwd4x4 W[%0d]", i), w[i], expected_w[i]);

    // DC basis: 64 gives a residual of 1 everywhere
    foreach (d[i]) d[i] = 0;
    d[0] = 64;
    inv4x4(d, res);
    foreach (res[i]) check($sformatf("inv4x4 dc res[%0d]", i), res[i], 1);

    // first horizontal basis: rows 64, 32, -32, -64 before rounding
    d[0] = 0;
    d[1] = 64;
    inv4x4(d, res);
    foreach (res[i]) check($sformatf("inv4x4 h1 res[%0d]", i), res[i], expected_res[i%4]);
  endtask

  // ---------------------------------------------------------------------------
  // Quantizer round trip at QP 28 with flat lists
  // ---------------------------------------------------------------------------
  task automatic test_quant();
    tq_bank_cfg cfg = new();
    int src[16], pred[16], mf[16], ls[16], lev[16], rec[16];
    int c[16], z[16], dc[16];
    int cc[4], cz[4], cdc[4];
    cfg.load_defaults(0);
    check("MF qp%6=4 class 0", cfg.mf[0][4][0], 8192);
    check("MF qp%6=0 class 1", cfg.mf[0][0][5], 5243);
    check("MF qp%6=0 class 2", cfg.mf[0][0][1], 8066);
    check("LS qp 28 position 0", cfg.ls(0, 28, 0), 256);
    check("lambda 28", cfg.lambda[28], 137);
    check("chroma map 39", cfg.cqpmap[39], 35);
    check("chroma map 51", cfg.cqpmap[51], 39);

    // flat residual 10: DC level 2, AC zero, reconstruction 108
    for (int i = 0; i < 16; i++) begin
      src[i] = 110;
      pred[i] = 100;
      mf[i] = cfg.mf[0][28%6][i];
      ls[i] = cfg.ls(0, 28, i);
    end
    tqr_block(src, pred, mf, ls, 28, 85, 1'b0, 0, lev, rec);
    check("flat level 0", lev[0], 2);
    for (int i = 1; i < 16; i++) check($sformatf("flat AC level %0d", i), lev[i], 0);
    for (int i = 0; i < 16; i++) check($sformatf("flat rec %0d", i), rec[i], 108);

    // negative residual keeps the sign
    for (int i = 0; i < 16; i++) src[i] = 90;
    tqr_block(src, pred, mf, ls, 28, 85, 1'b0, 0, lev, rec);
    check("negative level 0", lev[0], -2);
    check("negative rec", rec[5], 92);

    // luma DC: flat residual 10 over the MB gives Z0 10 and dc 640
    foreach (c[i]) c[i] = 160;
    luma_dc(c, 8192, 256, 28, 85, z, dc);
    check("luma DC level 0", z[0], 10);
    for (int i = 1; i < 16; i++) check($sformatf("luma DC level %0d", i), z[i], 0);
    for (int i = 0; i < 16; i++) check($sformatf("luma DC dequant %0d", i), dc[i], 640);

    // chroma DC: c0 = 400 gives four levels of 3 and dc 1536 at block 0
    cc = '{400, 0, 0, 0};
    chroma_dc(cc, 8192, 256, 28, 85, cz, cdc);
    for (int i = 0; i < 4; i++) check($sformatf("chroma DC level %0d", i), cz[i], 3);
    check("chroma DC dequant 0", cdc[0], 1536);
    check("chroma DC dequant 1", cdc[1], 0);

    // extremes: QP 0 and 51 at a residual of 255
    for (int i = 0; i < 16; i++) begin
      src[i] = 255;
      pred[i] = 0;
      mf[i] = cfg.mf[0][0][i];
      ls[i] = cfg.ls(0, 0, i);
    end
    tqr_block(src, pred, mf, ls, 0, 85, 1'b0, 0, lev, rec);
    // (4080 x 13107 + 85 x 128) >> 15 = 1632
    check("qp 0 level", lev[0], 1632);
    for (int i = 0; i < 16; i++) check($sformatf("qp 0 rec %0d", i), rec[i], 255);
    for (int i = 0; i < 16; i++) begin
      mf[i] = cfg.mf[0][51%6][i];
      ls[i] = cfg.ls(0, 51, i);
    end
    tqr_block(src, pred, mf, ls, 51, 85, 1'b0, 0, lev, rec);
    // (4080 x 9362 + 85 x 2^15) >> 23 = 4, dequant 4 x 224 << 4 = 14336
    check("qp 51 level", lev[0], 4);
    check("qp 51 rec", rec[0], 224);
  endtask

  // ---------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------
  task automatic test_prediction();
    int top[8] = '{10, 20, 30, 40, 50, 60, 70, 80};
    int left[4] = '{15, 25, 35, 45};
    int pred[16];
    int top16[16], left16[16];
    int pred16[256];
    int ctop[8], cleft[8];
    int pred8[64];

    pred_i4(2, top, left, 5, 'hF, pred);
    check("I4 DC", pred[7], 28);
    pred_i4(2, top, left, 5, 'h0, pred);
    check("I4 DC none", pred[0], 128);
    pred_i4(3, top, left, 5, 'hF, pred);
    check("I4 DDL 0,0", pred[0], 20);
    check("I4 DDL 3,3", pred[15], 78);
    pred_i4(4, top, left, 5, 'hF, pred);
    check("I4 DDR 0,0", pred[0], 9);
    pred_i4(5, top, left, 5, 'hF, pred);
    check("I4 VR 0,0", pred[0], 8);
    pred_i4(8, top, left, 5, 'hF, pred);
    check("I4 HU 3,3", pred[15], 45);
    pred_i4(0, top, left, 5, 'hF, pred);
    check("I4 V 2,3", pred[14], 30);

    // plane over a horizontal ramp 100 + 4x
    for (int i = 0; i < 16; i++) begin
      top16[i] = 100 + 4 * i;
      left16[i] = 96;
    end
    pred_i16(3, top16, left16, 96, 'h7, pred16);
    for (int y = 0; y < 16; y += 5)
      for (int x = 0; x < 16; x += 3)
        check($sformatf("I16 plane %0d,%0d", x, y), pred16[16*y+x], 100 + 4 * x);
    pred_i16(2, top16, left16, 96, 'h0, pred16);
    check("I16 DC none", pred16[77], 128);
    pred_i16(2, top16, left16, 96, 'h1, pred16);
    check("I16 DC left", pred16[77], 96);

    // chroma DC block preferences: left only, top only
    for (int i = 0; i < 8; i++) begin
      ctop[i] = 200;
      cleft[i] = 40;
    end
    pred_chroma(0, ctop, cleft, 0, 'h3, pred8);
    check("chroma DC block 0", pred8[0], 120);
    check("chroma DC block 1 prefers top", pred8[4], 200);
    check("chroma DC block 2 prefers left", pred8[32], 40);
    check("chroma DC block 3", pred8[36], 120);
    pred_chroma(0, ctop, cleft, 0, 'h1, pred8);
    check("chroma DC block 1 left only", pred8[4], 40);
  endtask

  // ---------------------------------------------------------------------------
  // Rate
  // ---------------------------------------------------------------------------
  task automatic test_rate();
    tq_bank_cfg cfg = new();
    int lev[16];
    foreach (lev[i]) lev[i] = 0;
    lev[ZIGZAG[0]] = 3;
    lev[ZIGZAG[1]] = -1;
    lev[ZIGZAG[3]] = 1;
    check("rate of 3 levels", block_rate(lev, 2, 0, cfg), 111);
    lev[ZIGZAG[3]] = 20;
    // 51 + 8 + 28 + 12 + 124 + 4 x 5
    check("rate with escape", block_rate(lev, 2, 0, cfg), 243);
    check("mvd bits 0", mvd_bits(0), 4);
    check("mvd bits 1", mvd_bits(1), 12);
    check("mvd bits -1", mvd_bits(-1), 12);
    check("mvd bits 2", mvd_bits(2), 20);
    check("context none", context_class(0, 9, 0, 9), 0);
    check("context both", context_class(1, 3, 1, 4), 2);
  endtask

  // ---------------------------------------------------------------------------
  // One flat MB at (0,0)
  // ---------------------------------------------------------------------------
  task automatic test_flat_mb();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    tq_mb_in mb = new();
    tq_mb_out out;
    bit [127:0] header;
    cfg.width_mbs = 4;
    cfg.height_mbs = 1;
    cfg.pic_qp = 28;
    mb.mbx = 0;
    mb.mby = 0;
    mb.stream = 3;
    mb.tag = 9;
    foreach (mb.y[i]) mb.y[i] = 128;
    foreach (mb.cb[i]) mb.cb[i] = 128;
    foreach (mb.cr[i]) mb.cr[i] = 128;
    out = model.process(mb, cfg, 5, 2, 0, 0);
    header = out.rec[0];
    check("flat MB record beats", out.rec.size(), 56);
    check("flat MB pixel beats", out.pix.size(), 25);
    check("flat MB type", out.mb_type, 5);
    // I16 DC 3699 (rate 432) plus chroma DC 2089 (rate 244) at lambda 137
    check("flat MB cost", out.cost, 5788);
    check("header cost", header[103:72], 5788);
    check("header stream", header[4:2], 3);
    check("header tag", header[8:5], 9);
    check("header instance", header[27:25], 2);
    check("header generation", header[35:28], 5);
    check("header qp", header[44:39], 28);
    check("header slice", header[45], 1);
    check("header cbp", header[52:47], 0);
    check_beat("pixel header", out.pix[0], {92'd0, header[35:0]});
    check("pixel row 7", out.pix[8][63:0], 64'h8080808080808080);
    check("pixel Cr pair 3", out.pix[24][127:64], 64'h8080808080808080);
    check("alternatives", out.alt_cost.size(), 2);

    // abort marker: kind 1, stream 5, tag 11, instance 6, generation 200
    out = model.abort_marker(5, 11, 200, 6);
    check("abort record beats", out.rec.size(), 1);
    check("abort pixel beats", out.pix.size(), 1);
    check_beat("abort header", out.rec[0], 128'h0000_000C_8C00_0175);
    check_beat("abort pixel header", out.pix[0], out.rec[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Median MV prediction over four rows
  // ---------------------------------------------------------------------------
  // Every inter MB has one candidate equal to its source, so it wins. Rows 0
  // and 1 cover 16x16 with left-only neighbors, the 16x8 and 8x16 directional
  // rules and 8x8 with C replaced by D. Row 2 ends in three intra MBs (no
  // candidate), so that in row 3 an available intra C gives MV 0 and is not
  // replaced by D.
  task automatic test_mv_prediction();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    int shape[16] = '{0, 0, 0, 0, 0, 1, 2, 3, 0, -1, -1, -1, 0, 0, -1, -1};
    int mv[16][4][2] = '{
      '{'{4, 8}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{12, -4}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{20, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-8, 16}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{2, 2}, '{6, -2}, '{0, 0}, '{0, 0}},
      '{'{6, 6}, '{-8, 10}, '{0, 0}, '{0, 0}},
      '{'{1, 1}, '{3, 3}, '{5, 5}, '{7, 0}},
      '{'{4, 4}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-6, 8}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{8, 8}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}}
    };
    int mvd[16][4][2] = '{
      '{'{4, 8}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{8, -12}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{8, 4}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-28, 16}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-4, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-10, 6}, '{6, -2}, '{0, 0}, '{0, 0}},
      '{'{4, 4}, '{0, -6}, '{0, 0}, '{0, 0}},
      '{'{9, -15}, '{11, -13}, '{4, 2}, '{4, -3}},
      '{'{4, 4}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-10, 4}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{14, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}}
    };
    cfg.width_mbs = 4;
    cfg.height_mbs = 4;
    cfg.pic_type = 1;
    cfg.pic_qp = 30;
    for (int n = 0; n < 14; n++) begin
      tq_mb_in mb = new();
      tq_mb_out out;
      bit [127:0] beat;
      int parts;
      mb.mbx = n % 4;
      mb.mby = n / 4;
      foreach (mb.y[i]) mb.y[i] = 8'($urandom_range(0, 255));
      foreach (mb.cb[i]) mb.cb[i] = 8'($urandom_range(0, 255));
      foreach (mb.cr[i]) mb.cr[i] = 8'($urandom_range(0, 255));
      mb.ncand = (shape[n] < 0) ? 0 : 1;
      mb.shape[0] = (shape[n] < 0) ? 0 : shape[n];
      for (int p = 0; p < 4; p++) begin
        mb.mvx[0][p] = mv[n][p][0];
        mb.mvy[0][p] = mv[n][p][1];
      end
      mb.py[0] = mb.y;
      mb.pcb[0] = mb.cb;
      mb.pcr[0] = mb.cr;
      out = model.process(mb, cfg, 1, 0, 0, mb.ncand);
      check($sformatf("MB %0d count", n), out.rec[0][68:66], mb.ncand);
      if (shape[n] < 0) begin
        check($sformatf("MB %0d intra", n), out.mb_type >= 4, 1);
        check_beat($sformatf("MB %0d no MV", n), out.rec[3], 0);
        check_beat($sformatf("MB %0d no MVD", n), out.rec[4], 0);
        continue;
      end
      check($sformatf("MB %0d type", n), out.mb_type, shape[n]);
      parts = (shape[n] == 0) ? 1 : (shape[n] == 3) ? 4 : 2;
      for (int p = 0; p < parts; p++) begin
        beat = out.rec[4];
        check($sformatf("MB %0d part %0d mvdx", n, p), $signed(beat[30*p+:15]), mvd[n][p][0]);
        check($sformatf("MB %0d part %0d mvdy", n, p), $signed(beat[30*p+15+:15]), mvd[n][p][1]);
        beat = out.rec[3];
        check($sformatf("MB %0d part %0d mvx", n, p), $signed(beat[28*p+:14]), mv[n][p][0]);
        check($sformatf("MB %0d part %0d mvy", n, p), $signed(beat[28*p+14+:14]), mv[n][p][1]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Median MV prediction at both row ends of a 256-MB picture
  // ---------------------------------------------------------------------------
  // MBs left out of the list are never decided, so they are unavailable.
  // (254,1) takes C from (255,0) for its right 8x16 partition. (255,1) has no
  // C and takes D, (254,0), in its place. (0,1) has no A, and its B and C are
  // (0,0) and (1,0).
  task automatic test_mv_prediction_wide();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    int pos[8][2] = '{'{0, 0}, '{1, 0}, '{253, 0}, '{254, 0}, '{255, 0}, '{0, 1}, '{254, 1},
                      '{255, 1}};
    int shape[8] = '{0, 0, 0, 0, 0, 0, 2, 0};
    int mv[8][2][2] = '{
      '{'{4, 8}, '{0, 0}},
      '{'{12, -4}, '{0, 0}},
      '{'{-20, 6}, '{0, 0}},
      '{'{8, 8}, '{0, 0}},
      '{'{-6, -10}, '{0, 0}},
      '{'{2, 14}, '{0, 0}},
      '{'{12, 6}, '{30, 30}},
      '{'{16, 4}, '{0, 0}}
    };
    int mvd[8][2][2] = '{
      '{'{4, 8}, '{0, 0}},
      '{'{8, -12}, '{0, 0}},
      '{'{-20, 6}, '{0, 0}},
      '{'{28, 2}, '{0, 0}},
      '{'{-14, -18}, '{0, 0}},
      '{'{-2, 14}, '{0, 0}},
      '{'{4, -2}, '{36, 40}},
      '{'{8, -4}, '{0, 0}}
    };
    cfg.width_mbs = 256;
    cfg.height_mbs = 2;
    cfg.pic_type = 1;
    cfg.pic_qp = 28;
    for (int n = 0; n < 8; n++) begin
      tq_mb_in mb = new();
      tq_mb_out out;
      bit [127:0] beat;
      string name = $sformatf("wide MB (%0d,%0d)", pos[n][0], pos[n][1]);
      int parts = (shape[n] == 0) ? 1 : 2;
      mb.mbx = pos[n][0];
      mb.mby = pos[n][1];
      foreach (mb.y[i]) mb.y[i] = 8'($urandom_range(0, 255));
      foreach (mb.cb[i]) mb.cb[i] = 8'($urandom_range(0, 255));
      foreach (mb.cr[i]) mb.cr[i] = 8'($urandom_range(0, 255));
      mb.ncand = 1;
      mb.shape[0] = shape[n];
      for (int p = 0; p < 4; p++) begin
        mb.mvx[0][p] = (p < parts) ? mv[n][p][0] : 0;
        mb.mvy[0][p] = (p < parts) ? mv[n][p][1] : 0;
      end
      mb.py[0] = mb.y;
      mb.pcb[0] = mb.cb;
      mb.pcr[0] = mb.cr;
      out = model.process(mb, cfg, 3, 5, 0, mb.ncand);
      check({name, " mb_x"}, out.rec[0][16:9], pos[n][0]);
      check({name, " mb_y"}, out.rec[0][24:17], pos[n][1]);
      check_beat({name, " pixel header"}, out.pix[0][35:0], out.rec[0][35:0]);
      check({name, " type"}, out.mb_type, shape[n]);
      for (int p = 0; p < parts; p++) begin
        beat = out.rec[4];
        check($sformatf("%s part %0d mvdx", name, p), $signed(beat[30*p+:15]), mvd[n][p][0]);
        check($sformatf("%s part %0d mvdy", name, p), $signed(beat[30*p+15+:15]), mvd[n][p][1]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dropped MBs and slices make neighbors unavailable
  // ---------------------------------------------------------------------------
  // With only the left MB available, I_16x16 has DC and horizontal, so two
  // I_16x16 alternatives appear next to I_NxN. Without it, only DC.
  task automatic test_unavailable();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    tq_mb_in mb[4];
    tq_mb_out out;
    cfg.width_mbs = 4;
    cfg.height_mbs = 2;
    for (int n = 0; n < 4; n++) begin
      mb[n] = new();
      mb[n].mbx = n;
      mb[n].mby = 0;
      foreach (mb[n].y[i]) mb[n].y[i] = 8'(60 + 40 * n);
      foreach (mb[n].cb[i]) mb[n].cb[i] = 8'(100);
      foreach (mb[n].cr[i]) mb[n].cr[i] = 8'(150);
    end
    out = model.process(mb[0], cfg, 0, 0, 0, 0);
    check("first MB alternatives", out.alt_cost.size(), 2);
    model.drop(mb[1], cfg);
    out = model.process(mb[2], cfg, 0, 0, 0, 0);
    check("MB after a dropped MB alternatives", out.alt_cost.size(), 2);
    out = model.process(mb[3], cfg, 0, 0, 0, 0);
    check("MB after a decided MB alternatives", out.alt_cost.size(), 3);

    // a slice starting at (2,0) hides (0,0) and (1,0) from row 1
    model.reset();
    for (int n = 0; n < 4; n++) begin
      mb[n].slice_start = (n == 2);
      out = model.process(mb[n], cfg, 0, 0, 0, 0);
      check($sformatf("slice bit of MB %0d", n), out.rec[0][45], (n == 0 || n == 2));
    end
    for (int n = 0; n < 2; n++) begin
      mb[n].mby = 1;
      mb[n].slice_start = 0;
      out = model.process(mb[n], cfg, 0, 0, 0, 0);
      // (0,1): nothing above in the slice; (1,1): left only
      check($sformatf("row 1 MB %0d alternatives", n), out.alt_cost.size(), (n == 0) ? 2 : 3);
      check($sformatf("row 1 MB %0d slice bit", n), out.rec[0][45], 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register and table images
  // ---------------------------------------------------------------------------
  task automatic test_images();
    tq_bank_cfg cfg = new();
    bit [31:0] scalar[9];
    bit [31:0] image[512];
    cfg.load_defaults(0);
    cfg.width_mbs = 120;
    cfg.height_mbs = 68;
    cfg.pic_type = 1;
    cfg.pic_qp = 33;
    cfg.cb_qp_offset = -3;
    cfg.cr_qp_offset = 12;
    cfg.scalar_words(scalar);
    check("PIC_SIZE", scalar[0], 32'h0044_0078);
    check("PIC_CTRL", scalar[1], 32'h0C1D_2101);
    check("ROUND", scalar[2], 32'h0000_2B55);
    check("MODEBITS0", scalar[3], 32'h1804_1004);
    check("MODEBITS1", scalar[4], 32'h140C_0C04);
    cfg.table_words(image);
    check("MF word 0", image['h000], {16'd8066, 16'd13107});
    check("MF list 5 qp%6 5 positions 14, 15", image['h11F], {16'd2893, 16'd4559});
    check("scaling list word", image['h120], 32'h1010_1010);
    check("v word qp%6 0", image['h138], 32'h000D_100A);
    check("v word qp%6 5", image['h13D], 32'h0017_1D12);
    check("chroma map word 0", image['h140], 32'h0302_0100);
    check("chroma map word 12", image['h14C], 32'h2727_2727);
    check("lambda word 14", image['h150 + 14], {16'(cfg.lambda[29]), 16'(cfg.lambda[28])});
    check("token word 0", image['h170], {8'(cfg.token[0][0][3]), 8'(cfg.token[0][0][2]),
                                          8'(cfg.token[0][0][1]), 8'(cfg.token[0][0][0])});
    // entry 339 = cat 4, ctx 3, tc 16 sits in byte 3 of word 0x170 + 84
    check("token last entry", image['h170 + 84][31:24], cfg.token[4][3][16]);
    check("level word 0", image['h1C8][15:8], cfg.level[0][1]);
    check("last word 19", image['h1DC + 19][31:24], cfg.last[4][15]);
    check("free word", image['h1F0], 0);
    cfg.load_defaults(1);
    check("default intra list position 0", cfg.slist[0][0], 6);
    check("default intra list position 15", cfg.slist[2][15], 42);
    check("default inter list raster 4", cfg.slist[3][4], 14);
    check("MF from default list", cfg.mf[0][0][0], 13107 * 16 / 6);
  endtask

  // ---------------------------------------------------------------------------
  // Record decoder
  // ---------------------------------------------------------------------------
  // Rebuilds every MB from its record alone, as a decoder would (modes,
  // levels in scan order, DC beats, CBP and counts), with its own neighbor
  // bookkeeping, and compares the result with the pixel packet. This checks
  // the packing and the block, scan and neighbor orders of the model against
  // a second path.
  int dec_w, dec_h, dec_slice;
  int dec_y[], dec_cb[], dec_cr[];
  int dec_kind[], dec_i4[];

  function automatic int levels_at(bit [127:0] rec[$], int beat, int k);
    bit [127:0] data = rec[beat + k / 8];
    return $signed(data[16*(k%8)+:16]);
  endfunction

  function automatic bit dec_mb_ok(int mx, int my, int cur);
    int addr = my * dec_w + mx;
    if (mx < 0 || my < 0 || mx >= dec_w || my >= dec_h) return 1'b0;
    return addr >= dec_slice && addr < cur;
  endfunction

  // sample of the decoded picture, -1 when outside the available area
  function automatic int dec_sample(int plane, int x, int y, int cur);
    int size = (plane == 0) ? 16 : 8;
    int stride = size * dec_w;
    if (x < 0 || y < 0) return -1;
    if (!dec_mb_ok(x / size, y / size, cur)) return -1;
    if (plane == 0) return dec_y[y*stride+x];
    if (plane == 1) return dec_cb[y*stride+x];
    return dec_cr[y*stride+x];
  endfunction

  task automatic decode_check(string name, tq_mb_in mb, tq_mb_out out, tq_bank_cfg cfg);
    bit [127:0] header = out.rec[0];
    int mb_type = header[38:36];
    int qp = header[44:39];
    int cbp = header[52:47];
    int chroma_mode = header[54:53];
    int i16_mode = header[56:55];
    int cidx = header[65:64];
    int cur = mb.mby * dec_w + mb.mbx;
    int x0 = 16 * mb.mbx;
    int y0 = 16 * mb.mby;
    int luma[256];
    int chroma[2][64];
    int list = (mb_type < 4) ? 3 : 0;
    int luma_cbp = 0;
    int any_ac = 0;
    int any_dc = 0;
    int dc_luma[16];
    bit [127:0] beat;

    if (mb.mbx == 0 && mb.mby == 0) begin
      dec_w = cfg.width_mbs;
      dec_h = cfg.height_mbs;
      dec_y = new[256 * dec_w * dec_h];
      dec_cb = new[64 * dec_w * dec_h];
      dec_cr = new[64 * dec_w * dec_h];
      dec_kind = new[dec_w * dec_h];
      dec_i4 = new[16 * dec_w * dec_h];
    end
    if (header[45]) dec_slice = cur;
    check({name, " qp"}, qp, clip(0, 51, cfg.pic_qp + mb.qp_delta));

    // luma DC of I_16x16, dequantized
    if (mb_type == 5) begin
      int z[16], g[16];
      for (int k = 0; k < 16; k++) z[ZIGZAG[k]] = levels_at(out.rec, 5, k);
      hadamard4x4(z, g);
      for (int i = 0; i < 16; i++) begin
        longint product = longint'(clip16(g[i])) * cfg.ls(0, qp, 0);
        if (qp >= 36) dc_luma[i] = clip16(product << (qp / 6 - 6));
        else dc_luma[i] = clip16((product + (longint'(1) << (5 - qp / 6))) >>> (6 - qp / 6));
      end
    end else
      for (int k = 0; k < 16; k++) check({name, " no luma DC"}, levels_at(out.rec, 5, k), 0);

    // luma blocks in luma4x4BlkIdx order
    for (int blk = 0; blk < 16; blk++) begin
      int bx = 4 * (BLK_RASTER[blk] % 4);
      int by = 4 * (BLK_RASTER[blk] / 4);
      int pred[16], z[16], d[16], res[16];
      int count = 0;
      if (mb_type == 4) begin
        int top[8], left[4], topleft, av, mode, mode_a, mode_b, mpm;
        bit [127:0] modes = out.rec[1];
        mode = modes[4*blk+:4];
        for (int i = 0; i < 8; i++) begin
          int x = bx + i;
          if (by > 0) top[i] = (x < 16 && (by > 0)) ? luma[16*(by-1)+x] : -1;
          else top[i] = dec_sample(0, x0 + x, y0 - 1, cur);
        end
        // top-right inside the MB only from blocks decoded earlier
        if (by > 0) begin
          int right_blk = -1;
          for (int k = 0; k < 16; k++) if (BLK_RASTER[k] == 4 * (by / 4 - 1) + bx / 4 + 1) right_blk = k;
          if (bx == 12 || right_blk > blk) for (int i = 4; i < 8; i++) top[i] = -1;
        end
        // the MB to the right of the top row is C, decoded; later MBs are not
        if (by == 0 && bx == 12 && !dec_mb_ok(mb.mbx + 1, mb.mby - 1, cur))
          for (int i = 4; i < 8; i++) top[i] = -1;
        for (int j = 0; j < 4; j++) left[j] = (bx > 0) ? luma[16*(by+j)+bx-1] : dec_sample(0, x0 - 1, y0 + by + j, cur);
        if (bx > 0 && by > 0) topleft = luma[16*(by-1)+bx-1];
        else if (by > 0) topleft = dec_sample(0, x0 - 1, y0 + by - 1, cur);
        else topleft = dec_sample(0, x0 + bx - 1, y0 - 1, cur);
        av = 0;
        av[0] = left[0] >= 0;
        av[1] = top[0] >= 0;
        av[2] = topleft >= 0;
        av[3] = top[4] >= 0;
        if (av[1] && !av[3]) for (int i = 4; i < 8; i++) top[i] = top[3];
        check($sformatf("%s I4 mode %0d allowed at blk %0d", name, mode, blk), i4_mode_ok(mode, av), 1);
        pred_i4(mode, top, left, topleft, av, pred);

        // most probable mode from the decoded neighbors
        if (bx > 0) mode_a = dec_i4[16*cur+BLK_RASTER[blk]-1];
        else if (!dec_mb_ok(mb.mbx - 1, mb.mby, cur)) mode_a = -1;
        else mode_a = (dec_kind[cur-1] == 4) ? dec_i4[16*(cur-1)+BLK_RASTER[blk]+3] : 2;
        if (by > 0) mode_b = dec_i4[16*cur+BLK_RASTER[blk]-4];
        else if (!dec_mb_ok(mb.mbx, mb.mby - 1, cur)) mode_b = -1;
        else mode_b = (dec_kind[cur-dec_w] == 4) ? dec_i4[16*(cur-dec_w)+BLK_RASTER[blk]+12] : 2;
        mpm = (mode_a < 0 || mode_b < 0) ? 2 : (mode_a < mode_b) ? mode_a : mode_b;
        check($sformatf("%s MPM flag blk %0d", name, blk), modes[64+blk], mode == mpm);
        check($sformatf("%s rem blk %0d", name, blk), modes[80+3*blk+:3],
              (mode == mpm) ? 0 : (mode < mpm) ? mode : mode - 1);
        dec_i4[16*cur+BLK_RASTER[blk]] = mode;
      end else begin
        int plane[256];
        if (mb_type == 5) begin
          int top[16], left[16], topleft, av;
          for (int i = 0; i < 16; i++) begin
            top[i] = dec_sample(0, x0 + i, y0 - 1, cur);
            left[i] = dec_sample(0, x0 - 1, y0 + i, cur);
          end
          topleft = dec_sample(0, x0 - 1, y0 - 1, cur);
          av = 0;
          av[0] = left[0] >= 0;
          av[1] = top[0] >= 0;
          av[2] = topleft >= 0;
          check({name, " I16 mode allowed"}, i16_mode_ok(i16_mode, av), 1);
          pred_i16(i16_mode, top, left, topleft, av, plane);
        end else
          for (int i = 0; i < 256; i++) plane[i] = mb.py[cidx][i];
        take_block(plane, 16, BLK_RASTER[blk], pred);
        dec_i4[16*cur+BLK_RASTER[blk]] = 2;
      end

      for (int k = 0; k < 16; k++) begin
        z[ZIGZAG[k]] = levels_at(out.rec, 7 + 2 * blk, k);
        if (z[ZIGZAG[k]] != 0 && !(mb_type == 5 && k == 0)) count++;
      end
      if (mb_type == 5) check({name, " I16 AC position 0"}, z[0], 0);
      for (int i = 0; i < 16; i++) begin
        d[i] = dequant_coef(z[i], cfg.ls(list, qp, i), qp);
        if (i == 0 && mb_type == 5) d[i] = dc_luma[BLK_RASTER[blk]];
      end
      inv4x4(d, res);
      for (int i = 0; i < 16; i++) luma[16*(by+i/4)+bx+i%4] = clip(0, 255, pred[i] + res[i]);
      beat = out.rec[2];
      check($sformatf("%s total_coeff blk %0d", name, blk), beat[5*blk+:5], count);
      if (count != 0) luma_cbp |= 1 << (blk / 4);
    end
    if (mb_type == 5 && luma_cbp != 0) luma_cbp = 'hF;

    // chroma
    for (int comp = 0; comp < 2; comp++) begin
      int pred[64], z[4], g[4], dc[4];
      int clist = (mb_type < 4) ? 4 + comp : 1 + comp;
      int qpc = cfg.qp_chroma(qp, comp);
      int ls0 = cfg.ls(clist, qpc, 0);
      if (mb_type < 4)
        for (int i = 0; i < 64; i++) pred[i] = (comp == 0) ? mb.pcb[cidx][i] : mb.pcr[cidx][i];
      else begin
        int top[8], left[8], topleft, av;
        for (int i = 0; i < 8; i++) begin
          top[i] = dec_sample(1 + comp, 8 * mb.mbx + i, 8 * mb.mby - 1, cur);
          left[i] = dec_sample(1 + comp, 8 * mb.mbx - 1, 8 * mb.mby + i, cur);
        end
        topleft = dec_sample(1 + comp, 8 * mb.mbx - 1, 8 * mb.mby - 1, cur);
        av = 0;
        av[0] = left[0] >= 0;
        av[1] = top[0] >= 0;
        av[2] = topleft >= 0;
        check({name, " chroma mode allowed"}, chroma_mode_ok(chroma_mode, av), 1);
        pred_chroma(chroma_mode, top, left, topleft, av, pred);
      end
      beat = out.rec[39];
      for (int i = 0; i < 4; i++) begin
        z[i] = $signed(beat[64*comp+16*i+:16]);
        if (z[i] != 0) any_dc = 1;
      end
      g[0] = z[0] + z[1] + z[2] + z[3];
      g[1] = z[0] - z[1] + z[2] - z[3];
      g[2] = z[0] + z[1] - z[2] - z[3];
      g[3] = z[0] - z[1] - z[2] + z[3];
      for (int i = 0; i < 4; i++) dc[i] = clip16(((longint'(g[i]) * ls0) << (qpc / 6)) >>> 5);
      for (int blk = 0; blk < 4; blk++) begin
        int zb[16], d[16], res[16];
        int count = 0;
        for (int k = 0; k < 16; k++) begin
          zb[ZIGZAG[k]] = levels_at(out.rec, 40 + 8 * comp + 2 * blk, k);
          if (k > 0 && zb[ZIGZAG[k]] != 0) count++;
        end
        check({name, " chroma AC position 0"}, zb[0], 0);
        for (int i = 0; i < 16; i++) d[i] = dequant_coef(zb[i], cfg.ls(clist, qpc, i), qpc);
        d[0] = dc[blk];
        inv4x4(d, res);
        for (int i = 0; i < 16; i++) begin
          int x = 4 * (blk % 2) + i % 4;
          int y = 4 * (blk / 2) + i / 4;
          chroma[comp][8*y+x] = clip(0, 255, pred[8*y+x] + res[i]);
        end
        beat = out.rec[2];
        check($sformatf("%s chroma total_coeff %0d", name, 4 * comp + blk), beat[80+5*(4*comp+blk)+:5], count);
        if (count != 0) any_ac = 1;
      end
    end
    check({name, " cbp"}, cbp, luma_cbp | ((any_ac ? 2 : any_dc ? 1 : 0) << 4));

    // compare with the pixel packet and keep the picture
    for (int row = 0; row < 16; row++) begin
      beat = out.pix[1+row];
      for (int x = 0; x < 16; x++) begin
        check($sformatf("%s luma %0d,%0d", name, x, row), beat[8*x+:8], luma[16*row+x]);
        dec_y[(y0+row)*16*dec_w+x0+x] = luma[16*row+x];
      end
    end
    for (int comp = 0; comp < 2; comp++)
      for (int pair = 0; pair < 4; pair++) begin
        beat = out.pix[17+4*comp+pair];
        for (int x = 0; x < 16; x++) begin
          int value = chroma[comp][16*pair+x];
          int row = 2 * pair + x / 8;
          check($sformatf("%s chroma %0d pair %0d", name, comp, pair), beat[8*x+:8], value);
          if (comp == 0) dec_cb[(8*mb.mby+row)*8*dec_w+8*mb.mbx+x%8] = value;
          else dec_cr[(8*mb.mby+row)*8*dec_w+8*mb.mbx+x%8] = value;
        end
      end
    dec_kind[cur] = mb_type;

    // the chosen alternative is a minimum of those evaluated
    foreach (out.alt_cost[i])
      if (out.alt_cost[i] < out.cost) check({name, " chosen cost is minimal"}, out.cost, out.alt_cost[i]);
  endtask

  // Pictures of mixed content: gradients favor plane and directional modes,
  // noise favors small QPs, and candidates near the source favor inter.
  function automatic tq_mb_in random_mb(int n, int width, int pic_type);
    tq_mb_in mb = new();
    int style = $urandom_range(0, 3);
    int gx = $urandom_range(0, 12) - 6;
    int gy = $urandom_range(0, 12) - 6;
    mb.mbx = n % width;
    mb.mby = n / width;
    mb.slice_start = ($urandom_range(0, 7) == 0);
    // QP 0 and 51 inside one row
    if (n == 1) mb.qp_delta = -26;
    else if (n == 2) mb.qp_delta = 25;
    else mb.qp_delta = $urandom_range(0, 12) - 6;
    for (int i = 0; i < 256; i++) begin
      int x = i % 16;
      int y = i / 16;
      case (style)
        0: mb.y[i] = 8'($urandom_range(0, 255));
        1: mb.y[i] = 8'(clip(0, 255, 128 + gx * (x - 8) + gy * (y - 8)));
        2: mb.y[i] = 8'(clip(0, 255, 100 + 20 * ((x / 4 + y / 4) % 2) + $urandom_range(0, 6)));
        default: mb.y[i] = 8'((x < y) ? 40 : 210);
      endcase
    end
    for (int i = 0; i < 64; i++) begin
      mb.cb[i] = 8'(clip(0, 255, 128 + gx * (i % 8 - 4) + $urandom_range(0, 3)));
      mb.cr[i] = 8'((style == 0) ? $urandom_range(0, 255) : 90 + gy * (i / 8));
    end
    mb.ncand = (pic_type == 1) ? $urandom_range(0, 4) : 0;
    for (int c = 0; c < mb.ncand; c++) begin
      int noise = $urandom_range(0, 3) * 8;
      mb.shape[c] = $urandom_range(0, 3);
      for (int p = 0; p < 4; p++) begin
        bit used = (p == 0) || (mb.shape[c] == 3) || (p == 1 && mb.shape[c] != 0);
        mb.mvx[c][p] = used ? $urandom_range(0, 400) - 200 : 0;
        mb.mvy[c][p] = used ? $urandom_range(0, 400) - 200 : 0;
      end
      for (int i = 0; i < 256; i++) mb.py[c][i] = 8'(clip(0, 255, mb.y[i] + $urandom_range(0, noise) - noise / 2));
      for (int i = 0; i < 64; i++) begin
        mb.pcb[c][i] = 8'(clip(0, 255, mb.cb[i] + $urandom_range(0, noise) - noise / 2));
        mb.pcr[c][i] = 8'(clip(0, 255, mb.cr[i] + $urandom_range(0, noise) - noise / 2));
      end
    end
    return mb;
  endfunction

  task automatic test_pictures(int variant, int pic_type, int width, int height, int pic_qp,
                               int policy = 0);
    tq_model model = new();
    tq_bank_cfg cfg = new();
    int types[6] = '{0, 0, 0, 0, 0, 0};
    int rules[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    cfg.load_defaults(variant);
    cfg.width_mbs = width;
    cfg.height_mbs = height;
    cfg.pic_type = pic_type;
    cfg.pic_qp = pic_qp;
    cfg.policy = policy;
    for (int n = 0; n < width * height; n++) begin
      tq_mb_in mb = random_mb(n, width, pic_type);
      tq_mb_out out;
      string name = $sformatf("policy %0d variant %0d MB %0d,%0d", policy, variant, mb.mbx, mb.mby);
      out = model.process(mb, cfg, 7, 1, 0, mb.ncand);
      check("record beats", out.rec.size(), 56);
      check("pixel beats", out.pix.size(), 25);
      check("candidates evaluated", out.rec[0][68:66], mb.ncand);
      types[out.mb_type]++;
      decode_check(name, mb, out, cfg);
      evaluated_check(name, mb, out, cfg);
      for (int blk = 0; blk < 16; blk++) rules[out.i4_rule[blk]]++;
    end
    $display("policy %0d variant %0d type %0d QP %0d: P16x16 %0d, P16x8 %0d, P8x16 %0d, P8x8 %0d, I_NxN %0d, I_16x16 %0d",
             policy, variant, pic_type, pic_qp, types[0], types[1], types[2], types[3], types[4],
             types[5]);
    if (policy != 0)
      $display("  blocks by rule 1 to 7: %0d %0d %0d %0d %0d %0d %0d", rules[1], rules[2], rules[3],
               rules[4], rules[5], rules[6], rules[7]);
  endtask

  // ---------------------------------------------------------------------------
  // Evaluated alternatives of one MB
  // ---------------------------------------------------------------------------
  // The availability here is worked out again from the decoder's picture, so
  // that a mode issued without its samples is caught.
  function automatic bit sample_mode_ok(int mode, bit left, bit top, bit corner);
    case (mode)
      0, 3, 7: return top;
      1, 8:    return left;
      2:       return 1'b1;
      default: return left && top && corner;
    endcase
  endfunction

  task automatic evaluated_check(string name, tq_mb_in mb, tq_mb_out out, tq_bank_cfg cfg);
    int cur = mb.mby * dec_w + mb.mbx;
    bit mb_a = dec_mb_ok(mb.mbx - 1, mb.mby, cur);
    bit mb_b = dec_mb_ok(mb.mbx, mb.mby - 1, cur);
    bit mb_d = dec_mb_ok(mb.mbx - 1, mb.mby - 1, cur);
    bit i16_ok[4];
    bit [127:0] header = out.rec[0];
    bit [127:0] modes = out.rec[1];
    int per_block[16];
    int least = -1;
    int evals;

    // I4 modes per block
    for (int blk = 0; blk < 16; blk++) per_block[blk] = 0;
    foreach (out.i4_blk[i]) begin
      int blk = out.i4_blk[i];
      int raster = BLK_RASTER[blk];
      int bx = raster % 4;
      int by = raster / 4;
      bit left = (bx > 0) || mb_a;
      bit top = (by > 0) || mb_b;
      bit corner = (bx > 0 && by > 0) || (bx == 0 && by > 0 && mb_a) || (bx > 0 && by == 0 && mb_b)
                 || (bx == 0 && by == 0 && mb_d);
      per_block[blk]++;
      if (!sample_mode_ok(out.i4_mode[i], left, top, corner))
        check($sformatf("%s block %0d mode %0d issued without its samples", name, blk,
                        out.i4_mode[i]), 0, 1);
    end
    for (int blk = 0; blk < out.i4_blocks; blk++) begin
      int rule = out.i4_rule[blk];
      if (cfg.policy == 0) continue;
      if (rule < 7) check($sformatf("%s block %0d rule %0d list size", name, blk, rule), per_block[blk], 1);
      else check($sformatf("%s block %0d rule 7 list size", name, blk), per_block[blk] >= 2 && per_block[blk] <= 3, 1);
    end
    if (out.mb_type == 4)
      for (int blk = 0; blk < 16; blk++) begin
        bit listed = 1'b0;
        foreach (out.i4_blk[i]) if (out.i4_blk[i] == blk && out.i4_mode[i] == modes[4*blk+:4]) listed = 1'b1;
        check($sformatf("%s block %0d chosen mode listed", name, blk), listed, 1);
      end
    if (out.early_stop != 0) check({name, " stopped chain chosen"}, out.mb_type == 4, 0);

    // I16 by SATD
    i16_ok[0] = mb_b;
    i16_ok[1] = mb_a;
    i16_ok[2] = 1'b1;
    i16_ok[3] = mb_a && mb_b && mb_d;
    for (int mode = 0; mode < 4; mode++) begin
      check($sformatf("%s SATD of mode %0d present", name, mode), out.satd[mode] >= 0, i16_ok[mode]);
      if (i16_ok[mode] && (least < 0 || out.satd[mode] < out.satd[least])) least = mode;
    end
    check({name, " SATD mode"}, out.satd_mode, least);
    if (cfg.policy != 0) begin
      check({name, " one I16 mode with RD"}, out.i16_mode_eval.size(), 1);
      check({name, " I16 mode with RD"}, out.i16_mode_eval[0], least);
      if (out.mb_type == 5) check({name, " I16 mode chosen"}, header[56:55], least);
    end

    // RD evaluations
    evals = out.i4_mode.size() + out.i16_mode_eval.size() + out.chroma_mode_eval.size();
    if (cfg.pic_type == 1) evals += mb.ncand;
    check({name, " RD evaluations"}, out.rd_evals, evals);
  endtask

  // ---------------------------------------------------------------------------
  // Pruned-policy arithmetic
  // ---------------------------------------------------------------------------
  // Two source blocks, raster a to p:
  //   ramp  10 + 10x + 2y  (SPP 32 160 160 88 132 84 132 46 108)
  //   rows  10 + 10y       (SPP 160 0 120 110 110 120 60 120 60)
  // and one set of reference samples: A to D 100 104 101 99, I to L 100 100
  // 103 103, M 98, which give SH 9, SV 3 and SC 4.
  function automatic void ramp_block(output int src[16]);
    for (int i = 0; i < 16; i++) src[i] = 10 + 10 * (i % 4) + 2 * (i / 4);
  endfunction

  function automatic void rows_block(output int src[16]);
    for (int i = 0; i < 16; i++) src[i] = 10 + 10 * (i / 4);
  endfunction

  function automatic void reference_samples(output int top[8], output int left[4],
                                            output int topleft);
    top = '{100, 104, 101, 99, 99, 99, 99, 99};
    left = '{100, 100, 103, 103};
    topleft = 98;
  endfunction

  task automatic test_spp();
    int src[16], cost[9];
    int ramp_cost[9] = '{32, 160, 160, 88, 132, 84, 132, 46, 108};
    int rows_cost[9] = '{160, 0, 120, 110, 110, 120, 60, 120, 60};
    int m1, mc1, m2, mc2;

    ramp_block(src);
    spp_costs(src, cost);
    foreach (cost[i]) check($sformatf("SPP ramp mode %0d", i), cost[i], ramp_cost[i]);
    rows_block(src);
    spp_costs(src, cost);
    foreach (cost[i]) check($sformatf("SPP rows mode %0d", i), cost[i], rows_cost[i]);

    // ranking by availability {corner, top, left}
    spp_rank(ramp_cost, 'b111, m1, mc1, m2, mc2);
    check("ramp all M1", m1, 0);
    check("ramp all MC1", mc1, 32);
    check("ramp all M2", m2, 7);
    check("ramp all MC2", mc2, 46);
    spp_rank(ramp_cost, 'b001, m1, mc1, m2, mc2);
    check("ramp left M1", m1, 8);
    check("ramp left M2 tie to the lower mode", m2, 1);
    check("ramp left MC2", mc2, 160);
    spp_rank(ramp_cost, 'b010, m1, mc1, m2, mc2);
    check("ramp top M1", m1, 0);
    check("ramp top M2", m2, 7);
    spp_rank(ramp_cost, 'b011, m1, mc1, m2, mc2);
    check("ramp no corner M1", m1, 0);
    check("ramp no corner M2", m2, 7);
    spp_rank(ramp_cost, 'b000, m1, mc1, m2, mc2);
    check("ramp none M1", m1, 2);
    check("ramp none has no M2", m2, -1);
    spp_rank(rows_cost, 'b111, m1, mc1, m2, mc2);
    check("rows all M1", m1, 1);
    check("rows all M2 tie to the lower mode", m2, 6);
    spp_rank(rows_cost, 'b010, m1, mc1, m2, mc2);
    check("rows top M1", m1, 3);
    check("rows top M2 tie to the lower mode", m2, 2);
  endtask

  task automatic test_reference_checks();
    int top[8], left[4], topleft;
    int zero_top[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int zero_left[4] = '{0, 0, 0, 0};
    bit mad, madh, madv;
    reference_samples(top, left, topleft);

    // all available: S 16, N 8
    reference_checks(top, left, topleft, 'b111, 2, 3, 1, mad, madh, madv);
    check("all T 2 3 1: MAD", mad, 0);
    check("all T 2 3 1: MADH", madh, 0);
    check("all T 2 3 1: MADV", madv, 0);
    reference_checks(top, left, topleft, 'b111, 3, 4, 2, mad, madh, madv);
    check("all T 3 4 2: MAD", mad, 1);
    check("all T 3 4 2: MADH", madh, 1);
    check("all T 3 4 2: MADV", madv, 1);

    // top only: S 9, N 3, and the left check fails whatever its threshold
    reference_checks(top, left, topleft, 'b010, 3, 100, 1000, mad, madh, madv);
    check("top T 3: MAD", mad, 0);
    check("top: MADV without left samples", madv, 0);
    reference_checks(top, left, topleft, 'b010, 4, 100, 1000, mad, madh, madv);
    check("top T 4: MAD", mad, 1);

    // no corner: S 12, N 6
    reference_checks(top, left, topleft, 'b011, 2, 0, 0, mad, madh, madv);
    check("no corner T 2: MAD", mad, 0);
    reference_checks(top, left, topleft, 'b011, 3, 0, 0, mad, madh, madv);
    check("no corner T 3: MAD", mad, 1);

    // corner 90 (SC 20): all S 32 N 8; without the corner S 12 N 6
    reference_checks(top, left, 90, 'b111, 4, 0, 0, mad, madh, madv);
    check("corner 90 all T 4: MAD", mad, 0);
    reference_checks(top, left, 90, 'b111, 5, 0, 0, mad, madh, madv);
    check("corner 90 all T 5: MAD", mad, 1);
    reference_checks(top, left, 90, 'b011, 3, 0, 0, mad, madh, madv);
    check("corner 90 unavailable T 3: MAD", mad, 1);

    // left only: S 3, N 3
    reference_checks(top, left, topleft, 'b001, 1, 100, 0, mad, madh, madv);
    check("left T 1: MAD", mad, 0);
    check("left: MADH without top samples", madh, 0);

    // nothing available fails, and a zero threshold disables its check
    reference_checks(top, left, topleft, 'b000, 65535, 65535, 65535, mad, madh, madv);
    check("none: MAD", mad, 0);
    check("none: MADH", madh, 0);
    check("none: MADV", madv, 0);
    reference_checks(zero_top, zero_left, 0, 'b111, 0, 0, 0, mad, madh, madv);
    check("flat T 0: MAD", mad, 0);
    check("flat T 0: MADH", madh, 0);
    check("flat T 0: MADV", madv, 0);

    // circular direction order 8 1 6 4 5 0 7 3
    check("adjacent 8 1", i4_adjacent(8, 1), 1);
    check("adjacent 1 8", i4_adjacent(1, 8), 1);
    check("adjacent 4 5", i4_adjacent(4, 5), 1);
    check("adjacent 0 7", i4_adjacent(0, 7), 1);
    check("adjacent 7 3", i4_adjacent(7, 3), 1);
    check("adjacent 0 3", i4_adjacent(0, 3), 0);
    check("adjacent 6 5", i4_adjacent(6, 5), 0);
    check("adjacent 8 3 (circular)", i4_adjacent(8, 3), 1);
    check("adjacent 3 8 (circular)", i4_adjacent(3, 8), 1);
    check("adjacent 3 1", i4_adjacent(3, 1), 0);
    check("adjacent 2 1", i4_adjacent(2, 1), 0);
    check("adjacent 2 0", i4_adjacent(2, 0), 0);
  endtask

  // One call of the candidate list: expected rule and list as a mode mask
  task automatic rule_case(string name, int src[16], int av, int mad, int madh, int madv,
                           int close, bit neighbor, int mode_a, int mode_b, int mpm,
                           int expected_rule, bit [8:0] expected_modes, bit expected_p_to_dc = 0);
    tq_bank_cfg cfg = new();
    int top[8], left[4], topleft;
    bit listed[9];
    bit [8:0] mask = 0;
    bit p_to_dc;
    int rule;
    reference_samples(top, left, topleft);
    cfg.set_thresholds(mad, madh, madv, close, 1'b0, neighbor);
    rule = i4_candidate_list(src, top, left, topleft, av, mode_a, mode_b, mpm, cfg, listed,
                             p_to_dc);
    for (int mode = 0; mode < 9; mode++) mask[mode] = listed[mode];
    check({name, " rule"}, rule, expected_rule);
    check({name, " modes"}, mask, expected_modes);
    check({name, " MPM replaced by DC"}, p_to_dc, expected_p_to_dc);
  endtask

  task automatic test_candidate_rules();
    int ramp[16], rows[16];
    ramp_block(ramp);
    rows_block(rows);

    // ramp with every sample: M1 0 (32), M2 7 (46), adjacent, MC2 - MC1 = 14
    rule_case("MAD exit", ramp, 'b111, 3, 0, 0, 0, 0, -1, -1, 2, 2, 9'b000000001);
    rule_case("MADH exit", ramp, 'b111, 2, 4, 0, 0, 0, -1, -1, 2, 3, 9'b000000001);
    rule_case("neighbor exit by MA", ramp, 'b111, 2, 3, 2, 0, 1, 0, -1, 2, 5, 9'b000000001);
    rule_case("neighbor exit by MB", ramp, 'b111, 2, 3, 0, 0, 1, -1, 0, 2, 5, 9'b000000001);
    rule_case("neighbor exit disabled", ramp, 'b111, 2, 3, 0, 14, 0, 0, 0, 0, 7, 9'b010000001);
    rule_case("close adjacent", ramp, 'b111, 2, 3, 2, 15, 1, 5, -1, 4, 6, 9'b000000001);
    rule_case("fallback", ramp, 'b111, 2, 3, 2, 14, 1, 5, -1, 4, 7, 9'b010010001);
    rule_case("fallback MPM equal to M1", ramp, 'b111, 2, 3, 2, 14, 1, 5, -1, 0, 7, 9'b010000001);
    rule_case("fallback MPM unavailable", ramp, 'b011, 2, 3, 2, 14, 0, 5, 4, 5, 7, 9'b010000101, 1);
    rule_case("thresholds zero", ramp, 'b111, 0, 0, 0, 0, 0, -1, -1, 2, 7, 9'b010000101);
    rule_case("DC only", ramp, 'b000, 100, 100, 100, 100, 1, -1, -1, 2, 1, 9'b000000100);

    // ramp with the left samples only: M1 8 (108), M2 1 (160), MC2 - MC1 = 52
    rule_case("MADV exit", ramp, 'b001, 1, 0, 2, 0, 0, -1, -1, 2, 4, 9'b100000000);
    rule_case("MAD exit left only", ramp, 'b001, 2, 0, 0, 0, 0, -1, -1, 2, 2, 9'b100000000);
    rule_case("neighbor exit left only", ramp, 'b001, 1, 0, 1, 0, 1, 8, -1, 2, 5, 9'b100000000);
    rule_case("close adjacent left only", ramp, 'b001, 1, 0, 1, 53, 0, -1, -1, 2, 6, 9'b100000000);
    rule_case("fallback left only", ramp, 'b001, 1, 0, 1, 52, 0, -1, -1, 2, 7, 9'b100000110);

    // rows with every sample: M1 1 (0), M2 6 (60); MADH passes but M1 is 1
    rule_case("MADH with M1 horizontal", rows, 'b111, 2, 4, 1, 61, 0, -1, -1, 1, 6, 9'b000000010);
    rule_case("fallback rows", rows, 'b111, 2, 4, 1, 60, 0, -1, -1, 1, 7, 9'b001000010);
    rule_case("MADV exit rows", rows, 'b111, 2, 4, 2, 0, 0, -1, -1, 1, 4, 9'b000000010);

    // rows with the top samples only: M1 3 (110), M2 2 (120), not adjacent
    rule_case("MADH exit M1 diagonal", rows, 'b010, 3, 4, 0, 0, 0, -1, -1, 2, 3, 9'b000001000);
    rule_case("close but not adjacent", rows, 'b010, 3, 0, 0, 11, 0, -1, -1, 2, 7, 9'b000001100);
  endtask

  task automatic test_satd();
    int src[256], pred[256];
    int pattern[256];
    foreach (pred[i]) pred[i] = 100;

    // constant residual c: every block DC 16c, second stage DC 16 x 4c
    foreach (src[i]) src[i] = 101;
    check("SATD constant 1", satd16(src, pred), 64);
    foreach (src[i]) src[i] = 97;
    check("SATD constant -3", satd16(src, pred), 192);

    // single sample: every coefficient of its block is +-v, DC v >> 2
    foreach (src[i]) src[i] = 100;
    src[0] = 101;
    check("SATD one sample +1", satd16(src, pred), 15);
    src[0] = 99;
    check("SATD one sample -1 (arithmetic shift)", satd16(src, pred), 31);
    src[0] = 105;
    check("SATD one sample +5", satd16(src, pred), 91);
    src[0] = 100;
    src[16*5+9] = 99;
    check("SATD one sample -1 in block 6", satd16(src, pred), 31);

    // residual (7x + 3y) mod 11 - 5, summed outside the model with NumPy
    for (int i = 0; i < 256; i++) pattern[i] = 100 + (7 * (i % 16) + 3 * (i / 16)) % 11 - 5;
    check("SATD pattern", satd16(pattern, pred), 2229);
  endtask

  // ---------------------------------------------------------------------------
  // Pruned policy on whole MBs
  // ---------------------------------------------------------------------------
  // A flat MB of 128 at (0,0) reconstructs exactly. With the default tables
  // at QP 28 (lambda 137) a block coded DC as its MPM costs 239 (rate 28),
  // another mode 342 (rate 40), LR(mb_i4) is 34 and I16 DC costs 3699.
  function automatic tq_mb_in flat_mb(int mbx, int mby, int level);
    tq_mb_in mb = new();
    mb.mbx = mbx;
    mb.mby = mby;
    foreach (mb.y[i]) mb.y[i] = 8'(level);
    foreach (mb.cb[i]) mb.cb[i] = 128;
    foreach (mb.cr[i]) mb.cr[i] = 128;
    return mb;
  endfunction

  task automatic test_pruned_mb();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    tq_mb_out out, out_stop;
    int rules[16] = '{1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2};
    // list of each block: row 0 horizontal, column 0 vertical, inner vertical
    int modes[16] = '{2, 1, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    cfg.width_mbs = 4;
    cfg.height_mbs = 1;
    cfg.pic_qp = 28;

    // full policy: 1 + 3 x 3 + 3 x 4 + 9 x 9 I4 modes, I16 DC and chroma DC
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("full flat RD evaluations", out.rd_evals, 105);
    check("full flat I16 with RD", out.i16_mode_eval.size(), 1);

    // MAD exit on every block but block 0, which has DC only
    cfg.policy = 1;
    cfg.set_thresholds(1, 0, 0, 0, 1'b0, 1'b0);
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    for (int blk = 0; blk < 16; blk++) check($sformatf("flat MAD block %0d rule", blk), out.i4_rule[blk], rules[blk]);
    check("flat MAD I4 modes evaluated", out.i4_mode.size(), 16);
    for (int i = 0; i < 16 && i < out.i4_mode.size(); i++) begin
      check($sformatf("flat MAD entry %0d block", i), out.i4_blk[i], i);
      check($sformatf("flat MAD entry %0d mode", i), out.i4_mode[i], modes[i]);
    end
    check("flat MAD block 1 cost", out.i4_cost[1], 342);
    check("flat MAD block 0 best kept", out.i4_outside[0], 0);
    check("flat MAD block 1 left DC out", out.i4_outside[1], 1);
    check("flat MAD block 2 left DC out", out.i4_outside[2], 1);
    check("flat MAD block 3 vertical is the MPM", out.i4_outside[3], 0);
    check("flat MAD RD evaluations", out.rd_evals, 18);
    check("flat MAD type", out.mb_type, 5);
    check("flat MAD cost", out.cost, 5788);
    check("flat MAD SATD DC", out.satd[2], 0);
    check("flat MAD SATD V absent", out.satd[0], -1);
    check("flat MAD no stop", out.early_stop, 0);

    // early termination after block 16: 34 + 15 x 239 = 3619, 34 + 16 x 239 = 3858
    cfg.set_thresholds(0, 0, 0, 0, 1'b1, 1'b0);
    model.reset();
    out_stop = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("stop at block 16", out_stop.early_stop, 16);
    check("stop at block 16 type", out_stop.mb_type, 5);
    check("stop at block 16 cost", out_stop.cost, 5788);
    check("stop at block 16 marked", out_stop.alt_stopped[0], 1);
    cfg.set_thresholds(0, 0, 0, 0, 1'b0, 1'b0);
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("no stop without the enable", out.early_stop, 0);
    foreach (out.rec[i]) check_beat($sformatf("stop at 16 record beat %0d", i), out_stop.rec[i], out.rec[i]);

    // early termination after block 1 with 255 mode bits: 2183 + 2388 > 3699
    cfg.bits_i4_mpm = 255;
    cfg.bits_mb_i4 = 255;
    cfg.set_thresholds(0, 0, 0, 0, 1'b1, 1'b0);
    model.reset();
    out_stop = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("stop at block 1", out_stop.early_stop, 1);
    check("stop at block 1 blocks", out_stop.i4_blocks, 1);
    check("stop at block 1 RD evaluations", out_stop.rd_evals, 3);
    check("stop at block 1 I_NxN lower bound", out_stop.alt_cost[0], 2183 + 2388 + 2089);
    cfg.set_thresholds(0, 0, 0, 0, 1'b0, 1'b0);
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    foreach (out.rec[i]) check_beat($sformatf("stop at 1 record beat %0d", i), out_stop.rec[i], out.rec[i]);
    foreach (out.pix[i]) check_beat($sformatf("stop at 1 pixel beat %0d", i), out_stop.pix[i], out.pix[i]);
    cfg.load_defaults(0);
    cfg.width_mbs = 4;
    cfg.height_mbs = 2;

    // Accumulated cost equal to the I16 luma cost does not stop the chain:
    // 16 x 274 (MPM bits 8, mb_i4 0) against 137 x 512 >> 4 (mb_i16 104), and
    // the tie at MB level goes to I_NxN at 4384 + 2089.
    cfg.bits_i4_mpm = 8;
    cfg.bits_mb_i4 = 0;
    cfg.bits_mb_i16 = 104;
    cfg.policy = 1;
    cfg.set_thresholds(0, 0, 0, 0, 1'b1, 1'b0);
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("equal cost no stop", out.early_stop, 0);
    check("equal cost type", out.mb_type, 4);
    check("equal cost", out.cost, 6473);
    cfg.load_defaults(0);
    cfg.width_mbs = 4;
    cfg.height_mbs = 2;

    // Neighbor exit: a left MB coded I_16x16 gives no mode, so block 0 of a
    // checkerboard MB (M1 DC, left samples only) falls through to rule 7.
    cfg.policy = 1;
    cfg.set_thresholds(0, 0, 0, 0, 1'b0, 1'b1);
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    check("left MB type", out.mb_type, 5);
    begin
      tq_mb_in mb = flat_mb(1, 0, 0);
      foreach (mb.y[i]) mb.y[i] = ((i % 16 + i / 16) % 2 == 0) ? 50 : 200;
      out = model.process(mb, cfg, 0, 0, 0, 0);
      check("I16 neighbor gives no mode", out.i4_rule[0], 7);
    end

    // SATD on the MB right of a flat one: left only, H and DC both 64 x 2
    cfg.policy = 1;
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    out = model.process(flat_mb(1, 0, 130), cfg, 0, 0, 0, 0);
    check("SATD V absent", out.satd[0], -1);
    check("SATD H", out.satd[1], 128);
    check("SATD DC", out.satd[2], 128);
    check("SATD plane absent", out.satd[3], -1);
    check("SATD tie to H", out.satd_mode, 1);
    check("pruned I16 with RD", out.i16_mode_eval.size(), 1);
    check("pruned I16 mode with RD", out.i16_mode_eval[0], 1);
    cfg.policy = 0;
    model.reset();
    out = model.process(flat_mb(0, 0, 128), cfg, 0, 0, 0, 0);
    out = model.process(flat_mb(1, 0, 130), cfg, 0, 0, 0, 0);
    check("full I16 with RD", out.i16_mode_eval.size(), 2);
  endtask

  // A slice that starts on the row above: MB (1,1) sees A and B but not D, so
  // plane and the I4 modes that need the corner are never issued in block 0.
  task automatic test_pruned_slice();
    tq_model model = new();
    tq_bank_cfg cfg = new();
    tq_mb_out out;
    cfg.width_mbs = 4;
    cfg.height_mbs = 2;
    cfg.pic_qp = 24;
    cfg.policy = 1;
    cfg.set_thresholds(0, 0, 0, 0, 1'b0, 1'b0);
    for (int n = 0; n < 6; n++) begin
      tq_mb_in mb = random_mb(n, 4, 0);
      mb.slice_start = (n == 1);
      mb.qp_delta = 0;
      out = model.process(mb, cfg, 0, 0, 0, 0);
      decode_check($sformatf("slice MB %0d", n), mb, out, cfg);
      evaluated_check($sformatf("slice MB %0d", n), mb, out, cfg);
    end
    check("slice (1,1) plane absent", out.satd[3], -1);
    check("slice (1,1) V present", out.satd[0] >= 0, 1);
    check("slice (1,1) H present", out.satd[1] >= 0, 1);
    foreach (out.i4_blk[i])
      if (out.i4_blk[i] == 0)
        check($sformatf("slice (1,1) block 0 mode %0d", out.i4_mode[i]),
              out.i4_mode[i] >= 4 && out.i4_mode[i] <= 6, 0);
  endtask

  // Early termination never changes the record or the pixels.
  task automatic test_early_equivalence(int variant, int pic_type, int pic_qp);
    tq_model with_stop = new();
    tq_model without = new();
    tq_bank_cfg cfg_stop = new();
    tq_bank_cfg cfg_run = new();
    int stops = 0;
    cfg_stop.load_defaults(variant);
    cfg_stop.width_mbs = 5;
    cfg_stop.height_mbs = 3;
    cfg_stop.pic_type = pic_type;
    cfg_stop.pic_qp = pic_qp;
    cfg_stop.policy = 1;
    cfg_stop.recommended_thresholds();
    cfg_run.load_defaults(variant);
    cfg_run.width_mbs = 5;
    cfg_run.height_mbs = 3;
    cfg_run.pic_type = pic_type;
    cfg_run.pic_qp = pic_qp;
    cfg_run.policy = 1;
    cfg_run.recommended_thresholds();
    cfg_run.thr[2][0] = 1'b0;
    for (int n = 0; n < 15; n++) begin
      tq_mb_in mb = random_mb(n, 5, pic_type);
      tq_mb_out a = with_stop.process(mb, cfg_stop, 0, 0, 0, mb.ncand);
      tq_mb_out b = without.process(mb, cfg_run, 0, 0, 0, mb.ncand);
      if (a.early_stop != 0) stops++;
      foreach (a.rec[i]) check_beat($sformatf("early equivalence MB %0d record beat %0d", n, i), a.rec[i], b.rec[i]);
      foreach (a.pix[i]) check_beat($sformatf("early equivalence MB %0d pixel beat %0d", n, i), a.pix[i], b.pix[i]);
    end
    $display("early termination equivalence, variant %0d: %0d of 15 MBs stopped", variant, stops);
  endtask

  initial begin
    test_transforms();
    test_quant();
    test_prediction();
    test_rate();
    test_flat_mb();
    test_mv_prediction();
    test_mv_prediction_wide();
    test_images();
    test_unavailable();
    test_pictures(0, 0, 6, 3, 26);
    test_pictures(1, 0, 5, 3, 30);
    test_pictures(0, 1, 6, 3, 28);
    test_pictures(2, 1, 4, 4, 34);
    test_pictures(3, 1, 4, 2, 20);
    test_pictures(1, 1, 256, 2, 30);
    test_spp();
    test_reference_checks();
    test_candidate_rules();
    test_satd();
    test_pruned_mb();
    test_pruned_slice();
    test_pictures(0, 0, 6, 3, 26, 1);
    test_pictures(1, 1, 5, 3, 30, 1);
    test_pictures(2, 1, 4, 4, 34, 1);
    test_pictures(3, 0, 4, 2, 20, 1);
    test_pictures(2, 0, 256, 2, 26, 1);
    test_early_equivalence(0, 0, 22);
    test_early_equivalence(1, 1, 30);
    test_early_equivalence(0, 0, 38);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
