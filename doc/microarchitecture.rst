.. ============================================================================
.. microarchitecture.rst : units, stages and internal interfaces
.. ============================================================================

=============================
Tambaqui-MD Microarchitecture
=============================

1 Design
========

Three MBs are in flight. Stage 1 ingests MB n+1, stage 2 decides MB n and
stage 3 sends MB n-1. Table 1 lists the units. Every module carries the
prefix ``tq_``, every signal leaving a unit carries the unit's prefix (for
example ``pre_``, ``cost_``), and a pipeline register of a datapath carries
the suffix ``_pN`` of its stage. Shared widths and encodings live in
``rtl/include/tq_defs.vh``, and functions used by several units (block index,
context class, saturating adds) in ``rtl/include/tq_func.vh``.

Table 1. Units.

============= ============== ===== =========================================
Unit          Module         Stage Function
============= ============== ===== =========================================
Register file tq_regs        all   APB4 slave, banks, commit, generations,
                                   flags, performance counters
              tq_regs_pic    all   open pictures, abort decision
              tq_regs_bank   all   the banks' scalar registers
              tq_regs_dq     1-3   descriptor queue
              tq_regs_ws     1, 2  per-MB working-set fetch and store
              tq_regs_table  all   table RAM lanes, APB before the fetch
Pre-analysis  tq_pre         1     source ingest, source buffer, stage-1
                                   slot ring, abort discards
              tq_pre_cand    1     candidate skid buffer, pairing, candidate
                                   buffers
              tq_pre_spp     1     SPP costs and ranking
Neighbors     tq_nbr         1, 2  line stores, left context, corner,
                                   availability
Intra pred    tq_ipred       2     luma and chroma predictors
TQR loop      tq_tqr         2     transform, quantizer, reconstruction,
                                   DC paths, prediction store
Cost          tq_cost        2     luma sequencer, I16 and I4 decisions, MB
                                   decision, write-back, stage-2 handoff
              tq_cost_ctrl   2     per-MB control state machine
              tq_cost_i16    2     I16 sequence and decision
              tq_cost_i4     2     I4 chain
              tq_cost_prune  2     pruned-policy I4 lists and reference
                                   checks
              tq_cost_mb     2     MB decision and record fields
              tq_cost_rate   2     coefficient bits of one block
              tq_cost_ssd    2     SSD of one block
              tq_cost_satd   2     16x16 SATD of the pruned policy
              tq_cost_token  2     token-bit lookup
Inter path    tq_inter       2     chroma sequencer on the second tq_tqr,
                                   inter candidates
              tq_inter_issue 2     candidate fetch and job issue
              tq_inter_fin   2     token bits, lambda-rate, J, best choice
              tq_inter_mvp   2     median MV predictor and MVD bits
Pool          tq_pool        2, 3  level and reconstruction buffers
Output        tq_out         3     record and pixel packets
Top           tq_top         all   ports, reset synchronizer, wiring
              tq_axis_skid   1     two-beat buffer of each input stream
Wrappers      tq_ram_sp      -     one-port RAM wrapper
              tq_rst_sync    -     reset synchronizer
============= ============== ===== =========================================

The TQR and cost units share three combinational arithmetic modules:
``tq_add_prefix`` (parallel-prefix adder), ``tq_csa_tree`` (carry-save
reduction of the partial products to a sum and a carry word) and
``tq_transform_pass`` (one 4-point forward, inverse or Hadamard pass over the
rows or the columns of a block). They hold no registers, so every pipeline
register stays in the unit that instantiates them.

2 Stage 1
=========

2.1 Slot ring
-------------

Stage 1 and stage 2 share two slots. A slot holds one MB's source pixels
(tq_pre), its candidates (tq_pre), its working set (tq_regs_ws) and its top
context (tq_nbr). tq_pre owns the ring. A descriptor is accepted only when a
slot is free and the descriptor queue has room. A slot becomes full when the
source packet, the candidate group, the working-set fetch and the top fetch
are all done. Stage 2 holds the slot until it hands the MB to stage 3.

Table 2 lists the ring signals.

Table 2. Slot ring.

====================== ===== ===== ========================================
Signal                 From  Width Meaning
====================== ===== ===== ========================================
pre_s1_start           pre   1     pulse: a resolved MB starts filling a
                                   slot
pre_s1_slot            pre   1     slot being filled
pre_s1_qid             pre   2     descriptor-queue entry
pre_s1_mbx, pre_s1_mby pre   8, 8  position, held from the cycle before
                                   ``pre_s1_start``
pre_s1_slice           pre   1     slice start (1 at (0,0))
pre_s1_width           pre   9     picture width in MBs
pre_s1_height          pre   8     picture height in MBs
regs_ws_done           regs  2     per slot: working set complete
nbr_fetch_done         nbr   2     per slot: top context complete
pre_s2_valid           pre   1     slot pre_s2_slot holds a complete MB
pre_s2_slot            pre   1     stage-2 slot
pre_s2_slot_ws         pre   1     stage-2 slot of the next cycle, for the
                                   registered working-set view and the
                                   registered context of tq_nbr
pre_s2_qid             pre   2     its queue entry
pre_s2_ncand           pre   3     bound candidates (0 to 4)
pre_s2_flags           pre   7     record flags (interface Table 6)
pre_s2_cand_hdr        pre   4x114 per candidate {mvs[111:0], shape[1:0]}
cost_s2_release        cost  1     pulse: stage 2 frees its slot
====================== ===== ===== ========================================

``regs_ws_done[s]`` and ``nbr_fetch_done[s]`` clear on ``pre_s1_start`` for
slot ``s`` and set when the fetch completes.

