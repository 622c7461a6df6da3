// =============================================================================
// tq_cabac_ae_env.sv : formal environment of the arithmetic coder tokens
// =============================================================================

// -----------------------------------------------------------------------------
// Token order model and properties, bound into the coder
// -----------------------------------------------------------------------------
// SLICE, CUT and the terminating bin of value 1 are control tokens in, SLICE,
// CUT and END are control tokens out. One control token of the input, picked
// by the proof, is watched: the out token of the same number must be it.
module tq_cabac_ae_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        watch_go,
    input logic        se_tok_valid,
    input logic [ 1:0] se_tok_kind,
    input logic [49:0] se_tok_data,
    input logic        ae_se_ready,
    input logic        ae_tok_valid,
    input logic [ 1:0] ae_tok_kind,
    input logic [49:0] ae_tok_data,
    input logic        nal_ae_ready
);

  localparam logic [1:0] SE_BIN = 2'd0;
  localparam logic [1:0] SE_SLICE = 2'd1;
  localparam logic [1:0] SE_CUT = 2'd2;
  localparam logic [1:0] AE_DATA = 2'd0;
  localparam logic [1:0] AE_END = 2'd3;
  localparam logic [1:0] MODE_TERMINATE = 2'd2;
  localparam int PEND_BIT = 12;
  // A loose bound on the control tokens inside the coder, below the counters'
  // wrap, so that a token made up or doubled shows as an excess.
  localparam logic [4:0] IN_FLIGHT_MAX = 5'd16;

  logic        se_fire;
  logic        ae_fire;
  logic        flush_in;
  logic        ctrl_in;
  logic        ctrl_out;
  logic [ 1:0] kind_in;
  logic [49:0] data_in;
  logic [49:0] data_out;

  assign se_fire  = se_tok_valid && ae_se_ready;
  assign ae_fire  = ae_tok_valid && nal_ae_ready;
  assign flush_in = se_tok_kind == SE_BIN && se_tok_data[2:1] == MODE_TERMINATE && se_tok_data[0];
  assign ctrl_in  = se_fire && (se_tok_kind != SE_BIN || flush_in);
  assign ctrl_out = ae_fire && ae_tok_kind != AE_DATA;
  // an END carries only the picture-end mark of its bin; its bin count is data
  assign kind_in  = flush_in ? AE_END : se_tok_kind;
  assign data_in  = flush_in ? {49'd0, se_tok_data[PEND_BIT]} : se_tok_data;
  assign data_out = ae_tok_kind == AE_END ? {49'd0, ae_tok_data[0]} : ae_tok_data;

  logic [ 4:0] in_count_q;
  logic [ 4:0] out_count_q;
  logic        watch_q;
  logic        watch_done_q;
  logic [ 4:0] watch_index_q;
  logic [ 1:0] watch_kind_q;
  logic [49:0] watch_data_q;
  logic        open_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q    <= '0;
      out_count_q   <= '0;
      watch_q       <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_index_q <= '0;
      watch_kind_q  <= '0;
      watch_data_q  <= '0;
      open_out_q    <= 1'b0;
    end else begin
      if (ctrl_in) in_count_q <= in_count_q + 5'd1;
      if (ctrl_out) out_count_q <= out_count_q + 5'd1;
      if (ctrl_in && watch_go && !watch_q && !watch_done_q) begin
        watch_q       <= 1'b1;
        watch_index_q <= in_count_q;
        watch_kind_q  <= kind_in;
        watch_data_q  <= data_in;
      end
      if (ctrl_out && watch_q && out_count_q == watch_index_q) begin
        watch_q      <= 1'b0;
        watch_done_q <= 1'b1;
      end
      if (ctrl_out) open_out_q <= ae_tok_kind == SE_SLICE;
    end
  end

  logic [4:0] in_flight;
  logic [4:0] watch_ahead;

  assign in_flight   = in_count_q - out_count_q;
  assign watch_ahead = watch_index_q - out_count_q;

  // nothing duplicated or made up, and a bounded number in flight
  f_ae_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= IN_FLIGHT_MAX);
  // the watched token is still ahead, and leaves unchanged in its turn
  f_ae_watch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !watch_q || watch_ahead < in_flight);
  f_ae_watch_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctrl_out && watch_q && out_count_q == watch_index_q) ||
      (ae_tok_kind == watch_kind_q && data_out == watch_data_q));
  // bytes leave only inside a slice
  f_ae_data_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ae_fire && ae_tok_kind == AE_DATA) || open_out_q);

  always @(posedge clk) begin
    if (rst_n) c_ae_watched_end : cover (watch_done_q && watch_kind_q == AE_END);
  end

