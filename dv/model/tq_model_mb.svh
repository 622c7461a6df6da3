// =============================================================================
// tq_model_mb.svh : macroblock transactions of the model
// =============================================================================

// -----------------------------------------------------------------------------
// Source MB and its candidate group
// -----------------------------------------------------------------------------
// Pixels are raster (y[16 row + column], cb and cr 8 wide). qp_delta is the
// signed descriptor field. Candidate c has shape[c] (0 16x16, 1 16x8, 2 8x16,
// 3 8x8), quarter-pel MVs mvx/mvy[c][partition] and its prediction py, pcb,
// pcr. Unused partitions should be zero, because cand_beats sends them as
// they are.
//   src_beats(q)   appends the 49 source beats (TLAST belongs on the last)
//   cand_beats(q)  appends the group header and ncand x 25 candidate beats
class tq_mb_in;
  int stream, tag, mbx, mby, slice_start, qp_delta;
  byte unsigned y[256];
  byte unsigned cb[64];
  byte unsigned cr[64];
  int ncand;
  int shape[4];
  int mvx[4][4];
  int mvy[4][4];
  byte unsigned py[4][256];
  byte unsigned pcb[4][64];
  byte unsigned pcr[4][64];

  function void src_beats(ref bit [63:0] q[$]);
    bit [63:0] beat;
    beat = 0;
    beat[2:0] = stream[2:0];
    beat[7:4] = tag[3:0];
    beat[15:8] = mbx[7:0];
    beat[23:16] = mby[7:0];
    beat[24] = slice_start[0];
    beat[38:32] = qp_delta[6:0];
    q.push_back(beat);
    for (int row = 0; row < 16; row++)
      for (int half = 0; half < 2; half++) begin
        for (int x = 0; x < 8; x++) beat[8*x+:8] = y[16*row+8*half+x];
        q.push_back(beat);
      end
    for (int row = 0; row < 8; row++) begin
      for (int x = 0; x < 8; x++) beat[8*x+:8] = cb[8*row+x];
      q.push_back(beat);
    end
    for (int row = 0; row < 8; row++) begin
      for (int x = 0; x < 8; x++) beat[8*x+:8] = cr[8*row+x];
      q.push_back(beat);
    end
  endfunction

  function void cand_beats(ref bit [127:0] q[$]);
    bit [127:0] beat;
    beat = 0;
    beat[2:0] = stream[2:0];
    beat[7:4] = tag[3:0];
    beat[15:8] = mbx[7:0];
    beat[23:16] = mby[7:0];
    beat[26:24] = ncand[2:0];
    q.push_back(beat);
    for (int c = 0; c < ncand; c++) begin
      beat = 0;
      beat[1:0] = shape[c][1:0];
      for (int p = 0; p < 4; p++) begin
        beat[16+28*p+:14] = mvx[c][p][13:0];
        beat[30+28*p+:14] = mvy[c][p][13:0];
      end
      q.push_back(beat);
      for (int row = 0; row < 16; row++) begin
        for (int x = 0; x < 16; x++) beat[8*x+:8] = py[c][16*row+x];
        q.push_back(beat);
      end
      for (int pair = 0; pair < 4; pair++) begin
        for (int x = 0; x < 16; x++) beat[8*x+:8] = pcb[c][16*pair+x];
        q.push_back(beat);
      end
      for (int pair = 0; pair < 4; pair++) begin
        for (int x = 0; x < 16; x++) beat[8*x+:8] = pcr[c][16*pair+x];
        q.push_back(beat);
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Expected output of one MB
// -----------------------------------------------------------------------------
// rec holds the 56 record beats and pix the 25 pixel beats (an abort marker
// has one beat in each). mb_type and cost are those of the record header.
// alt_cost, alt_type and alt_cidx list every MB-level alternative evaluated
// under the active policy: I_NxN, the I_16x16 modes that ran with RD (each
// with the best chroma) and each inter candidate. The chosen one is the first
// minimum in the tie order. An I_NxN alternative whose chain stopped early
// has alt_stopped set, and its true cost is greater than its alt_cost.
//
// The evaluated lists below the alternatives give every lower decision: I4
// modes per block (i4_blk in luma4x4BlkIdx order), I16 luma costs and chroma
// costs. i4_rule is the candidate-list rule (1 to 7) each block took in the
// pruned policy, i4_p_to_dc marks the blocks whose rule-7 list took DC for
// an unavailable MPM, and i4_outside is set where a mode left off the list
// would have had the lowest cost. rd_evals counts the alternatives that ran
// through the TQR loop with RD: I4 modes, I16 modes, chroma modes and inter
// candidates.
class tq_mb_out;
  bit [127:0] rec[$];
  bit [127:0] pix[$];
  int mb_type;
  longint unsigned cost;
  longint unsigned alt_cost[$];
  int alt_type[$];
  int alt_cidx[$];
  bit alt_stopped[$];
  int qp, cbp, cand_index;
  bit abort_marker;

  // evaluated decisions
  int policy;
  int i4_blk[$];
  int i4_mode[$];
  longint unsigned i4_cost[$];
  int i4_rule[16];
  bit i4_outside[16];
  bit i4_p_to_dc[16];
  int i4_blocks;
  int early_stop;
  int satd[4];
  int satd_mode;
  int i16_rd_best;
  int i16_mode_eval[$];
  longint unsigned i16_cost_eval[$];
  int chroma_mode_eval[$];
  longint unsigned chroma_cost_eval[$];
  int rd_evals;
endclass
