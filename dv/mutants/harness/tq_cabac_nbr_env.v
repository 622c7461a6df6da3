// =============================================================================
// tq_cabac_nbr_env.v : input rules of the neighbor unit miter
// =============================================================================

module tq_seq_env (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_top_rd_valid,
    input  wire [ 1:0] in_top_rd_slot,
    input  wire        se_mb_start,
    input  wire [ 1:0] in_mb_slot,
    input  wire        gold_nbr_ctx_valid,
    input  wire [44:0] u_top__rdata,
    input  wire        gold_u_top__en,
    input  wire        gold_u_top__we,
    output wire        env_ok
);

  localparam integer SLOTS = 4;
  localparam [3:0] QUIET = 4'd8;

  // ---------------------------------------------------------------------------
  // Slots whose record has been taken
  // ---------------------------------------------------------------------------
  // A slot counts once its top read has gone QUIET cycles without another
  // read. The record input needs 58, so 8 constrains less than it does.
  reg             last_valid_q;
  reg [      1:0] last_slot_q;
  reg [      3:0] quiet_q;
  reg [SLOTS-1:0] taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= 2'd0;
      quiet_q      <= 4'd0;
      taken_q      <= {SLOTS{1'b0}};
    end else if (in_top_rd_valid) begin
      last_valid_q            <= 1'b1;
      last_slot_q             <= in_top_rd_slot;
      quiet_q                 <= 4'd0;
      taken_q[in_top_rd_slot] <= 1'b0;
    end else if (last_valid_q && (quiet_q != QUIET)) begin
      quiet_q <= quiet_q + 4'd1;
      if (quiet_q == QUIET - 4'd1) begin
        taken_q[last_slot_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context of the last start
  // ---------------------------------------------------------------------------
  reg pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (se_mb_start) begin
      pending_q <= 1'b1;
    end else if (gold_nbr_ctx_valid) begin
      pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Top store read word
  // ---------------------------------------------------------------------------
  reg        primed_q;
  reg        read_q;
  reg [44:0] rdata_q;

  always @(posedge clk) begin
    primed_q <= 1'b1;
    read_q   <= gold_u_top__en && !gold_u_top__we;
    rdata_q  <= u_top__rdata;
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  // CABAC Microarchitecture 9: an MB starts in a slot only once its record is taken
  wire start_ok = !se_mb_start || taken_q[in_mb_slot];
  // CABAC Microarchitecture 4: the next se_mb_start waits for nbr_ctx_valid
  wire spacing_ok = !se_mb_start || !pending_q || gold_nbr_ctx_valid;
  // Tambaqui-MD Microarchitecture 5: tq_ram_sp keeps its last read word until the next read
  wire hold_ok = !primed_q || read_q || (u_top__rdata == rdata_q);

  assign env_ok = start_ok && spacing_ok && hold_ok;

endmodule