``pre_s2_slot_ws`` is ``pre_s2_slot`` inverted by ``cost_s2_release``. The
working set (but for ``ws_lambda``) and the candidate headers register the
half of that slot every cycle, so the wide selects start at the release flop of stage 2 and end at
flops, and stage 2 sees registered values. A half is written only while its
slot fills, and the last write comes at least one cycle before the fill can
complete, so the registered view is never behind. Synthesis merges flops
that always hold the same value, so separate copies of the slot pointer
would not split the fan-out.

A misplaced descriptor (interface Section 4) gives up the pairing at once,
as an aborted MB does, and raises its internal abort from a flop one cycle
after it is taken, to keep the descriptor compare off the open-picture
registers of tq_regs_pic. A restart raises its abort in its own cycle, with
the stream and tag of the entering picture taken from flops, so that the
abort meets the picture start. ``CAND_MISSING`` is raised when the MB
completes stage 1 and goes on to stage 2, not when its pairing finds no
group.

2.2 Descriptor resolution
-------------------------

tq_pre presents each descriptor to tq_regs in the cycle it is accepted. The
stream, tag, position and QP delta come to tq_regs straight from the source
buffer at the top level, in the same cycle, and tq_pre adds the acceptance
and the slice start. One cycle later tq_regs answers. A dropped MB takes no
queue entry.

Table 3. Descriptor resolution.

==================== ===== ===== ============================================
Signal               From  Width Meaning
==================== ===== ===== ============================================
regs_dq_ready        regs  1     the queue can take an entry
pre_desc_valid       pre   1     descriptor accepted this cycle
src_desc_stream      src   3
src_desc_tag         src   4
src_desc_mbx         src   8
src_desc_mby         src   8
pre_desc_slice       pre   1
src_desc_qpd         src   7     signed
regs_rsp_valid       regs  1     answer, one cycle after pre_desc_valid
regs_rsp_drop        regs  1     stream disabled or without a bank
regs_rsp_qid         regs  2
regs_rsp_width       regs  9
regs_rsp_height      regs  8
regs_rsp_ptype       regs  1     0 I, 1 P
pre_dq_drop          pre   1     pulse: MB with entry pre_dq_qid dropped
pre_dq_qid           pre   2
out_dq_retire        out   1     pulse: MB with entry out_dq_qid sent
out_dq_qid           out   2
==================== ===== ===== ============================================

tq_regs keeps per stream the latest started picture tag
(``regs_last_tag``, 8x4 bits) and whether any picture started
(``regs_tag_valid``, 8 bits) for the pairing rule of the candidate stream.

2.4 Source and candidate buffers
--------------------------------

The source buffer holds two slots of 24 blocks (16 luma, 8 chroma) in
flops. The candidate buffers hold two slots of 96 beats in one-port RAMs.
Stage 2 reads them through the ports of Table 3a, for the slot
``pre_s2_slot``. Source reads are combinational. A candidate read returns
its beat one cycle later.

Table 3a. Buffer read ports.

==================== ===== ===== ============================================
Signal               From  Width Meaning
==================== ===== ===== ============================================
cost_src_blk         cost  4     luma block, raster
pre_src_l            pre   128   that block, raster pixels
inter_src_blk        inter 5     0-15 luma raster, 16-19 Cb, 20-23 Cr
pre_src_x            pre   128
inter_cand_rd        inter 1     read request
inter_cand_idx       inter 2     candidate
inter_cand_beat      inter 5     beat 0-23 of its prediction
pre_cand_data        pre   128   one cycle later
==================== ===== ===== ============================================

2.3 Working set
---------------

On ``pre_s1_start`` tq_regs_ws reads the MB's queue entry and fetches its
working set from the table RAM into the slot's half. It snapshots the bank
scalars too, so stage 2 never reads a bank. Table 4 lists its stage-2
outputs. They are flops, loaded every cycle from the half of the slot that
``pre_s2_slot_ws`` names, so they show the stage-2 slot of the current
cycle. ``ws_lambda`` is the exception. It feeds every lambda-rate multiplier,
so it stays a 16-bit mux behind a registered copy of the slot, which
synthesis can duplicate to split the fan-out.

Table 4. Working set.

=================== ========= ==============================================
Signal              Width     Content
=================== ========= ==============================================
ws_qp_y             6         MB luma QP
ws_qp_cb, ws_qp_cr  6, 6      chroma QPs after the map
ws_mf               6x16x16   list l, position i at [(16l+i)16 +: 16], at
                              the QP of the list's component
ws_ls               6x16x16   level scales, same order
ws_lambda           16
ws_token            340x8     entry e at [8e +: 8]
ws_level            80x8
ws_last             80x8
ws_round_intra      8
ws_round_inter      8
ws_modebits0..2     3x32      the bank's MODEBITS registers
ws_thr0..2          3x32      the bank's THR registers
ws_policy           1
ws_ptype            1
ws_width, ws_height 9, 8
ws_stream           3
ws_tag              4
ws_mbx, ws_mby      8, 8
ws_slice            1
ws_gen              8
ws_qid              2
=================== ========= ==============================================

The table RAM is built as four one-port RAMs of 2,048 32-bit words, one per
word lane, in ``tq_regs_table``. Table word ``w`` (bank ``k``, offset ``o``,
so ``w`` is 512 k + o) is held in lane ``w`` mod 4 at row ``w`` div 4, and a
row of the four lanes is a quad. Every table that the fetch reads starts on a
quad boundary, so the fetch reads one quad a cycle. An APB access to the
table RAM enables the lane of its word alone but takes the cycle, and the
fetch issues no quad in that cycle. APB accesses therefore go first, and a
table read returns its word from the lane that ``PADDR`` bits 3:2 select.

Table 5 gives the fetch order. The chroma multipliers and every level scale
depend on the chroma QPs, which the map words give, so they are read after
the map words have returned. The rate tables, which do not depend on the QP,
are read in between, so this wait costs no cycle.

Table 5. Working-set fetch order.

===================== ====== ================================================
Step                  Quads  Content
===================== ====== ================================================
Chroma QP map         2      the quad holding the Cb map entry, then the one
                             holding the Cr entry (the same quad twice when
                             both fall in it)
