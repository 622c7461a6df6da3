// =============================================================================
// tq_cabac_ae_out.v : bit packing, carry resolution and output tokens
// =============================================================================

module tq_cabac_ae_out (
    clk,
    rst_n,
    en,
    in_valid,
    in_kind,
    in_data,
    ae_tok_valid,
    ae_tok_kind,
    ae_tok_data,
    nal_ae_ready
);

  `include "tq_cabac_defs.vh"

  localparam integer BITS_W = 7;
  localparam integer ACC_W = 7;
  localparam integer CAT_W = ACC_W + BITS_W;
  localparam integer FILL_W = 4;
  localparam integer BYTE_W = 8;
  localparam integer REST_W = 3;  // a byte is packed only when rest is 0 to 6
  localparam integer DATA_BYTES = 4;
  localparam integer COUNT_W = 3;
  localparam integer RUN_W = TQC_BINS_W;  // 0xFF bytes of one slice
  localparam [FILL_W:0] TOTAL_BYTE = 5'd8;
  localparam [FILL_W-1:0] FILL_BYTE = 4'd8;
  localparam [BYTE_W-1:0] BYTE_FF = 8'hFF;
  localparam [BYTE_W-1:0] BYTE_00 = 8'h00;

  // items from the range stage and to the carry stage
  localparam integer ITEM_KIND_W = 3;
  localparam [ITEM_KIND_W-1:0] ITEM_BITS = 3'd0;
  localparam [ITEM_KIND_W-1:0] ITEM_PAD = 3'd1;
  localparam [ITEM_KIND_W-1:0] ITEM_END = 3'd2;
  localparam [ITEM_KIND_W-1:0] ITEM_SLICE = 3'd3;
  localparam [ITEM_KIND_W-1:0] ITEM_CUT = 3'd4;
  localparam [ITEM_KIND_W-1:0] ITEM_BYTE = 3'd5;
  localparam integer BITS_CARRY_BIT = 0;
  localparam integer BITS_COUNT_LSB = 1;  // [4:1]
  localparam integer BITS_VALUE_LSB = 5;  // [11:5]
  localparam integer BYTE_CARRY_BIT = 0;
  localparam integer BYTE_VALID_BIT = 1;
  localparam integer BYTE_VALUE_LSB = 2;  // [9:2]

  // carry stage states
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd1;
  localparam [STATE_W-1:0] ST_END = 2'd2;

  // output queue
  localparam integer TOKEN_W = TQC_TOK_KIND_W + TQC_TOK_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer OCC_W = 3;
  localparam [OCC_W-1:0] QUEUE_FULL = 3'd4;

  input wire clk;
  input wire rst_n;
  output wire en;

  input wire in_valid;
  input wire [ITEM_KIND_W-1:0] in_kind;
  input wire [TQC_TOK_W-1:0] in_data;

  output wire ae_tok_valid;
  output wire [TQC_TOK_KIND_W-1:0] ae_tok_kind;
  output wire [TQC_TOK_W-1:0] ae_tok_data;
  input wire nal_ae_ready;

  reg run;
  reg [STATE_W-1:0] state;

  assign en = run && state == ST_IDLE;

  // ===========================================================================
  // Bit packer
  // ===========================================================================
  // The first bit of a slice arrives already dropped from its item's count,
  // as the standard's firstBitFlag does.
  reg [ACC_W-1:0] acc;
  reg [FILL_W-1:0] fill;

  reg p3_valid;
  reg [ITEM_KIND_W-1:0] p3_kind;
  reg [TQC_TOK_W-1:0] p3_data;

  wire in_carry = in_data[BITS_CARRY_BIT];
  wire [FILL_W-1:0] in_count = in_data[BITS_COUNT_LSB+:FILL_W];
  wire [BITS_W-1:0] in_bits = in_data[BITS_VALUE_LSB+:BITS_W];

  reg [FILL_W-1:0] count;
  reg [ACC_W-1:0] fill_mask;
  reg carry_out;
  reg [ACC_W-1:0] acc_carried;
  reg [CAT_W-1:0] cat;
  reg [CAT_W:0] cat_pad;
  reg [FILL_W:0] total;
  reg [FILL_W:0] rest;
  reg [BYTE_W-1:0] packed_byte;

  always @(*) begin
    count       = in_count;
    fill_mask   = ~({ACC_W{1'b1}} << fill);
    carry_out   = in_carry && ((acc | ~fill_mask) == {ACC_W{1'b1}});
    acc_carried = (acc + {{(ACC_W - 1) {1'b0}}, in_carry}) & fill_mask;
    cat         = ({{BITS_W{1'b0}}, acc_carried} << count) |
        ({{ACC_W{1'b0}}, in_bits} & ~({CAT_W{1'b1}} << count));
    total       = {1'b0, fill} + {1'b0, count};
    rest        = total - TOTAL_BYTE;
    cat_pad     = {1'b0, cat};
    packed_byte = cat_pad[{1'b0, rest[REST_W-1:0]}+:BYTE_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc        <= {ACC_W{1'b0}};
      fill       <= {FILL_W{1'b0}};
      p3_valid   <= 1'b0;
      p3_kind    <= ITEM_BYTE;
      p3_data    <= {TQC_TOK_W{1'b0}};
    end else if (en) begin
      p3_valid <= in_valid;
      p3_kind  <= in_kind;
      p3_data  <= in_data;
      if (in_valid && in_kind == ITEM_BITS) begin
        p3_kind                          <= ITEM_BYTE;
        p3_data                          <= {TQC_TOK_W{1'b0}};
        p3_data[BYTE_CARRY_BIT]          <= carry_out;
        if (total >= TOTAL_BYTE) begin
          acc                            <= cat[ACC_W-1:0] & ~({ACC_W{1'b1}} << rest);
          fill                           <= rest[FILL_W-1:0];
          p3_data[BYTE_VALID_BIT]        <= 1'b1;
          p3_data[BYTE_VALUE_LSB+:BYTE_W] <= packed_byte;
        end else begin
          acc  <= cat[ACC_W-1:0];
          fill <= total[FILL_W-1:0];
        end
      end else if (in_valid && in_kind == ITEM_PAD) begin
        // zero bits to the byte boundary
        acc                              <= {ACC_W{1'b0}};
        fill                             <= {FILL_W{1'b0}};
        p3_kind                          <= ITEM_BYTE;
        p3_data                          <= {TQC_TOK_W{1'b0}};
        p3_data[BYTE_VALID_BIT]          <= fill != {FILL_W{1'b0}};
        p3_data[BYTE_VALUE_LSB+:BYTE_W]  <= {1'b0, acc} << (FILL_BYTE - fill);
      end else if (in_valid && (in_kind == ITEM_SLICE || in_kind == ITEM_CUT)) begin
        acc  <= {ACC_W{1'b0}};
        fill <= {FILL_W{1'b0}};
      end
    end
  end

  // ===========================================================================
  // Carry resolution
  // ===========================================================================
  // The newest byte that a carry can still reach is held with the count of
  // 0xFF bytes behind it. A carry adds one to the held byte and turns the
  // run into zero bytes, and a byte other than 0xFF releases the held byte
  // and its run unchanged.
  reg held_valid;
  reg [BYTE_W-1:0] held;
  reg [RUN_W-1:0] run_count;
  reg [BYTE_W-1:0] drain_byte;
  reg [RUN_W-1:0] drain_count;
  reg end_pending;
  reg [TQC_TOK_W-1:0] end_data;

  wire p3_carry = p3_data[BYTE_CARRY_BIT];
  wire p3_byte_valid = p3_data[BYTE_VALID_BIT];
  wire [BYTE_W-1:0] p3_byte = p3_data[BYTE_VALUE_LSB+:BYTE_W];

  // token to the queue
  reg wr_valid;
  reg [TQC_TOK_KIND_W-1:0] wr_kind;
  reg [TQC_TOK_W-1:0] wr_data;

  // release of the held byte and its run
  reg release_now;
  reg [BYTE_W-1:0] release_first;
  reg [BYTE_W-1:0] release_byte;

  always @(*) begin
    release_now   = 1'b0;
    release_first = held;
    release_byte  = BYTE_FF;
    if (en && p3_valid && p3_kind == ITEM_BYTE && p3_carry) begin
      release_now   = 1'b1;
      release_first = held + 1'b1;
      release_byte  = BYTE_00;
    end else if (en && p3_valid && p3_kind == ITEM_BYTE && p3_byte_valid && held_valid &&
                 p3_byte != BYTE_FF) begin
      release_now = 1'b1;
    end else if (en && p3_valid && p3_kind == ITEM_END && held_valid) begin
      release_now = 1'b1;
    end
  end

  function [TQC_TOK_W-1:0] data_token;
    input [BYTE_W-1:0] first;
    input [BYTE_W-1:0] fill_byte;
    input [COUNT_W-1:0] bytes;
    begin
      data_token = {TQC_TOK_W{1'b0}};
      data_token[TQC_DATA_COUNT_LSB+:COUNT_W] = bytes;
      data_token[TQC_DATA_BYTES_LSB+:BYTE_W] = first;
      data_token[TQC_DATA_BYTES_LSB+BYTE_W+:3*BYTE_W] = {3{fill_byte}};
    end
  endfunction

  always @(*) begin
    wr_valid = 1'b0;
    wr_kind  = TQC_AE_DATA;
    wr_data  = {TQC_TOK_W{1'b0}};
    if (state == ST_DRAIN && run) begin
      wr_valid = 1'b1;
      wr_data  = data_token(drain_byte, drain_byte,
                            (drain_count > DATA_BYTES) ? DATA_BYTES[COUNT_W-1:0] :
                            drain_count[COUNT_W-1:0]);
    end else if (state == ST_END && run) begin
      wr_valid = 1'b1;
      wr_kind  = TQC_AE_END;
      wr_data  = end_data;
    end else if (release_now) begin
      wr_valid = 1'b1;
      wr_data  = data_token(release_first, release_byte,
                            (run_count >= DATA_BYTES - 1) ? DATA_BYTES[COUNT_W-1:0] :
                            run_count[COUNT_W-1:0] + 1'b1);
    end else if (en && p3_valid && p3_kind == ITEM_END) begin
      wr_valid = 1'b1;
      wr_kind  = TQC_AE_END;
      wr_data  = p3_data;
    end else if (en && p3_valid && p3_kind == ITEM_SLICE) begin
      wr_valid = 1'b1;
      wr_kind  = TQC_AE_SLICE;
      wr_data  = p3_data;
    end else if (en && p3_valid && p3_kind == ITEM_CUT) begin
      wr_valid = 1'b1;
      wr_kind  = TQC_AE_CUT;
      wr_data  = p3_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      held_valid  <= 1'b0;
      held        <= BYTE_00;
      run_count   <= {RUN_W{1'b0}};
      drain_byte  <= BYTE_00;
      drain_count <= {RUN_W{1'b0}};
      end_pending <= 1'b0;
      end_data    <= {TQC_TOK_W{1'b0}};
    end else begin
      // chain update
      if (en && p3_valid) begin
        if (p3_kind == ITEM_BYTE) begin
          if (release_now) begin
            held_valid <= p3_byte_valid;
            held       <= p3_byte;
            run_count  <= {RUN_W{1'b0}};
          end else if (p3_byte_valid && held_valid) begin
            run_count <= count_up(run_count);
          end else if (p3_byte_valid) begin
            held_valid <= 1'b1;
            held       <= p3_byte;
          end
        end else begin
          held_valid <= 1'b0;
          run_count  <= {RUN_W{1'b0}};
        end
      end

      // release longer than one token, then the END token
      if (release_now && p3_kind == ITEM_END) begin
        end_pending <= 1'b1;
        end_data    <= p3_data;
      end
      if (release_now && run_count > DATA_BYTES - 1) begin
        state       <= ST_DRAIN;
        drain_byte  <= release_byte;
        drain_count <= run_count - (DATA_BYTES - 1);
      end else if (release_now && p3_kind == ITEM_END) begin
        state <= ST_END;
      end else if (state == ST_DRAIN && run) begin
        drain_count <= drain_count - DATA_BYTES;
        if (drain_count <= DATA_BYTES) state <= end_pending ? ST_END : ST_IDLE;
      end else if (state == ST_END && run) begin
        state       <= ST_IDLE;
        end_pending <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  // Slot 0 drives the port. The coder runs only while a slot is free at the
  // start of the cycle, so at most one token a cycle is written and none is
  // lost; run is registered to keep the port's ready off the stall path.
  reg head_valid;
  reg [TOKEN_W-1:0] slot [0:QUEUE_DEPTH-1];
  reg [OCC_W-1:0] occupancy;
  reg [OCC_W-1:0] occupancy_next;
  wire pop = head_valid && nal_ae_ready;
  integer i;

  assign ae_tok_valid = head_valid;
  assign ae_tok_kind  = slot[0][TQC_TOK_W+:TQC_TOK_KIND_W];
  assign ae_tok_data  = slot[0][TQC_TOK_W-1:0];

  always @(*) begin
    occupancy_next = occupancy + {{(OCC_W - 1) {1'b0}}, wr_valid} - {{(OCC_W - 1) {1'b0}}, pop};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run        <= 1'b0;
      occupancy  <= {OCC_W{1'b0}};
      head_valid <= 1'b0;
    end else begin
      run        <= occupancy_next < QUEUE_FULL;
      occupancy  <= occupancy_next;
      head_valid <= occupancy_next != {OCC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (pop) begin
        if (wr_valid && occupancy == i[OCC_W-1:0] + 1'b1) slot[i] <= {wr_kind, wr_data};
        else if (i < QUEUE_DEPTH - 1) slot[i] <= slot[i+1];
      end else if (wr_valid && occupancy == i[OCC_W-1:0]) begin
        slot[i] <= {wr_kind, wr_data};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run count increment in halves
  // ---------------------------------------------------------------------------
  // The upper half steps on an AND of the lower half, beside the lower half's
  // own increment, so that no carry ripples through all bits.
  function [RUN_W-1:0] count_up;
    input [RUN_W-1:0] value;
    begin
      count_up = {value[RUN_W-1:RUN_W/2] + {{(RUN_W / 2 - 1) {1'b0}}, &value[RUN_W/2-1:0]},
                  value[RUN_W/2-1:0] + 1'b1};
    end
  endfunction

endmodule
