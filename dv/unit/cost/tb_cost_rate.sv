// =============================================================================
// tb_cost_rate.sv : rate and token units against a reference
// =============================================================================

`timescale 1ns / 1ps

// -----------------------------------------------------------------------------
// Rate tables
// -----------------------------------------------------------------------------
class rate_tables;
  bit [7:0] token[340];
  bit [7:0] level[ 80];
  bit [7:0] last [ 80];

  // Uniform bytes, or small values so that long sums stay readable
  function void fill(bit narrow);
    foreach (token[i]) token[i] = narrow ? 8'($urandom_range(0, 15)) : 8'($urandom);
    foreach (level[i]) level[i] = narrow ? 8'($urandom_range(0, 15)) : 8'($urandom);
    foreach (last[i]) last[i] = narrow ? 8'($urandom_range(0, 15)) : 8'($urandom);
  endfunction

  function void fill_max();
    foreach (token[i]) token[i] = 8'hFF;
    foreach (level[i]) level[i] = 8'hFF;
    foreach (last[i]) last[i] = 8'hFF;
  endfunction

  function bit [2719:0] token_vec();
    for (int i = 0; i < 340; i++) token_vec[8*i+:8] = token[i];
  endfunction

  function bit [639:0] level_vec();
    for (int i = 0; i < 80; i++) level_vec[8*i+:8] = level[i];
  endfunction

  function bit [639:0] last_vec();
    for (int i = 0; i < 80; i++) last_vec[8*i+:8] = last[i];
  endfunction
endclass

// -----------------------------------------------------------------------------
// One block
// -----------------------------------------------------------------------------
typedef enum int {
  P_ZERO,
  P_SPARSE,
  P_SMALL,
  P_ESCAPE,
  P_EXTREME,
  P_FULL
} profile_e;

class rate_item;
  rand bit [2:0] cat;
  rand profile_e profile;
  rand bit ctx_valid;
  rand bit [1:0] ctx;
  bit signed [15:0] lev[16];
  bit [15:0] tag;

  constraint c_cat {cat inside {[0 : 4]};}
  constraint c_profile {
    profile dist {
      P_ZERO := 1,
      P_SPARSE := 4,
      P_SMALL := 4,
      P_ESCAPE := 3,
      P_EXTREME := 1,
      P_FULL := 2
    };
  }

  function bit signed [15:0] pick_level();
    int m;
    case (profile)
      P_SPARSE, P_SMALL: m = $urandom_range(1, 3);
      P_ESCAPE: begin
        case ($urandom_range(
            0, 3
        ))
          0: m = $urandom_range(13, 17);
          1: m = $urandom_range(18, 300);
          2: m = $urandom_range(300, 32767);
          default: m = $urandom_range(1, 14);
        endcase
      end
      P_EXTREME: m = ($urandom_range(0, 1) != 0) ? 32767 : 32768;
      default: m = $urandom_range(1, 40);
    endcase
    if (m == 32768) return 16'sh8000;
    return ($urandom_range(0, 1) != 0) ? 16'(-m) : 16'(m);
  endfunction

  // Payload is sized and filled here rather than through constraints
  function void post_randomize();
    int chance;
    case (profile)
      P_ZERO: chance = 0;
      P_SPARSE: chance = 15;
      P_FULL, P_EXTREME: chance = 100;
      default: chance = 50;
    endcase
    foreach (lev[i]) lev[i] = ($urandom_range(1, 100) <= chance) ? pick_level() : 16'sd0;
    // Chroma DC uses four levels, and the unit must ignore the rest
    if (cat == 3 && $urandom_range(0, 1) != 0) for (int i = 4; i < 16; i++) lev[i] = 16'sh7FFF;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reference
// -----------------------------------------------------------------------------
typedef struct {
  int tc;
  int last;
  int rest;
  int bits;
  bit [15:0] tag;
} rate_result;

class rate_model;
  rate_tables tables;

  // Frame zigzag as (x, y) of each scan position
  static const int scan_x[16] = '{0, 1, 0, 0, 1, 2, 3, 2, 1, 0, 1, 2, 3, 3, 2, 3};
  static const int scan_y[16] = '{0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 3, 2, 1, 2, 3, 3};

  function new(rate_tables t);
    tables = t;
  endfunction

  static function int floor_log2(int v);
    int r = 0;
    while (v > 1) begin
      v = v / 2;
      r++;
    end
    return r;
  endfunction

  function int levbits(int cat, int m);
    if (m < 15) return tables.level[cat*16+m];
    return tables.level[cat*16+15] + 4 * (2 * floor_log2(m - 14) + 1);
  endfunction

  function int token_bits(int cat, int ctx, int tc);
    return tables.token[(cat*4+ctx)*17+tc];
  endfunction

  function rate_result predict(rate_item it);
    int z[16];
    int first, count;
    rate_result r;
    count = (it.cat == 3) ? 4 : 16;
    first = (it.cat == 1 || it.cat == 4) ? 1 : 0;
    for (int s = 0; s < count; s++) begin
      int v = (it.cat == 3) ? int'(it.lev[s]) : int'(it.lev[4*scan_y[s]+scan_x[s]]);
      z[s] = (v < 0) ? -v : v;
    end
    r.tc   = 0;
    r.last = 0;
    r.rest = 0;
    for (int s = first; s < count; s++) begin
      if (z[s] != 0) begin
        r.tc++;
        r.last = s;
        r.rest += levbits(it.cat, z[s]);
      end
    end
    if (r.tc > 0) r.rest += tables.last[it.cat*16+r.last];
    if (r.rest > 65535) r.rest = 65535;
    r.bits = r.rest + (it.ctx_valid ? token_bits(it.cat, it.ctx, r.tc) : 0);
    if (r.bits > 65535) r.bits = 65535;
    r.tag = it.tag;
    return r;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
module tb_cost_rate;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [15:0] in_tag = '0;
  logic [2:0] in_cat = '0;
  logic [255:0] in_lev = '0;
  logic in_ctx_valid = 1'b0;
  logic [1:0] in_ctx = '0;
  logic [2719:0] ws_token = '0;
  logic [639:0] ws_level = '0;
  logic [639:0] ws_last = '0;
  wire rate_valid;
  wire [15:0] rate_tag;
  wire [4:0] rate_tc;
  wire [3:0] rate_last;
  wire [15:0] rate_rest;
  wire [15:0] rate_bits;

  logic [2:0] tok_cat = '0;
  logic [1:0] tok_ctx = '0;
  logic [4:0] tok_tc = '0;
  wire [7:0] tok_bits;

  always #1 clk = ~clk;

  tq_cost_rate dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_cat(in_cat),
      .in_lev(in_lev),
      .in_ctx_valid(in_ctx_valid),
      .in_ctx(in_ctx),
      .ws_token(ws_token),
      .ws_level(ws_level),
      .ws_last(ws_last),
      .rate_valid(rate_valid),
      .rate_tag(rate_tag),
      .rate_tc(rate_tc),
      .rate_last(rate_last),
      .rate_rest(rate_rest),
      .rate_bits(rate_bits)
  );

  tq_cost_token dut_token (
      .in_cat(tok_cat),
      .in_ctx(tok_ctx),
      .in_tc(tok_tc),
      .ws_token(ws_token),
      .token_bits(tok_bits)
  );

  localparam int RATE_LATENCY = 4;
  localparam int BLOCKS_PER_TABLE = 1500;
  localparam int TABLE_SETS = 4;

  rate_tables tables;
  rate_model model;
  rate_result expected[$];
  int checked = 0;
  int mismatches = 0;
  int errors = 0;
  int cycle = 0;
  int sent_cycle[$];
  int hits_cat_zero[5];
  int hits_cat_escape[5];
  int hits_cat_full[5];

  always @(posedge clk) cycle <= cycle + 1;

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n && rate_valid) begin
      rate_result e;
      int sent;
      if (expected.size() == 0) begin
        $error("rate result with nothing outstanding (tag %0h)", rate_tag);
        errors++;
      end else begin
        e = expected.pop_front();
        sent = sent_cycle.pop_front();
        if (cycle - sent != RATE_LATENCY) begin
          $error("tag %0h latency %0d, expected %0d", rate_tag, cycle - sent, RATE_LATENCY);
          errors++;
        end
        if (rate_tag !== e.tag || rate_tc !== 5'(e.tc) || rate_last !== 4'(e.last) ||
            rate_rest !== 16'(e.rest) || rate_bits !== 16'(e.bits)) begin
          $error(
              "tag %0h: got tc %0d last %0d rest %0d bits %0d, expected tag %0h tc %0d last %0d rest %0d bits %0d",
              rate_tag, rate_tc, rate_last, rate_rest, rate_bits, e.tag, e.tc, e.last, e.rest,
              e.bits);
          mismatches++;
          errors++;
        end
        checked++;
      end
    end
  end

  task automatic load_tables();
    ws_token = tables.token_vec();
    ws_level = tables.level_vec();
    ws_last  = tables.last_vec();
  endtask

  task automatic drain();
    repeat (RATE_LATENCY + 2) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d results missing", expected.size());
      errors++;
      expected.delete();
      sent_cycle.delete();
    end
  endtask

  task automatic send(rate_item it);
    rate_result r = model.predict(it);
    in_valid     <= 1'b1;
    in_tag       <= it.tag;
    in_cat       <= it.cat;
    in_ctx_valid <= it.ctx_valid;
    in_ctx       <= it.ctx;
    for (int i = 0; i < 16; i++) in_lev[16*i+:16] <= it.lev[i];
    expected.push_back(r);
    sent_cycle.push_back(cycle + 1);
    if (r.tc == 0) hits_cat_zero[it.cat]++;
    if (it.profile == P_ESCAPE || it.profile == P_EXTREME) hits_cat_escape[it.cat]++;
    if (r.tc == ((it.cat == 3) ? 4 : (it.cat == 1 || it.cat == 4) ? 15 : 16))
      hits_cat_full[it.cat]++;
    @(posedge clk);
  endtask

  // The caller drops the valid, so back-to-back blocks never schedule two
  // writes of in_valid in one time step
  task automatic idle(int cycles);
    in_valid <= 1'b0;
    in_lev   <= {16{16'hDEAD}};
    repeat (cycles) @(posedge clk);
  endtask

  // Token unit: every entry of every table set
  task automatic check_token_unit();
    for (int cat = 0; cat < 5; cat++) begin
      for (int ctx = 0; ctx < 4; ctx++) begin
        for (int tc = 0; tc <= 16; tc++) begin
          tok_cat = 3'(cat);
          tok_ctx = 2'(ctx);
          tok_tc  = 5'(tc);
          #0.1;
          if (tok_bits !== 8'(model.token_bits(cat, ctx, tc))) begin
            $error("token[%0d][%0d][%0d] = %0d, expected %0d", cat, ctx, tc, tok_bits,
                   model.token_bits(cat, ctx, tc));
            errors++;
          end
        end
      end
    end
  endtask

  initial begin
    rate_item it;
    int seed_tag;
    seed_tag = 0;
    tables = new();
    model = new(tables);
    it = new();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int set = 0; set < TABLE_SETS + 1; set++) begin
      if (set == TABLE_SETS) tables.fill_max();
      else tables.fill(set == 1);
      load_tables();
      check_token_unit();
      @(posedge clk);
      for (int n = 0; n < BLOCKS_PER_TABLE; n++) begin
        if (!it.randomize()) $fatal(1, "randomize failed");
        it.tag = 16'(seed_tag++);
        send(it);
        // Gaps on some sets, back to back on the others
        if (set[0] && $urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
      end
      idle(0);
      drain();
    end

    // Reset in the middle of traffic drops everything in flight
    for (int n = 0; n < 3; n++) begin
      if (!it.randomize()) $fatal(1, "randomize failed");
      it.tag = 16'(seed_tag++);
      send(it);
    end
    idle(0);
    rst_n <= 1'b0;
    expected.delete();
    sent_cycle.delete();
    @(posedge clk);
    #0.1;
    if (rate_valid !== 1'b0) begin
      $error("rate_valid high during reset");
      errors++;
    end
    @(posedge clk);
    rst_n <= 1'b1;
    // A block in the first cycle after reset
    if (!it.randomize()) $fatal(1, "randomize failed");
    it.tag = 16'(seed_tag++);
    send(it);
    idle(0);
    drain();

    for (int c = 0; c < 5; c++) begin
      if (hits_cat_zero[c] == 0 || hits_cat_escape[c] == 0 || hits_cat_full[c] == 0) begin
        $error("category %0d not exercised: zero %0d escape %0d full %0d", c, hits_cat_zero[c],
               hits_cat_escape[c], hits_cat_full[c]);
        errors++;
      end
    end
    if (checked < TABLE_SETS * BLOCKS_PER_TABLE) begin
      $error("only %0d blocks checked", checked);
      errors++;
    end
    $display("cost_rate: %0d passed, %0d failed", checked - mismatches, errors);
    if (errors != 0) $error("FAIL");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #200000;
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