Dequantizer bases     2      words 0x138 to 0x13F, of which the six base
                             words are kept
Rate tables           32     token, level and last tables, offsets 0x170 to
                             0x1EF, with the three free words after the token
                             table dropped
Lambda                1      the quad holding the MB QP's lambda word
Scaling lists         6      one list a quad, ``LS`` formed with the base
                             word of the list's component in the two cycles
                             after the quad arrives
Multipliers           12     two quads per list, at the row of the list's
                             QP mod 6
===================== ====== ================================================

The row address is registered before the RAM and the quad is registered once
before it is used. With the table RAM free, ``regs_ws_done`` of the slot is
set 61 cycles after the ``pre_s1_start`` that launches the fetch, and every
cycle in which an APB table access meets a waiting quad adds one cycle. A
table write transfer takes at least four cycles, so back-to-back table writes
stretch the fetch to about 80 cycles. The shortest stage-2 MB, an I MB whose
chain stops after block 0, holds stage 2 for 131 cycles, so the fetch does
not delay stage 2.

tq_regs_ws runs one fetch at a time. A ``pre_s1_start`` for the other slot
while a fetch runs is held, and it is launched in the cycle that fetch
finishes. Each fetch sets only its own slot's ``regs_ws_done``. A later start
for the slot of a held start replaces it. A ``pre_s1_start`` for the slot
whose fetch is running, which follows a stage-1 drop of that slot's MB,
cancels the running fetch at once. Its reads in flight are discarded, it sets
no done flag, and the new fetch starts from the first quad, while a held
start for the other slot keeps waiting.

3 Neighbor context
==================

tq_nbr keeps the top-row luma, top-row chroma and column-info stores, one
slot per MB column, in one-port RAMs. Column info holds, for the four bottom
4x4 blocks of an MB, the I4 modes, luma total_coeff and MVs, the total_coeff
of the two bottom chroma blocks of each component, and the MB kind.

MB n at column x reads slots x and x+1 of the row above in stage 1. Its
top-left sample and top-left column info come from the corner register. When
MB n-1 writes back to slot x-1 at the end of stage 2, tq_nbr first reads the
old slot and keeps its last luma and chroma samples and its bottom-right
column info in the corner register, then writes. Because stage 2 starts MB n
only after MB n-1's write-back is done, MB n always sees the right corner,
at every picture width and whether or not MB n had arrived.

Table 6 lists the stage-2 context. It is stable from ``cost_mb_start`` until
the next ``cost_mb_start``. Arrays of 4x4 blocks are in raster order. Every
output is a flop. tq_nbr loads it in the cycle before ``cost_mb_start``, on
``cost_mb_start_next`` and from the slot that ``pre_s2_slot_ws`` names, with
the values that its stores and the left and corner registers take at that
edge, so the context shows in the cycle of ``cost_mb_start`` as before. Stage 2
starts only a filled slot, so no ``pre_s1_start`` for that slot falls in the
same cycle, and the slot's position and fetch flags are read as they stand.

Table 6. Stage-2 context.

====================== ======= =============================================
Signal                 Width   Content
====================== ======= =============================================
nbr_avail              4       {C, D, B, A}
nbr_top_y              128     row above, 16 samples
nbr_topright_y         32      row above, samples 16 to 19
nbr_topleft_y          8
nbr_left_y             128     column to the left, y order
nbr_top_cb, nbr_top_cr 64, 64
nbr_left_cb            64
nbr_left_cr            64
nbr_topleft_cb         8
nbr_topleft_cr         8
nbr_top_kind           2       TQ_NK_* of MB B
nbr_left_kind          2       of MB A
nbr_topright_kind      2       of MB C
nbr_topleft_kind       2       of MB D
nbr_top_i4mode         4x4     bottom blocks of B (x = 0..3)
nbr_left_i4mode        4x4     right blocks of A (y = 0..3)
nbr_top_nz             4x5     bottom blocks of B
nbr_left_nz            4x5     right blocks of A
nbr_top_nz_cb/cr       2x5     bottom chroma blocks of B
nbr_left_nz_cb/cr      2x5     right chroma blocks of A
nbr_top_mv             4x28    bottom blocks of B, {mvy, mvx}
nbr_left_mv            4x28    right blocks of A
nbr_topright_mv        28      bottom-left block of C
nbr_topleft_mv         28      bottom-right block of D
====================== ======= =============================================

Table 7 lists the write-back of each decided MB. tq_cost sends the control,
modes and counts, and names the winner's buffers with ``cost_wb_lbuf`` and
``cost_wb_cbuf``. tq_pool reads the samples out of those buffers and drives
them to tq_nbr directly, in the cycle of ``cost_wb_valid``.

Table 7. Write-back.

====================== ===== ======= =========================================
Signal                 From  Width   Content
====================== ===== ======= =========================================
cost_wb_valid          cost  1       pulse
nbr_wb_busy            nbr   1       write-back or corner save in progress
cost_wb_lbuf/cbuf      cost  3, 3    winner's luma and chroma buffers
pool_wb_bottom_y       pool  128     row 15
pool_wb_right_y        pool  128     column 15, y order
pool_wb_bottom_cb/cr   pool  64, 64
pool_wb_right_cb/cr    pool  64, 64
cost_wb_i4mode         cost  16x4    raster
cost_wb_nz             cost  16x5    raster, AC only for I_16x16
cost_wb_nz_cb/cr       cost  4x5     raster
cost_wb_mv             cost  16x28   raster
cost_wb_kind           cost  2
====================== ===== ======= =========================================

tq_cost issues ``cost_mb_start`` only while ``nbr_wb_busy`` is low.
``cost_mb_start_next`` is high in the cycle before each ``cost_mb_start``
and only then.

4 Stage 2
=========

4.1 Jobs
--------

