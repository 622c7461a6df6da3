.. ============================================================================
.. algorithm.rst : arithmetic of prediction, transform, cost and decision
.. ============================================================================

==========================
Tambaqui-MD Algorithm
==========================

1 Design
========

This chapter gives every number that the reference model and the RTL must
agree on. Prediction, the transforms and the dequantizer follow the H.264
standard (ITU-T H.264, clauses 8.3 and 8.5). The quantizer and the cost are
the engine's own and are fixed here. A pixel is 8 bits, a residual 9 bits
signed, a level 16 bits signed.

2 Availability
==============

MB addresses are ``mb_y x width + mb_x``. The slice's first MB is the last MB
of the picture, in arrival order, whose ``slice_start`` was 1 (the MB at
(0,0) counts as a slice start). A neighbor MB is available when it lies
inside the picture and its address is not below the slice's first MB
address, and the MB was decided in the current picture. An MB that was
dropped or aborted is never available, although its ``slice_start`` still
starts a slice. The four neighbors are A (left), B (top), C (top-right) and
D (top-left).

Inside an MB, a 4x4 block's neighbor samples are available when they belong
to an available neighbor MB or to a block of the same MB earlier in
luma4x4BlkIdx order. The top-right samples of blocks 3, 7, 11, 13 and 15 and
of block 5 when C is unavailable are not available. Blocks are processed in
luma4x4BlkIdx order: 0 (0,0), 1 (4,0), 2 (0,4), 3 (4,4), 4 (8,0), 5 (12,0),
6 (8,4), 7 (12,4), 8 (0,8), 9 (4,8), 10 (0,12), 11 (4,12), 12 (8,8),
13 (12,8), 14 (8,12), 15 (12,12).

3 Intra prediction
==================

3.1 Luma 4x4
------------

The nine modes follow clause 8.3.1.2. When the top-right samples (E to H)
are unavailable and the top samples are available, sample D (the top sample
at x = 3) is copied into E to H. Table 1 gives the samples each mode needs.
A mode is available when they are.

Table 1. Samples needed by each mode.

================= ========= ========= ================ =====================
Mode              I4        I16       Chroma           Needs
================= ========= ========= ================ =====================
Vertical          0         0         2                top
Horizontal        1         1         1                left
DC                2         2         0                none
Diagonal down L   3                                    top
Diagonal down R   4                                    top, left, top-left
Vertical right    5                                    top, left, top-left
Horizontal down   6                                    top, left, top-left
Vertical left     7                                    top
Horizontal up     8                                    left
Plane                       3         3                top, left, top-left
================= ========= ========= ================ =====================

DC uses the mean of the available top and left samples, rounded, and 128
when neither is available.

3.2 Luma 16x16 and chroma
-------------------------

Luma 16x16 follows clause 8.3.3 and chroma clause 8.3.4, with the plane
equations for 4:2:0. Chroma DC is computed per 4x4 chroma block with the
standard's preference: the blocks at (0,0) and (4,4) use top and left, the
block at (4,0) prefers top, the block at (0,4) prefers left. Plane
predictions are clipped to 0..255.

3.3 Most probable mode
----------------------

For a luma 4x4 block, the most probable mode is ``min(modeA, modeB)`` of the
left and top 4x4 blocks. It is 2 (DC) when either neighbor block is
unavailable. A neighbor block in an MB that is not I_NxN counts as mode 2.

4 Forward transform and quantizer
=================================

4.1 Core transform
------------------

The residual ``r = src - pred`` goes through ``W = Cf r Cf^T`` with the
standard's forward core matrix ``Cf = [[1,1,1,1],[2,1,-1,-2],[1,-1,-1,1],
[1,-2,2,-1]]``, rows first. ``W`` fits 16 bits signed.

4.2 Quantizer
-------------

For a block at QP ``q``, ``qbits = 15 + q / 6`` and the rounding offset is
``f = R << (qbits - 8)``, where ``R`` is the bank's intra or inter rounding
field. A coefficient at raster position ``i`` with multiplier
``MF = MF[list][q mod 6][i]`` gives the level::

    |Z| = (|W| x MF + f) >> qbits,  sign(Z) = sign(W)

Luma 4x4 blocks of I_NxN and inter MBs quantize all 16 positions this way.
For I_16x16 luma and for chroma, position 0 is set to zero and handled by the
DC path.

4.3 Lists and QPs
-----------------

Intra luma uses list 0, intra Cb list 1, intra Cr list 2, inter luma list 3,
inter Cb list 4 and inter Cr list 5. Luma uses the MB's QP. Cb uses
``QPc = map[clip(0, 51, QP + cb_offset)]`` and Cr the same with the Cr
offset, where ``map`` is the chroma QP table of the bank.

4.4 Luma DC (I_16x16)
---------------------

