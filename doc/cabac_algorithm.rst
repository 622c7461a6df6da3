.. ============================================================================
.. cabac_algorithm.rst : syntax, binarization and contexts of the coder
.. ============================================================================

=========================
Tambaqui CABAC Algorithm
=========================

1 Design
========

For each MB the coder writes the ``slice_data()`` and ``macroblock_layer()``
syntax of ITU-T H.264 (Sections 7.3.4 and 7.3.5) for the subset of the
interface specification, binarized as in Section 9.3.2 and with the context
indices of Section 9.3.3.1. Every bin goes to the arithmetic coder of Section
9.3.4 as a regular, bypass or terminate bin together with its ``ctxIdx``
(0 for bypass bins, 276 for terminate bins). This chapter states the choices
that the standard leaves to an encoder, and how the record fields map onto
the syntax. The frame-coded, ``ChromaArrayType`` 1, 4x4-transform case of
the standard applies throughout, so ``NumC8x8`` is 1 and
``transform_size_8x8_flag`` is never coded.

2 Element order
===============

Table 1 lists the elements of one MB in the order in which they are coded.
An element whose condition is false is not coded.

Table 1. Elements of one MB.

================================== ======================= ========================================
Element                            Condition               Source and binarization
================================== ======================= ========================================
``mb_skip_flag``                   P slice                 1 when the MB is P_Skip (Section 5)
``mb_type``                        not P_Skip              record type and, for I_16x16, the coded
                                                           block pattern and ``i16_mode``; Tables
                                                           9-36 and 9-37, intra prefix 1 in P
                                                           slices followed by the I bins
``sub_mb_type`` x 4                P_8x8                   P_L0_8x8, one bin 1 each
``prev_intra4x4_pred_mode_flag``   I_NxN, blocks 0 to 15   MPM flag of the block
``rem_intra4x4_pred_mode``         I_NxN, flag 0           rem mode, FL of 3 bins, bit 0 first
``intra_chroma_pred_mode``         intra                   ``chroma_mode``, TU with cMax 3
``mvd_l0`` x, then y               inter, each partition   record MVD as given, UEG3 (signed,
                                                           uCoff 9, suffix in bypass)
``coded_block_pattern``            not I_16x16             FL prefix (luma 8x8 blocks 0 to 3)
                                                           and TU suffix (chroma)
``mb_qp_delta``                    I_16x16, or nonzero     Section 4, mapped per Table 9-3 and
                                   coded block pattern     coded in unary
residual blocks                    as ``mb_qp_delta``      Section 3
``end_of_slice_flag``              always                  terminate bin, ctxIdx 276
================================== ======================= ========================================

The partitions of P_16x8 are the top and bottom halves, those of P_8x16 the
left and right halves, and those of P_8x8 the four 8x8 blocks in raster
order. ``ref_idx_l0`` is never coded, because the active reference count is
one.

3 Residual blocks
=================

Blocks are coded in the order of ``residual_luma()`` and ``residual()``
(Section 7.3.5.3): the luma DC block of I_16x16, the 16 luma blocks in
``luma4x4BlkIdx`` order where their 8x8 block's bit of the coded block
pattern is set (AC blocks for I_16x16, 4x4 blocks otherwise), the Cb and Cr
DC blocks when the chroma pattern is not 0, and the four Cb then the four
Cr AC blocks when it is 2. Every block that is coded starts with
``coded_block_flag``. Table 2 gives the five categories and where their
coefficients start in the record's zigzag list.

Table 2. Residual categories.

======== ================= ============ ==========================================
Category Block             Coefficients Coding list
======== ================= ============ ==========================================
0        luma DC           16           positions 0 to 15
1        luma AC           15           positions 1 to 15 (position 0 is ignored)
2        luma 4x4          16           positions 0 to 15
3        chroma DC         4            c0 to c3
4        chroma AC         15           positions 1 to 15 (position 0 is ignored)
======== ================= ============ ==========================================

The significance map runs in list order and stops at the flag
``last_significant_coeff_flag`` of 1, or after the last but one list entry,
in which case the last entry is significant. Levels follow in reverse list
order as ``coeff_abs_level_minus1`` (UEG0, uCoff 14, prefix cMax 14, suffix
in bypass) and ``coeff_sign_flag`` in bypass. The full 16-bit range of the
record is coded, so a level of -32768 has a suffix of 29 bins. For category
3 the map contexts are ``Min(i, 2)``, since ``NumC8x8`` is 1.

The condTermFlags of ``coded_block_flag`` come from the left and top blocks
of the same MB where those lie inside it, and are then the flag that block
was coded with, or 0 when its 8x8 block (luma) or the AC blocks (chroma)
were not coded. Edge blocks take theirs from the neighbor unit, which
applies the standard's rules for unavailable, skipped and intra neighbors.
Inner neighbors of ``coded_block_pattern`` luma bins and of ``mvd_l0`` are
likewise taken from the MB's own bits and MVDs.

4 QP carry
==========

The coder keeps the QP of the previous MB in decoding order, reset to
SliceQPY at the first MB of each slice. ``mb_qp_delta`` is the record's
``qp`` minus that QP, wrapped into -26 to +25 by adding or subtracting 52.
After an MB that codes ``mb_qp_delta`` the carried QP is the record's
``qp``. After an MB that does not (P_Skip, or a zero coded block pattern
outside I_16x16) the carried QP is unchanged, as a decoder infers, whatever
the record's ``qp`` was. Bin 0 of ``mb_qp_delta`` has ctxIdxInc 1 only when
the previous MB of the slice coded a nonzero ``mb_qp_delta``.

5 P_Skip
========

An MB is coded as P_Skip only in a P slice, when its record type is
P_16x16, its coded block pattern is 0 and its MV equals the P_Skip
predictor of Section 8.4.1.1. The predictor is (0, 0) when neighbor A or B
is unavailable, or either is inter with an MV of (0, 0) for its reference
index 0. The MB is then skipped when its MV is (0, 0). Otherwise the
predictor is the median predictor, whose difference from the MV is the
record's MVD, and the MB is skipped when that MVD is (0, 0). A P_Skip MB
codes only ``mb_skip_flag`` and ``end_of_slice_flag``.

6 End of slice
==============

``end_of_slice_flag`` is 1 on the last MB of each slice (the MB before the
next slice start of its picture, or the picture's last MB). On the picture's
last MB the bin carries the picture-end mark to the arithmetic coder.