tq_cost instantiates the intra tq_tqr and tq_inter the second one. tq_cost
drives the intra tq_tqr and the luma port of tq_ipred. tq_inter
drives the second tq_tqr and the chroma port of tq_ipred. I16 runs first and
then the I4 chain. Chroma runs first on the second tq_tqr and then the inter
candidates. The MB decision waits for both.

4.2 Predictor
-------------

Table 8 lists the predictor ports. The prediction appears one cycle after
the request, and ``ipred_l_pred`` counts only in a cycle with
``ipred_l_valid``. Modes whose samples are unavailable produce a don't-care block
and are never requested by the sequencers.

Table 8. Predictor ports.

==================== ===== ====== ===========================================
Signal               From  Width  Meaning
==================== ===== ====== ===========================================
cost_mb_start        cost  1      pulse: new MB, context valid
ipred_ready          ipred 1      low from the cycle after cost_mb_start,
                                  high five cycles after it
cost_ipl_valid       cost  1      luma request
cost_ipl_i16         cost  1      1 I16, 0 I4
cost_ipl_mode        cost  4
cost_ipl_blk         cost  4      luma4x4BlkIdx
ipred_l_valid        ipred 1      one cycle after the request
ipred_l_pred         ipred 128    4x4 block, raster, one cycle later
cost_ip_commit       cost  1      I4 winner of block cost_ip_commit_blk
cost_ip_commit_blk   cost  4
cost_ip_commit_rec   cost  128
inter_ipc_valid      inter 1      chroma request
inter_ipc_mode       inter 2
inter_ipc_blk        inter 3      0-3 Cb raster, 4-7 Cr raster
ipred_c_valid        ipred 1
ipred_c_pred         ipred 128    one cycle later
==================== ===== ====== ===========================================

The luma request signals come straight from flops of tq_cost that load only
with a request, so they hold their last request while ``cost_ipl_valid`` is
low. A commit in cycle t is seen by a request in cycle t+1. Both sequencers
wait for ``ipred_ready`` before their first request of an MB. Every I4
request names the first block of the MB not yet committed, and a commit comes
at least two cycles after ``cost_mb_start`` and after the previous commit.
tq_ipred forms the taps of that block two cycles after the MB start or in the
cycle of the commit before it, so an I4 request only selects by mode. The I16
requests of a mode name its 16 blocks in raster order, and a chroma job
requests blocks 0 to 7 in order. tq_ipred counts both itself and selects
the samples and plane terms of the next block a cycle ahead, so
``cost_ipl_blk`` and ``inter_ipc_blk`` are only checked against those counts.
A commit always names the open I4 block, so ``cost_ip_commit_blk`` is also
only checked.

4.3 TQR loop
------------

tq_tqr takes one 4x4 block a cycle. Table 9 lists its ports. ``in_tag`` is
carried unchanged to every output. Two-pass jobs (I16 luma, chroma, inter
chroma) send each block twice: pass 1 with the prediction, pass 2 with the
source only. Pass 1 stores the prediction in the slot's prediction store and
the DC coefficient in the slot's DC collector. When a collector is full
(16 luma or 4 chroma blocks) its DC path quantizes, dequantizes and
inverse-transforms the DCs and pulses ``dc_valid``. Pass 2 of a block may be
sent from the cycle after that pulse. It injects the dequantized DC at
position 0 and produces the reconstruction. A slot's store and collector are
free again after the last pass-2 block of the slot has been sent.

Table 9. TQR ports.

================ ===== ======= ================================================
Signal           Dir   Width   Meaning
================ ===== ======= ================================================
in_valid         in    1
in_tag           in    16      opaque
in_pass2         in    1
in_dcmode        in    2       0 none, 1 luma DC, 2 chroma DC
in_slot          in    1       store and collector
in_blk           in    4       luma raster 0-15; chroma 0-3 Cb, 4-7 Cr raster
in_pred          in    128     pass 1 and single pass
in_src           in    128
in_mf            in    256     16 x 16 bits, raster position
in_ls            in    256     16 x 16 bits
in_qp            in    6
in_round         in    8       R
lev_valid        out   1       levels of a block, TQR_LEV_LAT after input
lev_tag          out   16
lev_pass2        out   1
lev              out   256     16 x 16 bits signed, raster; position 0 is 0
                               for DC modes
rec_valid        out   1       single pass and pass 2, TQR_REC_LAT after input
rec_tag          out   16
rec              out   128
rec_diff         out   144     rec - src per pixel, 9 bits signed, raster
dc_valid         out   1       pulse: a DC path finished
dc_slot          out   1
dc_comp          out   1       0 luma or Cb, 1 Cr
dc_tag           out   16      tag of the collector's last pass-1 block
dc_lev           out   256     luma 16 levels raster by block; chroma 4 in
                               [63:0]
================ ===== ======= ================================================

``TQR_LEV_LAT`` is 5 and ``TQR_REC_LAT`` is 10, and ``lev_valid`` follows
every input, pass 1 included. A collector completes when all its blocks have
arrived, in any order, and ``dc_valid`` follows its last pass-1 block by
``TQR_DC_LAT`` (12) cycles. The DC path takes the multiplier, level scale,
QP and rounding of that last block. The Cb and Cr collectors of a slot are
independent. With the one-cycle
predictor, the squared-error and sum stages, the rate lookup beside them, the
lambda-rate product, J and the compare, the I4 loop latency from request to
winner is 16 cycles.

4.4 Cost units
--------------

``tq_cost_ssd`` sums the squared errors of one block in two stages, from
the differences that tq_tqr registers beside the reconstruction.
``tq_cost_rate`` finds ``tc``, ``last`` and the context-free part of the rate
(last-position bits plus level bits) of one block, and adds the token bits
when the context class is given with the block. ``tq_cost_token`` is the
combinational token lookup used at the end of two-pass and inter jobs, when
the neighbors' counts are known.