The 16 DC coefficients ``W[0]`` of the luma blocks form a 4x4 array ``c`` by
block position. ``t = H c H`` with ``H = [[1,1,1,1],[1,1,-1,-1],[1,-1,-1,1],
[1,-1,1,-1]]``, then ``t = t >>> 1`` (arithmetic). The DC levels use
position 0 of the luma list::

    |Z| = (|t| x MF[list][q mod 6][0] + 2f) >> (qbits + 1)

4.5 Chroma DC
-------------

The four DC coefficients of a chroma component form a 2x2 array ``c`` in
raster order. ``t = H2 c H2`` with ``H2 = [[1,1],[1,-1]]``, and::

    |Z| = (|t| x MF[list][qc mod 6][0] + 2f) >> (qbits_c + 1)

with ``qbits_c = 15 + qc / 6``.

5 Dequantizer and inverse transform
===================================

5.1 Level scale
---------------

The level scale of position ``i`` is ``LS[i] = weight[list][i] x
v[q mod 6][class(i)]``, computed by the engine from the scaling list and the
dequantizer base.

5.2 AC and 4x4 levels
---------------------

For ``q >= 24``: ``d = (Z x LS) << (q / 6 - 4)``. Otherwise
``d = (Z x LS + 2^(3 - q / 6)) >> (4 - q / 6)``. ``d`` is then clipped to
-32768..32767.

5.3 Luma DC
-----------

``g = H Z H`` over the DC levels, clipped to -32768..32767. For ``q >= 36``:
``dc = (g x LS[0]) << (q / 6 - 6)``. Otherwise
``dc = (g x LS[0] + 2^(5 - q / 6)) >> (6 - q / 6)``. ``dc`` is clipped to
-32768..32767 and placed at position 0 of each block's dequantized array.

5.4 Chroma DC
-------------

``g = H2 Z H2``, then ``dc = ((g x LS[0]) << (qc / 6)) >> 5``, clipped to
-32768..32767.

5.5 Inverse transform and reconstruction
----------------------------------------

The inverse core transform of clause 8.5.12.2 runs over rows, then columns,
with ``(x >> 1)`` arithmetic. The residual is ``(h + 32) >> 6`` and the
reconstruction ``clip(0, 255, pred + residual)``.

The clips in 5.2 to 5.4 apply only to streams that a conforming decoder
could not represent, so conforming content never reaches them.

6 Rate
======

Rates are in quarter bits, unsigned 16 bits, and every sum saturates at
65535.

6.1 Coefficient bits
--------------------

A block of category ``cat`` with levels ``Z`` in zigzag order has
``tc`` nonzero levels and last nonzero scan position ``last``. Its rate is::

    R = token[cat][ctx][tc]                       when tc = 0
    R = token[cat][ctx][tc] + lastbits[cat][last]
        + sum over nonzero levels of levbits(cat, |Z|)   when tc > 0

with ``levbits(cat, m) = level[cat][m]`` for ``m < 15`` and
``level[cat][15] + 4 x (2 floor(log2(m - 14)) + 1)`` for ``m >= 15``.

Table 2 lists the categories.

Table 2. Block categories.

===== ==================== ========== ====================================
cat   Block                Levels     Context
===== ==================== ========== ====================================
0     I_16x16 luma DC      16         from block 0's neighbors
1     I_16x16 luma AC      15         from the block's neighbors
2     luma 4x4             16         from the block's neighbors
3     chroma DC            4          0
4     chroma AC            15         from the block's neighbors
===== ==================== ========== ====================================

For AC categories the scan positions run 1 to 15. For chroma DC the scan
order is c0 to c3.

6.2 Context class
-----------------

``nA`` and ``nB`` are the total_coeff of the left and top 4x4 blocks (chroma
blocks of the same component for chroma AC). ``nC = (nA + nB + 1) >> 1``
when both are available, the available one when only one is, and 0 when
none. The class ``ctx`` is 0 for ``nC < 2``, 1 for ``nC < 4``, 2 for
``nC < 8`` and 3 otherwise. A block of an I_16x16 MB counts its AC levels.
A neighbor in a dropped or aborted MB is unavailable.

6.3 Mode bits and MVD bits
--------------------------

Mode bits come from the bank's MODEBITS registers. An I4 block costs the MPM
bits when its mode equals its most probable mode and the rem bits otherwise.
An MVD component ``v`` costs ``4 x (2 floor(log2(k + 1)) + 1)`` with
``k = 2v - 1`` for ``v > 0`` and ``k = -2v`` otherwise.

7 Cost
======

``LR(R) = (lambda x R) >> 4``, with ``lambda`` from the bank's table at the
MB's QP. SSD is the sum of squared differences between source and
reconstruction. Every cost saturates at 2^32 - 1.

Table 3 gives the cost of each alternative.

Table 3. Alternative costs.

