// =============================================================================
// tb_regs.sv : unit testbench of the register file
// =============================================================================

`timescale 1ns / 1ps

module tb_regs;

  import tq_regs_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Addresses and fields
  // ---------------------------------------------------------------------------
  localparam bit [16:0] A_ID = 17'h00000;
  localparam bit [16:0] A_VERSION = 17'h00004;
  localparam bit [16:0] A_STATUS = 17'h00008;
  localparam bit [16:0] A_ERR = 17'h0000C;
  localparam bit [16:0] A_IRQ_EN = 17'h00010;
  localparam bit [16:0] A_ABORT = 17'h00014;
  localparam bit [16:0] A_PERF_MBS = 17'h00020;
  localparam bit [16:0] A_PERF_BUSY = 17'h00024;
  localparam bit [16:0] A_PERF_LAST = 17'h00028;
  localparam bit [16:0] A_PERF_MAX = 17'h0002C;
  localparam bit [16:0] A_PERF_CLEAR = 17'h00030;

  localparam int E_CAND_IGNORED = 0;
  localparam int E_CAND_MISSING = 1;
  localparam int E_CAND_FRAMING = 2;
  localparam int E_SRC_MALFORMED = 3;
  localparam int E_MB_DROPPED = 4;
  localparam int E_ABORT_IGNORED = 5;
  localparam int E_WRITE_REJECT = 6;
  localparam int E_BAD_ADDRESS = 7;
  localparam int E_COMMIT_IGNORED = 8;

  localparam int SS_ACTIVE_BANK = 0;
  localparam int SS_ACTIVE_VALID = 1;
  localparam int SS_PENDING = 2;
  localparam int SS_WRITABLE = 3;
  localparam int SS_ENABLED = 4;
  localparam int SS_PIC_OPEN = 16;

  // regs_ws_done after a launching pre_s1_start, with the table RAM free
  localparam int FETCH_CYCLES = 61;
  localparam int FETCH_LIMIT = 300;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  function automatic bit [16:0] s_reg(int stream, int offset);
    return 17'(32'h100 + 32'h20 * stream + offset);
  endfunction

  function automatic bit [16:0] b_reg(int bank, int index);
    return 17'(32'h1000 + 32'h40 * bank + 4 * index);
  endfunction

  function automatic bit [16:0] t_word(int bank, int word);
    return 17'(32'h10000 + 32'h800 * bank + 4 * word);
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b1;
  logic          irq;
  logic          psel = 1'b0;
  logic          penable = 1'b0;
  logic          pwrite = 1'b0;
  logic [  16:0] paddr = '0;
  logic [  31:0] pwdata = '0;
  logic [   3:0] pstrb = '0;
  logic [   2:0] pprot = '0;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic          regs_dq_ready;
  logic          pre_desc_valid = 1'b0;
  logic [   2:0] src_desc_stream = '0;
  logic [   3:0] src_desc_tag = '0;
  logic [   7:0] src_desc_mbx = '0;
  logic [   7:0] src_desc_mby = '0;
  logic          pre_desc_slice = 1'b0;
  logic [   6:0] src_desc_qpd = '0;
  logic          regs_rsp_valid;
  logic          regs_rsp_drop;
  logic [   1:0] regs_rsp_qid;
  logic [   8:0] regs_rsp_width;
  logic [   7:0] regs_rsp_height;
  logic          regs_rsp_ptype;
  logic          pre_dq_drop = 1'b0;
  logic [   1:0] pre_dq_qid = '0;
  logic          out_dq_retire = 1'b0;
  logic [   1:0] out_dq_qid = '0;
  logic [  31:0] regs_last_tag;
  logic [   7:0] regs_tag_valid;
  logic          pre_s1_start = 1'b0;
  logic          pre_s1_slot = 1'b0;
  logic [   1:0] pre_s1_qid = '0;
  logic          pre_s2_slot = 1'b0;
  logic [   1:0] regs_ws_done;
  logic [   5:0] ws_qp_y;
  logic [   5:0] ws_qp_cb;
  logic [   5:0] ws_qp_cr;
  logic [1535:0] ws_mf;
  logic [1535:0] ws_ls;
  logic [  15:0] ws_lambda;
  logic [2719:0] ws_token;
  logic [ 639:0] ws_level;
  logic [ 639:0] ws_last;
  logic [   7:0] ws_round_intra;
  logic [   7:0] ws_round_inter;
  logic [  31:0] ws_modebits0;
  logic [  31:0] ws_modebits1;
  logic [  31:0] ws_modebits2;
  logic [  31:0] ws_thr0;
  logic [  31:0] ws_thr1;
  logic [  31:0] ws_thr2;
  logic          ws_policy;
  logic          ws_ptype;
  logic [   8:0] ws_width;
  logic [   7:0] ws_height;
  logic [   2:0] ws_stream;
  logic [   3:0] ws_tag;
  logic [   7:0] ws_mbx;
  logic [   7:0] ws_mby;
  logic          ws_slice;
  logic [   7:0] ws_gen;
  logic [   1:0] ws_qid;
  logic          pre_ev_cand_ignored = 1'b0;
  logic          pre_ev_cand_missing = 1'b0;
  logic          pre_ev_cand_framing = 1'b0;
  logic          pre_ev_src_malformed = 1'b0;
  logic [   2:0] pre_ev_stream = '0;
  logic          cost_perf_done = 1'b0;
  logic [  15:0] cost_perf_cycles = '0;
  logic          pre_abort_valid = 1'b0;
  logic [   2:0] pre_abort_stream = '0;
  logic [   3:0] pre_abort_tag = '0;
  logic          regs_abort_ack;
  logic          regs_abort_valid;
  logic [   2:0] regs_abort_stream;
  logic [   3:0] regs_abort_tag;
  logic [   7:0] regs_abort_gen;

  tq_regs dut (.*);

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  tq_regs_model model = new();
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int max_table_wait = 0;
  int fetch_cycles_idle = 0;
  int fetch_cycles_busy = 0;
  int fetch_apb_accesses = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic check_eq(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, actual, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  // Register accesses complete with two wait states and table RAM accesses within three. The
  // register file sees a port event one cycle after the ports do, so a write takes effect in
  // the cycle after its transfer completes, and a descriptor accepted at the port in the
  // completion cycle reaches the register file in that same later cycle. A hook drives its
  // one-cycle event there.
  localparam int HOOK_NONE = 0;
  localparam int HOOK_DESC = 1;
  localparam int HOOK_EVENT = 2;
  localparam int HOOK_PERF = 3;
  localparam int REG_WAITS = 2;
  localparam int TABLE_WAITS = 3;

  logic [2:0] hook_stream;
  logic [3:0] hook_tag;
  logic [7:0] hook_mbx;
  logic [7:0] hook_mby;
  logic [6:0] hook_qpd;
  bit         rsp_drop;
  int         rsp_qid;
  int         rsp_width;
  int         rsp_height;
  int         rsp_ptype;
  int         last_wait;

  task automatic drive_desc(bit [2:0] stream, bit [3:0] tag, bit [7:0] mbx, bit [7:0] mby,
                            bit slice, bit [6:0] qpd);
    pre_desc_valid  <= 1'b1;
    src_desc_stream <= stream;
    src_desc_tag    <= tag;
    src_desc_mbx    <= mbx;
    src_desc_mby    <= mby;
    pre_desc_slice  <= slice;
    src_desc_qpd    <= qpd;
  endtask

  task automatic take_rsp();
    check(regs_rsp_valid, "answer one cycle after the descriptor");
    rsp_drop   = regs_rsp_drop;
    rsp_qid    = regs_rsp_qid;
    rsp_width  = regs_rsp_width;
    rsp_height = regs_rsp_height;
    rsp_ptype  = regs_rsp_ptype;
  endtask

  task automatic apb(bit write, bit [16:0] addr, bit [31:0] wdata, bit [3:0] strb,
                     output bit [31:0] rdata, output bit err, input int hook = HOOK_NONE);
    int waits;
    bit table_access;
    table_access = addr >= 17'h10000 && addr < 17'h18000 && addr[1:0] == 0;
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    // pready seen here is the one of the first access cycle
    while (!pready) begin
      waits++;
      if (waits > 16) begin
        $error("APB transfer to 0x%0h never completed", addr);
        errors++;
        break;
      end
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    case (hook)
      HOOK_DESC: drive_desc(hook_stream, hook_tag, hook_mbx, hook_mby, 1'b0, hook_qpd);
      HOOK_EVENT: begin
        pre_ev_cand_missing <= 1'b1;
        pre_ev_stream       <= hook_stream;
      end
      HOOK_PERF: begin
        cost_perf_done   <= 1'b1;
        cost_perf_cycles <= 16'd777;
      end
      default:   ;
    endcase
    if (hook != HOOK_NONE) begin
      @(negedge clk);
      pre_desc_valid      <= 1'b0;
      pre_ev_cand_missing <= 1'b0;
      cost_perf_done      <= 1'b0;
      if (hook == HOOK_DESC) take_rsp();
    end
    last_wait = waits;
    checks++;
    if (table_access) begin
      if (waits > TABLE_WAITS) begin
        errors++;
        $error("table access 0x%0h took %0d wait states", addr, waits);
      end
      if (waits > max_table_wait) max_table_wait = waits;
    end else if (waits != REG_WAITS) begin
      errors++;
      $error("register access 0x%0h took %0d wait states", addr, waits);
    end
  endtask

  task automatic wr(bit [16:0] addr, bit [31:0] data, bit expect_err = 1'b0);
    bit [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    check_eq(err, expect_err, $sformatf("PSLVERR of write 0x%05h", addr));
  endtask

  task automatic rd(bit [16:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    check_eq(err, expect_err, $sformatf("PSLVERR of read 0x%05h", addr));
  endtask

  task automatic rd_check(bit [16:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                          string what = "");
    bit [31:0] data;
    rd(addr, data);
    check_eq(data & mask, expected & mask, $sformatf("read 0x%05h %s", addr, what));
  endtask

  // ---------------------------------------------------------------------------
  // Stream-side drivers
  // ---------------------------------------------------------------------------
  task automatic send_desc(int stream, int tag, int mbx, int mby, int qpd = 0, bit slice = 0);
    @(negedge clk);
    check(regs_dq_ready, "queue has room for the descriptor");
    drive_desc(3'(stream), 4'(tag), 8'(mbx), 8'(mby), slice, 7'(qpd));
    @(negedge clk);
    pre_desc_valid <= 1'b0;
    take_rsp();
  endtask

  task automatic retire(int qid);
    @(negedge clk);
    out_dq_retire <= 1'b1;
    out_dq_qid    <= 2'(qid);
    @(negedge clk);
    out_dq_retire <= 1'b0;
  endtask

  task automatic drop(int qid);
    @(negedge clk);
    pre_dq_drop <= 1'b1;
    pre_dq_qid  <= 2'(qid);
    @(negedge clk);
    pre_dq_drop <= 1'b0;
  endtask

  task automatic start_fetch(int slot, int qid);
    @(negedge clk);
    pre_s1_start <= 1'b1;
    pre_s1_slot  <= 1'(slot);
    pre_s1_qid   <= 2'(qid);
    @(negedge clk);
    pre_s1_start <= 1'b0;
    check(!regs_ws_done[slot], "ws_done clears on the start");
  endtask

  task automatic wait_fetch(int slot, output int cycles);
    cycles = 1;
    while (!regs_ws_done[slot]) begin
      @(negedge clk);
      cycles++;
      if (cycles > 4 * FETCH_LIMIT) begin
        $error("fetch of slot %0d never completed", slot);
        errors++;
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration tasks
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] err_bit(int bit_index);
    return 32'(1) << bit_index;
  endfunction

  task automatic clear_err();
    wr(A_ERR, 32'h1FF);
  endtask

  task automatic fill_bank(int bank);
    for (int w = 0; w < model.WORDS; w++) begin
      model.table_word[bank][w] = model.random_word(w);
      wr(t_word(bank, w), model.table_word[bank][w]);
    end
    for (int i = 0; i < 9; i++) begin
      model.scalar[bank][i] = model.random_scalar(i);
      wr(b_reg(bank, i), model.scalar[bank][i]);
    end
  endtask

  task automatic set_scalar(int bank, int index, bit [31:0] value);
    model.scalar[bank][index] = value & model.SCALAR_MASK[index];
    wr(b_reg(bank, index), value);
  endtask

  task automatic read_status(int stream, output bit [31:0] status);
    rd(s_reg(stream, 8), status);
  endtask

  // ---------------------------------------------------------------------------
  // Working-set check
  // ---------------------------------------------------------------------------
  task automatic check_ws(int bank, int qp, int stream, int tag, int mbx, int mby, bit slice,
                          int gen, int qid);
    int bad = 0;
    check_eq(ws_qp_y, qp, "ws_qp_y");
    check_eq(ws_qp_cb, model.chroma_qp(bank, qp, 0), "ws_qp_cb");
    check_eq(ws_qp_cr, model.chroma_qp(bank, qp, 1), "ws_qp_cr");
    for (int l = 0; l < 6; l++) begin
      for (int i = 0; i < 16; i++) begin
        if (int'(ws_mf[(16*l+i)*16+:16]) != model.mf(bank, qp, l, i)) bad++;
        if (int'(ws_ls[(16*l+i)*16+:16]) != model.ls(bank, qp, l, i)) bad++;
      end
    end
    check_eq(bad, 0, "ws_mf and ws_ls entries in error");
    check_eq(ws_lambda, model.lambda(bank, qp), "ws_lambda");
    bad = 0;
    for (int e = 0; e < 340; e++) if (int'(ws_token[8*e+:8]) != model.token(bank, e)) bad++;
    for (int e = 0; e < 80; e++) begin
      if (int'(ws_level[8*e+:8]) != model.level(bank, e)) bad++;
      if (int'(ws_last[8*e+:8]) != model.last(bank, e)) bad++;
    end
    check_eq(bad, 0, "rate table entries in error");
    check_eq(ws_round_intra, model.scalar[bank][2][7:0], "ws_round_intra");
    check_eq(ws_round_inter, model.scalar[bank][2][15:8], "ws_round_inter");
    check_eq(ws_modebits0, model.scalar[bank][3], "ws_modebits0");
    check_eq(ws_modebits1, model.scalar[bank][4], "ws_modebits1");
    check_eq(ws_modebits2, model.scalar[bank][5], "ws_modebits2");
    check_eq(ws_thr0, model.scalar[bank][6], "ws_thr0");
    check_eq(ws_thr1, model.scalar[bank][7], "ws_thr1");
    check_eq(ws_thr2, model.scalar[bank][8], "ws_thr2");
    check_eq(ws_policy, model.scalar[bank][1][1], "ws_policy");
    check_eq(ws_ptype, model.scalar[bank][1][0], "ws_ptype");
    check_eq(ws_width, model.width(bank), "ws_width");
    check_eq(ws_height, model.height(bank), "ws_height");
    check_eq(ws_stream, stream, "ws_stream");
    check_eq(ws_tag, tag, "ws_tag");
    check_eq(ws_mbx, mbx, "ws_mbx");
    check_eq(ws_mby, mby, "ws_mby");
    check_eq(ws_slice, slice, "ws_slice");
    check_eq(ws_gen, gen, "ws_gen");
    check_eq(ws_qid, qid, "ws_qid");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // reset values and an access in the first cycle after reset
  task automatic test_reset_values();
    bit [31:0] data;
    rd_check(A_ID, 32'h54514D44);
    rd_check(A_VERSION, 32'h00010000);
    rd_check(A_STATUS, 32'h0);
    rd_check(A_ERR, 32'h0);
    rd_check(A_IRQ_EN, 32'h0);
    for (int s = 0; s < 8; s++) begin
      read_status(s, data);
      check_eq(data & ~32'h1, err_bit(SS_WRITABLE), $sformatf("S_STATUS %0d after reset", s));
      rd_check(s_reg(s, 'hC), 32'h0);
      rd_check(s_reg(s, 0), 32'h0);
    end
    check_eq(regs_tag_valid, 0, "no picture started");
  endtask

  // every table word and scalar of both banks of stream 1
  task automatic test_table_words();
    bit [31:0] data;
    int bad = 0;
    fill_bank(2);
    fill_bank(3);
    for (int bank = 2; bank < 4; bank++) begin
      for (int w = 0; w < model.WORDS; w++) begin
        rd(t_word(bank, w), data);
        if (data != model.table_word[bank][w]) bad++;
      end
      for (int i = 0; i < 9; i++) begin
        rd_check(b_reg(bank, i), model.scalar[bank][i], '1, "scalar");
      end
    end
    check_eq(bad, 0, "table words read back in error");
    rd_check(A_ERR, 32'h0, '1, "no error after the table test");
  endtask

  // unmapped, read-only and strobe errors
  task automatic test_bad_address();
    bit [31:0] data;
    bit err;
    bit [16:0] unmapped[6] = '{17'h00018, 17'h00034, 17'h00110, 17'h01024, 17'h18000, 17'h00006};
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1'b1);
      check_eq(data, 0, "unmapped read returns zero");
      rd_check(A_ERR, err_bit(E_BAD_ADDRESS), '1, "BAD_ADDRESS after an unmapped read");
      clear_err();
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
      rd_check(A_ERR, err_bit(E_BAD_ADDRESS), '1, "BAD_ADDRESS after an unmapped write");
      clear_err();
    end
    wr(A_ID, 32'h0, 1'b1);
    rd_check(A_ID, 32'h54514D44, '1, "ID after a write");
    wr(s_reg(3, 8), 32'hFFFF_FFFF, 1'b1);
    wr(A_PERF_MBS, 32'h1234, 1'b1);
    rd_check(A_PERF_MBS, 32'h0);
    rd_check(A_ERR, err_bit(E_BAD_ADDRESS), '1, "BAD_ADDRESS after read-only writes");
    clear_err();
    // PSTRB must be all ones
    apb(1'b1, t_word(3, 5), 32'hDEAD_BEEF, 4'h7, data, err);
    check(err, "PSLVERR on a partial-strobe table write");
    rd_check(t_word(3, 5), model.table_word[3][5], '1, "table word after a partial strobe");
    apb(1'b1, A_IRQ_EN, 32'h1FF, 4'hE, data, err);
    check(err, "PSLVERR on a partial-strobe register write");
    rd_check(A_IRQ_EN, 32'h0);
    rd_check(A_ERR, err_bit(E_BAD_ADDRESS), '1, "BAD_ADDRESS after partial strobes");
    clear_err();
    rd_check(A_ERR, 32'h0);
  endtask

  // commit stays pending until (0,0), write rejection, commit ignored
  task automatic test_commit();
    bit [31:0] status;
    bit [31:0] data;
    wr(s_reg(1, 4), 32'h0);
    read_status(1, status);
    check(!status[SS_PENDING], "writing 0 to S_COMMIT commits nothing");
    wr(s_reg(1, 4), 32'h1);
    read_status(1, status);
    check(status[SS_PENDING] && !status[SS_WRITABLE] && !status[SS_ACTIVE_VALID],
          "commit pending, shadow not writable");
    // pending commit rejects writes to both banks
    wr(t_word(2, 7), 32'h1111_2222, 1'b1);
    wr(b_reg(3, 3), 32'h3333_4444, 1'b1);
    rd_check(t_word(2, 7), model.table_word[2][7], '1, "rejected table write");
    rd_check(b_reg(3, 3), model.scalar[3][3], '1, "rejected scalar write");
    rd_check(A_ERR, err_bit(E_WRITE_REJECT));
    rd_check(s_reg(1, 'hC), 32'h1, '1, "S_ERR WRITE_REJECT");
    // second commit is ignored without an APB error
    wr(s_reg(1, 4), 32'h1);
    rd_check(A_ERR, err_bit(E_WRITE_REJECT) | err_bit(E_COMMIT_IGNORED));
    rd_check(s_reg(1, 'hC), 32'h5, '1, "S_ERR COMMIT_IGNORED");
    wr(s_reg(1, 'hC), 32'h1);
    rd_check(s_reg(1, 'hC), 32'h4, '1, "S_ERR clears only the bits written");
    wr(s_reg(1, 'hC), 32'h4);
    rd_check(s_reg(1, 'hC), 32'h0);
    clear_err();
    // MBs other than (0,0) neither start a picture nor take the commit
    send_desc(1, 3, 1, 0);
    check(rsp_drop, "MB of a stream without a bank is dropped");
    send_desc(1, 3, 2, 5);
    check(rsp_drop, "MB of a stream without a bank is dropped");
    read_status(1, status);
    check(status[SS_PENDING] && !status[SS_ACTIVE_VALID], "commit still pending");
    rd_check(A_ERR, err_bit(E_MB_DROPPED));
    rd_check(s_reg(1, 'hC), 32'h2, '1, "S_ERR MB_DROPPED");
    wr(s_reg(1, 'hC), 32'h7);
    clear_err();
    check_eq(regs_tag_valid[1], 0, "no picture of stream 1 started");
    // (0,0) takes the commit
    wr(s_reg(1, 0), 32'h1);
    rd_check(s_reg(1, 0), 32'h1);
    send_desc(1, 4, 0, 0, 3);
    check(!rsp_drop, "picture start with a commit is kept");
    check_eq(rsp_qid, 0, "first entry");
    check_eq(rsp_width, model.width(2), "regs_rsp_width");
    check_eq(rsp_height, model.height(2), "regs_rsp_height");
    check_eq(rsp_ptype, model.scalar[2][1][0], "regs_rsp_ptype");
    read_status(1, status);
    check_eq(status, 32'h0041_011A, "S_STATUS after the first commit");
    check_eq(regs_tag_valid, 8'h02, "regs_tag_valid");
    check_eq(regs_last_tag[7:4], 4, "regs_last_tag");
    rd_check(A_STATUS, 32'h102, '1, "STATUS picture open and busy");
    // active bank rejects writes, shadow accepts them
    wr(t_word(2, 9), 32'h5555_6666, 1'b1);
    wr(b_reg(2, 0), 32'h5555_6666, 1'b1);
    model.table_word[3][9] = 32'h7777_8888;
    wr(t_word(3, 9), 32'h7777_8888);
    rd_check(t_word(2, 9), model.table_word[2][9]);
    rd_check(t_word(3, 9), 32'h7777_8888);
    rd_check(A_ERR, err_bit(E_WRITE_REJECT));
    clear_err();
    wr(s_reg(1, 'hC), 32'h7);
  endtask

  // a bank kept by an MB in flight stays locked after it becomes the shadow
  task automatic test_referenced();
    bit [31:0] status;
    int first_qid = rsp_qid;
    wr(s_reg(1, 4), 32'h1);
    send_desc(1, 5, 0, 0);
    check(!rsp_drop, "second picture kept");
    check_eq(rsp_qid, 1, "second entry");
    read_status(1, status);
    check_eq(status[15:8], 2, "generation 2");
    check(status[SS_ACTIVE_BANK] && !status[SS_WRITABLE], "bank 3 active, bank 2 referenced");
    wr(t_word(2, 11), 32'hABCD_0001, 1'b1);
    rd_check(t_word(2, 11), model.table_word[2][11], '1, "referenced bank unchanged");
    rd_check(A_ERR, err_bit(E_WRITE_REJECT));
    rd_check(s_reg(1, 'hC), 32'h1);
    clear_err();
    wr(s_reg(1, 'hC), 32'h7);
    drop(first_qid);
    read_status(1, status);
    check(status[SS_WRITABLE], "shadow writable once its last MB left");
    model.table_word[2][11] = 32'hABCD_0002;
    wr(t_word(2, 11), 32'hABCD_0002);
    rd_check(t_word(2, 11), 32'hABCD_0002);
    retire(1);
    rd_check(A_STATUS, 32'h2, '1, "picture still open, queue empty");
  endtask

  // outcomes of Table 14
  task automatic test_races();
    bit [31:0] status;
    bit [31:0] data;
    bit err;
    // commit against the picture start of a stream without a bank
    wr(s_reg(2, 0), 32'h1);
    hook_stream = 3'd2;
    hook_tag = 4'd9;
    hook_mbx = 8'd0;
    hook_mby = 8'd0;
    hook_qpd = 7'd0;
    apb(1'b1, s_reg(2, 4), 32'h1, 4'hF, data, err, HOOK_DESC);
    check(!err, "commit accepted");
    check(rsp_drop, "the picture start did not see the commit");
    check(regs_tag_valid[2] && regs_last_tag[11:8] == 9, "a dropped picture start updates the tag");
    read_status(2, status);
    check(status[SS_PENDING] && !status[SS_ACTIVE_VALID] && status[15:8] == 0,
          "commit left pending");
    send_desc(2, 10, 0, 0);
    check(!rsp_drop, "next picture start takes the commit");
    read_status(2, status);
    check(!status[SS_PENDING] && status[SS_ACTIVE_VALID] && status[15:8] == 1,
          "commit taken at the next start");
    retire(rsp_qid);
    // S_CTRL against a picture start: the old ENABLE is sampled
    hook_tag = 4'd11;
    apb(1'b1, s_reg(2, 0), 32'h0, 4'hF, data, err, HOOK_DESC);
    check(!rsp_drop, "old ENABLE sampled");
    read_status(2, status);
    check(status[SS_ENABLED], "ENABLED as sampled");
    retire(rsp_qid);
    send_desc(2, 12, 0, 0);
    check(rsp_drop, "disabled at the next start");
    read_status(2, status);
    check(!status[SS_ENABLED], "ENABLED cleared");
    send_desc(2, 12, 1, 0);
    check(rsp_drop, "every MB of a disabled picture is dropped");
    clear_err();
    wr(s_reg(2, 'hC), 32'h7);
    // bank write against a picture start that takes the commit
    wr(s_reg(2, 0), 32'h1);
    model.table_word[5][20] = 32'h0102_0304;
    wr(t_word(5, 20), 32'h0102_0304);
    wr(s_reg(2, 4), 32'h1);
    hook_tag = 4'd13;
    apb(1'b1, t_word(5, 20), 32'hCAFE_F00D, 4'hF, data, err, HOOK_DESC);
    check(err, "bank write rejected by the pending commit");
    check(!rsp_drop, "picture start kept");
    rd_check(t_word(5, 20), model.table_word[5][20], '1, "table word after the race");
    read_status(2, status);
    check_eq(status[SS_ACTIVE_BANK], 1, "bank 5 active");
    retire(rsp_qid);
    clear_err();
    wr(s_reg(2, 'hC), 32'h7);
    // W1C against the flag set again in the same cycle
    hook_stream = 3'd6;
    pre_ev_cand_missing <= 1'b1;
    @(negedge clk);
    pre_ev_cand_missing <= 1'b0;
    rd_check(A_ERR, err_bit(E_CAND_MISSING));
    apb(1'b1, A_ERR, err_bit(E_CAND_MISSING), 4'hF, data, err, HOOK_EVENT);
    rd_check(A_ERR, err_bit(E_CAND_MISSING), '1, "flag set again stays set");
    clear_err();
    rd_check(A_ERR, 32'h0);
    // PERF_CLEAR against a finishing MB
    @(negedge clk);
    cost_perf_done   <= 1'b1;
    cost_perf_cycles <= 16'd500;
    @(negedge clk);
    cost_perf_done <= 1'b0;
    rd_check(A_PERF_MBS, 32'd1);
    apb(1'b1, A_PERF_CLEAR, 32'h1, 4'hF, data, err, HOOK_PERF);
    rd_check(A_PERF_MBS, 32'd0, '1, "MB finishing with the clear is lost");
    rd_check(A_PERF_BUSY, 32'd0);
    rd_check(A_PERF_LAST, 32'd0);
    rd_check(A_PERF_MAX, 32'd0);
  endtask

  // generation counts commits taken at picture starts, modulo 256
  task automatic test_generation();
    bit [31:0] status;
    int expected = 0;
    int commits = 0;
    wr(s_reg(4, 0), 32'h1);
    for (int n = 0; n < 260; n++) begin
      bit commit = (n % 5) != 3;
      if (commit) wr(s_reg(4, 4), 32'h1);
      send_desc(4, n % 16, 0, 0);
      if (commit || expected > 0) begin
        if (commit) begin
          expected = (expected + 1) % 256;
          commits++;
        end
        check(!rsp_drop, "picture start kept");
        retire(rsp_qid);
      end
      read_status(4, status);
      check_eq(status[15:8], expected, $sformatf("GENERATION after start %0d", n));
      check_eq(status[SS_ACTIVE_BANK], commits % 2 == 1 ? 0 : 1, "ACTIVE_BANK alternates");
      if (n % 7 == 0) begin
        send_desc(4, n % 16, 1, 0);
        retire(rsp_qid);
        read_status(4, status);
        check_eq(status[15:8], expected, "no increment away from (0,0)");
      end
    end
    check_eq(regs_last_tag[19:16], 259 % 16, "latest tag of stream 4");
  endtask

  // working-set fetch against the model, idle and with APB traffic
  task automatic fetch_one(int slot, int stream, int tag, int mbx, int mby, int qpd, int bank,
                           int gen, bit apb_traffic, output int cycles);
    int qp;
    int qid;
    bit slice;
    slice = mbx == 0 && mby == 0;
    send_desc(stream, tag, mbx, mby, qpd);
    check(!rsp_drop, "MB for the fetch kept");
    qid = rsp_qid;
    qp  = model.clip_qp(model.pic_qp(bank) + qpd);
    start_fetch(slot, qid);
    if (apb_traffic) begin
      fork
        wait_fetch(slot, cycles);
        apb_traffic_during_fetch(slot);
      join
    end else begin
      wait_fetch(slot, cycles);
    end
    @(negedge clk);
    pre_s2_slot <= 1'(slot);
    @(negedge clk);
    check_ws(bank, qp, stream, tag, mbx, mby, slice, gen, qid);
  endtask

  task automatic apb_traffic_during_fetch(int slot);
    bit [31:0] data;
    fetch_apb_accesses = 0;
    while (!regs_ws_done[slot]) begin
      int w = $urandom_range(0, 511);
      fetch_apb_accesses++;
      if ($urandom_range(0, 1) == 1) begin
        model.table_word[12][w] = $urandom;
        wr(t_word(12, w), model.table_word[12][w]);
      end else begin
        rd_check(t_word(12, w), model.table_word[12][w], '1, "table read during a fetch");
      end
    end
  endtask

  task automatic test_fetch();
    int cycles;
    int gen;
    bit [31:0] status;
    fill_bank(10);
    fill_bank(11);
    fill_bank(12);
    // edge QPs and offsets
    set_scalar(10, 1, {3'd0, 5'(-12), 3'd0, 5'(12), 2'd0, 6'd20, 8'h03});
    wr(s_reg(5, 0), 32'h1);
    wr(s_reg(5, 4), 32'h1);
    fetch_one(0, 5, 1, 0, 0, 0, 10, 1, 1'b0, cycles);
    fetch_cycles_idle = cycles;
    check_eq(cycles, FETCH_CYCLES, "fetch cycles with the table RAM free");
    fetch_one(1, 5, 1, 1, 0, 25, 10, 1, 1'b0, cycles);
    retire(0);
    fetch_one(0, 5, 1, 2, 0, -26, 10, 1, 1'b0, cycles);
    retire(1);
    retire(0);
    // the halves keep their own sets
    set_scalar(11, 1, {3'd0, 5'(-9), 3'd0, 5'(1), 2'd0, 6'd51, 8'h01});
    wr(s_reg(5, 4), 32'h1);
    fetch_one(1, 5, 2, 0, 0, 5, 11, 2, 1'b1, cycles);
    fetch_cycles_busy = cycles;
    // every table access takes one RAM cycle from the fetch at most
    check(cycles <= FETCH_CYCLES + fetch_apb_accesses, $sformatf(
          "fetch took %0d cycles beside %0d table accesses", cycles, fetch_apb_accesses));
    @(negedge clk);
    pre_s2_slot <= 1'b0;
    @(negedge clk);
    check_ws(10, 0, 5, 1, 2, 0, 1'b0, 1, 0);
    retire(0);
    // two starts back to back, the second waits for the first
    send_desc(5, 2, 1, 0, -3);
    begin
      int q0 = rsp_qid;
      int q1;
      send_desc(5, 2, 2, 0, 9);
      q1 = rsp_qid;
      start_fetch(0, q0);
      start_fetch(1, q1);
      wait_fetch(0, cycles);
      wait_fetch(1, cycles);
      @(negedge clk);
      pre_s2_slot <= 1'b0;
      @(negedge clk);
      check_ws(11, 48, 5, 2, 1, 0, 1'b0, 2, q0);
      // the view follows pre_s2_slot one cycle later
      pre_s2_slot <= 1'b1;
      #1;
      check_eq(ws_qp_y, 48, "ws_qp_y before the edge that takes the new slot");
      check_eq(ws_mbx, 1, "ws_mbx before the edge that takes the new slot");
      @(negedge clk);
      check_ws(11, 51, 5, 2, 2, 0, 1'b0, 2, q1);
      retire(q0);
      retire(q1);
    end
    // a start in the cycle the other slot finishes
    send_desc(5, 2, 3, 0, 0);
    begin
      int q0 = rsp_qid;
      int q1;
      send_desc(5, 2, 0, 1, -51);
      q1 = rsp_qid;
      check(regs_ws_done == 2'b11, "both slots complete before the race");
      @(negedge clk);
      pre_s1_start <= 1'b1;
      pre_s1_slot  <= 1'b0;
      pre_s1_qid   <= 2'(q0);
      @(negedge clk);
      pre_s1_start <= 1'b0;
      repeat (fetch_cycles_idle - 2) @(negedge clk);
      check(!regs_ws_done[0], "slot 0 not yet complete");
      pre_s1_start <= 1'b1;
      pre_s1_slot  <= 1'b1;
      pre_s1_qid   <= 2'(q1);
      @(negedge clk);
      pre_s1_start <= 1'b0;
      check(regs_ws_done == 2'b01, "slot 0 complete and slot 1 cleared in the same cycle");
      wait_fetch(1, cycles);
      check_eq(cycles, fetch_cycles_idle, "second fetch launched at once");
      pre_s2_slot <= 1'b0;
      @(negedge clk);
      check_ws(11, 51, 5, 2, 3, 0, 1'b0, 2, q0);
      pre_s2_slot <= 1'b1;
      @(negedge clk);
      check_ws(11, 0, 5, 2, 0, 1, 1'b0, 2, q1);
      retire(q0);
      retire(q1);
    end
    // a waiting start overtaken by a start in the finish cycle
    send_desc(5, 2, 7, 1, 0);
    begin
      int q0 = rsp_qid;
      int q1;
      int q2;
      send_desc(5, 2, 8, 1, -2);
      q1 = rsp_qid;
      send_desc(5, 2, 9, 1, -4);
      q2 = rsp_qid;
      @(negedge clk);
      pre_s1_start <= 1'b1;
      pre_s1_slot  <= 1'b0;
      pre_s1_qid   <= 2'(q0);
      @(negedge clk);
      pre_s1_start <= 1'b1;
      pre_s1_slot  <= 1'b1;
      pre_s1_qid   <= 2'(q1);
      @(negedge clk);
      pre_s1_start <= 1'b0;
      repeat (fetch_cycles_idle - 3) @(negedge clk);
      pre_s1_start <= 1'b1;
      pre_s1_slot  <= 1'b1;
      pre_s1_qid   <= 2'(q2);
      @(negedge clk);
      pre_s1_start <= 1'b0;
      check(regs_ws_done == 2'b01, "slot 0 complete as slot 1 starts again");
      wait_fetch(1, cycles);
      repeat (FETCH_LIMIT) @(negedge clk);
      pre_s2_slot <= 1'b1;
      @(negedge clk);
      check_ws(11, 47, 5, 2, 9, 1, 1'b0, 2, q2);
      retire(q0);
      retire(q1);
      retire(q2);
    end
    // a waiting start replaced by a later start of the same slot
    send_desc(5, 2, 3, 1, 0);
    begin
      int q0 = rsp_qid;
      int q1;
      int q2;
      send_desc(5, 2, 4, 1, 0, 1'b1);
      q1 = rsp_qid;
      send_desc(5, 2, 5, 1, -1);
      q2 = rsp_qid;
      start_fetch(0, q0);
      start_fetch(1, q1);
      repeat (5) @(negedge clk);
      start_fetch(1, q2);
      wait_fetch(0, cycles);
      wait_fetch(1, cycles);
      pre_s2_slot <= 1'b1;
      @(negedge clk);
      check_ws(11, 50, 5, 2, 5, 1, 1'b0, 2, q2);
      retire(q0);
      retire(q1);
      retire(q2);
      send_desc(5, 2, 6, 1, 0, 1'b1);
      q0 = rsp_qid;
      start_fetch(0, q0);
      wait_fetch(0, cycles);
      pre_s2_slot <= 1'b0;
      @(negedge clk);
      check_ws(11, 51, 5, 2, 6, 1, 1'b1, 2, q0);
      retire(q0);
    end
    // a slot started again while its fetch runs serves the new MB
    send_desc(5, 2, 1, 1, 4);
    begin
      int q0 = rsp_qid;
      int q1;
      send_desc(5, 2, 2, 1, -7);
      q1 = rsp_qid;
      start_fetch(0, q0);
      repeat (30) @(negedge clk);
      start_fetch(0, q1);
      wait_fetch(0, cycles);
      check_eq(cycles, fetch_cycles_idle, "restarted fetch runs in full");
      pre_s2_slot <= 1'b0;
      @(negedge clk);
      check_ws(11, 44, 5, 2, 2, 1, 1'b0, 2, q1);
      retire(q0);
      retire(q1);
    end
    read_status(5, status);
    check_eq(status[15:8], 2, "stream 5 generation");
  endtask

  // picture open, close by the last MB, abort
  task automatic test_abort();
    bit [31:0] status;
    int q[4];
    int fresh;
    // stream 7 with pictures of 4 x 1 MBs in both banks
    set_scalar(14, 0, {8'd0, 8'd1, 7'd0, 9'd4});
    set_scalar(15, 0, {8'd0, 8'd1, 7'd0, 9'd4});
    model.table_word[14][30] = 32'h1357_9BDF;
    wr(t_word(14, 30), 32'h1357_9BDF);
    wr(s_reg(7, 0), 32'h1);
    wr(s_reg(7, 4), 32'h1);
    for (int x = 0; x < 4; x++) begin
      send_desc(7, 6, x, 0);
      q[x] = rsp_qid;
    end
    check_eq(q[3], 3, "last MB in entry 3");
    check(!regs_dq_ready, "queue full");
    rd_check(A_STATUS, 32'h180, 32'h180, "stream 7 open and busy");
    for (int x = 0; x < 3; x++) retire(q[x]);
    read_status(7, status);
    check(status[SS_PIC_OPEN], "open until the last MB leaves");
    // next picture while entry 3 still holds bank 14
    wr(s_reg(7, 4), 32'h1);
    send_desc(7, 7, 0, 0);
    check(!rsp_drop, "picture 7 kept");
    fresh = rsp_qid;
    read_status(7, status);
    check(status[SS_ACTIVE_BANK] && !status[SS_WRITABLE] && status[15:8] == 2,
          "bank 15 active, bank 14 held by entry 3");
    wr(t_word(14, 30), 32'h0, 1'b1);
    rd_check(t_word(14, 30), 32'h1357_9BDF, '1, "bank held by entry 3 unchanged");
    clear_err();
    wr(s_reg(7, 'hC), 32'h7);
    drop(q[3]);
    read_status(7, status);
    check(status[SS_WRITABLE] && status[SS_PIC_OPEN], "bank 14 free, picture 7 open");
    model.table_word[14][30] = 32'h2468_ACE0;
    wr(t_word(14, 30), 32'h2468_ACE0);
    // picture 6 was closed by its last MB
    wr(A_ABORT, 32'h67);
    rd_check(A_ERR, err_bit(E_ABORT_IGNORED));
    clear_err();
    // abort of the open picture, twice back to back
    fork
      begin
        wr(A_ABORT, 32'h77);
        wr(A_ABORT, 32'h77);
      end
      begin
        int pulses = 0;
        repeat (12) begin
          @(negedge clk);
          if (regs_abort_valid) begin
            pulses++;
            check_eq(regs_abort_stream, 7, "regs_abort_stream");
            check_eq(regs_abort_tag, 7, "regs_abort_tag");
            check_eq(regs_abort_gen, 2, "regs_abort_gen");
          end
        end
        check_eq(pulses, 1, "one abort pulse");
      end
    join
    read_status(7, status);
    check(!status[SS_PIC_OPEN], "aborted picture closed");
    rd_check(A_ERR, err_bit(E_ABORT_IGNORED), '1, "second abort ignored");
    clear_err();
    wr(A_ABORT, 32'h74);
    rd_check(A_ERR, err_bit(E_ABORT_IGNORED), '1, "abort naming another stream");
    clear_err();
    retire(fresh);
    // a picture closed by the retire of its last MB
    for (int x = 0; x < 4; x++) begin
      send_desc(7, 9, x, 0);
      q[x] = rsp_qid;
    end
    for (int x = 0; x < 4; x++) begin
      read_status(7, status);
      check(status[SS_PIC_OPEN], "open until its last MB is retired");
      retire(q[x]);
    end
    read_status(7, status);
    check(!status[SS_PIC_OPEN], "closed by the retire of the last MB");
    rd_check(A_STATUS, 32'h0, 32'h180, "stream 7 closed and queue empty");
  endtask

  // an older picture stays open when a later one is aborted and a third starts
  task automatic test_abort_third_picture();
    bit [31:0] status;
    int q[4];
    int q_b;
    int q_c;
    int pulses;
    clear_err();
    for (int x = 0; x < 4; x++) begin
      send_desc(7, 10, x, 0);
      q[x] = rsp_qid;
    end
    for (int x = 0; x < 3; x++) retire(q[x]);
    send_desc(7, 11, 0, 0);
    check(!rsp_drop, "picture 11 kept");
    q_b = rsp_qid;
    wr(A_ABORT, 32'hB7);
    drop(q_b);
    send_desc(7, 12, 0, 0);
    check(!rsp_drop, "picture 12 kept");
    q_c = rsp_qid;
    rd_check(A_STATUS, 32'h180, 32'h180, "stream 7 open and busy");
    // picture 10 still holds entry q[3], so its abort is accepted
    pulses = 0;
    fork
      wr(A_ABORT, 32'hA7);
      repeat (6) begin
        @(negedge clk);
        if (regs_abort_valid) begin
          pulses++;
          check_eq(regs_abort_tag, 10, "abort of the older picture");
        end
      end
    join
    check_eq(pulses, 1, "older picture aborted once");
    rd_check(A_ERR, 32'h0, err_bit(E_ABORT_IGNORED), "abort of the older picture accepted");
    retire(q[3]);
    wr(A_ABORT, 32'hC7);
    drop(q_c);
    read_status(7, status);
    check(!status[SS_PIC_OPEN], "every picture of stream 7 closed");
    rd_check(A_STATUS, 32'h0, 32'h180, "stream 7 closed and queue empty");
    clear_err();
  endtask

  // A picture start that cuts a picture short raises the abort of that picture in its own
  // cycle. An ABORT write accepted in the same cycle holds the request back by one cycle. The
  // cut picture's abort keeps the generation from before the start either way.
  task automatic test_restart_abort();
    bit [31:0] status;
    int held = 0;
    set_scalar(12, 0, {8'd0, 8'd1, 7'd0, 9'd4});
    set_scalar(13, 0, {8'd0, 8'd1, 7'd0, 9'd4});
    wr(s_reg(6, 0), 32'h1);
    wr(s_reg(6, 4), 32'h1);
    for (int lead = 0; lead < 8; lead++) begin
      int tag = 2 * lead;
      int q[2];
      int q_new;
      int gen_before;
      int pulses = 0;
      int gen_seen = -1;
      send_desc(6, tag, 0, 0);
      q[0] = rsp_qid;
      send_desc(6, tag, 1, 0);
      q[1] = rsp_qid;
      wr(s_reg(6, 4), 32'h1);
      read_status(6, status);
      gen_before = status[15:8];
      check(status[SS_PENDING], "commit pending before the restart");
      fork
        // an ABORT write that names no open picture
        wr(A_ABORT, 32'hF3);

        // the restart and its abort request, held until taken
        begin
          repeat (lead) @(negedge clk);
          @(negedge clk);
          drive_desc(3'd6, 4'(tag + 1), 8'd0, 8'd0, 1'b0, 7'd0);
          pre_abort_valid  <= 1'b1;
          pre_abort_stream <= 3'd6;
          pre_abort_tag    <= 4'(tag);
          #1;
          while (!regs_abort_ack) begin
            held++;
            @(negedge clk);
            pre_desc_valid <= 1'b0;
            #1;
          end
          @(negedge clk);
          pre_desc_valid  <= 1'b0;
          pre_abort_valid <= 1'b0;
        end

        // the response of the restart
        begin
          repeat (lead + 2) @(negedge clk);
          take_rsp();
          q_new = rsp_qid;
        end

        // the abort of the cut picture
        repeat (lead + 12) begin
          @(negedge clk);
          if (regs_abort_valid && regs_abort_stream == 3'd6 && regs_abort_tag == 4'(tag)) begin
            pulses++;
            gen_seen = regs_abort_gen;
          end
        end
      join
      check_eq(pulses, 1, "cut picture aborted once");
      check_eq(gen_seen, gen_before, "generation of the cut picture's abort");
      read_status(6, status);
      check_eq(status[15:8], (gen_before + 1) % 256, "restart took the pending commit");

      // release the entries and close the new picture
      drop(q[0]);
      drop(q[1]);
      wr(A_ABORT, {24'd0, 4'(tag + 1), 4'd6});
      drop(q_new);
      read_status(6, status);
      check(!status[SS_PIC_OPEN], "stream 6 closed after the restart");
      clear_err();
    end
    check(held > 0, "no stage-1 request was held back by an ABORT write");
  endtask

  // error events, interrupt and counters
  task automatic test_events();
    bit [31:0] data;
    int ev = 0;
    repeat (4) begin
      @(negedge clk);
      pre_ev_cand_ignored  <= ev == 0;
      pre_ev_cand_missing  <= ev == 1;
      pre_ev_cand_framing  <= ev == 2;
      pre_ev_src_malformed <= ev == 3;
      pre_ev_stream        <= 3'(ev + 2);
      @(negedge clk);
      {pre_ev_cand_ignored, pre_ev_cand_missing, pre_ev_cand_framing, pre_ev_src_malformed} <= '0;
      rd_check(A_ERR, (32'h1 << (ev + 1)) - 1, '1, "event flags accumulate");
      check(!irq, "no interrupt without IRQ_EN");
      ev++;
    end
    for (int s = 0; s < 8; s++) rd_check(s_reg(s, 'hC), 32'h0, '1, "no per-stream flag");
    // the interrupt follows a write in the cycle its effect lands
    wr(A_IRQ_EN, 32'h004);
    @(negedge clk);
    check(irq, "interrupt on CAND_FRAMING");
    wr(A_ERR, 32'h004);
    rd_check(A_ERR, 32'h00B);
    check(!irq, "interrupt cleared");
    wr(A_IRQ_EN, 32'h1FF);
    @(negedge clk);
    check(irq, "interrupt on the others");
    clear_err();
    @(negedge clk);
    check(!irq, "no flag left");
    wr(A_IRQ_EN, 32'h0);
    // counters
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      cost_perf_done   <= 1'b1;
      cost_perf_cycles <= 16'(100 * (i % 3) + i);
      @(negedge clk);
      cost_perf_done <= 1'b0;
    end
    rd_check(A_PERF_MBS, 32'd5);
    rd_check(A_PERF_BUSY, 32'(0 + 101 + 202 + 3 + 104));
    rd_check(A_PERF_LAST, 32'd104);
    rd_check(A_PERF_MAX, 32'd202);
    wr(A_PERF_CLEAR, 32'h0);
    rd_check(A_PERF_MBS, 32'd0);
    rd_check(A_PERF_MAX, 32'd0);
    // PERF_BUSY saturates
    @(negedge clk);
    cost_perf_done   <= 1'b1;
    cost_perf_cycles <= 16'hFFFF;
    repeat (65538) @(negedge clk);
    cost_perf_done <= 1'b0;
    rd_check(A_PERF_MBS, 32'd65538);
    rd_check(A_PERF_BUSY, 32'hFFFF_FFFF, '1, "PERF_BUSY saturated");
    rd_check(A_PERF_LAST, 32'h0000_FFFF);
    rd_check(A_PERF_MAX, 32'h0000_FFFF);
    wr(A_PERF_CLEAR, 32'h0);
    rd_check(A_PERF_BUSY, 32'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Counter halves
  // ---------------------------------------------------------------------------
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  localparam int RACE_OFFSETS = 9;

  function automatic longint saturating_add(longint count, longint step);
    return (count + step > COUNT_MAX) ? COUNT_MAX : count + step;
  endfunction

  task automatic perf_pulses(int count, bit [15:0] cycles);
    @(negedge clk);
    cost_perf_done   <= 1'b1;
    cost_perf_cycles <= cycles;
    repeat (count) @(negedge clk);
    cost_perf_done <= 1'b0;
  endtask

  task automatic perf_pulse_after(int offset, bit [15:0] cycles);
    repeat (offset) @(negedge clk);
    cost_perf_done   <= 1'b1;
    cost_perf_cycles <= cycles;
    @(negedge clk);
    cost_perf_done <= 1'b0;
  endtask

  // 2^32 MBs cannot be simulated, so the counters are preset through their flops after a
  // clear, with no carry pending.
  task automatic perf_preset(bit [31:0] mbs, bit [31:0] busy);
    wr(A_PERF_CLEAR, 32'h0);
    @(negedge clk);
    dut.perf_mbs_low_q   = mbs[15:0];
    dut.perf_mbs_high_q  = mbs[31:16];
    dut.perf_busy_low_q  = busy[15:0];
    dut.perf_busy_high_q = busy[31:16];
    rd_check(A_PERF_MBS, mbs, '1, "preset");
    rd_check(A_PERF_BUSY, busy, '1, "preset");
  endtask

  task automatic test_perf_halves();
    bit [31:0] data;
    bit [31:0] mbs_data;
    bit [31:0] busy_data;
    bit counted;
    bit switched;
    longint mbs;
    longint busy;
    string what;

    // A read that meets the increment carrying into the high half returns the count from
    // before or after it, never a mix. The increment is swept over every cycle of the access.
    for (int addr_index = 0; addr_index < 2; addr_index++) begin
      switched = 1'b0;
      for (int offset = 0; offset < RACE_OFFSETS; offset++) begin
        perf_preset(32'h0000_FFFF, 32'h0000_FFF0);
        @(negedge clk);
        fork
          rd(addr_index == 0 ? A_PERF_MBS : A_PERF_BUSY, data);
          perf_pulse_after(offset, 16'h0020);
        join
        if (addr_index == 0) begin
          check(data == 32'h0000_FFFF || data == 32'h0001_0000, $sformatf(
                "PERF_MBS 0x%0h read with the increment %0d cycles in", data, offset));
          counted = data == 32'h0001_0000;
        end else begin
          check(data == 32'h0000_FFF0 || data == 32'h0001_0010, $sformatf(
                "PERF_BUSY 0x%0h read with the increment %0d cycles in", data, offset));
          counted = data == 32'h0001_0010;
        end
        check(!(counted && switched), "a later increment is never seen by the read");
        if (!counted) switched = 1'b1;
        if (offset == 0) check(counted, "increment ahead of the read is seen");
        rd_check(A_PERF_MBS, 32'h0001_0000, '1, "carry into the high half");
        rd_check(A_PERF_BUSY, 32'h0001_0010, '1, "carry into the high half");
      end
      check(switched, "increment after the read is not seen");
    end

    // A PERF_CLEAR that meets a pending carry leaves zero. An increment up to the cycle the
    // clear takes effect is lost, and a later one counts from zero.
    switched = 1'b0;
    for (int offset = 0; offset < RACE_OFFSETS; offset++) begin
      perf_preset(32'h0000_FFFF, 32'h0000_FFF0);
      @(negedge clk);
      fork
        wr(A_PERF_CLEAR, 32'h0);
        perf_pulse_after(offset, 16'h0020);
      join
      rd(A_PERF_MBS, mbs_data);
      rd(A_PERF_BUSY, busy_data);
      what =
          $sformatf("counters 0x%0h 0x%0h, increment %0d cycles in", mbs_data, busy_data, offset);
      check((mbs_data == 0 && busy_data == 0) || (mbs_data == 1 && busy_data == 32'h20), what);
      counted = mbs_data != 0;
      check(!(switched && !counted), "an increment after the clear is counted");
      if (counted) switched = 1'b1;
      if (offset == 0) check(!counted, "increment ahead of the clear is cleared");
    end
    check(switched, "increment after the clear counts");

    // PERF_MBS to its limit and held there
    perf_preset(32'hFFFF_FFFD, 32'h0);
    perf_pulses(1, 16'd9);
    rd_check(A_PERF_MBS, 32'hFFFF_FFFE);
    perf_pulses(1, 16'd9);
    rd_check(A_PERF_MBS, 32'hFFFF_FFFF, '1, "PERF_MBS at its limit");
    perf_pulses(3, 16'd9);
    rd_check(A_PERF_MBS, 32'hFFFF_FFFF, '1, "PERF_MBS saturated");
    rd_check(A_PERF_BUSY, 32'd45);

    // PERF_MBS through a carry and on to saturation, one MB a cycle
    mbs = 64'h0000_0000_FFFE_FFFF;
    perf_preset(mbs[31:0], 32'h0);
    perf_pulses(1, 16'd1);
    rd_check(A_PERF_MBS, 32'hFFFF_0000, '1, "carry into an all-ones high half");
    perf_pulses(65535, 16'd1);
    rd_check(A_PERF_MBS, 32'hFFFF_FFFF, '1, "PERF_MBS at its limit");
    perf_pulses(2, 16'd1);
    rd_check(A_PERF_MBS, 32'hFFFF_FFFF, '1, "PERF_MBS saturated");
    rd_check(A_PERF_BUSY, 32'd65538);
    wr(A_PERF_CLEAR, 32'h0);
    rd_check(A_PERF_MBS, 32'h0, '1, "clear after saturation");
    perf_pulses(1, 16'd1);
    rd_check(A_PERF_MBS, 32'h1, '1, "counting again after saturation");

    // PERF_BUSY overflowing in the cycle after a carry, and landing exactly on the limit
    for (int exact = 0; exact < 2; exact++) begin
      busy = 64'h0000_0000_FFFE_FFF0;
      perf_preset(32'h0, busy[31:0]);
      @(negedge clk);
      cost_perf_done   <= 1'b1;
      cost_perf_cycles <= 16'h0020;
      @(negedge clk);
      cost_perf_cycles <= exact ? 16'hFFEF : 16'hFFF0;
      @(negedge clk);
      cost_perf_done <= 1'b0;
      busy = saturating_add(saturating_add(busy, 64'h20), exact ? 64'hFFEF : 64'hFFF0);
      rd_check(A_PERF_BUSY, busy[31:0], '1, "sum over a pending carry");
      perf_pulses(1, 16'd1);
      busy = saturating_add(busy, 64'h1);
      rd_check(A_PERF_BUSY, busy[31:0], '1, "PERF_BUSY saturated");
      rd_check(A_PERF_MBS, 32'd3);
    end
    wr(A_PERF_CLEAR, 32'h0);
  endtask

  // reset in mid-traffic keeps the table RAM
  task automatic test_reset_mid_traffic();
    bit [31:0] status;
    int cycles;
    wr(s_reg(5, 4), 32'h1);
    send_desc(5, 3, 0, 0);
    start_fetch(0, rsp_qid);
    repeat (40) @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= t_word(12, 3);
    @(negedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b0;
    repeat (5) begin
      @(negedge clk);
      check(!pready && !irq && regs_ws_done == 0 && !regs_rsp_valid, "outputs low in reset");
    end
    // table read set up in the first cycle after reset
    rst_n   <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(negedge clk);
    penable <= 1'b1;
    cycles = 0;
    while (!pready && cycles < 8) begin
      cycles++;
      @(negedge clk);
    end
    check(pready && cycles <= 3, "table read right after reset completes");
    check_eq(prdata, model.table_word[12][3], "table RAM kept over reset");
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    rd_check(A_STATUS, 32'h0);
    for (int s = 0; s < 8; s++) begin
      read_status(s, status);
      check_eq(status & ~32'h1, err_bit(SS_WRITABLE), "S_STATUS reset");
    end
    check(regs_dq_ready && regs_tag_valid == 0, "queue and tags reset");
    // the kept tables serve a fetch once committed again
    wr(s_reg(5, 0), 32'h1);
    for (int i = 0; i < 9; i++) wr(b_reg(10, i), model.scalar[10][i]);
    wr(s_reg(5, 4), 32'h1);
    fetch_one(1, 5, 4, 0, 0, 2, 10, 1, 1'b0, cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    // APB presented during reset never completes
    #0.1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    psel  <= 1'b1;
    paddr <= A_ID;
    @(negedge clk);
    penable <= 1'b1;
    repeat (4) begin
      @(negedge clk);
      check(!pready, "pready low in reset");
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    rst_n   <= 1'b1;

    test_reset_values();
    test_table_words();
    test_bad_address();
    test_commit();
    test_referenced();
    test_races();
    test_generation();
    test_fetch();
    test_abort();
    test_abort_third_picture();
    test_restart_abort();
    test_events();
    test_perf_halves();
    test_reset_mid_traffic();

    $display("fetch cycles: %0d with APB idle, %0d with APB traffic; max table wait states %0d",
             fetch_cycles_idle, fetch_cycles_busy, max_table_wait);
    $display("tb_regs: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_regs failed");
    $finish;
  end

endmodule