4.5 Pool
--------

tq_pool holds 8 luma buffers (levels of 16 blocks, 16 DC levels, 256
pixels) and 8 chroma buffers (levels of 8 blocks, 8 DC levels, 128 pixels),
all in flops. Buffers move by number. Each has its own arrays, written in
stage 2 and read in stage 3.

Table 10. Pool ports.

======================== ===== ====== ========================================
Signal                   From  Width  Meaning
======================== ===== ====== ========================================
pool_la_valid/pool_la_id pool  1, 3   free luma buffer for tq_cost (lowest)
cost_la_take             cost  1      takes it
pool_lb_valid/pool_lb_id pool  1, 3   free luma buffer for tq_inter (highest)
inter_lb_take            inter 1
pool_cb_valid/pool_cb_id pool  1, 3   free chroma buffer for tq_inter
inter_cb_take            inter 1
cost_lfree               cost  8      mask of luma buffers freed
inter_lfree              inter 8
inter_cfree              inter 8
out_lfree                out   8
out_cfree                out   8
cost_pw_lev_en/buf/blk   cost  1,3,4  luma levels (raster block)
cost_pw_lev              cost  256
cost_pw_rec_en/buf/blk   cost  1,3,4  luma reconstruction
cost_pw_rec              cost  128
cost_pw_dc_en/buf        cost  1, 3   luma DC levels
cost_pw_dc               cost  256
inter_pw_lev_en/chroma/  inter 1,1,3, levels into a luma (chroma 0) or
buf/blk                        4      chroma buffer
inter_pw_lev             inter 256
inter_pw_rec_en/chroma/  inter 1,1,3,
buf/blk                        4
inter_pw_rec             inter 128
inter_pw_dc_en/comp/buf  inter 1,1,3  chroma DC levels of one component
inter_pw_dc              inter 64
out_rd_lbuf, out_rd_lblk out   3, 4   luma level read (raster block)
pool_rd_llev             pool  256
out_rd_cbuf, out_rd_cblk out   3, 3   chroma level read
pool_rd_clev             pool  256
pool_rd_ldc              pool  256    DC levels of out_rd_lbuf
pool_rd_cdc              pool  128    DC levels of out_rd_cbuf (Cb low)
out_px_lbuf, out_px_row  out   3, 4   luma row read
pool_px_lrow             pool  128
out_px_cbuf, out_px_crow out   3, 3   chroma row pair: 0-3 Cb, 4-7 Cr
pool_px_crow             pool  128
cost_wb_lbuf/cbuf        cost  3, 3   winner buffers for write-back
pool_wb_bottom_y etc.    pool         rows and columns of Table 7, to tq_nbr
======================== ===== ====== ========================================

A buffer is written by one owner at a time, so writes never collide.

4.6 Chroma and inter results
----------------------------

Table 11 lists what tq_inter reports to tq_cost for the MB decision.

Table 11. tq_inter results.

====================== ======= ===============================================
Signal                 Width   Content
====================== ======= ===============================================
inter_done             1       chroma and all candidates of the MB finished
inter_c_cost           32      best chroma J
inter_c_mode           2
inter_c_buf            3       its chroma buffer
inter_c_nz             8x5     AC total_coeff, Cb 0-3 then Cr 0-3
inter_c_cbp            2
inter_p_valid          1       an inter candidate was evaluated
inter_p_cost           32      best candidate J (luma and chroma)
inter_p_type           3       its mb_type
inter_p_cidx           2       its candidate index
inter_p_lbuf           3
inter_p_cbuf           3
inter_p_nz             16x5    luma total_coeff, raster
inter_p_c_nz           8x5
inter_p_cbp            6
inter_p_mv             4x28    per partition
inter_p_mvd            4x30
cost_mb_pick           1       pulse: MB decided
cost_mb_intra          1       the MB is intra
====================== ======= ===============================================

On ``cost_mb_pick`` tq_inter frees every buffer it owns except the winners
handed to stage 3: the intra chroma buffer when the MB is intra, the inter
luma and chroma buffers when it is inter.

The MVDs come from tq_inter_mvp, which starts with each inter job and takes
one partition a cycle through four stages: selection of neighbors A, B and C
with the fallback of C to D, the medians with the one-reference, directional
and A-only rules, the MVD, and the sum of the MVD bits.
The MVDs and their bits are complete 5 + n cycles after the job starts, where
n is the index of the last partition (0 to 3). The neighbor context is read
only by the selection stage, in cycles 1 to n + 1 after the start. The
MVDs are in long before the last block of the candidate has its SSD, so the
predictor adds no cycle per MB.

4.7 Handoff to stage 3
----------------------

tq_cost raises ``cost_h_valid`` with the fields of Table 12 and holds them
until ``out_h_ready``. The handoff frees the slot (``cost_s2_release``).

Table 12. Handoff.

====================== ======= ===============================================
Signal                 Width   Content
====================== ======= ===============================================
cost_h_valid           1
out_h_ready            1
cost_h_qid             2
cost_h_hdr             128     record header beat (interface Table 5),
                               instance_id included
cost_h_modes           128     record beat 1
cost_h_nz              128     record beat 2
cost_h_mv              128     record beat 3
cost_h_mvd             128     record beat 4
cost_h_i16             1       luma DC beats carry levels
cost_h_lbuf            3
cost_h_cbuf            3
====================== ======= ===============================================

tq_out sends the record and the pixel packet on their own backpressure and
then frees both buffers and retires the queue entry.

4.8 Reset and performance
-------------------------

``s_src_tready``, ``s_cand_tready`` and ``pready`` are flops cleared by the
synchronized reset, so no port accepts a transfer while the engine is in
reset.

