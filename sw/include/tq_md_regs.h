/* =============================================================================
 * tq_md_regs.h : register map of the mode-decision engine
 * ============================================================================= */

#ifndef TQ_MD_REGS_H
#define TQ_MD_REGS_H

/* -----------------------------------------------------------------------------
 * Global registers (byte offsets)
 * ----------------------------------------------------------------------------- */
#define TQ_MD_ID                 0x00000u
#define TQ_MD_VERSION            0x00004u
#define TQ_MD_STATUS             0x00008u
#define TQ_MD_ERR                0x0000Cu
#define TQ_MD_IRQ_EN             0x00010u
#define TQ_MD_ABORT              0x00014u
#define TQ_MD_PERF_MBS           0x00020u
#define TQ_MD_PERF_BUSY          0x00024u
#define TQ_MD_PERF_LAST          0x00028u
#define TQ_MD_PERF_MAX           0x0002Cu
#define TQ_MD_PERF_CLEAR         0x00030u

#define TQ_MD_ID_VALUE           0x54514D44u
#define TQ_MD_VERSION_VALUE      0x00010000u

#define TQ_MD_STATUS_PIC_OPEN_MASK   0x000000FFu
#define TQ_MD_STATUS_PIC_OPEN_SHIFT  0
#define TQ_MD_STATUS_BUSY            (1u << 8)

#define TQ_MD_ABORT_STREAM_MASK      0x00000007u
#define TQ_MD_ABORT_STREAM_SHIFT     0
#define TQ_MD_ABORT_TAG_MASK         0x000000F0u
#define TQ_MD_ABORT_TAG_SHIFT        4

/* ERR and IRQ_EN bits */
#define TQ_MD_ERR_CAND_IGNORED       (1u << 0)
#define TQ_MD_ERR_CAND_MISSING       (1u << 1)
#define TQ_MD_ERR_CAND_FRAMING       (1u << 2)
#define TQ_MD_ERR_SRC_MALFORMED      (1u << 3)
#define TQ_MD_ERR_MB_DROPPED         (1u << 4)
#define TQ_MD_ERR_ABORT_IGNORED      (1u << 5)
#define TQ_MD_ERR_WRITE_REJECT       (1u << 6)
#define TQ_MD_ERR_BAD_ADDRESS        (1u << 7)
#define TQ_MD_ERR_COMMIT_IGNORED     (1u << 8)
#define TQ_MD_ERR_ALL                0x000001FFu

/* -----------------------------------------------------------------------------
 * Stream registers
 * ----------------------------------------------------------------------------- */
#define TQ_MD_STREAMS                8u
#define TQ_MD_STREAM_BASE            0x00100u
#define TQ_MD_STREAM_STRIDE          0x20u
#define TQ_MD_STREAM(s)              (TQ_MD_STREAM_BASE + TQ_MD_STREAM_STRIDE * (s))

#define TQ_MD_S_CTRL                 0x00u
#define TQ_MD_S_COMMIT               0x04u
#define TQ_MD_S_STATUS               0x08u
#define TQ_MD_S_ERR                  0x0Cu

#define TQ_MD_S_CTRL_ENABLE          (1u << 0)
#define TQ_MD_S_COMMIT_GO            (1u << 0)

#define TQ_MD_S_STATUS_ACTIVE_BANK     (1u << 0)
#define TQ_MD_S_STATUS_ACTIVE_VALID    (1u << 1)
#define TQ_MD_S_STATUS_COMMIT_PENDING  (1u << 2)
#define TQ_MD_S_STATUS_SHADOW_WRITABLE (1u << 3)
#define TQ_MD_S_STATUS_ENABLED         (1u << 4)
#define TQ_MD_S_STATUS_GEN_MASK        0x0000FF00u
#define TQ_MD_S_STATUS_GEN_SHIFT       8
#define TQ_MD_S_STATUS_PIC_OPEN        (1u << 16)
#define TQ_MD_S_STATUS_PIC_TAG_MASK    0x00F00000u
#define TQ_MD_S_STATUS_PIC_TAG_SHIFT   20

#define TQ_MD_S_ERR_WRITE_REJECT     (1u << 0)
#define TQ_MD_S_ERR_MB_DROPPED       (1u << 1)
#define TQ_MD_S_ERR_COMMIT_IGNORED   (1u << 2)

/* -----------------------------------------------------------------------------
 * Bank scalar registers (bank k is bank k % 2 of stream k / 2)
 * ----------------------------------------------------------------------------- */
#define TQ_MD_BANKS                  16u
#define TQ_MD_BANK_BASE              0x01000u
#define TQ_MD_BANK_STRIDE            0x40u
#define TQ_MD_BANK_INDEX(s, b)       (2u * (s) + (b))
#define TQ_MD_BANK(k)                (TQ_MD_BANK_BASE + TQ_MD_BANK_STRIDE * (k))

#define TQ_MD_B_PIC_SIZE             0x00u
#define TQ_MD_B_PIC_CTRL             0x04u
#define TQ_MD_B_ROUND                0x08u
#define TQ_MD_B_MODEBITS0            0x0Cu
#define TQ_MD_B_MODEBITS1            0x10u
#define TQ_MD_B_MODEBITS2            0x14u
#define TQ_MD_B_THR0                 0x18u
#define TQ_MD_B_THR1                 0x1Cu
#define TQ_MD_B_THR2                 0x20u

#define TQ_MD_PIC_SIZE_WIDTH_MASK    0x000001FFu
#define TQ_MD_PIC_SIZE_WIDTH_SHIFT   0
#define TQ_MD_PIC_SIZE_HEIGHT_MASK   0x00FF0000u
#define TQ_MD_PIC_SIZE_HEIGHT_SHIFT  16

