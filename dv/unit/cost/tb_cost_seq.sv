// =============================================================================
// tb_cost_seq.sv : stage-2 luma sequencer bench against the model
// =============================================================================

`timescale 1ns / 1ps

module tb_cost_seq;
  import tq_model_pkg::*;

  localparam int NUM_MBS = 40;
  localparam int RESET_TESTS = 4;
  localparam int WATCHDOG = 20000;
  localparam int PERF_MAX = 65535;
  localparam int NK_I4 = 0;
  localparam int NK_I16 = 1;
  localparam int NK_INTER = 2;
  localparam int MB_I4 = 4;
  localparam int MB_I16 = 5;
  localparam int FLAG_NOCAND = 0;
  localparam int FLAG_IGNORED = 1;

  // ---------------------------------------------------------------------------
  // One MB of stimulus and its expected results
  // ---------------------------------------------------------------------------
  class seq_mb;
    int                      id;
    tq_bank_cfg              cfg;
    int                      variant;
    int                      qp;
    bit                      pruned;
    int                      thr           [  3];
    int                      src           [256];

    // neighbor context
    int                      av;
    int                      top           [ 20];
    int                      left          [ 16];
    int                      topleft;
    int                      top_c         [  2] [ 8];
    int                      left_c        [  2] [ 8];
    int                      topleft_c     [  2];
    int                      top_kind;
    int                      left_kind;
    int                      topright_kind;
    int                      topleft_kind;
    int                      top_mode      [  4];
    int                      left_mode     [  4];
    int                      top_nz        [  4];
    int                      left_nz       [  4];
    int                      top_nzc       [  2] [ 2];
    int                      left_nzc      [  2] [ 2];

    // descriptor fields
    int                      stream;
    int                      tag;
    int                      mbx;
    int                      mby;
    int                      slice;
    int                      gen;
    int                      ptype;
    int                      flags;
    int                      qid;

    // chroma result of the inter stand-in
    longint unsigned         c_cost;
    int                      c_mode;
    int                      c_cbp;
    int                      c_nz          [  8];
    int                      c_rec         [  2] [64];
    int                      c_buf;

    // timing knobs
    int                      inter_delay;
    int                      extra_cbuf;
    int                      out_delay;
    int                      next_gap;
    int                      wb_busy;

    // I4 chain reference
    int                      i4_mode       [ 16];
    bit                      i4_mpm        [ 16];
    int                      i4_rem        [ 16];
    int                      i4_lev        [ 16] [16];
    int                      i4_rec        [256];
    int                      i4_nz         [ 16];
    int                      i4_mask       [ 16];
    longint unsigned         i4_cost;
    int                      i4_blocks;
    bit                      i4_cut;

    // SPP ranking by raster block, and the SATD of each I16 mode
    int                      spp_m1        [ 16];
    int                      spp_m2        [ 16];
    bit                      spp_has2      [ 16];
    int                      spp_c1        [ 16];
    int                      spp_c2        [ 16];
    int                      i16_satd      [  4];

    // I16 reference
    int                      i16_mask;
    int                      i16_best;
    longint unsigned         i16_cost      [  4];
    int                      i16_lev       [ 16] [16];
    int                      i16_dc        [ 16];
    int                      i16_rec       [256];
    int                      i16_nz        [ 16];

    // MB decision
    int                      win_type;
    longint unsigned         win_cost;
    int                      cbp;
    bit              [127:0] hdr;
    bit              [127:0] modes;
    bit              [127:0] nz;
  endclass

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] instance_id;

  logic pre_s2_valid;
  logic [1:0] pre_s2_qid;
  logic [2:0] pre_s2_ncand;
  logic [6:0] pre_s2_flags;
  logic pre_s2_abort;
  wire cost_s2_release;
  wire cost_s2_drop;
  wire [3:0] cost_src_blk;
  logic [127:0] pre_src_l;

  logic [5:0] ws_qp_y;
  logic [1535:0] ws_mf;
  logic [1535:0] ws_ls;
  logic [15:0] ws_lambda;
  logic [2719:0] ws_token;
  logic [639:0] ws_level;
  logic [639:0] ws_last;
  logic [7:0] ws_round_intra;
  logic [31:0] ws_modebits0;
  logic [31:0] ws_thr0;
  logic [31:0] ws_thr1;
  logic [31:0] ws_thr2;
  logic ws_policy;
  logic ws_ptype;
  logic [2:0] ws_stream;
  logic [3:0] ws_tag;
  logic [7:0] ws_mbx;
  logic [7:0] ws_mby;
  logic ws_slice;
  logic [7:0] ws_gen;

  logic [3:0] nbr_avail;
  logic [127:0] nbr_top_y;
  logic [31:0] nbr_topright_y;
  logic [7:0] nbr_topleft_y;
  logic [127:0] nbr_left_y;
  logic [63:0] nbr_top_cb;
  logic [63:0] nbr_top_cr;
  logic [63:0] nbr_left_cb;
  logic [63:0] nbr_left_cr;
  logic [7:0] nbr_topleft_cb;
  logic [7:0] nbr_topleft_cr;
  logic [1:0] nbr_top_kind;
  logic [1:0] nbr_left_kind;
  logic [15:0] nbr_top_i4mode;
  logic [15:0] nbr_left_i4mode;
  logic [19:0] nbr_top_nz;
  logic [19:0] nbr_left_nz;
  logic nbr_wb_busy;
  wire [3:0] cost_spp_blk;
  logic [3:0] pre_spp_m1;
  logic [3:0] pre_spp_m2;
  logic pre_spp_has2;
  logic [10:0] pre_spp_c1;
  logic [10:0] pre_spp_c2;

  wire cost_wb_valid;
  wire [63:0] cost_wb_i4mode;
  wire [79:0] cost_wb_nz;
  wire [19:0] cost_wb_nz_cb;
  wire [19:0] cost_wb_nz_cr;
  wire [447:0] cost_wb_mv;
  wire [1:0] cost_wb_kind;

  wire cost_mb_start;
  wire ipred_ready;
  wire cost_ipl_valid;
  wire cost_ipl_i16;
  wire [3:0] cost_ipl_mode;
  wire [3:0] cost_ipl_blk;
  wire ipred_l_valid;
  wire [127:0] ipred_l_pred;
  wire cost_ip_commit;
  wire [3:0] cost_ip_commit_blk;
  wire [127:0] cost_ip_commit_rec;
  wire ipred_c_valid;
  wire [127:0] ipred_c_pred;

  logic inter_done;
  logic [31:0] inter_c_cost;
  logic [1:0] inter_c_mode;
  logic [2:0] inter_c_buf;
  logic [39:0] inter_c_nz;
  logic [1:0] inter_c_cbp;
  wire cost_mb_pick;
  wire cost_mb_intra;
  wire cost_mb_abort;
  wire cost_mb_drop;

  wire pool_la_valid;
  wire [2:0] pool_la_id;
  wire cost_la_take;
  wire [7:0] cost_lfree;
  wire cost_pw_lev_en;
  wire [2:0] cost_pw_lev_buf;
  wire [3:0] cost_pw_lev_blk;
  wire [255:0] cost_pw_lev;
  wire cost_pw_rec_en;
  wire [2:0] cost_pw_rec_buf;
  wire [3:0] cost_pw_rec_blk;
  wire [127:0] cost_pw_rec;
  wire cost_pw_dc_en;
  wire [2:0] cost_pw_dc_buf;
  wire [255:0] cost_pw_dc;
  wire [2:0] cost_wb_lbuf;
  wire [2:0] cost_wb_cbuf;
  wire [127:0] pool_wb_bottom_y;
  wire [127:0] pool_wb_right_y;
  wire [63:0] pool_wb_bottom_cb;
  wire [63:0] pool_wb_bottom_cr;
  wire [63:0] pool_wb_right_cb;
  wire [63:0] pool_wb_right_cr;
  wire pool_lb_valid;
  wire [2:0] pool_lb_id;
  wire pool_cb_valid;
  wire [2:0] pool_cb_id;
  logic inter_cb_take;
  logic [7:0] inter_cfree;
  logic [7:0] out_lfree;
  logic [7:0] out_cfree;
  logic inter_pw_rec_en;
  logic [2:0] inter_pw_rec_buf;
  logic [3:0] inter_pw_rec_blk;
  logic [127:0] inter_pw_rec;
  logic [2:0] out_rd_lbuf;
  logic [3:0] out_rd_lblk;
  wire [255:0] pool_rd_llev;
  logic [2:0] out_rd_cbuf;
  logic [2:0] out_rd_cblk;
  wire [255:0] pool_rd_clev;
  wire [255:0] pool_rd_ldc;
  wire [127:0] pool_rd_cdc;
  logic [2:0] out_px_lbuf;
  logic [3:0] out_px_row;
  wire [127:0] pool_px_lrow;
  logic [2:0] out_px_cbuf;
  logic [2:0] out_px_crow;
  wire [127:0] pool_px_crow;

  wire cost_h_valid;
  logic out_h_ready;
  wire [1:0] cost_h_qid;
  wire [127:0] cost_h_hdr;
  wire [127:0] cost_h_modes;
  wire [127:0] cost_h_nz;
  wire [127:0] cost_h_mv;
  wire [127:0] cost_h_mvd;
  wire cost_h_i16;
  wire [2:0] cost_h_lbuf;
  wire [2:0] cost_h_cbuf;
  wire cost_perf_done;
  wire [15:0] cost_perf_cycles;
  logic [127:0] src_blocks[16];
  logic [3:0] spp_m1[16];
  logic [3:0] spp_m2[16];
  logic spp_has2[16];
  logic [10:0] spp_c1[16];
  logic [10:0] spp_c2[16];

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  tq_cost u_cost (
      .clk               (clk),
      .rst_n             (rst_n),
      .instance_id       (instance_id),
      .pre_s2_valid      (pre_s2_valid),
      .pre_s2_qid        (pre_s2_qid),
      .pre_s2_ncand      (pre_s2_ncand),
      .pre_s2_flags      (pre_s2_flags),
      .pre_s2_abort      (pre_s2_abort),
      .cost_s2_release   (cost_s2_release),
      .cost_s2_drop      (cost_s2_drop),
      .cost_src_blk      (cost_src_blk),
      .pre_src_l         (pre_src_l),
      .ws_qp_y           (ws_qp_y),
      .ws_mf             (ws_mf),
      .ws_ls             (ws_ls),
      .ws_lambda         (ws_lambda),
      .ws_token          (ws_token),
      .ws_level          (ws_level),
      .ws_last           (ws_last),
      .ws_round_intra    (ws_round_intra),
      .ws_modebits0      (ws_modebits0),
      .ws_thr0           (ws_thr0),
      .ws_thr1           (ws_thr1),
      .ws_thr2           (ws_thr2),
      .ws_policy         (ws_policy),
      .ws_ptype          (ws_ptype),
      .ws_stream         (ws_stream),
      .ws_tag            (ws_tag),
      .ws_mbx            (ws_mbx),
      .ws_mby            (ws_mby),
      .ws_slice          (ws_slice),
      .ws_gen            (ws_gen),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_top_kind      (nbr_top_kind),
      .nbr_left_kind     (nbr_left_kind),
      .nbr_top_i4mode    (nbr_top_i4mode),
      .nbr_left_i4mode   (nbr_left_i4mode),
      .nbr_top_nz        (nbr_top_nz),
      .nbr_left_nz       (nbr_left_nz),
      .nbr_wb_busy       (nbr_wb_busy),
      .cost_spp_blk      (cost_spp_blk),
      .pre_spp_m1        (pre_spp_m1),
      .pre_spp_m2        (pre_spp_m2),
      .pre_spp_has2      (pre_spp_has2),
      .pre_spp_c1        (pre_spp_c1),
      .pre_spp_c2        (pre_spp_c2),
      .cost_wb_valid     (cost_wb_valid),
      .cost_wb_i4mode    (cost_wb_i4mode),
      .cost_wb_nz        (cost_wb_nz),
      .cost_wb_nz_cb     (cost_wb_nz_cb),
      .cost_wb_nz_cr     (cost_wb_nz_cr),
      .cost_wb_mv        (cost_wb_mv),
      .cost_wb_kind      (cost_wb_kind),
      .cost_mb_start     (cost_mb_start),
      .ipred_ready       (ipred_ready),
      .cost_ipl_valid    (cost_ipl_valid),
      .cost_ipl_i16      (cost_ipl_i16),
      .cost_ipl_mode     (cost_ipl_mode),
      .cost_ipl_blk      (cost_ipl_blk),
      .ipred_l_pred      (ipred_l_pred),
      .cost_ip_commit    (cost_ip_commit),
      .cost_ip_commit_blk(cost_ip_commit_blk),
      .cost_ip_commit_rec(cost_ip_commit_rec),
      .inter_done        (inter_done),
      .inter_c_cost      (inter_c_cost),
      .inter_c_mode      (inter_c_mode),
      .inter_c_buf       (inter_c_buf),
      .inter_c_nz        (inter_c_nz),
      .inter_c_cbp       (inter_c_cbp),
      .inter_p_valid     (1'b0),
      .inter_p_cost      (32'd0),
      .inter_p_type      (3'd0),
      .inter_p_cidx      (2'd0),
      .inter_p_lbuf      (3'd0),
      .inter_p_cbuf      (3'd0),
      .inter_p_nz        (80'd0),
      .inter_p_c_nz      (40'd0),
      .inter_p_cbp       (6'd0),
      .inter_p_mv        (112'd0),
      .inter_p_mvd       (120'd0),
      .cost_mb_pick      (cost_mb_pick),
      .cost_mb_intra     (cost_mb_intra),
      .cost_mb_abort     (cost_mb_abort),
      .cost_mb_drop      (cost_mb_drop),
      .pool_la_valid     (pool_la_valid),
      .pool_la_id        (pool_la_id),
      .cost_la_take      (cost_la_take),
      .cost_lfree        (cost_lfree),
      .cost_pw_lev_en    (cost_pw_lev_en),
      .cost_pw_lev_buf   (cost_pw_lev_buf),
      .cost_pw_lev_blk   (cost_pw_lev_blk),
      .cost_pw_lev       (cost_pw_lev),
      .cost_pw_rec_en    (cost_pw_rec_en),
      .cost_pw_rec_buf   (cost_pw_rec_buf),
      .cost_pw_rec_blk   (cost_pw_rec_blk),
      .cost_pw_rec       (cost_pw_rec),
      .cost_pw_dc_en     (cost_pw_dc_en),
      .cost_pw_dc_buf    (cost_pw_dc_buf),
      .cost_pw_dc        (cost_pw_dc),
      .cost_wb_lbuf      (cost_wb_lbuf),
      .cost_wb_cbuf      (cost_wb_cbuf),
      .cost_h_valid      (cost_h_valid),
      .out_h_ready       (out_h_ready),
      .cost_h_qid        (cost_h_qid),
      .cost_h_hdr        (cost_h_hdr),
      .cost_h_modes      (cost_h_modes),
      .cost_h_nz         (cost_h_nz),
      .cost_h_mv         (cost_h_mv),
      .cost_h_mvd        (cost_h_mvd),
      .cost_h_i16        (cost_h_i16),
      .cost_h_lbuf       (cost_h_lbuf),
      .cost_h_cbuf       (cost_h_cbuf),
      .cost_perf_done    (cost_perf_done),
      .cost_perf_cycles  (cost_perf_cycles)
  );

  tq_ipred u_ipred (
      .clk               (clk),
      .rst_n             (rst_n),
      .cost_mb_start     (cost_mb_start),
      .nbr_avail         (nbr_avail),
      .nbr_top_y         (nbr_top_y),
      .nbr_topright_y    (nbr_topright_y),
      .nbr_topleft_y     (nbr_topleft_y),
      .nbr_left_y        (nbr_left_y),
      .nbr_top_cb        (nbr_top_cb),
      .nbr_top_cr        (nbr_top_cr),
      .nbr_left_cb       (nbr_left_cb),
      .nbr_left_cr       (nbr_left_cr),
      .nbr_topleft_cb    (nbr_topleft_cb),
      .nbr_topleft_cr    (nbr_topleft_cr),
      .ipred_ready       (ipred_ready),
      .cost_ipl_valid    (cost_ipl_valid),
      .cost_ipl_i16      (cost_ipl_i16),
      .cost_ipl_mode     (cost_ipl_mode),
      .cost_ipl_blk      (cost_ipl_blk),
      .ipred_l_valid     (ipred_l_valid),
      .ipred_l_pred      (ipred_l_pred),
      .cost_ip_commit    (cost_ip_commit),
      .cost_ip_commit_blk(cost_ip_commit_blk),
      .cost_ip_commit_rec(cost_ip_commit_rec),
      .inter_ipc_valid   (1'b0),
      .inter_ipc_mode    (2'd0),
      .inter_ipc_blk     (3'd0),
      .ipred_c_valid     (ipred_c_valid),
      .ipred_c_pred      (ipred_c_pred)
  );

  tq_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_la_valid      (pool_la_valid),
      .pool_la_id         (pool_la_id),
      .cost_la_take       (cost_la_take),
      .pool_lb_valid      (pool_lb_valid),
      .pool_lb_id         (pool_lb_id),
      .inter_lb_take      (1'b0),
      .pool_cb_valid      (pool_cb_valid),
      .pool_cb_id         (pool_cb_id),
      .inter_cb_take      (inter_cb_take),
      .cost_lfree         (cost_lfree),
      .inter_lfree        (8'd0),
      .inter_cfree        (inter_cfree),
      .out_lfree          (out_lfree),
      .out_cfree          (out_cfree),
      .cost_pw_lev_en     (cost_pw_lev_en),
      .cost_pw_lev_buf    (cost_pw_lev_buf),
      .cost_pw_lev_blk    (cost_pw_lev_blk),
      .cost_pw_lev        (cost_pw_lev),
      .cost_pw_rec_en     (cost_pw_rec_en),
      .cost_pw_rec_buf    (cost_pw_rec_buf),
      .cost_pw_rec_blk    (cost_pw_rec_blk),
      .cost_pw_rec        (cost_pw_rec),
      .cost_pw_dc_en      (cost_pw_dc_en),
      .cost_pw_dc_buf     (cost_pw_dc_buf),
      .cost_pw_dc         (cost_pw_dc),
      .inter_pw_lev_en    (1'b0),
      .inter_pw_lev_chroma(1'b0),
      .inter_pw_lev_buf   (3'd0),
      .inter_pw_lev_blk   (4'd0),
      .inter_pw_lev       (256'd0),
      .inter_pw_rec_en    (inter_pw_rec_en),
      .inter_pw_rec_chroma(1'b1),
      .inter_pw_rec_buf   (inter_pw_rec_buf),
      .inter_pw_rec_blk   (inter_pw_rec_blk),
      .inter_pw_rec       (inter_pw_rec),
      .inter_pw_dc_en     (1'b0),
      .inter_pw_dc_comp   (1'b0),
      .inter_pw_dc_buf    (3'd0),
      .inter_pw_dc        (64'd0),
      .out_rd_lbuf        (out_rd_lbuf),
      .out_rd_lblk        (out_rd_lblk),
      .pool_rd_llev       (pool_rd_llev),
      .out_rd_cbuf        (out_rd_cbuf),
      .out_rd_cblk        (out_rd_cblk),
      .pool_rd_clev       (pool_rd_clev),
      .pool_rd_ldc        (pool_rd_ldc),
      .pool_rd_cdc        (pool_rd_cdc),
      .out_px_lbuf        (out_px_lbuf),
      .out_px_row         (out_px_row),
      .pool_px_lrow       (pool_px_lrow),
      .out_px_cbuf        (out_px_cbuf),
      .out_px_crow        (out_px_crow),
      .pool_px_crow       (pool_px_crow),
      .cost_wb_lbuf       (cost_wb_lbuf),
      .cost_wb_cbuf       (cost_wb_cbuf),
      .pool_wb_bottom_y   (pool_wb_bottom_y),
      .pool_wb_right_y    (pool_wb_right_y),
      .pool_wb_bottom_cb  (pool_wb_bottom_cb),
      .pool_wb_bottom_cr  (pool_wb_bottom_cr),
      .pool_wb_right_cb   (pool_wb_right_cb),
      .pool_wb_right_cr   (pool_wb_right_cr)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic fail(input string what);
    failed++;
    $error("tb_cost_seq: %s", what);
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_cost_seq: mismatch");
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else fail(what);
  endtask

  // ---------------------------------------------------------------------------
  // Packing helpers
  // ---------------------------------------------------------------------------
  function automatic bit [127:0] pack_pixels(input int value[16]);
    bit [127:0] word = '0;
    for (int i = 0; i < 16; i++) word[8*i+:8] = value[i][7:0];
    return word;
  endfunction

  function automatic bit [255:0] pack_levels(input int value[16]);
    bit [255:0] word = '0;
    for (int i = 0; i < 16; i++) word[16*i+:16] = value[i][15:0];
    return word;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // sample rows of a plane: 0 random, 1 smooth, 2 flat, 3 checkerboard, 4 steep ramp
  function automatic void fill_plane(input int style, input int count, input int stride,
                                     ref int plane[256]);
    int base = rand_range(0, 255);
    int slope_x = rand_range(-6, 6);
    int slope_y = rand_range(-6, 6);
    int steep = rand_range(16, 40) * (rand_range(0, 1) ? 1 : -1);
    for (int i = 0; i < count; i++) begin
      int x = i % stride;
      int y = i / stride;
      case (style)
        0: plane[i] = rand_range(0, 255);
        1: plane[i] = clip(0, 255, base + slope_x * x + slope_y * y + rand_range(-2, 2));
        2: plane[i] = base;
        3: plane[i] = ((x + y + base) % 2 == 0) ? 0 : 255;
        default: plane[i] = clip(0, 255, base + steep * (x - y));
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference from the model's functions
  // ---------------------------------------------------------------------------
  function automatic longint unsigned ref_lr(seq_mb m, int rate);
    return lambda_rate(m.cfg.lambda[m.qp], sat_rate(rate));
  endfunction

  function automatic int ref_luma_ctx(seq_mb m, int raster, int nz[16]);
    int bx = raster % 4;
    int by = raster / 4;
    bit a_ok = (bx > 0) || m.av[AV_LEFT];
    bit b_ok = (by > 0) || m.av[AV_TOP];
    int na = (bx > 0) ? nz[raster-1] : m.left_nz[by];
    int nb = (by > 0) ? nz[raster-4] : m.top_nz[bx];
    return context_class(a_ok, na, b_ok, nb);
  endfunction

  // I4 mode of the block at x4, y4 for the most probable mode, -1 unavailable
  function automatic int ref_nb_mode(seq_mb m, int x4, int y4, int mode[16]);
    if (x4 >= 0 && y4 >= 0) return mode[4*y4+x4];
    if (x4 < 0) begin
      if (!m.av[AV_LEFT]) return -1;
      return (m.left_kind != NK_I4) ? 2 : m.left_mode[y4];
    end
    if (!m.av[AV_TOP]) return -1;
    return (m.top_kind != NK_I4) ? 2 : m.top_mode[x4];
  endfunction

  function automatic void ref_tables(seq_mb m, output int mf[16], output int ls[16]);
    for (int i = 0; i < 16; i++) begin
      mf[i] = m.cfg.mf[0][m.qp%6][i];
      ls[i] = m.cfg.ls(0, m.qp, i);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pruned-policy reference, written from the algorithm chapter
  // ---------------------------------------------------------------------------
  // SPP cost of one mode over source pixels a..p, raster order
  function automatic int spp_cost(input int s[16], input int mode);
    int a = s[0], b = s[1], c = s[2], d = s[3], e = s[4], f = s[5], g = s[6], h = s[7];
    int i = s[8], j = s[9], k = s[10], l = s[11], mm = s[12], n = s[13], o = s[14], p = s[15];
    case (mode)
      0: return abs_int(a - mm) + abs_int(b - n) + abs_int(c - o) + abs_int(d - p) +
                abs_int(e - mm) + abs_int(d - l);
      1: return abs_int(a - d) + abs_int(e - h) + abs_int(i - l) + abs_int(mm - p) +
                abs_int(b - d) + abs_int(mm - o);
      2: return abs_int(a - p) + abs_int(d - mm) + abs_int(f - p) + abs_int(g - mm) +
                abs_int(e - l) + abs_int(h - i);
      3: return abs_int(d - mm) + abs_int(c - i) + abs_int(h - n) + abs_int(j - d) +
                abs_int(g - mm);
      4: return abs_int(a - p) + abs_int(b - l) + abs_int(e - o) + abs_int(f - p) +
                abs_int(a - k);
      5: return abs_int(a - j) + abs_int(e - n) + abs_int(b - k) + abs_int(f - o) +
                abs_int(c - l) + abs_int(g - p);
      6: return abs_int(a - g) + abs_int(b - h) + abs_int(e - k) + abs_int(f - l) +
                abs_int(i - o) + abs_int(j - p);
      7: return abs_int(b - i) + abs_int(f - mm) + abs_int(c - j) + abs_int(g - n) +
                abs_int(d - k) + abs_int(h - n);
      default: return abs_int(d - f) + abs_int(c - e) + abs_int(h - j) + abs_int(g - i) +
                abs_int(l - n) + abs_int(k - mm);
    endcase
  endfunction

  // Mode availability of a block with every earlier block of the MB counted as coded
  function automatic int block_av(seq_mb m, int raster);
    int bx = raster % 4;
    int by = raster / 4;
    int av = 0;
    av[AV_LEFT] = (bx > 0) || m.av[AV_LEFT];
    av[AV_TOP] = (by > 0) || m.av[AV_TOP];
    if (bx > 0 && by > 0) av[AV_TOPLEFT] = 1;
    else if (bx > 0) av[AV_TOPLEFT] = m.av[AV_TOP];
    else if (by > 0) av[AV_TOPLEFT] = m.av[AV_LEFT];
    else av[AV_TOPLEFT] = m.av[AV_TOPLEFT];
    return av;
  endfunction

  function automatic void ref_spp(seq_mb m);
    for (int raster = 0; raster < 16; raster++) begin
      int src[16];
      int av = block_av(m, raster);
      int best = -1, second = -1;
      int cost[9];
      take_block(m.src, 16, raster, src);
      for (int mode = 0; mode < 9; mode++) begin
        cost[mode] = spp_cost(src, mode);
        if (!i4_mode_ok(mode, av)) continue;
        if (best < 0 || cost[mode] < cost[best]) begin
          second = best;
          best   = mode;
        end else if (second < 0 || cost[mode] < cost[second]) begin
          second = mode;
        end
      end
      m.spp_m1[raster]   = best;
      m.spp_c1[raster]   = cost[best];
      m.spp_has2[raster] = (second >= 0);
      m.spp_m2[raster]   = (second >= 0) ? second : 0;
      m.spp_c2[raster]   = (second >= 0) ? cost[second] : 0;
    end
  endfunction

  // Position in the circular direction order 8, 1, 6, 4, 5, 0, 7, 3
  function automatic bit modes_adjacent(int a, int b);
    int order[8] = '{8, 1, 6, 4, 5, 0, 7, 3};
    int pa = -1, pb = -1;
    for (int i = 0; i < 8; i++) begin
      if (order[i] == a) pa = i;
      if (order[i] == b) pb = i;
    end
    return pa >= 0 && pb >= 0 && ((pa - pb + 8) % 8 == 1 || (pb - pa + 8) % 8 == 1);
  endfunction

  // Neighbor 4x4 mode before the DC substitution, -1 for none
  function automatic int ref_raw_mode(seq_mb m, int x4, int y4, int mode[16]);
    if (x4 >= 0 && y4 >= 0) return mode[4*y4+x4];
    if (x4 < 0) return (m.av[AV_LEFT] && m.left_kind == NK_I4) ? m.left_mode[y4] : -1;
    return (m.av[AV_TOP] && m.top_kind == NK_I4) ? m.top_mode[x4] : -1;
  endfunction

  int rule_hits[8] = '{default: 0};

  // Candidate mask of one block under Table 5
  function automatic int ref_list(seq_mb m, int raster, int top[8], int left[4], int topleft,
                                  int av, int mpm);
    int bx = raster % 4;
    int by = raster / 4;
    bit have_top = av[AV_TOP];
    bit have_left = av[AV_LEFT];
    bit have_all = have_top && have_left && av[AV_TOPLEFT];
    int sh = abs_int(top[0] - top[1]) + abs_int(top[1] - top[2]) + abs_int(top[2] - top[3]);
    int sv = abs_int(left[0] - left[1]) + abs_int(left[1] - left[2]) + abs_int(left[2] - left[3]);
    int sc = abs_int(topleft - top[0]) + abs_int(topleft - left[0]);
    int s = (have_top ? sh : 0) + (have_left ? sv : 0) + (have_all ? sc : 0);
    int n = (have_top ? 3 : 0) + (have_left ? 3 : 0) + (have_all ? 2 : 0);
    int t_mad = m.thr[0] & 'hFFFF;
    int t_madh = (m.thr[0] >> 16) & 'hFFFF;
    int t_madv = m.thr[1] & 'hFFFF;
    int t_close = (m.thr[1] >> 16) & 'hFFFF;
    int m1 = m.spp_m1[raster];
    int m2 = m.spp_m2[raster];
    int ma = ref_raw_mode(m, bx - 1, by, m.i4_mode);
    int mb = ref_raw_mode(m, bx, by - 1, m.i4_mode);
    int p = i4_mode_ok(mpm, av) ? mpm : 2;
    int avail_count = 0;
    for (int mode = 0; mode < 9; mode++) avail_count += i4_mode_ok(mode, av);
    if (avail_count == 1) begin
      rule_hits[1]++;
      return 1 << 2;
    end
    if (n > 0 && s < t_mad * n) begin
      rule_hits[2]++;
      return 1 << m1;
    end
    if (have_top && sh < 3 * t_madh && (m1 == 0 || m1 == 3 || m1 == 7)) begin
      rule_hits[3]++;
      return 1 << m1;
    end
    if (have_left && sv < 3 * t_madv && (m1 == 1 || m1 == 8)) begin
      rule_hits[4]++;
      return 1 << m1;
    end
    if (m.thr[2][1] && ((ma >= 0 && ma == m1) || (mb >= 0 && mb == m1))) begin
      rule_hits[5]++;
      return 1 << m1;
    end
    if (m.spp_has2[raster] && m.spp_c2[raster] - m.spp_c1[raster] < t_close &&
        modes_adjacent(m1, m2)) begin
      rule_hits[6]++;
      return 1 << m1;
    end
    rule_hits[7]++;
    return (1 << m1) | (m.spp_has2[raster] ? (1 << m2) : 0) | (1 << p);
  endfunction

  // 16x16 SATD of one I16 prediction
  function automatic int ref_satd(seq_mb m, input int pred[256]);
    int dc[16], u[16];
    int total = 0;
    for (int raster = 0; raster < 16; raster++) begin
      int src[16], pb[16], r[16], t[16];
      take_block(m.src, 16, raster, src);
      take_block(pred, 16, raster, pb);
      for (int i = 0; i < 16; i++) r[i] = src[i] - pb[i];
      hadamard4x4(r, t);
      for (int i = 1; i < 16; i++) total += abs_int(t[i]);
      dc[raster] = t[0] >>> 2;
    end
    hadamard4x4(dc, u);
    for (int i = 0; i < 16; i++) total += abs_int(u[i]);
    return total;
  endfunction

  function automatic void ref_i4(seq_mb m);
    int mf[16], ls[16];
    longint unsigned total = 0;
    ref_tables(m, mf, ls);
    for (int i = 0; i < 16; i++) begin
      m.i4_mode[i] = 2;
      m.i4_nz[i]   = 0;
    end
    for (int i = 0; i < 256; i++) m.i4_rec[i] = 0;
    for (int i = 0; i < 16; i++) m.i4_mask[i] = 0;
    m.i4_blocks = 0;
    m.i4_cut = 0;

    for (int blk = 0; blk < 16; blk++) begin
      int raster = BLK_RASTER[blk];
      int bx = raster % 4;
      int by = raster / 4;
      int top[8], left[4], topleft, av;
      int src[16];
      int mode_a, mode_b, mpm;
      longint unsigned best_cost = 0;
      int best_mode = -1;
      int best_lev[16], best_rec[16];
      int best_nz = 0;

      i4_neighbors(m.top, m.left, m.topleft, m.av, m.i4_rec, blk, top, left, topleft, av);
      take_block(m.src, 16, raster, src);
      mode_a = ref_nb_mode(m, bx - 1, by, m.i4_mode);
      mode_b = ref_nb_mode(m, bx, by - 1, m.i4_mode);
      if (mode_a < 0 || mode_b < 0) mpm = 2;
      else mpm = (mode_a < mode_b) ? mode_a : mode_b;
      if (m.pruned) m.i4_mask[blk] = ref_list(m, raster, top, left, topleft, av, mpm);
      else for (int mode = 0; mode < 9; mode++) if (i4_mode_ok(mode, av)) m.i4_mask[blk] |= 1 << mode;

      for (int mode = 0; mode < 9; mode++) begin
        int pred[16], lev[16], rec[16], nz[16];
        int rate;
        longint unsigned cost;
        if (!m.i4_mask[blk][mode]) continue;
        pred_i4(mode, top, left, topleft, av, pred);
        tqr_block(src, pred, mf, ls, m.qp, m.cfg.round_intra, 1'b0, 0, lev, rec);
        nz = m.i4_nz;
        nz[raster] = total_coeff(lev, 2);
        rate = block_rate(lev, 2, ref_luma_ctx(m, raster, nz), m.cfg) +
            ((mode == mpm) ? m.cfg.bits_i4_mpm : m.cfg.bits_i4_rem);
        cost = sat_cost(block_ssd(src, rec) + ref_lr(m, rate));
        if (best_mode < 0 || cost < best_cost) begin
          best_mode = mode;
          best_cost = cost;
          best_lev  = lev;
          best_rec  = rec;
          best_nz   = nz[raster];
        end
      end

      m.i4_mode[raster] = best_mode;
      m.i4_mpm[raster]  = (best_mode == mpm);
      m.i4_rem[raster]  = (best_mode == mpm) ? 0 : (best_mode < mpm) ? best_mode : best_mode - 1;
      m.i4_lev[raster]  = best_lev;
      m.i4_nz[raster]   = best_nz;
      put_block(m.i4_rec, 16, raster, best_rec);
      total = sat_cost(total + best_cost);
      m.i4_blocks++;
      // early termination against the chosen I16 mode's luma cost
      if (m.pruned && m.thr[2][0] &&
          sat_cost(total + ref_lr(m, m.cfg.bits_mb_i4)) > m.i16_cost[m.i16_best]) begin
        m.i4_cut = 1;
        break;
      end
    end
    m.i4_cost = sat_cost(total + ref_lr(m, m.cfg.bits_mb_i4));
  endfunction

  function automatic void ref_i16(seq_mb m);
    int mf[16], ls[16];
    int top[16];
    int satd_best;
    ref_tables(m, mf, ls);
    for (int i = 0; i < 16; i++) top[i] = m.top[i];
    m.i16_mask = 0;
    m.i16_best = -1;

    // the pruned policy runs RD on the least-SATD mode alone
    for (int mode = 0; mode < 4; mode++) begin
      int pred[256];
      m.i16_satd[mode] = 0;
      if (!i16_mode_ok(mode, m.av)) continue;
      m.i16_mask |= 1 << mode;
      pred_i16(mode, top, m.left, m.topleft, m.av, pred);
      m.i16_satd[mode] = ref_satd(m, pred);
    end
    satd_best = -1;
    for (int mode = 0; mode < 4; mode++)
    if (m.i16_mask[mode] && (satd_best < 0 || m.i16_satd[mode] < m.i16_satd[satd_best]))
      satd_best = mode;

    for (int mode = 0; mode < 4; mode++) begin
      int pred[256];
      int dc_in[16], dc_lev[16], dc_out[16];
      int lev[16][16], rec[256], nz[16];
      int rate, ssd;
      if (!m.i16_mask[mode] || (m.pruned && mode != satd_best)) continue;
      pred_i16(mode, top, m.left, m.topleft, m.av, pred);
      for (int raster = 0; raster < 16; raster++) begin
        int src[16], pb[16];
        take_block(m.src, 16, raster, src);
        take_block(pred, 16, raster, pb);
        dc_in[raster] = block_dc(src, pb);
      end
      // block_dc is W[0] of the forward core transform
      luma_dc(dc_in, mf[0], ls[0], m.qp, m.cfg.round_intra, dc_lev, dc_out);
      for (int i = 0; i < 256; i++) rec[i] = 0;
      for (int raster = 0; raster < 16; raster++) begin
        int src[16], pb[16], blk_lev[16], blk_rec[16];
        take_block(m.src, 16, raster, src);
        take_block(pred, 16, raster, pb);
        tqr_block(src, pb, mf, ls, m.qp, m.cfg.round_intra, 1'b1, dc_out[raster], blk_lev, blk_rec);
        lev[raster] = blk_lev;
        nz[raster]  = total_coeff(blk_lev, 1);
        put_block(rec, 16, raster, blk_rec);
      end
      rate = block_rate(
          dc_lev, 0, context_class(m.av[AV_LEFT], m.left_nz[0], m.av[AV_TOP], m.top_nz[0]), m.cfg);
      for (int raster = 0; raster < 16; raster++)
      rate += block_rate(lev[raster], 1, ref_luma_ctx(m, raster, nz), m.cfg);
      rate += m.cfg.bits_mb_i16;
      ssd = 0;
      for (int i = 0; i < 256; i++) ssd += (m.src[i] - rec[i]) * (m.src[i] - rec[i]);
      m.i16_cost[mode] = sat_cost(ssd + ref_lr(m, rate));
      if (m.i16_best < 0 || m.i16_cost[mode] < m.i16_cost[m.i16_best]) begin
        m.i16_best = mode;
        m.i16_lev  = lev;
        m.i16_dc   = dc_lev;
        m.i16_rec  = rec;
        m.i16_nz   = nz;
      end
    end
  endfunction

  function automatic void ref_decide(seq_mb m);
    longint unsigned i4_total = sat_cost(m.i4_cost + m.c_cost);
    longint unsigned i16_total = sat_cost(m.i16_cost[m.i16_best] + m.c_cost);
    int win_nz[16];
    m.win_type = (m.i4_cut || i16_total < i4_total) ? MB_I16 : MB_I4;
    m.win_cost = (m.win_type == MB_I16) ? i16_total : i4_total;
    if (m.win_type == MB_I16) win_nz = m.i16_nz;
    else win_nz = m.i4_nz;

    m.cbp = 0;
    for (int raster = 0; raster < 16; raster++)
    if (win_nz[raster] != 0) m.cbp |= 1 << (2 * (raster / 8) + (raster % 4) / 2);
    if (m.win_type == MB_I16 && m.cbp != 0) m.cbp = 'hF;
    m.cbp |= m.c_cbp << 4;

    m.hdr = '0;
    m.hdr[1:0] = 2'd0;
    m.hdr[4:2] = m.stream[2:0];
    m.hdr[8:5] = m.tag[3:0];
    m.hdr[16:9] = m.mbx[7:0];
    m.hdr[24:17] = m.mby[7:0];
    m.hdr[27:25] = instance_id;
    m.hdr[35:28] = m.gen[7:0];
    m.hdr[38:36] = m.win_type[2:0];
    m.hdr[44:39] = m.qp[5:0];
    m.hdr[45] = m.slice[0];
    m.hdr[46] = m.ptype[0];
    m.hdr[52:47] = m.cbp[5:0];
    m.hdr[54:53] = m.c_mode[1:0];
    m.hdr[56:55] = (m.win_type == MB_I16) ? m.i16_best[1:0] : 2'd0;
    m.hdr[63:57] = m.flags[6:0];
    m.hdr[103:72] = m.win_cost[31:0];

    m.modes = '0;
    if (m.win_type == MB_I4)
      for (int blk = 0; blk < 16; blk++) begin
        int raster = BLK_RASTER[blk];
        m.modes[4*blk+:4] = m.i4_mode[raster][3:0];
        m.modes[64+blk] = m.i4_mpm[raster];
        m.modes[80+3*blk+:3] = m.i4_rem[raster][2:0];
      end

    m.nz = '0;
    for (int blk = 0; blk < 16; blk++) m.nz[5*blk+:5] = win_nz[BLK_RASTER[blk]][4:0];
    for (int i = 0; i < 8; i++) m.nz[80+5*i+:5] = m.c_nz[i][4:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  tq_bank_cfg cfgs        [4];
  int         next_id = 0;
  seq_mb      last_made;

  function automatic seq_mb make_mb();
    seq_mb m = new();
    int plane[256];
    int style = rand_range(0, 9);
    int ctx_style;
    m.id = next_id++;
    m.variant = rand_range(0, 3);
    m.cfg = cfgs[m.variant];
    case (rand_range(
        0, 5
    ))
      0: m.qp = 0;
      1: m.qp = 51;
      default: m.qp = rand_range(0, 51);
    endcase

    // source
    style = (style < 4) ? 0 : (style < 7) ? 1 : (style < 9) ? 2 : rand_range(3, 4);
    fill_plane(style, 256, 16, plane);
    m.src = plane;

    // availability, with the picture corner and full interior weighted up
    case (rand_range(
        0, 5
    ))
      0: m.av = 0;
      1: m.av = 'hF;
      default: m.av = rand_range(0, 15);
    endcase

    // neighbor samples, garbage where unavailable
    ctx_style = (style == 0) ? rand_range(0, 4) : style;
    fill_plane(ctx_style, 64, 64, plane);
    for (int i = 0; i < 20; i++) m.top[i] = plane[i];
    for (int i = 0; i < 16; i++) m.left[i] = plane[20+i];
    m.topleft = plane[36];
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 8; i++) begin
        m.top_c[c][i]  = rand_range(0, 255);
        m.left_c[c][i] = rand_range(0, 255);
      end
      m.topleft_c[c] = rand_range(0, 255);
    end

    // neighbor column info
    m.top_kind = rand_range(0, 2);
    m.left_kind = rand_range(0, 2);
    m.topright_kind = rand_range(0, 2);
    m.topleft_kind = rand_range(0, 2);
    for (int i = 0; i < 4; i++) begin
      m.top_mode[i] = rand_range(0, 8);
      m.left_mode[i] = rand_range(0, 8);
      m.top_nz[i] = rand_range(0, 16);
      m.left_nz[i] = rand_range(0, 16);
    end
    for (int c = 0; c < 2; c++)
    for (int i = 0; i < 2; i++) begin
      m.top_nzc[c][i]  = rand_range(0, 15);
      m.left_nzc[c][i] = rand_range(0, 15);
    end

    // left context from the previous MB, as along a picture row
    if (last_made != null && rand_range(0, 2) == 0) begin
      seq_mb prev = last_made;
      bit i16 = (prev.win_type == MB_I16);
      m.av[AV_LEFT] = 1'b1;
      m.left_kind   = i16 ? NK_I16 : NK_I4;
      for (int y = 0; y < 16; y++) m.left[y] = i16 ? prev.i16_rec[16*y+15] : prev.i4_rec[16*y+15];
      for (int y = 0; y < 4; y++) begin
        m.left_mode[y] = i16 ? 2 : prev.i4_mode[4*y+3];
        m.left_nz[y]   = i16 ? prev.i16_nz[4*y+3] : prev.i4_nz[4*y+3];
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 8; y++) m.left_c[c][y] = prev.c_rec[c][8*y+7];
        for (int y = 0; y < 2; y++) m.left_nzc[c][y] = prev.c_nz[4*c+2*y+1];
      end
    end

    // descriptor
    m.stream = rand_range(0, 7);
    m.tag = rand_range(0, 15);
    m.mbx = rand_range(0, 255);
    m.mby = rand_range(0, 143);
    if (rand_range(0, 7) == 0) begin
      m.mbx = 0;
      m.mby = 0;
    end
    m.slice = (m.mbx == 0 && m.mby == 0) ? 1 : rand_range(0, 1);
    m.gen   = rand_range(0, 255);
    m.ptype = rand_range(0, 1);
    if (m.ptype == 1) m.flags = rand_range(0, 1) << FLAG_NOCAND;
    else m.flags = rand_range(0, 1) << FLAG_IGNORED;
    m.qid = rand_range(0, 3);

    // chroma result
    case (rand_range(
        0, 5
    ))
      0: m.c_cost = 0;
      1: m.c_cost = 64'hFFFF_FFFF - rand_range(0, 4096);
      default: m.c_cost = rand_range(0, 200000);
    endcase
    m.c_mode = rand_range(0, 3);
    for (int i = 0; i < 8; i++) m.c_nz[i] = rand_range(0, 15);
    m.c_cbp = rand_range(0, 2);
    for (int c = 0; c < 2; c++) for (int i = 0; i < 64; i++) m.c_rec[c][i] = rand_range(0, 255);

    // timing
    m.inter_delay = (rand_range(0, 3) == 0) ? rand_range(400, 1500) : rand_range(0, 60);
    m.extra_cbuf = rand_range(0, 1);
    m.out_delay = (rand_range(0, 3) == 0) ? rand_range(20, 200) : rand_range(0, 2);
    m.next_gap = (rand_range(0, 1) == 0) ? 0 : rand_range(1, 30);
    m.wb_busy = (rand_range(0, 1) == 0) ? rand_range(8, 40) : rand_range(1, 6);

    // policy and thresholds: small values so that every rule of the list fires
    m.pruned = (rand_range(0, 1) == 1);
    m.thr[0] = (rand_range(0, 12) << 16) | rand_range(0, 12);
    m.thr[1] = (rand_range(0, 40) << 16) | rand_range(0, 12);
    m.thr[2] = rand_range(0, 3);
    case (rand_range(
        0, 7
    ))
      // every exit off: the longest lists
      0: m.thr = '{0, 0, 0};
      // the recommended thresholds of the algorithm chapter
      1: m.thr = '{(2 << 16) | 2, (8 << 16) | 2, 3};
      2: m.thr[0] = 32'hFFFF_FFFF;
      default: ;
    endcase

    ref_spp(m);
    ref_i16(m);
    ref_i4(m);
    ref_decide(m);
    last_made = m;
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage-1 and neighbor stand-ins
  // ---------------------------------------------------------------------------
  seq_mb pending[$];
  seq_mb head;
  int    head_gap;

  task automatic drive_head(seq_mb m);
    int qpc[2];
    qpc[0] = m.cfg.qp_chroma(m.qp, 0);
    qpc[1] = m.cfg.qp_chroma(m.qp, 1);
    for (int list = 0; list < 6; list++) begin
      int q = (list % 3 == 0) ? m.qp : qpc[(list%3)-1];
      for (int i = 0; i < 16; i++) begin
        ws_mf[(16*list+i)*16+:16] <= m.cfg.mf[list][q%6][i][15:0];
        ws_ls[(16*list+i)*16+:16] <= m.cfg.ls(list, q, i) & 'hFFFF;
      end
    end
    for (int cat = 0; cat < 5; cat++) begin
      for (int ctx = 0; ctx < 4; ctx++)
      for (int tc = 0; tc < 17; tc++)
      ws_token[8*((cat*4+ctx)*17+tc)+:8] <= m.cfg.token[cat][ctx][tc][7:0];
      for (int i = 0; i < 16; i++) begin
        ws_level[8*(cat*16+i)+:8] <= m.cfg.level[cat][i][7:0];
        ws_last[8*(cat*16+i)+:8]  <= m.cfg.last[cat][i][7:0];
      end
    end
    ws_qp_y <= m.qp[5:0];
    ws_lambda <= m.cfg.lambda[m.qp][15:0];
    ws_round_intra <= m.cfg.round_intra[7:0];
    ws_modebits0 <= {
      m.cfg.bits_mb_i16[7:0], m.cfg.bits_mb_i4[7:0], m.cfg.bits_i4_rem[7:0], m.cfg.bits_i4_mpm[7:0]
    };
    ws_thr0 <= m.thr[0];
    ws_thr1 <= m.thr[1];
    ws_thr2 <= m.thr[2];
    ws_policy <= m.pruned;
    ws_ptype <= m.ptype[0];
    ws_stream <= m.stream[2:0];
    ws_tag <= m.tag[3:0];
    ws_mbx <= m.mbx[7:0];
    ws_mby <= m.mby[7:0];
    ws_slice <= m.slice[0];
    ws_gen <= m.gen[7:0];
    pre_s2_qid <= m.qid[1:0];
    pre_s2_flags <= m.flags[6:0];
    pre_s2_ncand <= 3'd0;
    for (int raster = 0; raster < 16; raster++) begin
      int block[16];
      take_block(m.src, 16, raster, block);
      src_blocks[raster] <= pack_pixels(block);
      spp_m1[raster] <= 4'(m.spp_m1[raster]);
      spp_m2[raster] <= 4'(m.spp_m2[raster]);
      spp_has2[raster] <= m.spp_has2[raster];
      spp_c1[raster] <= 11'(m.spp_c1[raster]);
      spp_c2[raster] <= 11'(m.spp_c2[raster]);
    end

    nbr_avail <= m.av[3:0];
    for (int i = 0; i < 16; i++) begin
      nbr_top_y[8*i+:8]  <= m.top[i][7:0];
      nbr_left_y[8*i+:8] <= m.left[i][7:0];
    end
    for (int i = 0; i < 4; i++) nbr_topright_y[8*i+:8] <= m.top[16+i][7:0];
    nbr_topleft_y <= m.topleft[7:0];
    for (int i = 0; i < 8; i++) begin
      nbr_top_cb[8*i+:8]  <= m.top_c[0][i][7:0];
      nbr_top_cr[8*i+:8]  <= m.top_c[1][i][7:0];
      nbr_left_cb[8*i+:8] <= m.left_c[0][i][7:0];
      nbr_left_cr[8*i+:8] <= m.left_c[1][i][7:0];
    end
    nbr_topleft_cb <= m.topleft_c[0][7:0];
    nbr_topleft_cr <= m.topleft_c[1][7:0];
    nbr_top_kind   <= m.top_kind[1:0];
    nbr_left_kind  <= m.left_kind[1:0];
    for (int i = 0; i < 4; i++) begin
      nbr_top_i4mode[4*i+:4] <= m.top_mode[i][3:0];
      nbr_left_i4mode[4*i+:4] <= m.left_mode[i][3:0];
      nbr_top_nz[5*i+:5] <= m.top_nz[i][4:0];
      nbr_left_nz[5*i+:5] <= m.left_nz[i][4:0];
    end
  endtask

  // source and ranking reads are combinational
  always @* pre_src_l = src_blocks[cost_src_blk];
  always @* begin
    pre_spp_m1   = spp_m1[cost_spp_blk];
    pre_spp_m2   = spp_m2[cost_spp_blk];
    pre_spp_has2 = spp_has2[cost_spp_blk];
    pre_spp_c1   = spp_c1[cost_spp_blk];
    pre_spp_c2   = spp_c2[cost_spp_blk];
  end

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  typedef enum int {
    INTER_IDLE,
    INTER_WAIT,
    INTER_TAKE,
    INTER_WRITE,
    INTER_DONE
  } inter_state_t;

  typedef enum int {
    POOL_IDLE,
    POOL_READ,
    POOL_FREE
  } pool_state_t;

  longint       cycle = 0;
  longint       last_progress = 0;
  int           retired = 0;
  int           busy_held = 0;
  int           won               [ 2];
  int           resets_in_mb = 0;
  int           longest = 0;
  int           longest_pruned = 0;
  int           luma_longest      [ 2] = '{0, 0};
  bit           luma_seen;
  int           pruned_mbs = 0;
  int           cut_mbs = 0;
  int           cut_last = 0;
  int           shortest = PERF_MAX;
  int           block_excess = -100;
  bit           trace = 0;

  seq_mb        active;
  longint       start_cycle;
  bit           started;
  bit           picked;
  bit           written;
  bit           perf_seen;
  bit           ready_seen;
  int           commit_next;
  longint       last_commit;
  int           list_gap_max = 0;
  longint       first_req         [16];
  int           req_mask          [16];
  int           req_count         [16];
  int           i16_req_mask;

  inter_state_t inter_state;
  seq_mb        inter_mb;
  int           inter_wait;
  int           inter_takes;
  int           inter_buf         [ 2];
  int           inter_blk;

  int           busy_left;
  int           out_wait;
  bit           out_armed;

  seq_mb        s3_mb             [ $];
  int           s3_lbuf           [ $];
  int           s3_cbuf           [ $];
  bit           s3_held_l         [ 8];
  pool_state_t  pool_state;
  seq_mb        pool_mb;
  int           pool_lbuf;
  int           pool_cbuf;
  int           pool_step;

  task automatic bench_reset();
    pre_s2_valid <= 1'b0;
    pre_s2_abort <= 1'b0;
    nbr_wb_busy <= 1'b0;
    inter_done <= 1'b0;
    inter_cb_take <= 1'b0;
    inter_cfree <= '0;
    inter_pw_rec_en <= 1'b0;
    out_h_ready <= 1'b0;
    out_lfree <= '0;
    out_cfree <= '0;
    head = null;
    head_gap = 0;
    active = null;
    started = 0;
    picked = 0;
    written = 0;
    perf_seen = 0;
    inter_state = INTER_IDLE;
    busy_left = 0;
    out_armed = 0;
    s3_mb.delete();
    s3_lbuf.delete();
    s3_cbuf.delete();
    for (int i = 0; i < 8; i++) s3_held_l[i] = 0;
    pool_state = POOL_IDLE;
  endtask

  initial begin
    ws_mf = '0;
    ws_ls = '0;
    ws_token = '0;
    ws_level = '0;
    ws_last = '0;
    ws_qp_y = '0;
    ws_lambda = '0;
    ws_round_intra = '0;
    ws_modebits0 = '0;
    {ws_thr0, ws_thr1, ws_thr2, ws_policy} = '0;
    {ws_ptype, ws_stream, ws_tag, ws_mbx, ws_mby, ws_slice, ws_gen} = '0;
    {pre_s2_qid, pre_s2_flags, pre_s2_ncand} = '0;
    {nbr_avail, nbr_top_y, nbr_topright_y, nbr_topleft_y, nbr_left_y} = '0;
    {nbr_top_cb, nbr_top_cr, nbr_left_cb, nbr_left_cr, nbr_topleft_cb, nbr_topleft_cr} = '0;
    {nbr_top_kind, nbr_left_kind, nbr_top_i4mode, nbr_left_i4mode, nbr_top_nz, nbr_left_nz} = '0;
    {inter_c_cost, inter_c_mode, inter_c_buf, inter_c_nz, inter_c_cbp} = '0;
    {inter_pw_rec_buf, inter_pw_rec_blk, inter_pw_rec} = '0;
    {out_rd_lbuf, out_rd_lblk, out_rd_cbuf, out_rd_cblk} = '0;
    {out_px_lbuf, out_px_row, out_px_cbuf, out_px_crow} = '0;
  end

  // ---------------------------------------------------------------------------
  // Per-cycle monitors and stand-ins
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bench_reset();
    end else begin
      cycle++;
      inter_cb_take <= 1'b0;
      inter_cfree <= '0;
      inter_pw_rec_en <= 1'b0;
      out_lfree <= '0;
      out_cfree <= '0;

      if (pre_s2_valid && !started && nbr_wb_busy && head != null) busy_held++;

      // stage-1 slot
      if (head == null && pending.size() > 0) begin
        if (head_gap > 0) head_gap--;
        else begin
          head = pending.pop_front();
          drive_head(head);
          pre_s2_valid <= 1'b1;
        end
      end

      // MB start
      if (cost_mb_start) begin
        if (trace) $display("%0d: start MB %0d", cycle, head.id);
        check(!started && head != null && pre_s2_valid, "cost_mb_start without a waiting MB");
        check(!nbr_wb_busy, "cost_mb_start while nbr_wb_busy");
        active = head;
        start_cycle = cycle;
        started = 1;
        picked = 0;
        written = 0;
        perf_seen = 0;
        ready_seen = 0;
        luma_seen = 0;
        commit_next = 0;
        i16_req_mask = 0;
        for (int i = 0; i < 16; i++) begin
          first_req[i] = -1;
          req_mask[i]  = 0;
          req_count[i] = 0;
        end
        inter_mb = head;
        inter_wait = head.inter_delay;
        inter_state = INTER_WAIT;
      end
      if (started && ipred_ready && !cost_mb_start) ready_seen = 1;

      // luma work of the MB, from its start to the end of both luma sequences (a
      // measurement only, read from the sequencer's done flags, which the previous
      // MB leaves set until the cycle after the start)
      if (started && !luma_seen && cycle > start_cycle + 2 && u_cost.i16_done && u_cost.i4_done)
      begin
        automatic int luma = int'(cycle - start_cycle);
        luma_seen = 1;
        if (luma > luma_longest[active.pruned]) luma_longest[active.pruned] = luma;
      end

      // luma requests
      if (cost_ipl_valid) begin
        automatic int mode = int'(cost_ipl_mode);
        automatic int blk = int'(cost_ipl_blk);
        if (trace)
          $display(
              "%0d: request i16 %b mode %b blk %b ready %b",
              cycle,
              cost_ipl_i16,
              cost_ipl_mode,
              cost_ipl_blk,
              ipred_ready
          );
        if (!started) fail("luma request outside an MB");
        check(ready_seen, "luma request before ipred_ready");
        if (cost_ipl_i16) begin
          check(mode < 4 && active.i16_mask[mode], $sformatf(
                "MB %0d: I16 request of unavailable mode %0d", active.id, mode));
          i16_req_mask |= 1 << mode;
        end else begin
          check(active.i4_mask[blk][mode], $sformatf(
                "MB %0d: I4 request of mode %0d, block %0d, outside the available or listed modes",
                active.id,
                mode,
                blk
                ));
          check(!req_mask[blk][mode], $sformatf(
                "MB %0d: I4 mode %0d of block %0d requested twice", active.id, mode, blk));
          if (first_req[blk] < 0) begin
            first_req[blk] = cycle;
            // a pruned list is formed at most 2 cycles after the previous commit,
            // and its first request follows one cycle later
            if (active.pruned && blk > 0) begin
              check(cycle - last_commit <= 3, $sformatf(
                    "MB %0d: block %0d requested %0d cycles after the previous commit",
                    active.id,
                    blk,
                    cycle - last_commit
                    ));
              if (cycle - last_commit > list_gap_max) list_gap_max = int'(cycle - last_commit);
            end
          end
          req_mask[blk] |= 1 << mode;
          req_count[blk]++;
        end
      end

      // I4 commits in luma4x4BlkIdx order
      if (cost_ip_commit) begin
        automatic int blk = int'(cost_ip_commit_blk);
        int raster;
        int rec[16];
        if (trace) $display("%0d: commit blk %0d", cycle, blk);
        if (!started || commit_next >= 16) fail("commit outside the I4 chain");
        raster = BLK_RASTER[commit_next];
        take_block(active.i4_rec, 16, raster, rec);
        check(blk == commit_next, $sformatf(
              "MB %0d: commit of block %0d, expected %0d", active.id, blk, commit_next));
        check(cost_ip_commit_rec == pack_pixels(rec), $sformatf(
              "MB %0d: commit reconstruction of block %0d", active.id, blk));
        check(req_mask[blk] == active.i4_mask[blk], $sformatf(
              "MB %0d: block %0d modes requested %03h, available %03h",
              active.id,
              blk,
              req_mask[blk],
              active.i4_mask[blk]
              ));
        check(cycle - first_req[blk] <= 16 + req_count[blk], $sformatf(
              "MB %0d: block %0d took %0d cycles for %0d modes",
              active.id,
              blk,
              cycle - first_req[blk],
              req_count[blk]
              ));
        if (cycle - first_req[blk] - req_count[blk] > block_excess)
          block_excess = int'(cycle - first_req[blk] - req_count[blk]);
        commit_next++;
        last_commit = cycle;
      end

      // inter stand-in
      case (inter_state)
        INTER_WAIT:
        if (inter_wait > 0) inter_wait--;
        else begin
          inter_state = INTER_TAKE;
          inter_takes = 0;
        end
        INTER_TAKE:
        if (inter_cb_take) begin
          // the pool took the buffer it offered in the cycle of the take
          inter_buf[inter_takes] = int'(pool_cb_id);
          inter_takes++;
          if (trace) $display("%0d: inter took chroma buffer %0d", cycle, pool_cb_id);
          if (inter_takes > inter_mb.extra_cbuf) begin
            inter_state = INTER_WRITE;
            inter_blk   = 0;
          end
        end else if (pool_cb_valid) inter_cb_take <= 1'b1;
        INTER_WRITE: begin
          automatic int comp = inter_blk / 4;
          automatic int b = inter_blk % 4;
          int block[16];
          for (int y = 0; y < 4; y++)
          for (int x = 0; x < 4; x++) block[4*y+x] = inter_mb.c_rec[comp][8*(4*(b/2)+y)+4*(b%2)+x];
          inter_pw_rec_en <= 1'b1;
          inter_pw_rec_buf <= inter_buf[inter_takes-1][2:0];
          inter_pw_rec_blk <= inter_blk[3:0];
          inter_pw_rec <= pack_pixels(block);
          inter_blk++;
          if (inter_blk == 8) inter_state = INTER_DONE;
        end
        INTER_DONE:
        if (!inter_done) begin
          inter_done   <= 1'b1;
          inter_c_cost <= inter_mb.c_cost[31:0];
          inter_c_mode <= inter_mb.c_mode[1:0];
          inter_c_buf  <= inter_buf[inter_takes-1][2:0];
          inter_mb.c_buf = inter_buf[inter_takes-1];
          for (int i = 0; i < 8; i++) inter_c_nz[5*i+:5] <= inter_mb.c_nz[i][4:0];
          inter_c_cbp <= inter_mb.c_cbp[1:0];
        end
        default: ;
      endcase

      // MB decision
      if (cost_mb_pick) begin
        if (!started) fail("cost_mb_pick outside an MB");
        check(started && !picked && inter_done && inter_state == INTER_DONE,
              "cost_mb_pick before inter_done");
        check(cost_mb_intra, $sformatf("MB %0d: decided inter without a candidate", active.id));
        picked = 1;
        inter_done <= 1'b0;
        if (inter_takes > 1) inter_cfree <= 8'd1 << inter_buf[0];
        inter_state = INTER_IDLE;
      end

      // write-back
      if (cost_wb_valid) begin
        automatic seq_mb m = active;
        automatic bit [127:0] bottom = '0;
        automatic bit [127:0] right = '0;
        bit [63:0] bottom_c[2];
        bit [63:0] right_c[2];
        automatic bit [63:0] modes = '0;
        automatic bit [79:0] nz = '0;
        bit [19:0] nz_c[2];
        int win_rec[256];
        if (m.win_type == MB_I16) win_rec = m.i16_rec;
        else win_rec = m.i4_rec;
        if (!picked || written) fail("write-back outside its MB");
        for (int i = 0; i < 16; i++) begin
          bottom[8*i+:8] = win_rec[16*15+i][7:0];
          right[8*i+:8] = win_rec[16*i+15][7:0];
          modes[4*i+:4] = (m.win_type == MB_I4) ? m.i4_mode[i][3:0] : 4'd2;
          nz[5*i+:5] = (m.win_type == MB_I16) ? m.i16_nz[i][4:0] : m.i4_nz[i][4:0];
        end
        for (int c = 0; c < 2; c++) begin
          for (int i = 0; i < 8; i++) begin
            bottom_c[c][8*i+:8] = m.c_rec[c][8*7+i][7:0];
            right_c[c][8*i+:8]  = m.c_rec[c][8*i+7][7:0];
          end
          for (int i = 0; i < 4; i++) nz_c[c][5*i+:5] = m.c_nz[4*c+i][4:0];
        end
        check(pool_wb_bottom_y == bottom, $sformatf("MB %0d: write-back bottom row", m.id));
        check(pool_wb_right_y == right, $sformatf("MB %0d: write-back right column", m.id));
        check(pool_wb_bottom_cb == bottom_c[0] && pool_wb_bottom_cr == bottom_c[1], $sformatf(
              "MB %0d: write-back chroma bottom rows", m.id));
        check(pool_wb_right_cb == right_c[0] && pool_wb_right_cr == right_c[1], $sformatf(
              "MB %0d: write-back chroma right columns", m.id));
        check(cost_wb_i4mode == modes, $sformatf("MB %0d: write-back I4 modes", m.id));
        check(cost_wb_nz == nz, $sformatf("MB %0d: write-back luma counts", m.id));
        check(cost_wb_nz_cb == nz_c[0] && cost_wb_nz_cr == nz_c[1], $sformatf(
              "MB %0d: write-back chroma counts", m.id));
        check(cost_wb_mv == '0, $sformatf("MB %0d: write-back MVs of an intra MB", m.id));
        check(cost_wb_kind == ((m.win_type == MB_I16) ? NK_I16 : NK_I4), $sformatf(
              "MB %0d: write-back kind %0d", m.id, cost_wb_kind));
        written   = 1;
        busy_left = m.wb_busy;
      end
      if (busy_left > 0) begin
        nbr_wb_busy <= 1'b1;
        busy_left--;
      end else nbr_wb_busy <= 1'b0;

      // performance
      if (cost_perf_done) begin
        automatic longint expected = cycle - start_cycle;
        if (expected > PERF_MAX) expected = PERF_MAX;
        if (!started || perf_seen) fail("cost_perf_done outside its MB");
        check(commit_next == active.i4_blocks, $sformatf(
              "MB %0d: decision after %0d commits, expected %0d",
              active.id,
              commit_next,
              active.i4_blocks
              ));
        check(
            i16_req_mask == active.i16_mask, $sformatf(
            "MB %0d: I16 modes requested %h, available %h", active.id, i16_req_mask, active.i16_mask
            ));
        check(longint'(cost_perf_cycles) == expected, $sformatf(
              "MB %0d: cost_perf_cycles %0d, measured %0d", active.id, cost_perf_cycles, expected));
        perf_seen = 1;
        if (expected > longest) longest = int'(expected);
        if (active.pruned && expected > longest_pruned) longest_pruned = int'(expected);
        if (expected < shortest) shortest = int'(expected);
      end

      // handoff, accepted after a random delay
      if (cost_h_valid && !out_h_ready && !out_armed) begin
        if (active == null) fail("cost_h_valid outside an MB");
        out_armed = 1;
        out_wait  = active.out_delay;
      end
      if (out_armed && !out_h_ready) begin
        if (out_wait > 0) out_wait--;
        else out_h_ready <= 1'b1;
      end
      if (cost_h_valid && out_h_ready) begin
        automatic seq_mb m = active;
        if (m == null || !written) fail("handoff outside an MB");
        check(written && perf_seen, $sformatf("MB %0d: handoff before write-back", m.id));
        check(cost_h_qid == m.qid[1:0], $sformatf("MB %0d: handoff qid", m.id));
        check(cost_h_hdr == m.hdr, $sformatf(
              "MB %0d: header %h, expected %h (type %0d, I4 %0d, I16 %0d mode %0d)",
              m.id,
              cost_h_hdr,
              m.hdr,
              m.win_type,
              m.i4_cost,
              m.i16_cost[m.i16_best],
              m.i16_best
              ));
        check(cost_h_modes == m.modes, $sformatf(
              "MB %0d: modes beat %h, expected %h", m.id, cost_h_modes, m.modes));
        check(cost_h_nz == m.nz, $sformatf(
              "MB %0d: count beat %h, expected %h", m.id, cost_h_nz, m.nz));
        check(cost_h_mv == '0 && cost_h_mvd == '0, $sformatf("MB %0d: MV beats", m.id));
        check(cost_h_i16 == (m.win_type == MB_I16), $sformatf("MB %0d: cost_h_i16", m.id));
        check(int'(cost_h_cbuf) == m.c_buf, $sformatf("MB %0d: chroma buffer %0d", m.id, cost_h_cbuf
              ));
        check(!s3_held_l[cost_h_lbuf], $sformatf("MB %0d: luma buffer still in stage 3", m.id));
        s3_mb.push_back(m);
        s3_lbuf.push_back(int'(cost_h_lbuf));
        s3_cbuf.push_back(int'(cost_h_cbuf));
        s3_held_l[cost_h_lbuf] = 1;
        out_h_ready <= 1'b0;
        out_armed = 0;
      end

      // slot release
      if (cost_s2_release) begin
        check(head != null && head == active && written, "cost_s2_release without a handoff");
        check(!cost_s2_drop, "cost_s2_drop without an abort");
        head_gap = head.next_gap;
        head = null;
        started = 0;
        pre_s2_valid <= 1'b0;
        if (head_gap == 0 && pending.size() > 0) begin
          head = pending.pop_front();
          drive_head(head);
          pre_s2_valid <= 1'b1;
        end
      end

      // losing luma buffers only
      for (int i = 0; i < 8; i++)
      if (cost_lfree[i] && s3_held_l[i])
        fail($sformatf("cost_lfree frees buffer %0d held by stage 3", i));
      check(!cost_mb_abort && !cost_mb_drop, "abort outputs without pre_s2_abort");

      // stage-3 reader: luma rows and levels, DC, chroma row pairs
      case (pool_state)
        POOL_IDLE:
        if (s3_mb.size() > 0) begin
          pool_mb = s3_mb.pop_front();
          pool_lbuf = s3_lbuf.pop_front();
          pool_cbuf = s3_cbuf.pop_front();
          pool_step = 0;
          pool_state = POOL_READ;
          pool_address(0);
        end
        POOL_READ: begin
          // addresses were set two edges ago, so registered reads have settled too
          if (pool_step[0]) begin
            pool_compare(pool_step >> 1);
            if ((pool_step >> 1) == 15) pool_state = POOL_FREE;
            else pool_address((pool_step >> 1) + 1);
          end
          pool_step++;
        end
        POOL_FREE: begin
          out_lfree <= 8'd1 << pool_lbuf;
          out_cfree <= 8'd1 << pool_cbuf;
          if (trace) $display("%0d: stage 3 frees %0d and %0d", cycle, pool_lbuf, pool_cbuf);
          s3_held_l[pool_lbuf] = 0;
          won[pool_mb.win_type-MB_I4]++;
          if (pool_mb.pruned) pruned_mbs++;
          if (pool_mb.i4_cut) cut_mbs++;
          if (pool_mb.i4_cut && pool_mb.i4_blocks == 16) cut_last++;
          retired++;
          last_progress = cycle;
          pool_state = POOL_IDLE;
        end
        default: ;
      endcase

      if (cycle - last_progress > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "tb_cost_seq: watchdog, no MB retired in %0d cycles", WATCHDOG);
      end
    end
  end

  task automatic pool_address(input int step);
    out_rd_lbuf <= pool_lbuf[2:0];
    out_rd_lblk <= step[3:0];
    out_px_lbuf <= pool_lbuf[2:0];
    out_px_row  <= step[3:0];
    out_px_cbuf <= pool_cbuf[2:0];
    out_px_crow <= step[2:0];
  endtask

  task automatic pool_compare(input int step);
    automatic seq_mb m = pool_mb;
    bit i16 = (m.win_type == MB_I16);
    int lev[16];
    int row[16];
    int dc[16];
    if (i16) lev = m.i16_lev[step];
    else lev = m.i4_lev[step];
    for (int x = 0; x < 16; x++) row[x] = i16 ? m.i16_rec[16*step+x] : m.i4_rec[16*step+x];
    check(pool_rd_llev == pack_levels(lev), $sformatf(
          "MB %0d: pool levels of raster block %0d", m.id, step));
    check(pool_px_lrow == pack_pixels(row), $sformatf(
          "MB %0d: pool reconstruction row %0d", m.id, step));
    if (step == 0 && i16) begin
      dc = m.i16_dc;
      check(pool_rd_ldc == pack_levels(dc), $sformatf("MB %0d: pool DC levels", m.id));
    end
    if (step < 8) begin
      automatic int comp = step / 4;
      for (int x = 0; x < 16; x++) row[x] = m.c_rec[comp][16*(step%4)+x];
      check(pool_px_crow == pack_pixels(row), $sformatf(
            "MB %0d: pool chroma row pair %0d", m.id, step));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_retired(input int count);
    while (retired < count) @(negedge clk);
  endtask

  initial begin
    automatic int total = 0;
    trace = $test$plusargs("trace");
    instance_id = 3'($urandom);
    for (int v = 0; v < 4; v++) begin
      cfgs[v] = new();
      cfgs[v].load_defaults(v);
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // back-to-back MBs
    for (int i = 0; i < NUM_MBS; i++) pending.push_back(make_mb());
    total += NUM_MBS;
    wait_retired(total);

    // reset in mid-MB, then a clean MB
    for (int r = 0; r < RESET_TESTS; r++) begin
      automatic int when = rand_range(5, 450);
      pending.push_back(make_mb());
      while (!started) @(negedge clk);
      repeat (when) @(negedge clk);
      if (started) resets_in_mb++;
      rst_n = 1'b0;
      repeat (rand_range(1, 4)) @(negedge clk);
      pending.delete();
      rst_n = 1'b1;
      retired = 0;
      total = 1;
      last_progress = cycle;
      pending.push_back(make_mb());
      wait_retired(total);
    end

    $display(
        "tb_cost_seq: %0d I_NxN and %0d I_16x16 winners, %0d resets in mid-MB, MB %0d to %0d cycles",
        won[0], won[1], resets_in_mb, shortest, longest);
    $display("tb_cost_seq: I4 block latency at most modes + %0d cycles (budget modes + 16)",
             block_excess);
    $display("tb_cost_seq: a waiting MB was held %0d cycles by nbr_wb_busy", busy_held);
    $display(
        "tb_cost_seq: %0d pruned MBs, %0d stopped early (%0d after block 16), longest pruned MB %0d cycles, first request at most %0d cycles after a commit",
        pruned_mbs, cut_mbs, cut_last, longest_pruned, list_gap_max);
    $display("tb_cost_seq: list rules 1 to 7 taken %0d %0d %0d %0d %0d %0d %0d times", rule_hits[1],
             rule_hits[2], rule_hits[3], rule_hits[4], rule_hits[5], rule_hits[6], rule_hits[7]);
    $display("tb_cost_seq: luma work at most %0d cycles (full policy), %0d cycles (pruned policy)",
             luma_longest[0], luma_longest[1]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cost_seq: failed");
    $finish;
  end

endmodule
