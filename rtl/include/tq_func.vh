// =============================================================================
// tq_func.vh : block index, context class and saturating adds
// =============================================================================
// Included inside module bodies after tq_defs.vh. Every name is a function.

// -----------------------------------------------------------------------------
// Block index
// -----------------------------------------------------------------------------
// Raster index of a luma4x4BlkIdx
function automatic [3:0] blk_raster;
  input [3:0] idx;
  begin
    blk_raster = {idx[3], idx[1], idx[2], idx[0]};
  end
endfunction

// The map swaps bits 1 and 2, so it is its own inverse
function automatic [3:0] raster_blk;
  input [3:0] raster_idx;
  begin
    raster_blk = blk_raster(raster_idx);
  end
endfunction

// -----------------------------------------------------------------------------
// Context class from neighbor counts
// -----------------------------------------------------------------------------
// Counts are at most 16, so the top bit of the half sum stays zero.
/* verilator lint_off UNUSEDSIGNAL */
function automatic [1:0] ctx_class;
  input have_a;
  input [TQ_NZ_BITS-1:0] count_a;
  input have_b;
  input [TQ_NZ_BITS-1:0] count_b;
  reg [  TQ_NZ_BITS:0] sum;
  reg [  TQ_NZ_BITS:0] half;
  reg [TQ_NZ_BITS-1:0] nc;
  begin
    sum  = {1'b0, count_a} + {1'b0, count_b} + 1'b1;
    half = sum >> 1;
    case ({
      have_a, have_b
    })
      2'b11:   nc = half[TQ_NZ_BITS-1:0];
      2'b10:   nc = count_a;
      2'b01:   nc = count_b;
      default: nc = {TQ_NZ_BITS{1'b0}};
    endcase
    if (nc < 5'd2) ctx_class = 2'd0;
    else if (nc < 5'd4) ctx_class = 2'd1;
    else if (nc < 5'd8) ctx_class = 2'd2;
    else ctx_class = 2'd3;
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// -----------------------------------------------------------------------------
// Saturating adds
// -----------------------------------------------------------------------------
function automatic [TQ_RATE_BITS-1:0] rate_add;
  input [TQ_RATE_BITS-1:0] augend;
  input [TQ_RATE_BITS-1:0] addend;
  reg [TQ_RATE_BITS:0] sum;
  begin
    sum = {1'b0, augend} + {1'b0, addend};
    rate_add = sum[TQ_RATE_BITS] ? {TQ_RATE_BITS{1'b1}} : sum[TQ_RATE_BITS-1:0];
  end
endfunction

function automatic [TQ_COST_BITS-1:0] cost_add;
  input [TQ_COST_BITS-1:0] augend;
  input [TQ_COST_BITS-1:0] addend;
  reg [TQ_COST_BITS:0] sum;
  begin
    sum = {1'b0, augend} + {1'b0, addend};
    cost_add = sum[TQ_COST_BITS] ? {TQ_COST_BITS{1'b1}} : sum[TQ_COST_BITS-1:0];
  end
endfunction
