// =============================================================================
// tq_cabac_ae_chk.sv : bound assertions for the arithmetic coder
// =============================================================================

module tq_cabac_ae_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        se_tok_valid,
    input logic [ 1:0] se_tok_kind,
    input logic [49:0] se_tok_data,
    input logic        ae_se_ready,
    input logic        ae_tok_valid,
    input logic [ 1:0] ae_tok_kind,
    input logic [49:0] ae_tok_data,
    input logic        nal_ae_ready,
    input logic [ 1:0] skid_count,
    input logic        head_valid,
    input logic [ 1:0] head_kind,
    input logic        a_fire,
    input logic        init_busy
);

  localparam logic [1:0] SE_BIN = 2'd0;
  localparam logic [1:0] SE_SLICE = 2'd1;
  localparam logic [1:0] SE_CUT = 2'd2;
  localparam logic [1:0] AE_DATA = 2'd0;
  localparam logic [1:0] AE_SLICE = 2'd1;
  localparam logic [1:0] AE_CUT = 2'd2;
  localparam logic [1:0] AE_END = 2'd3;
  localparam logic [1:0] MODE_REGULAR = 2'd0;
  localparam logic [1:0] MODE_TERMINATE = 2'd2;

  // failures, read by the unit testbench
  int        errors = 0;

  wire       se_fire = se_tok_valid && ae_se_ready;
  wire       ae_fire = ae_tok_valid && nal_ae_ready;
  wire       se_bin = se_tok_kind == SE_BIN;
  wire [1:0] se_mode = se_tok_data[2:1];
  wire [8:0] se_ctx = se_tok_data[11:3];
  wire [2:0] data_count = ae_tok_data[2:0];

  function automatic bit ctx_used(logic [8:0] ctx);
    return (ctx >= 3 && ctx <= 23) || (ctx >= 40 && ctx <= 53) || (ctx >= 60 && ctx <= 69) ||
        (ctx >= 73 && ctx <= 275);
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_se_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tok_valid && !ae_se_ready |=> se_tok_valid && $stable(
      se_tok_kind
  ) && $stable(
      se_tok_data
  ))
  else begin
    errors++;
    $error("sequencer token changed while stalled");
  end

  a_ae_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ae_tok_valid && !nal_ae_ready |=> ae_tok_valid && $stable(
      ae_tok_kind
  ) && $stable(
      ae_tok_data
  ))
  else begin
    errors++;
    $error("coder token changed while stalled");
  end

  // from the second cycle in reset, once the reset has reached the flop
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ae_se_ready)
  else begin
    errors++;
    $error("ready asserted in reset");
  end

  // ---------------------------------------------------------------------------
  // Tokens
  // ---------------------------------------------------------------------------
  a_data_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ae_tok_valid && ae_tok_kind == AE_DATA |-> data_count >= 3'd1 && data_count <= 3'd4)
  else begin
    errors++;
    $error("DATA count %0d", data_count);
  end

  a_bin_mode :
  assert property (@(posedge clk) disable iff (!rst_n) se_tok_valid && se_bin |-> se_mode != 2'd3)
  else begin
    errors++;
    $error("bin of reserved mode");
  end

  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_tok_valid && se_bin && se_mode == MODE_REGULAR |-> ctx_used(
      se_ctx
  ))
  else begin
    errors++;
    $error("regular bin on context %0d outside the coded set", se_ctx);
  end

  a_no_bin_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) a_fire && head_kind != SE_CUT |-> !init_busy)
  else begin
    errors++;
    $error("bin or slice coded during initialization");
  end

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_count <= 2'd2 && head_valid == (skid_count != 2'd0))
  else begin
    errors++;
    $error("input buffer count %0d", skid_count);
  end

  // ---------------------------------------------------------------------------
  // Order: slices, cuts, ends
  // ---------------------------------------------------------------------------
  // SLICE and CUT payloads leave in the order they came, none lost or doubled.
  // An END leaves only for a terminating bin of value 1, and DATA only inside
  // an open slice.
  logic [51:0] passed_q   [$];
  int          flushes_in;
  int          ends_out;
  bit          open_in;
  bit          open_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q.delete();
      flushes_in = 0;
      ends_out   = 0;
      open_in    = 0;
      open_out   = 0;
    end else begin
      if (se_fire && !se_bin) begin
        passed_q.push_back({se_tok_kind, se_tok_data});
        open_in = se_tok_kind == SE_SLICE;
      end
      if (se_fire && se_bin) begin
        a_bin_in_slice :
        assert (open_in)
        else begin
          errors++;
          $error("bin outside a slice");
        end
        if (se_mode == MODE_TERMINATE && se_tok_data[0]) begin
          flushes_in++;
          open_in = 0;
        end
      end
      if (ae_fire && (ae_tok_kind == AE_SLICE || ae_tok_kind == AE_CUT)) begin
        a_token_order :
        assert (passed_q.size() != 0 && passed_q[0] == {ae_tok_kind, ae_tok_data})
        else begin
          errors++;
          $error("SLICE or CUT out of order, lost or doubled");
        end
        if (passed_q.size() != 0) void'(passed_q.pop_front());
        open_out = ae_tok_kind == AE_SLICE;
      end
      if (ae_fire && ae_tok_kind == AE_END) begin
        a_end_after_flush :
        assert (ends_out < flushes_in && open_out)
        else begin
          errors++;
          $error("END without a terminating bin of value 1");
        end
        ends_out++;
        open_out = 0;
      end
      if (ae_fire && ae_tok_kind == AE_DATA) begin
        a_data_in_slice :
        assert (open_out)
        else begin
          errors++;
          $error("DATA outside a slice");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control tokens in one order
  // ---------------------------------------------------------------------------
  // The formal proof of the coder checks the same order. SLICE, CUT and the
  // terminating bin of value 1 go in, SLICE, CUT and END (with the bin's
  // picture-end mark) come out, one for one and in the same order. The bound on
  // those inside the coder is loose.
  localparam int CTRL_IN_FLIGHT = 16;

  logic [51:0] control_q   [$];
  logic        flush_in;
  logic [51:0] control_in;
  logic [51:0] control_out;

  assign flush_in = se_bin && se_mode == MODE_TERMINATE && se_tok_data[0];
  assign control_in = flush_in ? {AE_END, 49'd0, se_tok_data[12]} : {se_tok_kind, se_tok_data};
  assign control_out = ae_tok_kind == AE_END ? {AE_END, 49'd0, ae_tok_data[0]} :
      {ae_tok_kind, ae_tok_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q.delete();
    end else begin
      if (ae_fire && ae_tok_kind != AE_DATA) begin
        a_control_order :
        assert (control_q.size() != 0 && control_q[0] == control_out)
        else begin
          errors++;
          $error("SLICE, CUT or END out of order, lost or doubled");
        end
        if (control_q.size() != 0) void'(control_q.pop_front());
      end
      if (se_fire && (!se_bin || flush_in)) control_q.push_back(control_in);
      a_control_in_flight :
      assert (control_q.size() <= CTRL_IN_FLIGHT)
      else begin
        errors++;
        $error("%0d control tokens inside the coder", control_q.size());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_count == 2'd2);
  c_bin_waits_init :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_kind == SE_BIN && init_busy);
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ae_tok_valid && !nal_ae_ready);
  c_data_four :
  cover property (@(posedge clk) disable iff (!rst_n)
      ae_fire && ae_tok_kind == AE_DATA && data_count == 3'd4);
  c_cut :
  cover property (@(posedge clk) disable iff (!rst_n) ae_fire && ae_tok_kind == AE_CUT);

endmodule

bind tq_cabac_ae tq_cabac_ae_chk u_tq_cabac_ae_chk (.*);