================ ============================================================
Alternative      Cost
================ ============================================================
I4 block k       ``J_k = SSD_k + LR(R_k + modebits_k)``
I_NxN luma       ``sum of J_k + LR(mb_i4)``
I16 mode m       ``SSD + LR(R_dc + sum of R_ac + mb_i16)``
chroma mode c    ``SSD_cb + SSD_cr + LR(chroma_bits[c] + R_dc_cb + R_dc_cr
                 + sum of R_ac)``
inter candidate  ``SSD + LR(mb_bits[shape] + MVD bits + sum of R)``
================ ============================================================

The MB cost of I_NxN is the I_NxN luma cost plus the best chroma cost, and
the same for I_16x16 with the best I16 mode. An inter candidate's cost covers
its own luma and chroma.

8 Decisions
===========

8.1 Full policy
---------------

The full policy evaluates every available I4 mode of every block, every
available I16 and chroma mode, and every bound inter candidate, with no
early termination.

8.2 Ties
--------

Every decision takes the lowest cost. A tie goes to the lowest mode number
for I4 blocks, I16 modes and chroma modes, to the lowest mb_type (Table 7
of the interface chapter) for the MB decision, and then to the lowest
candidate index among inter candidates of one type.

8.3 Coded block pattern
-----------------------

Luma bit ``b`` of the CBP is set when any block of 8x8 quadrant ``b`` has a
nonzero level. For I_16x16 all four bits are set when any AC level of the MB
is nonzero, and all are clear otherwise. The chroma CBP is 2 when any chroma
AC level is nonzero, 1 when only chroma DC levels are, and 0 otherwise.

9 Pruned policy
===============

The pruned policy (``PIC_CTRL`` bit 1 of the bank) applies the mode-decision
shortcuts of the reference paper, "Fast Intra- and Inter-Prediction Mode
Decision in H.264 Advanced Video Coding", Sections 3, 4.4 and 4.5. It
selects the I16 mode by the 16x16 SATD, limits each I4 block to the modes
that the similar-predicted-pixel (SPP) costs and the reference checks leave,
and may stop the I4 chain early. Chroma and inter candidates are evaluated
in full, as in the full policy. Every threshold is a bank field (Table 11 of
the interface chapter), so the policy follows the commit and generation
rules and can change between pictures of one stream.

The availability mask of Table 1 applies to every source of candidate modes:
the SPP ranking, the most probable mode, the SATD mode set and every exit. A
mode whose samples are unavailable is never issued.

9.1 Similar-predicted-pixel costs
---------------------------------

The source pixels of a 4x4 luma block are named ``a`` to ``p`` in raster
order (``a`` at (0,0), ``d`` at (3,0), ``m`` at (0,3), ``p`` at (3,3)). The
SPP cost of each mode is a sum of absolute differences of source pixels,
given in Table 4. Every cost fits 11 bits.

Table 4. SPP costs.

==== ===================================================================
Mode Cost
==== ===================================================================
0    ``|a-m| + |b-n| + |c-o| + |d-p| + |e-m| + |d-l|``
1    ``|a-d| + |e-h| + |i-l| + |m-p| + |b-d| + |m-o|``
2    ``|a-p| + |d-m| + |f-p| + |g-m| + |e-l| + |h-i|``
3    ``|d-m| + |c-i| + |h-n| + |j-d| + |g-m|``
4    ``|a-p| + |b-l| + |e-o| + |f-p| + |a-k|``
5    ``|a-j| + |e-n| + |b-k| + |f-o| + |c-l| + |g-p|``
6    ``|a-g| + |b-h| + |e-k| + |f-l| + |i-o| + |j-p|``
7    ``|b-i| + |f-m| + |c-j| + |g-n| + |d-k| + |h-n|``
8    ``|d-f| + |c-e| + |h-j| + |g-i| + |l-n| + |k-m|``
==== ===================================================================

For each block, ``MC1`` and ``M1`` are the lowest cost and its mode among
the block's available modes, and ``MC2`` and ``M2`` the lowest cost and its
mode among the remaining available modes. A tie goes to the lower mode
number. A block whose only available mode is DC has no ``M2``. The block's
availability here is that of Table 1 with neighbor MBs A, B and D as the
MB's availability gives them and every block of the same MB counted as
available, since the chain always codes the earlier blocks before it.

9.2 Reference checks
--------------------

The checks read the block's reconstructed reference samples: the top row
``A`` to ``D`` (x = 0 to 3 of the row above), the left column ``I`` to ``L``
(y = 0 to 3 of the column to the left) and the corner ``M``. Samples in the
same MB are the reconstruction of the block that the chain chose. The
top-right samples are not used. With ``top``, ``left`` and ``corner`` the
availability of these samples::

    SH = |A-B| + |B-C| + |C-D|                      (top)
    SV = |I-J| + |J-K| + |K-L|                      (left)
    SC = |M-A| + |M-I|                              (corner, top and left)
    S  = SH x top + SV x left + SC x (top and left and corner)
    N  = 3 x top + 3 x left + 2 x (top and left and corner)