Each input stream enters through a ``tq_axis_skid`` buffer, so the port
inputs reach flops directly or through their enables and one select, and the
source TLAST also clears the buffer's ready flop. tq_regs samples the APB request
in its setup or first access cycle and decides it in the next cycle. It then
lets a write take effect in the cycle after the transfer completes, because
a descriptor reaches tq_regs one cycle after its port transfer. The source
buffer admits a packet head only when it is empty and tq_pre shows ready,
and while fewer than eight abort markers wait in the marker queue of tq_out,
and tq_pre takes every head it is given. A backlog of eight markers therefore
holds descriptors at the port, and tq_top ties the ``out_mk_hold`` input of
tq_pre low.

tq_cost pulses ``cost_perf_done`` when an MB's decision is complete,
with ``cost_perf_cycles`` (16 bits, saturating) counting from
``cost_mb_start`` to that cycle. tq_regs accumulates the PERF registers from
them. The count is kept as two bytes, with the carry into the upper byte and
the saturation taken from flags set one cycle ahead.

PERF_MBS and PERF_BUSY are each held in tq_regs as two 16-bit halves. The
carry out of the lower half is registered and added into the upper half in
the next cycle. A flag is set when a carry reaches an upper half that is
already all ones, and from then on the counter reads 2^32 - 1 and no longer
counts. A read adds the pending carry to the upper half, so it returns the
exact count, and ``PERF_CLEAR`` clears the pending carry and the flag with
the halves. An increment can come in every cycle without loss, although
tq_cost sends at most one per MB.

4.9 Pruned policy
-----------------

The SPP ranking of algorithm Section 9.1 is made in stage 1 by
``tq_pre_spp`` inside tq_pre. tq_nbr gives the availability of the MB being
started, and tq_pre_spp latches it on ``pre_s1_start``. When the luma of the
source packet is in the slot, tq_pre_spp computes one block a cycle and
stores the ranking of Table 13 per slot and block. The slot is not full
until the ranking is stored, which takes at most 24 cycles after the last
luma beat, well inside the stage-2 interval.

Table 13. SPP ranking.

====================== ===== ===== ==========================================
Signal                 From  Width Meaning
====================== ===== ===== ==========================================
nbr_s1_avail           nbr   3     {D, B, A} of the MB of ``pre_s1_start``,
                                   valid in that cycle
cost_spp_blk           cost  4     luma block, raster
pre_spp_m1             pre   4     M1 of that block in slot ``pre_s2_slot``
pre_spp_m2             pre   4     M2
pre_spp_has2           pre   1     M2 exists
pre_spp_c1             pre   11    MC1
pre_spp_c2             pre   11    MC2 (zero without M2)
====================== ===== ===== ==========================================

The read is combinational from flops. The I4 chain reads block ``k + 1``
while block ``k`` is in flight.

``tq_cost_satd`` computes the 16x16 SATD of algorithm Section 9.4. In the
pruned policy tq_cost first issues the blocks of every available I16 mode to
the luma port of tq_ipred, mode by mode, and routes the prediction to
``tq_cost_satd`` instead of the TQR loop. The winner then runs through the
I16 sequencer alone. Table 14 lists the ports.

Table 14. SATD unit.

====================== ===== ===== ==========================================
Signal                 Dir   Width Meaning
====================== ===== ===== ==========================================
satd_clear             in    1     pulse: new MB, clears the mode results
satd_in_valid          in    1     one block
satd_in_mode           in    2     I16 mode
satd_in_blk            in    4     block, raster
satd_in_mode_last      in    1     last block of this mode
satd_in_last           in    1     last block of the last mode
satd_in_pred           in    128   prediction, raster pixels
satd_in_src            in    128   source, raster pixels
satd_done              out   1     pulse: every issued mode is summed
satd_mode              out   2     least SATD among the issued modes, a
                                   tie to the lower mode
satd_value             out   4x20  SATD of mode m at [20m +: 20], zero if
                                   not issued
====================== ===== ===== ==========================================

The blocks of one mode arrive on consecutive valid cycles in any order,
and ``satd_done`` follows ``satd_in_last`` within 12 cycles.

The I4 chain of the pruned policy forms block ``k + 1``'s list at most 2
cycles after block ``k``'s decision. The reference sums over samples that
block ``k``'s winner does not supply are added while block ``k`` is in
flight, so only the terms with its reconstruction remain. Early termination
compares the accumulated cost after each decision and stops the chain at
that decision.

In the SATD pass the sequencer requests the 16 blocks of each available
mode in raster order, one block a cycle, the modes in increasing number. The
winner's RD then uses the I16 sequencer of the full policy with a list of one
mode.

``tq_cost_prune`` forms the I4 lists. While block ``k`` is in flight it
prepares block ``k + 1`` in three stages: the first reads the reference
samples, the neighbor modes and the SPP ranking, the second forms the row,
column and corner differences, and the third adds them into the top-row
terms and the left-column terms. When block ``k`` is the left neighbor,
that is when ``k + 1`` is odd, the left-column terms come from the winner's
reconstruction instead. They are formed from every I4 reconstruction as it
arrives and kept by mode, and those of the best mode of block ``k`` are
added to the top-row terms in the cycle of block ``k``'s commit. In the next cycle
it compares the sums with the thresholds and selects the rule. The list is
valid two cycles after the commit, and its first mode is requested one cycle
later. The threshold products are formed once per MB by shifts and adds.
Winner samples are kept as the bottom row of each block column, the right
column of each block row and the bottom-right sample of each block.

With early termination enabled, the I4 chain starts only when the I16 cost is
final, because the first comparison needs it. The comparison after a commit
is ready with the next list, so it adds no cycle. A stopped chain frees its
I4 buffer at the MB decision like a losing alternative, and the MB is written
back and handed off as I_16x16 unless an inter candidate wins.

4.10 Switch bubbles
-------------------

