/* =============================================================================
 * tq_cabac_regs.h : register map of the CABAC coder
 * ============================================================================= */

#ifndef TQ_CABAC_REGS_H
#define TQ_CABAC_REGS_H

/* -----------------------------------------------------------------------------
 * Registers (byte offsets)
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_ID                  0x000u
#define TQ_CABAC_VERSION             0x004u
#define TQ_CABAC_STATUS              0x008u
#define TQ_CABAC_ERR                 0x00Cu
#define TQ_CABAC_IRQ_EN              0x010u
#define TQ_CABAC_ABORT               0x014u
#define TQ_CABAC_Q_LEVEL             0x018u
#define TQ_CABAC_SLICE_A             0x020u
#define TQ_CABAC_SLICE_B             0x024u
#define TQ_CABAC_SLICE_C             0x028u
#define TQ_CABAC_PUSH                0x02Cu
#define TQ_CABAC_LAST_PIC            0x030u
#define TQ_CABAC_LAST_BINS           0x034u
#define TQ_CABAC_LAST_BYTES          0x038u
#define TQ_CABAC_PIC_COUNT           0x03Cu
#define TQ_CABAC_HDR_BASE            0x100u
#define TQ_CABAC_HDR_WORDS           32u
#define TQ_CABAC_HDR(n)              (TQ_CABAC_HDR_BASE + 4u * (n))

#define TQ_CABAC_ID_VALUE            0x54514341u
#define TQ_CABAC_VERSION_VALUE       0x00010000u

#define TQ_CABAC_STREAMS             8u
#define TQ_CABAC_QUEUE_DEPTH         4u

/* -----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_STATUS_WAIT                (1u << 0)
#define TQ_CABAC_STATUS_WAIT_STREAM_MASK    0x0000000Eu
#define TQ_CABAC_STATUS_WAIT_STREAM_SHIFT   1
#define TQ_CABAC_STATUS_WAIT_TAG_MASK       0x000000F0u
#define TQ_CABAC_STATUS_WAIT_TAG_SHIFT      4
#define TQ_CABAC_STATUS_OPEN                (1u << 8)
#define TQ_CABAC_STATUS_OPEN_STREAM_MASK    0x00000E00u
#define TQ_CABAC_STATUS_OPEN_STREAM_SHIFT   9
#define TQ_CABAC_STATUS_OPEN_TAG_MASK       0x0000F000u
#define TQ_CABAC_STATUS_OPEN_TAG_SHIFT      12
#define TQ_CABAC_STATUS_BUSY                (1u << 16)

/* -----------------------------------------------------------------------------
 * ERR and IRQ_EN bits
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_ERR_QUEUE_FULL      (1u << 0)
#define TQ_CABAC_ERR_PUSH_DISCARD    (1u << 1)
#define TQ_CABAC_ERR_BAD_PARAM       (1u << 2)
#define TQ_CABAC_ERR_PIC_DROPPED     (1u << 3)
#define TQ_CABAC_ERR_ENTRY_DISCARD   (1u << 4)
#define TQ_CABAC_ERR_PIC_CUT         (1u << 5)
#define TQ_CABAC_ERR_FRAMING         (1u << 6)
#define TQ_CABAC_ERR_ORDER           (1u << 7)
#define TQ_CABAC_ERR_RECORD          (1u << 8)
#define TQ_CABAC_ERR_BAD_ADDRESS     (1u << 9)
#define TQ_CABAC_ERR_LAST_MISMATCH   (1u << 10)
#define TQ_CABAC_ERR_ALL             0x000007FFu

/* -----------------------------------------------------------------------------
 * ABORT, PUSH and Q_LEVEL
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_ABORT_STREAM_MASK   0x00000007u
#define TQ_CABAC_ABORT_STREAM_SHIFT  0
#define TQ_CABAC_ABORT_TAG_MASK      0x000000F0u
#define TQ_CABAC_ABORT_TAG_SHIFT     4

#define TQ_CABAC_PUSH_STREAM_MASK    0x00000007u
#define TQ_CABAC_PUSH_STREAM_SHIFT   0

#define TQ_CABAC_Q_LEVEL_SHIFT(s)    (4u * (s))
#define TQ_CABAC_Q_LEVEL_MASK(s)     (0x7u << TQ_CABAC_Q_LEVEL_SHIFT(s))

/* -----------------------------------------------------------------------------
 * Slice staging registers
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_SLICE_A_HDR_BITS_MASK    0x000007FFu
#define TQ_CABAC_SLICE_A_HDR_BITS_SHIFT   0
#define TQ_CABAC_SLICE_A_SLICE_TYPE       (1u << 11)
#define TQ_CABAC_SLICE_A_SLICE_QP_MASK    0x0003F000u
#define TQ_CABAC_SLICE_A_SLICE_QP_SHIFT   12
#define TQ_CABAC_SLICE_A_INIT_IDC_MASK    0x000C0000u
#define TQ_CABAC_SLICE_A_INIT_IDC_SHIFT   18
#define TQ_CABAC_SLICE_A_TAG_MASK         0x00F00000u
#define TQ_CABAC_SLICE_A_TAG_SHIFT        20
#define TQ_CABAC_SLICE_A_LAST_SLICE       (1u << 24)

#define TQ_CABAC_SLICE_B_FIRST_X_MASK     0x000000FFu
#define TQ_CABAC_SLICE_B_FIRST_X_SHIFT    0
#define TQ_CABAC_SLICE_B_FIRST_Y_MASK     0x0000FF00u
#define TQ_CABAC_SLICE_B_FIRST_Y_SHIFT    8

#define TQ_CABAC_SLICE_C_WIDTH_MASK       0x000001FFu
#define TQ_CABAC_SLICE_C_WIDTH_SHIFT      0
#define TQ_CABAC_SLICE_C_HEIGHT_MASK      0x00FF0000u
#define TQ_CABAC_SLICE_C_HEIGHT_SHIFT     16

#define TQ_CABAC_HDR_MIN_BITS             9u
#define TQ_CABAC_HDR_MAX_BITS             1024u
#define TQ_CABAC_SLICE_QP_MAX             51u
#define TQ_CABAC_WIDTH_MIN                4u
#define TQ_CABAC_WIDTH_MAX                256u
#define TQ_CABAC_HEIGHT_MIN               1u
#define TQ_CABAC_HEIGHT_MAX               144u

/* -----------------------------------------------------------------------------
 * LAST_PIC
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_LAST_PIC_STREAM_MASK     0x00000007u
#define TQ_CABAC_LAST_PIC_STREAM_SHIFT    0
#define TQ_CABAC_LAST_PIC_TAG_MASK        0x00000078u
#define TQ_CABAC_LAST_PIC_TAG_SHIFT       3
#define TQ_CABAC_LAST_PIC_DISCARD         (1u << 7)
#define TQ_CABAC_LAST_PIC_ZERO_WORDS_MASK 0xFFFF0000u
#define TQ_CABAC_LAST_PIC_ZERO_WORDS_SHIFT 16

/* -----------------------------------------------------------------------------
 * Output TUSER
 * ----------------------------------------------------------------------------- */
#define TQ_CABAC_TUSER_STREAM_MASK   0x007u
#define TQ_CABAC_TUSER_STREAM_SHIFT  0
#define TQ_CABAC_TUSER_TAG_MASK      0x078u
#define TQ_CABAC_TUSER_TAG_SHIFT     3
#define TQ_CABAC_TUSER_EOP           (1u << 7)
#define TQ_CABAC_TUSER_DISCARD       (1u << 8)

#endif /* TQ_CABAC_REGS_H */