MAD, MADH and MADV are the means ``S / N``, ``SH / 3`` and ``SV / 3``. No
divide is formed: a check passes when the sum is below the threshold times
the count, that is ``S < T_MAD x N``, ``SH < 3 x T_MADH`` and
``SV < 3 x T_MADV``. A check whose samples are unavailable fails (``N = 0``
fails the MAD check).

9.3 I4 candidate list
---------------------

The modes of the left and top 4x4 blocks, ``MA`` and ``MB``, are those of
Section 3.3 before the DC substitution: a neighbor block that is unavailable,
or that lies in an MB that is not I_NxN, gives no mode. A block of the
current MB that the chain has already decided gives its chosen mode. Two
modes are adjacent when they are next to each other in the circular
direction order 8, 1, 6, 4, 5, 0, 7, 3 (horizontal up, horizontal,
horizontal down, diagonal down right, vertical right, vertical, vertical
left, diagonal down left), in which 3 and 8 are also adjacent because their
prediction lines are 18 degrees apart. DC is adjacent to no mode.

Each block takes the first rule of Table 5 that holds, in the order given.

Table 5. I4 candidate list.

==== ============================================================ ===========
Rule Condition                                                    Modes
==== ============================================================ ===========
1    only DC is available                                         DC
2    ``S < T_MAD x N``                                            M1
3    ``SH < 3 x T_MADH`` and M1 is 0, 3 or 7                      M1
4    ``SV < 3 x T_MADV`` and M1 is 1 or 8                         M1
5    neighbor exit enabled, and MA or MB equals M1                M1
6    ``MC2 - MC1 < T_CLOSE`` and M1, M2 adjacent                  M1
7    otherwise                                                    M1, M2, P
==== ============================================================ ===========

``P`` is the block's most probable mode (Section 3.3) when it is available,
and DC when it is not. Rule 7 evaluates each distinct mode once, and the
chain issues the list in increasing mode number. The block decision then
takes the least ``J_k`` among the listed modes, a tie to the lower mode
number, exactly as in the full policy.

A threshold of zero disables its check, because no sum is below zero.

9.4 Intra 16x16 SATD
--------------------

For each available I16 mode ``m`` and each luma block ``k``, the residual
``r = src - pred`` goes through the 4x4 Hadamard transform ``T = H r H``
with the ``H`` of Section 4.4 and no scaling. The block's DC ``T[0][0]`` is
shifted right by 2, arithmetic, and placed in a 4x4 array ``D`` at the
block's position. ``U = H D H``, again unscaled. Then::

    SATD(m) = sum over k of (sum of |T_k| over the 15 AC positions)
              + sum of |U| over all 16 positions

``SATD`` fits 20 bits. The DC shift is the engine's own choice and rounds
toward minus infinity. The available mode with the least SATD, a tie to the
lower mode number, is the only I16 mode evaluated with full RD. Modes that
are not available are not computed and never win. Its RD cost
is that of Table 3.

9.5 Early termination
---------------------

With ``THR2`` bit 0 set, the I4 chain runs after the I16 RD and compares,
after each block decision, its accumulated cost ``LR(mb_i4) + sum of J_k``
over the blocks decided so far with the I16 luma cost of the chosen I16 mode
(Table 3). When the accumulated cost is strictly greater, the chain stops
and the MB's intra luma choice is I_16x16. The check after the sixteenth
block applies too. Because every ``J_k`` is non-negative, the stop never
changes the outcome that the same candidate lists would give without it.

9.6 Recommended thresholds
--------------------------

Table 6 gives the thresholds that firmware is recommended to use with the
pruned policy. The cost-ratio measurement of the verification chapter uses
them. They were chosen from a sweep of the model over the ratio clips as the
setting with the fewest RD evaluations whose total cost stays within 3% of
the full policy. The neighbor-mode exit is off, because no setting with it
on came within 3% on those clips, and T_MADH and T_CLOSE are 0, which
disables their exits.

Table 6. Recommended thresholds.

============= ========== ======
Field         Register   Value
============= ========== ======
T_MAD         THR0 15:0  3
T_MADH        THR0 31:16 0
T_MADV        THR1 15:0  3
T_CLOSE       THR1 31:16 0
early term    THR2 0     1
neighbor exit THR2 1     0
============= ========== ======

9.7 Invariant
-------------

Under either policy, the chosen cost of every decision is no greater than the
cost of any alternative that the policy evaluated, with ties to the lowest
mode number. In the pruned policy an I_NxN alternative whose chain stopped
early counts as evaluated with a cost greater than the I16 luma cost.