A switch is a picture start whose stream differs from that of the previous
picture, or whose stream takes a commit there. Its bubbles are the cycles in
which stage 2 holds no MB, from the cycle after the previous picture's last
MB leaves stage 2 (``cost_s2_release``) to the cycle before the new
picture's first MB starts it (``cost_mb_start``), measured with both input
streams valid in every cycle. A bubble is thus a cycle in which the engine
could have accepted work at its inputs and stage 2 had none. Output
backpressure never creates a bubble, because it only lengthens the time
stage 2 holds an MB and keeps the inputs stalled for that reason alone. The
previous picture is the last one of which an MB reached stage 2. An MB that
an abort drops in stage 2 also pulses ``cost_s2_release`` as it leaves. A
switch is not measured when its new picture is dropped or aborted before its
first MB reaches stage 2, or when its previous picture was aborted, because
the abort shortens stage 2 and the discarded rest of that picture holds the
source input. The limit is 40 bubbles per switch.

5 Timing
========

Every path holds at most one 32-bit add or one 16x16 multiply. The quantizer
multiply, the squared errors and the lambda-rate product each have a stage
of their own. Arrays over 4,096 bits sit in ``tq_ram_sp``, which maps them to
macros in synthesis. The wrapper gives a read's word in the next cycle and
keeps it on ``rdata`` until the next read, behind a macro too, whose output it
holds in a register.

The luma request to the predictor (Table 8) leaves flops of its own in
tq_cost, loaded beside the issue registers with the block index already
converted to luma4x4BlkIdx. The predictor thus sees a registered position,
and the issue registers drive only the source buffer and the TQR input stage.

The stage-2 context of tq_nbr (Section 3) is one register, loaded from the
slot of the next cycle. The slot pointer of tq_pre therefore ends at that
register, and every ``nbr_*`` output leaves a flop.

Four places keep a carry chain apart from the logic around it. The range
check of the dequantized coefficient (TQR stage 7) is made on the carry-save
pair in parallel with the add. For each qdiv it tests the bits from 19 - qdiv
up for all zeros and for all ones, and the sum bit at the bottom of that range
selects one of the two. TQR stage 10 forms rec - src beside the
reconstruction, as (h + 64 (pred - src) + 32) >> 6 from a stage-9 pred - src,
and the clip selects -src or 255 - src in its place, so the SSD squares a
registered difference. tq_cost reads the source block from the buffer in
issue stage 1 and registers it for the TQR and SATD inputs. The buffer's
stage-2 slot changes only between MBs, so the early read sees the same MB.
Both inverse Hadamard passes of the DC path add the terms of each lane in
carry-save form and then in one prefix adder, and the luma clip has a stage
of its own. The DC path also registers the collected coefficients
before its first pass, because the completing block's own coefficient reaches
them through the collector bypass. The dequantized DC product is summed in two
stages, the low 22 bits and then the high bits, and the store holds each result
in flops for a cycle before the write. These stages delay only the write into
the DC result store, which pass 2 still reads at least two cycles after the
write, so ``TQR_DC_LAT`` is unchanged.

Every lambda-rate product has a stage that holds the multiplier alone, as
the quantizer multiply does. It starts at two flops, the rate and a copy of
``ws_lambda`` that the unit loads with it, so the slot mux of the working set
stays out of the stage. It ends in flops that hold the product in
carry-save form, a sum and a carry word, and the carry chain is the adder of
the next stage. Table 15 lists the stages.

Table 15. Lambda-rate stages.

============= ============================ ============================ ============================
Unit          Operand flops                Product flops                Next stage
============= ============================ ============================ ============================
tq_cost_i16   ``lambda_p2``, ``rate_p2``   ``lr_sum_p3``,               J (``final_cost_p4``)
                                           ``lr_carry_p3``
tq_cost_i4    ``lr_lambda``, ``lr_rate``   ``mb_lr_sum``,               carry chain, store into
                                           ``mb_lr_carry``              ``mode_lr``
tq_cost_ctrl  ``mb_lambda``,               ``lr_sum_q``, ``lr_carry_q`` carry chain (``lr_mb_i4``)
              ``mb_i4_type_bits``
tq_inter_fin  ``fin_lambda``,              ``fin_lr_sum_p2``,           J (``fin_j_p2``) and its
              ``fin_rate_p2``              ``fin_lr_carry_p2``          compares with the bests
============= ============================ ============================ ============================

J is formed as (16 SSD + sum + carry) >> 4, which equals SSD + (lambda x rate
>> 4) exactly. The SSD is below 2^26 and the product below 2^32, so the add
is 33 bits wide and J never reaches the saturation of the cost sums.
tq_cost_i16 picks the SSD of the finishing slot into a flop beside the
product, so its J stage starts at flops too. The I4 store and ``lr_mb_i4``
come one cycle later than a single-stage product would give them, which is
still ahead of the SSD of the same mode and of the first read of
``lr_mb_i4`` after the I16 modes.

5.1 Budgets between units
-------------------------

Every path between two units closes in one period, less the clock
uncertainty. Each unit port has a share of the period, and the shares of the
units along one path add up to the period. A unit output must be settled 35%
of the period after the clock edge, and the receiving unit has the other 65%
from its input port to its flops. An output driven from a flop, or from a flop
through a short select on local state, meets the driving share. A path that
enters a unit and leaves it again through logic (a read of a buffer by
address, or a handshake answered in the same cycle) crosses three or four
units and has shares of its own. Table 16 lists those paths and Table 17 the
port delays that give them. Every other port has the default shares.
``pnr/tq_unit.sdc`` sets these delays for the unit being laid out, so a
unit laid out alone is checked against its own share of each path.

Table 16. Paths through a unit.

============================ =============================== ======================
Path                         Units                           Shares (%)
============================ =============================== ======================
Pool reads (levels, pixels)  tq_out, tq_pool, tq_out         20, 45, 35
Write-back samples           tq_cost, tq_pool, tq_nbr        20, 45, 35
Level buffer take            tq_pool, tq_cost, tq_pool       20, 45, 35
Buffer take after an abort   tq_pre, tq_cost, tq_inter,      15, 15, 40, 30
                             tq_pool
