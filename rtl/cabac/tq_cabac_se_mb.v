// =============================================================================
// tq_cabac_se_mb.v : MB-level syntax element bins
// =============================================================================

module tq_cabac_se_mb (
    clk,
    rst_n,
    mb_clear,
    mb_start,
    mb_go,
    mb_adv,
    slice_p,
    slice_first,
    slice_qp,
    mb_type,
    mb_qp,
    mb_cbp,
    mb_chroma_mode,
    mb_i16_mode,
    mb_mpm,
    mb_rem,
    mb_mvd,
    mb_eos,
    mb_pic_last,
    nbr_skip,
    nbr_skip_ctx,
    nbr_mbtype_ctx,
    nbr_chroma_ctx,
    nbr_cbp_a,
    nbr_cbp_b,
    nbr_cbpc_a,
    nbr_cbpc_b,
    nbr_mvd_a,
    nbr_mvd_b,
    nbr_qpd_prev,
    res_last,
    mb_res_go,
    mb_bin_valid,
    mb_bin_val,
    mb_bin_mode,
    mb_bin_ctx,
    mb_bin_pend,
    mb_done
);

  `include "tq_cabac_defs.vh"

  localparam integer NCOMP = 8;
  localparam integer MVD_W = TQC_MVD_W - 1;

  // syntax elements
  localparam [4:0] E_IDLE = 5'd0;
  localparam [4:0] E_SKIP = 5'd1;
  localparam [4:0] E_MBTYPE = 5'd2;
  localparam [4:0] E_SUBMB = 5'd3;
  localparam [4:0] E_PRED = 5'd4;
  localparam [4:0] E_REM = 5'd5;
  localparam [4:0] E_CHROMA = 5'd6;
  localparam [4:0] E_MVD = 5'd7;
  localparam [4:0] E_MVD_SUF1 = 5'd8;
  localparam [4:0] E_MVD_SUF0 = 5'd9;
  localparam [4:0] E_MVD_SUFB = 5'd10;
  localparam [4:0] E_MVD_SIGN = 5'd11;
  localparam [4:0] E_CBP = 5'd12;
  localparam [4:0] E_QPD = 5'd13;
  localparam [4:0] E_RES = 5'd14;
  localparam [4:0] E_EOS = 5'd15;

  input wire clk;
  input wire rst_n;
  input wire mb_clear;
  input wire mb_start;
  input wire mb_go;
  input wire mb_adv;
  input wire slice_p;
  input wire slice_first;
  input wire [TQC_QP_W-1:0] slice_qp;
  input wire [2:0] mb_type;
  input wire [TQC_QP_W-1:0] mb_qp;
  input wire [5:0] mb_cbp;
  input wire [1:0] mb_chroma_mode;
  input wire [1:0] mb_i16_mode;
  input wire [15:0] mb_mpm;
  input wire [47:0] mb_rem;
  input wire [4*2*TQC_MVD_W-1:0] mb_mvd;
  input wire mb_eos;
  input wire mb_pic_last;
  input wire nbr_skip;
  input wire [1:0] nbr_skip_ctx;
  input wire [1:0] nbr_mbtype_ctx;
  input wire [1:0] nbr_chroma_ctx;
  input wire [1:0] nbr_cbp_a;
  input wire [1:0] nbr_cbp_b;
  input wire [1:0] nbr_cbpc_a;
  input wire [1:0] nbr_cbpc_b;
  input wire [TQC_NMVD_W-1:0] nbr_mvd_a;
  input wire [TQC_NMVD_W-1:0] nbr_mvd_b;
  input wire nbr_qpd_prev;
  input wire res_last;
  output wire mb_res_go;
  output wire mb_bin_valid;
  output reg mb_bin_val;
  output reg [1:0] mb_bin_mode;
  output reg [TQC_CTX_W-1:0] mb_bin_ctx;
  output wire mb_bin_pend;
  output wire mb_done;


  // ---------------------------------------------------------------------------
  // MB type decode
  // ---------------------------------------------------------------------------
  wire is_i16 = mb_type == TQC_MB_I16X16;
  wire is_inxn = mb_type == TQC_MB_INXN;
  wire is_intra = is_i16 || is_inxn;
  wire is_p8x8 = mb_type == TQC_MB_P8X8;
  wire cbp_luma = mb_cbp[3:0] != 4'd0;
  wire cbp_c0 = mb_cbp[5:4] != 2'd0;
  wire cbp_c1 = mb_cbp[5:4] == 2'd2;
  wire [2:0] last_comp = (mb_type == TQC_MB_P16X16) ? 3'd1 : (is_p8x8 ? 3'd7 : 3'd3);

  // ---------------------------------------------------------------------------
  // QP carry and mb_qp_delta
  // ---------------------------------------------------------------------------
  reg [TQC_QP_W-1:0] qp_carry_q;
  reg [TQC_QP_W-1:0] qp_base_q;
  reg prev_nz_q;
  reg [TQC_QPD_W-1:0] qpd_map_q;

  wire [TQC_QP_W-1:0] qp_base = slice_first ? slice_qp : qp_carry_q;
  wire signed [TQC_QPD_W-1:0] qpd_raw = $signed({1'b0, mb_qp}) - $signed({1'b0, qp_base});
  wire signed [TQC_QPD_W-1:0] qpd_wrap = (qpd_raw > 7'sd25) ? qpd_raw - 7'sd52 :
      (qpd_raw < -7'sd26) ? qpd_raw + 7'sd52 : qpd_raw;
  wire [TQC_QPD_W-1:0] qpd_dbl = {qpd_wrap[TQC_QPD_W-2:0], 1'b0};
  wire [TQC_QPD_W-1:0] qpd_map = (qpd_wrap > 7'sd0) ? qpd_dbl - 7'd1 : 7'd0 - qpd_dbl;
  wire qpd_coded = !(slice_p && nbr_skip) && (is_i16 || (mb_cbp != 6'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_carry_q <= {TQC_QP_W{1'b0}};
      qp_base_q  <= {TQC_QP_W{1'b0}};
      prev_nz_q  <= 1'b0;
      qpd_map_q  <= {TQC_QPD_W{1'b0}};
    end else if (mb_start) begin
      qp_base_q <= qp_base;
      qpd_map_q <= qpd_map;
      if (slice_first) begin
        prev_nz_q <= 1'b0;
      end
    end else if (mb_done) begin
      qp_carry_q <= qpd_coded ? mb_qp : qp_base_q;
      prev_nz_q  <= qpd_coded && (qpd_map_q != {TQC_QPD_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // MVD magnitudes, two stages after the MB start
  // ---------------------------------------------------------------------------
  // mvd_w holds the magnitude minus one, the Exp-Golomb value plus eight
  reg [NCOMP-1:0] mvd_zero_q;
  reg [NCOMP-1:0] mvd_neg_q;
  reg [NCOMP*MVD_W-1:0] mvd_w_q;
  reg [NCOMP*TQC_AMVD_W-1:0] mvd_sat_q;
  wire [NCOMP*MVD_W-1:0] mvd_w_in;
  wire [NCOMP-1:0] mvd_neg_in;
  wire [NCOMP-1:0] mvd_zero_in;
  wire [NCOMP*TQC_AMVD_W-1:0] mvd_sat_in;

  genvar g;
  generate
    for (g = 0; g < NCOMP; g = g + 1) begin : g_comp
      wire [TQC_MVD_W-1:0] comp = mb_mvd[TQC_MVD_W*g+:TQC_MVD_W];
      wire [MVD_W-1:0] wval = mvd_w_q[MVD_W*g+:MVD_W];
      wire sat = (wval[MVD_W-1:TQC_AMVD_W] != {(MVD_W - TQC_AMVD_W) {1'b0}}) ||
          (&wval[TQC_AMVD_W-1:0]);

      assign mvd_zero_in[g] = comp == {TQC_MVD_W{1'b0}};
      assign mvd_neg_in[g] = comp[TQC_MVD_W-1];
      assign mvd_w_in[MVD_W*g+:MVD_W] = comp[TQC_MVD_W-1] ? ~comp[MVD_W-1:0] :
          comp[MVD_W-1:0] - 1'b1;
      assign mvd_sat_in[TQC_AMVD_W*g+:TQC_AMVD_W] = mvd_zero_q[g] ? {TQC_AMVD_W{1'b0}} :
          (sat ? {TQC_AMVD_W{1'b1}} : wval[TQC_AMVD_W-1:0] + 1'b1);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mvd_zero_q <= {NCOMP{1'b0}};
      mvd_neg_q  <= {NCOMP{1'b0}};
      mvd_w_q    <= {NCOMP * MVD_W{1'b0}};
    end else if (mb_start) begin
      mvd_zero_q <= mvd_zero_in;
      mvd_neg_q  <= mvd_neg_in;
      mvd_w_q    <= mvd_w_in;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mvd_sat_q <= {NCOMP * TQC_AMVD_W{1'b0}};
    end else begin
      mvd_sat_q <= mvd_sat_in;
    end
  end

  function [3:0] msb14;
    input [MVD_W-1:0] value;
    integer i;
    begin
      msb14 = 4'd0;
      for (i = 0; i < MVD_W; i = i + 1) begin
        if (value[i]) msb14 = i[3:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Element state
  // ---------------------------------------------------------------------------
  reg [4:0] elem_q;
  reg [5:0] k_q;
  reg [3:0] blk_q;
  reg [2:0] cn_q;
  reg [3:0] suf_q;

  // The current MVD component is held in its own registers, loaded at the
  // MB's go and at each step to the next component, so that the element
  // logic does not select it by cn_q. Its top bit is found a cycle after the
  // load, which is early enough because it is first needed at the ninth bin.
  reg cn_zero;
  reg cn_neg;
  reg [MVD_W-1:0] cn_w;
  reg cn_big;
  reg [3:0] cn_msb;
  wire cn_y = cn_q[0];
  wire [15:0] cn_w_pad = {2'd0, cn_w};
  wire [63:0] rem_pad = {16'd0, mb_rem};
  wire [2:0] cn_load = mb_go ? 3'd0 : cn_q + 3'd1;
  wire [MVD_W-1:0] cn_load_w = mvd_w_q[MVD_W*cn_load+:MVD_W];

  // absMvdComp of neighbors A and B of each component, and its ctxIdxInc for
  // the first bin, registered for all components while the MB waits
  reg [TQC_AMVD_W-1:0] mvd_nbr_a;
  reg [TQC_AMVD_W-1:0] mvd_nbr_b;
  reg [TQC_AMVD_W:0] mvd_sum;
  reg [2*NCOMP-1:0] mvd_inc0_all;
  reg [2*NCOMP-1:0] mvd_inc0_q;
  reg comp_y;
  reg [1:0] comp_part;
  integer c;

  always @(*) begin
    for (c = 0; c < NCOMP; c = c + 1) begin
      comp_y = c[0];
      comp_part = c[2:1];
      mvd_nbr_a = nbr_mvd_a[TQC_AMVD_W*{1'b0, comp_y}+:TQC_AMVD_W];
      mvd_nbr_b = nbr_mvd_b[TQC_AMVD_W*{1'b0, comp_y}+:TQC_AMVD_W];
      case (mb_type)
        TQC_MB_P16X8: begin
          if (comp_part == 2'd1) begin
            mvd_nbr_a = nbr_mvd_a[TQC_AMVD_W*{1'b1, comp_y}+:TQC_AMVD_W];
            mvd_nbr_b = mvd_sat_q[TQC_AMVD_W*{2'd0, comp_y}+:TQC_AMVD_W];
          end
        end
        TQC_MB_P8X16: begin
          if (comp_part == 2'd1) begin
            mvd_nbr_a = mvd_sat_q[TQC_AMVD_W*{2'd0, comp_y}+:TQC_AMVD_W];
            mvd_nbr_b = nbr_mvd_b[TQC_AMVD_W*{1'b1, comp_y}+:TQC_AMVD_W];
          end
        end
        TQC_MB_P8X8: begin
          case (comp_part)
            2'd1: begin
              mvd_nbr_a = mvd_sat_q[TQC_AMVD_W*{2'd0, comp_y}+:TQC_AMVD_W];
              mvd_nbr_b = nbr_mvd_b[TQC_AMVD_W*{1'b1, comp_y}+:TQC_AMVD_W];
            end
            2'd2: begin
              mvd_nbr_a = nbr_mvd_a[TQC_AMVD_W*{1'b1, comp_y}+:TQC_AMVD_W];
              mvd_nbr_b = mvd_sat_q[TQC_AMVD_W*{2'd0, comp_y}+:TQC_AMVD_W];
            end
            2'd3: begin
              mvd_nbr_a = mvd_sat_q[TQC_AMVD_W*{2'd2, comp_y}+:TQC_AMVD_W];
              mvd_nbr_b = mvd_sat_q[TQC_AMVD_W*{2'd1, comp_y}+:TQC_AMVD_W];
            end
            default: ;
          endcase
        end
        default: ;
      endcase
      mvd_sum = {1'b0, mvd_nbr_a} + {1'b0, mvd_nbr_b};
      mvd_inc0_all[2*c+:2] = (mvd_sum < 7'd3) ? 2'd0 : ((mvd_sum > 7'd32) ? 2'd2 : 2'd1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mvd_inc0_q <= {2 * NCOMP{1'b0}};
      cn_msb     <= 4'd0;
    end else begin
      mvd_inc0_q <= mvd_inc0_all;
      cn_msb     <= msb14(cn_w);
    end
  end

  wire [1:0] mvd_inc0 = mvd_inc0_q[2*cn_q+:2];
  wire [8:0] mvd_base = cn_y ? 9'd47 : 9'd40;
  wire [2:0] mvd_inc = (k_q == 6'd0) ? {1'b0, mvd_inc0} : (k_q > 6'd3) ? 3'd6 : (k_q[2:0] + 3'd2);
  wire mvd_pre_end = cn_zero || (cn_big ? (k_q == 6'd8) : (k_q[3:0] == cn_w[3:0] + 4'd1));

  // mb_type bins, I and P tables of the standard
  reg mt_val;
  reg [1:0] mt_mode;
  reg [8:0] mt_ctx;
  reg mt_last;
  wire [2:0] mt_s = k_q[2:0] - {2'd0, slice_p};
  wire [8:0] mt_ictx0 = slice_p ? 9'd17 : (9'd3 + {7'd0, nbr_mbtype_ctx});

  always @(*) begin
    mt_val  = 1'b0;
    mt_mode = TQC_MODE_REGULAR;
    mt_ctx  = 9'd0;
    mt_last = 1'b0;
    if (slice_p && !is_intra) begin
      case (k_q[1:0])
        2'd0: begin
          mt_ctx = 9'd14;
        end
        2'd1: begin
          mt_val = (mb_type == TQC_MB_P16X8) || (mb_type == TQC_MB_P8X16);
          mt_ctx = 9'd15;
        end
        default: begin
          mt_val  = (mb_type == TQC_MB_P16X8) || is_p8x8;
          mt_ctx  = ((mb_type == TQC_MB_P16X8) || (mb_type == TQC_MB_P8X16)) ? 9'd17 : 9'd16;
          mt_last = 1'b1;
        end
      endcase
    end else if (slice_p && (k_q == 6'd0)) begin
      mt_val = 1'b1;
      mt_ctx = 9'd14;
    end else if (is_inxn) begin
      mt_ctx  = mt_ictx0;
      mt_last = 1'b1;
    end else begin
      case (mt_s)
        3'd0: begin
          mt_val = 1'b1;
          mt_ctx = mt_ictx0;
        end
        3'd1: begin
          mt_mode = TQC_MODE_TERMINATE;
          mt_ctx  = TQC_CTX_END_SLICE[8:0];
        end
        3'd2: begin
          mt_val = cbp_luma;
          mt_ctx = slice_p ? 9'd18 : 9'd6;
        end
        3'd3: begin
          mt_val = cbp_c0;
          mt_ctx = slice_p ? 9'd19 : 9'd7;
        end
        3'd4: begin
          mt_val = cbp_c0 ? cbp_c1 : mb_i16_mode[1];
          mt_ctx = slice_p ? (cbp_c0 ? 9'd19 : 9'd20) : (cbp_c0 ? 9'd8 : 9'd9);
        end
        3'd5: begin
          mt_val  = cbp_c0 ? mb_i16_mode[1] : mb_i16_mode[0];
          mt_ctx  = slice_p ? 9'd20 : (cbp_c0 ? 9'd9 : 9'd10);
          mt_last = !cbp_c0;
        end
        default: begin
          mt_val  = mb_i16_mode[0];
          mt_ctx  = slice_p ? 9'd20 : 9'd10;
          mt_last = 1'b1;
        end
      endcase
    end
  end

  // coded_block_pattern condTermFlags, inner neighbors from the MB's own bits
  reg cbp_a;
  reg cbp_b;
  always @(*) begin
    case (k_q[1:0])
      2'd0: begin
        cbp_a = nbr_cbp_a[0];
        cbp_b = nbr_cbp_b[0];
      end
      2'd1: begin
        cbp_a = !mb_cbp[0];
        cbp_b = nbr_cbp_b[1];
      end
      2'd2: begin
        cbp_a = nbr_cbp_a[1];
        cbp_b = !mb_cbp[0];
      end
      default: begin
        cbp_a = !mb_cbp[2];
        cbp_b = !mb_cbp[1];
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Bin of the current element
  // ---------------------------------------------------------------------------
  always @(*) begin
    mb_bin_val  = 1'b0;
    mb_bin_mode = TQC_MODE_REGULAR;
    mb_bin_ctx  = {TQC_CTX_W{1'b0}};
    case (elem_q)
      E_SKIP: begin
        mb_bin_val = nbr_skip;
        mb_bin_ctx = 9'd11 + {7'd0, nbr_skip_ctx};
      end
      E_MBTYPE: begin
        mb_bin_val  = mt_val;
        mb_bin_mode = mt_mode;
        mb_bin_ctx  = mt_ctx;
      end
      E_SUBMB: begin
        mb_bin_val = 1'b1;
        mb_bin_ctx = 9'd21;
      end
      E_PRED: begin
        mb_bin_val = mb_mpm[blk_q];
        mb_bin_ctx = 9'd68;
      end
      E_REM: begin
        mb_bin_val = rem_pad[{blk_q, 2'd0}-{2'd0, blk_q}+{4'd0, k_q[1:0]}];
        mb_bin_ctx = 9'd69;
      end
      E_CHROMA: begin
        mb_bin_val = k_q[1:0] < mb_chroma_mode;
        mb_bin_ctx = (k_q == 6'd0) ? (9'd64 + {7'd0, nbr_chroma_ctx}) : 9'd67;
      end
      E_MVD: begin
        mb_bin_val = !cn_zero && ({8'd0, k_q} <= cn_w);
        mb_bin_ctx = mvd_base + {6'd0, mvd_inc};
      end
      E_MVD_SUF1: begin
        mb_bin_val  = 1'b1;
        mb_bin_mode = TQC_MODE_BYPASS;
      end
      E_MVD_SUF0: begin
        mb_bin_val  = 1'b0;
        mb_bin_mode = TQC_MODE_BYPASS;
      end
      E_MVD_SUFB: begin
        mb_bin_val  = cn_w_pad[suf_q];
        mb_bin_mode = TQC_MODE_BYPASS;
      end
      E_MVD_SIGN: begin
        mb_bin_val  = cn_neg;
        mb_bin_mode = TQC_MODE_BYPASS;
      end
      E_CBP: begin
        if (k_q[2]) begin
          mb_bin_val = k_q[0] ? cbp_c1 : cbp_c0;
          mb_bin_ctx = 9'd77 + {6'd0, k_q[0], 2'd0} + {7'd0, nbr_cbpc_b[k_q[0]], nbr_cbpc_a[k_q[0]]};
        end else begin
          mb_bin_val = mb_cbp[{1'b0, k_q[1:0]}];
          mb_bin_ctx = 9'd73 + {7'd0, cbp_b, cbp_a};
        end
      end
      E_QPD: begin
        mb_bin_val = {1'b0, k_q} < qpd_map_q;
        if (k_q == 6'd0) begin
          mb_bin_ctx = 9'd60 + {8'd0, prev_nz_q && nbr_qpd_prev};
        end else begin
          mb_bin_ctx = (k_q == 6'd1) ? 9'd62 : 9'd63;
        end
      end
      E_EOS: begin
        mb_bin_val  = mb_eos;
        mb_bin_mode = TQC_MODE_TERMINATE;
        mb_bin_ctx  = TQC_CTX_END_SLICE[8:0];
      end
      default: ;
    endcase
  end

  assign mb_bin_valid = (elem_q != E_IDLE) && (elem_q != E_RES);
  assign mb_bin_pend = (elem_q == E_EOS) && mb_eos && mb_pic_last;
  assign mb_res_go = elem_q == E_RES;

  wire fire = mb_bin_valid && mb_adv;
  assign mb_done = fire && (elem_q == E_EOS);

  // first element after mb_type, and after the prediction elements
  wire [4:0] after_mbtype = is_intra ? (is_i16 ? E_CHROMA : E_PRED) : (is_p8x8 ? E_SUBMB : E_MVD);
  wire [4:0] after_pred = is_i16 ? E_QPD : E_CBP;
  wire [4:0] after_cbp = (mb_cbp != 6'd0) ? E_QPD : E_EOS;
  wire [4:0] after_mvd = (cn_q == last_comp) ? E_CBP : E_MVD;

  // ---------------------------------------------------------------------------
  // Element sequencing
  // ---------------------------------------------------------------------------
  wire cn_step = fire && (((elem_q == E_MVD) && cn_zero) || (elem_q == E_MVD_SIGN));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_zero <= 1'b0;
      cn_neg  <= 1'b0;
      cn_w    <= {MVD_W{1'b0}};
      cn_big  <= 1'b0;
    end else if (!mb_clear && (mb_go || cn_step)) begin
      cn_zero <= mvd_zero_q[cn_load];
      cn_neg  <= mvd_neg_q[cn_load];
      cn_w    <= cn_load_w;
      cn_big  <= cn_load_w > 14'd7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_q <= E_IDLE;
      k_q    <= 6'd0;
      blk_q  <= 4'd0;
      cn_q   <= 3'd0;
      suf_q  <= 4'd0;
    end else if (mb_clear) begin
      elem_q <= E_IDLE;
    end else if (mb_go) begin
      elem_q <= slice_p ? E_SKIP : E_MBTYPE;
      k_q    <= 6'd0;
      blk_q  <= 4'd0;
      cn_q   <= 3'd0;
    end else if ((elem_q == E_RES) && res_last) begin
      elem_q <= E_EOS;
    end else if (fire) begin
      k_q <= k_q + 6'd1;
      case (elem_q)
        E_SKIP: begin
          elem_q <= nbr_skip ? E_EOS : E_MBTYPE;
          k_q    <= 6'd0;
        end
        E_MBTYPE: begin
          if (mt_last) begin
            elem_q <= after_mbtype;
            k_q    <= 6'd0;
          end
        end
        E_SUBMB: begin
          if (k_q[1:0] == 2'd3) begin
            elem_q <= E_MVD;
            k_q    <= 6'd0;
          end
        end
        E_PRED: begin
          k_q <= 6'd0;
          if (!mb_mpm[blk_q]) begin
            elem_q <= E_REM;
          end else if (blk_q == 4'd15) begin
            elem_q <= E_CHROMA;
          end else begin
            blk_q <= blk_q + 4'd1;
          end
        end
        E_REM: begin
          if (k_q[1:0] == 2'd2) begin
            k_q    <= 6'd0;
            elem_q <= (blk_q == 4'd15) ? E_CHROMA : E_PRED;
            blk_q  <= blk_q + 4'd1;
          end
        end
        E_CHROMA: begin
          if ((k_q[1:0] == mb_chroma_mode) || (k_q[1:0] == 2'd2)) begin
            elem_q <= after_pred;
            k_q    <= 6'd0;
          end
        end
        E_MVD: begin
          if (mvd_pre_end) begin
            k_q <= 6'd0;
            if (cn_zero) begin
              elem_q <= after_mvd;
              cn_q   <= cn_q + 3'd1;
            end else if (!cn_big) begin
              elem_q <= E_MVD_SIGN;
            end else if (cn_msb == 4'd3) begin
              elem_q <= E_MVD_SUF0;
            end else begin
              elem_q <= E_MVD_SUF1;
              suf_q  <= cn_msb - 4'd3;
            end
          end
        end
        E_MVD_SUF1: begin
          if (suf_q == 4'd1) begin
            elem_q <= E_MVD_SUF0;
          end
          suf_q <= suf_q - 4'd1;
        end
        E_MVD_SUF0: begin
          elem_q <= E_MVD_SUFB;
          suf_q  <= cn_msb - 4'd1;
        end
        E_MVD_SUFB: begin
          if (suf_q == 4'd0) begin
            elem_q <= E_MVD_SIGN;
          end
          suf_q <= suf_q - 4'd1;
        end
        E_MVD_SIGN: begin
          elem_q <= after_mvd;
          cn_q   <= cn_q + 3'd1;
          k_q    <= 6'd0;
        end
        E_CBP: begin
          if ((k_q == 6'd4 && !cbp_c0) || (k_q == 6'd5)) begin
            elem_q <= after_cbp;
            k_q    <= 6'd0;
          end
        end
        E_QPD: begin
          if ({1'b0, k_q} == qpd_map_q) begin
            elem_q <= E_RES;
            k_q    <= 6'd0;
          end
        end
        default: begin
          elem_q <= E_IDLE;
        end
      endcase
    end
  end

endmodule
