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

The pruned policy selects the I16 mode by the 16x16 SATD procedure with its
second Hadamard over the DCs, evaluates that mode only, limits each I4 block
to the modes chosen by the similar-predicted-pixel cost table and its MAD,
MADH and MADV exits, and stops the I4 chain when its accumulated cost passes
the I16 cost. Every threshold is a bank register.