Chroma and inter buffer      tq_pool, tq_inter, tq_pool      20, 50, 30
take
Source buffer read           tq_inter or tq_cost, tq_pre,    20, 45, 35
                             the same
SPP ranking read             tq_cost, tq_pre, tq_cost        20, 45, 35
Handoff ready                tq_regs, tq_out, tq_cost        20, 45, 35
Stage-1 availability         tq_pre, tq_nbr, tq_pre          20, 45, 35
Stage-2 slot, release        tq_cost, tq_pre, tq_regs        20, 45, 35
Stage-2 valid and start      tq_nbr or tq_regs, tq_pre,      20, 25, 25, 30
                             tq_cost, tq_nbr
Descriptor queue, drop       tq_cost or tq_regs, tq_pre,     20, 45, 35
                             tq_regs
Descriptor accept, source    input buffer, tq_regs or        20, 45, 35
ready                        tq_out, tq_pre, tq_regs or
                             input buffer
Stage-1 abort                tq_regs, tq_pre, tq_regs,       20, 35, 20, 25
                             tq_pre
============================ =============================== ======================

A unit input wired straight to an engine input has the budgets of the engine
port, a maximum of 40% and a minimum of 5% as in the whole-design
constraints, so the unit layout times it no looser than the surrounding pipe
does. These are the APB inputs of tq_regs, the output ready inputs of tq_out
and ``instance_id`` of tq_out and tq_cost. The engine outputs driven straight
by a unit port (``irq``, ``prdata``, ``pready`` and ``pslverr`` of tq_regs,
``m_rec_*`` and ``m_pix_*`` of tq_out) keep the default 65%, which is tighter
than the engine's output delay of 40%. Every unit takes ``rst_n`` from the
flop of the reset synchronizer, not from the engine port, so it keeps the
default shares.

Table 17 gives the maximum port delays, as shares of the period, that differ
from the default of 35% on inputs and 65% on outputs. Ports are named as the
unit names them (tq_regs takes ``pre_s2_slot_ws`` of tq_pre on its port
``pre_s2_slot``). The input buffers are not laid out alone, so their side of
the descriptor path is timed only in the whole-design synthesis.

Table 17. Port delays of the paths through a unit.

========= ==================================================== ====== =========
Unit      Ports                                                Input  Output
========= ==================================================== ====== =========
tq_out    out_rd_*, out_px_*, out_mk_hold                      ..     80
tq_out    pool_rd_*, pool_px_*                                 65     ..
tq_out    regs_abort_valid                                     20     ..
tq_out    out_h_ready                                          ..     35
tq_out    m_rec_tready, m_pix_tready, instance_id              40     ..
tq_pool   out_rd_*, out_px_*, cost_wb_lbuf, cost_wb_cbuf       20     ..
tq_pool   pool_rd_*, pool_px_*, pool_wb_*                      ..     35
tq_pool   pool_la_*, pool_lb_*, pool_cb_*                      ..     80
tq_pool   cost_la_take                                         65     ..
tq_pool   inter_lb_take, inter_cb_take                         70     ..
tq_cost   cost_wb_lbuf, cost_wb_cbuf, cost_s2_release,         ..     80
          cost_s2_drop, cost_src_blk, cost_spp_blk
tq_cost   pre_src_l, pre_spp_*                                 65     ..
tq_cost   pool_la_valid, pool_la_id                            20     ..
tq_cost   pre_s2_abort                                         15     ..
tq_cost   cost_la_take                                         ..     35
tq_cost   cost_mb_abort                                        ..     70
tq_cost   pre_s2_valid                                         45     ..
tq_cost   out_h_ready                                          65     ..
tq_cost   cost_mb_start_next                                   ..     30
tq_cost   instance_id                                          40     ..
tq_inter  pool_lb_*, pool_cb_*                                 20     ..
tq_inter  cost_mb_abort                                        30     ..
tq_inter  inter_lb_take, inter_cb_take                         ..     30
tq_inter  inter_src_blk                                        ..     80
tq_inter  pre_src_x                                            65     ..
tq_nbr    pool_wb_*, pre_s2_slot_ws                            65     ..
tq_nbr    nbr_fetch_done, nbr_wb_busy                          ..     80
tq_nbr    cost_mb_start_next                                   70     ..
tq_nbr    pre_s1_*                                             20     ..
tq_nbr    nbr_s1_avail                                         ..     35
tq_regs   regs_ws_done, regs_dq_ready, regs_abort_valid,        ..     80
          regs_abort_stream, regs_abort_tag
tq_regs   pre_s2_slot, pre_dq_*, pre_desc_valid,               65     ..
          pre_desc_slice
tq_regs   pre_abort_valid                                      55     ..
tq_regs   regs_abort_ack                                       ..     25
tq_regs   psel, penable, pwrite, paddr, pwdata, pstrb, pprot   40     ..
tq_pre    pre_s2_abort                                         ..     85
tq_pre    pre_s1_*                                             ..     80
tq_pre    inter_src_blk, cost_src_blk, cost_spp_blk,           20     ..
          cost_s2_release, cost_s2_drop,
          nbr_fetch_done, regs_ws_done, regs_dq_ready,
          regs_abort_valid, regs_abort_stream, regs_abort_tag,
          out_mk_hold, s_src_*
tq_pre    pre_src_x, pre_src_l, pre_spp_*, pre_s2_slot_ws,     ..     35
          pre_dq_*, pre_desc_valid,
          pre_desc_slice, s_src_tready
tq_pre    pre_s2_valid                                         ..     55
tq_pre    nbr_s1_avail                                         65     ..
tq_pre    pre_abort_valid                                      ..     45
tq_pre    regs_abort_ack                                       75     ..
========= ==================================================== ====== =========
