// =============================================================================
// tq_cabac_se_chk.sv : bound assertions for the syntax sequencer
// =============================================================================

module tq_cabac_se_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         in_mb_valid,
    input logic [  1:0] in_mb_slot,
    input logic         in_mb_cut,
    input logic         in_mb_slice_type,
    input logic [431:0] in_mb_sig,
    input logic [ 26:0] in_mb_cbf,
    input logic         se_mb_done,
    input logic         se_mb_start,
    input logic         se_rd_valid,
    input logic [  1:0] se_rd_slot,
    input logic         se_tok_valid,
    input logic [  1:0] se_tok_kind,
    input logic [ 49:0] se_tok_data,
    input logic         ae_se_ready,
    input logic         mb_fire,
    input logic [  4:0] mb_elem,
    input logic [  1:0] mb_mode,
    input logic [  8:0] mb_ctx,
    input logic         res_fire,
    input logic [  3:0] res_phase,
    input logic [  1:0] res_mode,
    input logic [  8:0] res_ctx
);

  // token kinds and bin modes
  localparam logic [1:0] K_BIN = 2'd0;
  localparam logic [1:0] K_SLICE = 2'd1;
  localparam logic [1:0] K_CUT = 2'd2;
  localparam logic [1:0] M_REG = 2'd0;
  localparam logic [1:0] M_BYP = 2'd1;
  localparam logic [1:0] M_TERM = 2'd2;

  // ---------------------------------------------------------------------------
  // Context range of the element being coded
  // ---------------------------------------------------------------------------
  function automatic bit mb_ok(logic [4:0] elem, logic [1:0] mode, logic [8:0] ctx, logic p);
    case (elem)
      5'd1: return mode == M_REG && p && ctx inside {[11 : 13]};
      5'd2: begin
        if (mode == M_TERM) return ctx == 276;
        return mode == M_REG && (p ? ctx inside {[14 : 20]} : ctx inside {[3 : 10]});
      end
      5'd3: return mode == M_REG && p && ctx == 21;
      5'd4: return mode == M_REG && ctx == 68;
      5'd5: return mode == M_REG && ctx == 69;
      5'd6: return mode == M_REG && ctx inside {[64 : 67]};
      5'd7: return mode == M_REG && p && ctx inside {[40 : 53]};
      5'd8, 5'd9, 5'd10, 5'd11: return mode == M_BYP && p && ctx == 0;
      5'd12: return mode == M_REG && ctx inside {[73 : 84]};
      5'd13: return mode == M_REG && ctx inside {[60 : 63]};
      5'd15: return mode == M_TERM && ctx == 276;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit res_ok(logic [3:0] phase, logic [1:0] mode, logic [8:0] ctx);
    case (phase)
      4'd1: return mode == M_REG && ctx inside {[85 : 104]};
      4'd2: return mode == M_REG && ctx inside {[105 : 165]};
      4'd3: return mode == M_REG && ctx inside {[166 : 226]};
      4'd4: return mode == M_REG && ctx inside {[227 : 275]};
      4'd5, 4'd6, 4'd7, 4'd8: return mode == M_BYP && ctx == 0;
      default: return 1'b0;
    endcase
  endfunction

  a_mb_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) mb_fire |-> mb_ok(
      mb_elem, mb_mode, mb_ctx, in_mb_slice_type
  ))
  else $error("MB element %0d coded with mode %0d ctxIdx %0d", mb_elem, mb_mode, mb_ctx);

  a_res_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) res_fire |-> res_ok(
      res_phase, res_mode, res_ctx
  ))
  else $error("residual phase %0d coded with mode %0d ctxIdx %0d", res_phase, res_mode, res_ctx);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(mb_fire && res_fire))
  else $error("MB and residual bins in one cycle");

  // ---------------------------------------------------------------------------
  // Token handshake
  // ---------------------------------------------------------------------------
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tok_valid && !ae_se_ready |=> se_tok_valid && $stable(
      se_tok_kind
  ) && $stable(
      se_tok_data
  ))
  else $error("token changed or dropped while waiting");

  a_tok_kind :
  assert property (@(posedge clk) disable iff (!rst_n) se_tok_valid |-> se_tok_kind != 2'd3)
  else $error("token of the reserved kind");

  // Slices on the token stream: a BIN needs an open slice, which a SLICE opens
  // and a CUT or an end_of_slice_flag of 1 closes.
  logic tok_take;
  logic slice_open;
  assign tok_take = se_tok_valid && ae_se_ready;
  wire tok_eos = tok_take && se_tok_kind == K_BIN && se_tok_data[2:1] == M_TERM &&
      se_tok_data[11:3] == 9'd276 && se_tok_data[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_open <= 1'b0;
    end else if (tok_take && se_tok_kind == K_SLICE) begin
      slice_open <= 1'b1;
    end else if ((tok_take && se_tok_kind == K_CUT) || tok_eos) begin
      slice_open <= 1'b0;
    end
  end

  a_bin_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_take && se_tok_kind == K_BIN |-> slice_open)
  else $error("BIN outside a slice, before its SLICE or after a CUT");

  a_slice_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_take && se_tok_kind == K_SLICE |-> !slice_open)
  else $error("SLICE while a slice is open");

  a_pend_on_eos :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_take && se_tok_kind == K_BIN && se_tok_data[12] |-> tok_eos)
  else $error("picture-end mark on a bin other than end_of_slice_flag 1");

  // ---------------------------------------------------------------------------
  // Slots, reads and release
  // ---------------------------------------------------------------------------
  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (se_mb_start) begin
      started <= 1'b1;
    end else if (se_mb_done) begin
      started <= 1'b0;
    end
  end

  a_read_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_rd_valid |-> in_mb_valid && se_rd_slot == in_mb_slot && !se_mb_done)
  else $error("read of slot %0d while it is not presented", se_rd_slot);

  a_done_presented :
  assert property (@(posedge clk) disable iff (!rst_n) se_mb_done |-> in_mb_valid)
  else $error("se_mb_done with no slot presented");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) se_mb_done |=> !se_mb_done)
  else $error("se_mb_done longer than a cycle");

  a_done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) se_mb_done |-> !se_rd_valid && !$past(
      se_rd_valid
  ))
  else $error("se_mb_done before the last read returned");

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) se_mb_start |-> !started)
  else $error("second se_mb_start for one slot");

  a_start_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n) se_mb_start |-> $past(
      in_mb_valid && !in_mb_cut
  ))
  else $error("se_mb_start for a cut slot");

  // The record input gives coded_block_flag only for a block with a level.
  a_cbf_has_sig :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_mb_valid && !in_mb_cut |-> (in_mb_cbf & ~sig_any(
      in_mb_sig
  )) == 27'd0)
  else $error("coded_block_flag set on a block with no significant level");

  function automatic logic [26:0] sig_any(logic [431:0] sig);
    for (int b = 0; b < 27; b++) sig_any[b] = |sig[16*b+:16];
  endfunction

endmodule

bind tq_cabac_se tq_cabac_se_chk u_tq_cabac_se_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_mb_valid     (in_mb_valid),
    .in_mb_slot      (in_mb_slot),
    .in_mb_cut       (in_mb_cut),
    .in_mb_slice_type(in_mb_slice_type),
    .in_mb_sig       (in_mb_sig),
    .in_mb_cbf       (in_mb_cbf),
    .se_mb_done      (se_mb_done),
    .se_mb_start     (se_mb_start),
    .se_rd_valid     (se_rd_valid),
    .se_rd_slot      (se_rd_slot),
    .se_tok_valid    (se_tok_valid),
    .se_tok_kind     (se_tok_kind),
    .se_tok_data     (se_tok_data),
    .ae_se_ready     (ae_se_ready),
    .mb_fire         (mb_fire),
    .mb_elem         (u_mb.elem_q),
    .mb_mode         (mb_bin_mode),
    .mb_ctx          (mb_bin_ctx),
    .res_fire        (res_fire),
    .res_phase       (u_res.ph_q),
    .res_mode        (res_bin_mode),
    .res_ctx         (res_bin_ctx)
);