endmodule

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
// The context store is cut out by the script, so its LPS ranges and shifts
// are free values every cycle. Token order does not depend on them.
module tq_cabac_ae_env (
    input logic        clk,
    input logic        rst_n,
    input logic        se_tok_valid,
    input logic [ 1:0] se_tok_kind,
    input logic [49:0] se_tok_data,
    input logic        nal_ae_ready,
    input logic        watch_go
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @* assume (rst_n == started);

  logic        ae_se_ready;
  logic        ae_tok_valid;
  logic [ 1:0] ae_tok_kind;
  logic [49:0] ae_tok_data;

  tq_cabac_ae u_ae (
      .clk         (clk),
      .rst_n       (rst_n),
      .se_tok_valid(se_tok_valid),
      .se_tok_kind (se_tok_kind),
      .se_tok_data (se_tok_data),
      .ae_se_ready (ae_se_ready),
      .ae_tok_valid(ae_tok_valid),
      .ae_tok_kind (ae_tok_kind),
      .ae_tok_data (ae_tok_data),
      .nal_ae_ready(nal_ae_ready)
  );

  tq_cabac_ae_formal u_formal (
      .clk         (clk),
      .rst_n       (rst_n),
      .watch_go    (watch_go),
      .se_tok_valid(se_tok_valid),
      .se_tok_kind (se_tok_kind),
      .se_tok_data (se_tok_data),
      .ae_se_ready (ae_se_ready),
      .ae_tok_valid(ae_tok_valid),
      .ae_tok_kind (ae_tok_kind),
      .ae_tok_data (ae_tok_data),
      .nal_ae_ready(nal_ae_ready)
  );

  // ---------------------------------------------------------------------------
  // Sequencer contract
  // ---------------------------------------------------------------------------
  // A token waits unchanged until taken. Bins come only inside a slice, which
  // a terminating bin of value 1 or a CUT ends, and a SLICE only outside one.
  // Bin mode 3 is never sent.
  logic        held_q;
  logic [51:0] held_token_q;
  logic        open_in_q;
  logic        se_fire;
  logic        se_bin;
  logic        se_flush;

  assign se_fire  = se_tok_valid && ae_se_ready;
  assign se_bin   = se_tok_kind == 2'd0;
  assign se_flush = se_bin && se_tok_data[2:1] == 2'd2 && se_tok_data[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      open_in_q <= 1'b0;
    end else begin
      held_q <= se_tok_valid && !ae_se_ready;
      if (se_fire && se_tok_kind == 2'd1) open_in_q <= 1'b1;
      else if (se_fire && (se_tok_kind == 2'd2 || se_flush)) open_in_q <= 1'b0;
    end
  end

  always @(posedge clk) held_token_q <= {se_tok_kind, se_tok_data};

  always @* begin
    if (rst_n) begin
      assume (!held_q || (se_tok_valid && {se_tok_kind, se_tok_data} == held_token_q));
      assume (!se_tok_valid || se_tok_kind != 2'd3);
      assume (!(se_tok_valid && se_bin) || (open_in_q && se_tok_data[2:1] != 2'd3));
      assume (!(se_tok_valid && se_tok_kind == 2'd1) || !open_in_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic ae_fire;

  assign ae_fire = ae_tok_valid && nal_ae_ready;

  always @(posedge clk) begin
    if (rst_n) begin
      c_end_out : cover (ae_fire && ae_tok_kind == 2'd3);
      c_cut_out_stalled : cover (ae_tok_valid && !nal_ae_ready && ae_tok_kind == 2'd2);
      c_input_full : cover (se_tok_valid && !ae_se_ready && open_in_q);
    end
  end

endmodule