#define TQ_MD_PIC_CTRL_PTYPE         (1u << 0)
#define TQ_MD_PIC_CTRL_POLICY        (1u << 1)
#define TQ_MD_PIC_CTRL_QP_MASK       0x00003F00u
#define TQ_MD_PIC_CTRL_QP_SHIFT      8
#define TQ_MD_PIC_CTRL_CB_OFF_MASK   0x001F0000u
#define TQ_MD_PIC_CTRL_CB_OFF_SHIFT  16
#define TQ_MD_PIC_CTRL_CR_OFF_MASK   0x1F000000u
#define TQ_MD_PIC_CTRL_CR_OFF_SHIFT  24

#define TQ_MD_ROUND_INTRA_MASK       0x000000FFu
#define TQ_MD_ROUND_INTRA_SHIFT      0
#define TQ_MD_ROUND_INTER_MASK       0x0000FF00u
#define TQ_MD_ROUND_INTER_SHIFT      8

/* MODEBITS0: I4 MPM, I4 rem, mb I_NxN, mb I_16x16 in bytes 0 to 3 (quarter bits) */
#define TQ_MD_MODEBITS0_I4_MPM_SHIFT 0
#define TQ_MD_MODEBITS0_I4_REM_SHIFT 8
#define TQ_MD_MODEBITS0_I_NXN_SHIFT  16
#define TQ_MD_MODEBITS0_I16_SHIFT    24
/* MODEBITS1: chroma DC, H, V, plane; MODEBITS2: P_16x16, P_16x8, P_8x16, P_8x8 */
#define TQ_MD_MODEBITS_BYTE_MASK     0xFFu

#define TQ_MD_THR0_MAD_MASK          0x0000FFFFu
#define TQ_MD_THR0_MAD_SHIFT         0
#define TQ_MD_THR0_MADH_MASK         0xFFFF0000u
#define TQ_MD_THR0_MADH_SHIFT        16
#define TQ_MD_THR1_MADV_MASK         0x0000FFFFu
#define TQ_MD_THR1_MADV_SHIFT        0
#define TQ_MD_THR1_CLOSE_MASK        0xFFFF0000u
#define TQ_MD_THR1_CLOSE_SHIFT       16
#define TQ_MD_THR2_EARLY_TERM        (1u << 0)
#define TQ_MD_THR2_NEIGHBOR_EXIT     (1u << 1)

/* -----------------------------------------------------------------------------
 * Table RAM (512 words a bank, word offsets inside the bank)
 * ----------------------------------------------------------------------------- */
#define TQ_MD_TABLE_BASE             0x10000u
#define TQ_MD_TABLE_STRIDE           0x800u
#define TQ_MD_TABLE_WORDS            512u
#define TQ_MD_TABLE(k)               (TQ_MD_TABLE_BASE + TQ_MD_TABLE_STRIDE * (k))
#define TQ_MD_TABLE_WORD(k, w)       (TQ_MD_TABLE(k) + 4u * (w))

#define TQ_MD_TBL_MF                 0x000u /* 288 words, 16-bit entries, two a word */
#define TQ_MD_TBL_SLIST              0x120u /* 24 words, 8-bit entries, four a word */
#define TQ_MD_TBL_VBASE              0x138u /* 6 words, byte = position class */
#define TQ_MD_TBL_CQPMAP             0x140u /* 13 words, 8-bit entries */
#define TQ_MD_TBL_LAMBDA             0x150u /* 26 words, 16-bit entries */
#define TQ_MD_TBL_TOKEN              0x170u /* 85 words, 8-bit entries */
#define TQ_MD_TBL_LEVEL              0x1C8u /* 20 words, 8-bit entries */
#define TQ_MD_TBL_LAST               0x1DCu /* 20 words, 8-bit entries */

#define TQ_MD_TBL_MF_WORDS           288u
#define TQ_MD_TBL_SLIST_WORDS        24u
#define TQ_MD_TBL_VBASE_WORDS        6u
#define TQ_MD_TBL_CQPMAP_WORDS       13u
#define TQ_MD_TBL_LAMBDA_WORDS       26u
#define TQ_MD_TBL_TOKEN_WORDS        85u
#define TQ_MD_TBL_LEVEL_WORDS        20u
#define TQ_MD_TBL_LAST_WORDS         20u

/* entry i of a table with n entries a word sits in word base + i / n at bit (i % n) * width */
#define TQ_MD_MF_INDEX(list, qpmod6, pos)  (((list) * 6u + (qpmod6)) * 16u + (pos))
#define TQ_MD_SLIST_INDEX(list, pos)       ((list) * 16u + (pos))
#define TQ_MD_TOKEN_INDEX(cat, ctx, tc)    (((cat) * 4u + (ctx)) * 17u + (tc))
#define TQ_MD_LEVEL_INDEX(cat, mag)        ((cat) * 16u + (mag))
#define TQ_MD_LAST_INDEX(cat, pos)         ((cat) * 16u + (pos))

/* scaling lists */
#define TQ_MD_LIST_INTRA_Y           0u
#define TQ_MD_LIST_INTRA_CB          1u
#define TQ_MD_LIST_INTRA_CR          2u
#define TQ_MD_LIST_INTER_Y           3u
#define TQ_MD_LIST_INTER_CB          4u
#define TQ_MD_LIST_INTER_CR          5u

/* coefficient-bit categories */
#define TQ_MD_CAT_LUMA_DC            0u
#define TQ_MD_CAT_LUMA_AC            1u
#define TQ_MD_CAT_LUMA_4X4           2u
#define TQ_MD_CAT_CHROMA_DC          3u
#define TQ_MD_CAT_CHROMA_AC          4u

#endif /* TQ_MD_REGS_H */
