// =============================================================================
// tq_cabac_defs.vh : CABAC coder widths, fields and encodings
// =============================================================================
// Included inside module bodies. Every name is a localparam.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Streams, pictures, MBs
// -----------------------------------------------------------------------------
localparam integer TQC_STREAMS       = 8;
localparam integer TQC_STREAM_W      = 3;
localparam integer TQC_TAG_W         = 4;
localparam integer TQC_MBX_W         = 8;
localparam integer TQC_MBY_W         = 8;
localparam integer TQC_WIDTH_W       = 9;    // 4..256 MBs
localparam integer TQC_HEIGHT_W      = 8;    // 1..144 MBs
localparam integer TQC_MIN_WIDTH     = 4;
localparam integer TQC_MAX_WIDTH     = 256;
localparam integer TQC_MAX_HEIGHT    = 144;
localparam integer TQC_MBS_W         = 16;   // up to 36,864 MBs a picture
localparam integer TQC_QP_W          = 6;
localparam integer TQC_QP_MAX        = 51;
localparam integer TQC_QPD_W         = 7;    // signed, -26..+25 once wrapped

// -----------------------------------------------------------------------------
// Record stream (Tambaqui-MD interface, record format)
// -----------------------------------------------------------------------------
localparam integer TQC_REC_W         = 128;
localparam integer TQC_REC_BEATS     = 56;
localparam integer TQC_BEAT_W        = 6;
localparam integer TQC_KIND_MB       = 0;
localparam integer TQC_KIND_ABORT    = 1;

localparam integer TQC_RH_KIND_LSB   = 0;    // [1:0]
localparam integer TQC_RH_STREAM_LSB = 2;    // [4:2]
localparam integer TQC_RH_TAG_LSB    = 5;    // [8:5]
localparam integer TQC_RH_MBX_LSB    = 9;    // [16:9]
localparam integer TQC_RH_MBY_LSB    = 17;   // [24:17]
localparam integer TQC_RH_TYPE_LSB   = 36;   // [38:36]
localparam integer TQC_RH_QP_LSB     = 39;   // [44:39]
localparam integer TQC_RH_SLICE_BIT  = 45;
localparam integer TQC_RH_PTYPE_BIT  = 46;
localparam integer TQC_RH_CBP_LSB    = 47;   // [52:47]
localparam integer TQC_RH_CMODE_LSB  = 53;   // [54:53]
localparam integer TQC_RH_I16M_LSB   = 55;   // [56:55]

// record body beats
localparam integer TQC_BEAT_MODES    = 1;    // MPM flags [79:64], rem modes [127:80]
localparam integer TQC_BEAT_MV       = 3;    // mvx 14, mvy 14 per partition
localparam integer TQC_BEAT_MVD      = 4;    // mvdx 15, mvdy 15 per partition
localparam integer TQC_BEAT_LUMA_DC  = 5;    // beats 5, 6
localparam integer TQC_BEAT_LUMA     = 7;    // block b at 7 + 2b, 8 + 2b
localparam integer TQC_BEAT_CHROMA_DC = 39;  // Cb [63:0], Cr [127:64]
localparam integer TQC_BEAT_CHROMA_AC = 40;  // Cb 0..3 then Cr 0..3, two beats each
localparam integer TQC_MV_W          = 14;
localparam integer TQC_MVD_W         = 15;
localparam integer TQC_LEVEL_W       = 16;

// MB types of the record
localparam [2:0] TQC_MB_P16X16       = 3'd0;
localparam [2:0] TQC_MB_P16X8        = 3'd1;
localparam [2:0] TQC_MB_P8X16        = 3'd2;
localparam [2:0] TQC_MB_P8X8         = 3'd3;
localparam [2:0] TQC_MB_INXN         = 3'd4;
localparam [2:0] TQC_MB_I16X16       = 3'd5;

// -----------------------------------------------------------------------------
// Residual blocks of one MB, in the coder's block numbering
// -----------------------------------------------------------------------------
// 0 luma DC, 1..16 luma blkIdx 0..15, 17 Cb DC, 18 Cr DC, 19..22 Cb AC 0..3,
// 23..26 Cr AC 0..3
localparam integer TQC_BLOCKS        = 27;
localparam integer TQC_BLK_W         = 5;
localparam integer TQC_BLK_LUMA_DC   = 0;
localparam integer TQC_BLK_LUMA      = 1;
localparam integer TQC_BLK_CB_DC     = 17;
localparam integer TQC_BLK_CR_DC     = 18;
localparam integer TQC_BLK_CB_AC     = 19;
localparam integer TQC_BLK_CR_AC     = 23;

// -----------------------------------------------------------------------------
// Neighbor context outputs (edge neighbor condTermFlags)
// -----------------------------------------------------------------------------
// coded_block_flag of edge blocks, A (left) and B (top)
localparam integer TQC_NCBF_W        = 11;
localparam integer TQC_NCBF_LUMA_DC  = 0;
localparam integer TQC_NCBF_LUMA     = 1;    // A: blkIdx 0,2,8,10; B: 0,1,4,5
localparam integer TQC_NCBF_CB_DC    = 5;
localparam integer TQC_NCBF_CR_DC    = 6;
localparam integer TQC_NCBF_CB_AC    = 7;    // A: Cb 0,2; B: Cb 0,1
localparam integer TQC_NCBF_CR_AC    = 9;    // A: Cr 0,2; B: Cr 0,1
// absolute MVD of edge halves, saturated: {y1, x1, y0, x0}
localparam integer TQC_AMVD_W        = 6;
localparam integer TQC_NMVD_W        = 4 * 6;

// -----------------------------------------------------------------------------
// Tokens, sequencer to arithmetic coder to packer
// -----------------------------------------------------------------------------
localparam integer TQC_TOK_KIND_W    = 2;
localparam integer TQC_TOK_W         = 50;

// sequencer to arithmetic coder
localparam [1:0] TQC_SE_BIN          = 2'd0;
localparam [1:0] TQC_SE_SLICE        = 2'd1;
localparam [1:0] TQC_SE_CUT          = 2'd2;

// arithmetic coder to packer
localparam [1:0] TQC_AE_DATA         = 2'd0;
localparam [1:0] TQC_AE_SLICE        = 2'd1;
localparam [1:0] TQC_AE_CUT          = 2'd2;
localparam [1:0] TQC_AE_END          = 2'd3;

// BIN payload
localparam integer TQC_BIN_VAL_BIT   = 0;
localparam integer TQC_BIN_MODE_LSB  = 1;    // [2:1]
localparam integer TQC_BIN_CTX_LSB   = 3;    // [11:3]
localparam integer TQC_BIN_PEND_BIT  = 12;   // terminate bin 1 that ends the picture
localparam integer TQC_CTX_W         = 9;
localparam [1:0] TQC_MODE_REGULAR    = 2'd0;
localparam [1:0] TQC_MODE_BYPASS     = 2'd1;
localparam [1:0] TQC_MODE_TERMINATE  = 2'd2;
localparam integer TQC_CTX_END_SLICE = 276;

// SLICE payload
localparam integer TQC_SL_STREAM_LSB = 0;    // [2:0]
localparam integer TQC_SL_TAG_LSB    = 3;    // [6:3]
localparam integer TQC_SL_ENTRY_LSB  = 7;    // [11:7]
localparam integer TQC_SL_HBITS_LSB  = 12;   // [22:12]
localparam integer TQC_SL_TYPE_BIT   = 23;   // 0 I, 1 P
localparam integer TQC_SL_IDC_LSB    = 24;   // [25:24]
localparam integer TQC_SL_QP_LSB     = 26;   // [31:26]
localparam integer TQC_SL_WIDTH_LSB  = 32;   // [40:32]
localparam integer TQC_SL_HEIGHT_LSB = 41;   // [48:41]
localparam integer TQC_SL_PFIRST_BIT = 49;

// CUT payload
localparam integer TQC_CUT_STREAM_LSB = 0;   // [2:0]
localparam integer TQC_CUT_TAG_LSB   = 3;    // [6:3]
localparam integer TQC_CUT_CLOSE_BIT = 7;
localparam integer TQC_CUT_REL_BIT   = 8;
localparam integer TQC_CUT_ENTRY_LSB = 9;    // [13:9]

// DATA payload
localparam integer TQC_DATA_COUNT_LSB = 0;   // [2:0], 1..4
localparam integer TQC_DATA_BYTES_LSB = 3;   // [34:3], first byte in [10:3]

// END payload
localparam integer TQC_END_PEND_BIT  = 0;
localparam integer TQC_END_BINS_LSB  = 1;    // [32:1]
localparam integer TQC_BINS_W        = 32;

// -----------------------------------------------------------------------------
// Slice queues
// -----------------------------------------------------------------------------
localparam integer TQC_QDEPTH        = 4;
localparam integer TQC_ENTRY_W       = 5;    // {stream, slot}
localparam integer TQC_HDR_WORDS     = 32;   // APB staging words
localparam integer TQC_HDR_LINES     = 8;    // 128-bit queue RAM lines an entry
localparam integer TQC_HDR_BITS_W    = 11;
localparam integer TQC_HDR_MIN_BITS  = 9;
localparam integer TQC_HDR_MAX_BITS  = 1024;
localparam integer TQC_QRAM_DEPTH    = 256;
localparam integer TQC_QRAM_AW       = 8;
localparam integer TQC_QRAM_W        = 128;

// bind answers
localparam [1:0] TQC_BIND_OK         = 2'd0;
localparam [1:0] TQC_BIND_NO_ENTRY   = 2'd1;
localparam [1:0] TQC_BIND_MISMATCH   = 2'd2;
localparam [1:0] TQC_BIND_ABORTED    = 2'd3;

// -----------------------------------------------------------------------------
// Record buffer and top-row store
// -----------------------------------------------------------------------------
localparam integer TQC_SLOTS         = 4;
localparam integer TQC_SLOT_W        = 2;
localparam integer TQC_RBUF_DEPTH    = 256;  // slot x 64 + beat
localparam integer TQC_RBUF_AW       = 8;
localparam integer TQC_TOP_DEPTH     = 256;
localparam integer TQC_TOP_AW        = 8;
localparam integer TQC_TOP_W         = 64;

// -----------------------------------------------------------------------------
// Output stream
// -----------------------------------------------------------------------------
localparam integer TQC_OUT_W         = 32;
localparam integer TQC_USER_W        = 9;
localparam integer TQC_USER_STREAM_LSB = 0;  // [2:0]
localparam integer TQC_USER_TAG_LSB  = 3;    // [6:3]
localparam integer TQC_USER_EOP_BIT  = 7;
localparam integer TQC_USER_DISCARD_BIT = 8;

// -----------------------------------------------------------------------------
// Registers (byte offsets)
// -----------------------------------------------------------------------------
localparam integer TQC_PADDR_W       = 9;
localparam [8:0] TQC_REG_ID          = 9'h000;
localparam [8:0] TQC_REG_VERSION     = 9'h004;
localparam [8:0] TQC_REG_STATUS      = 9'h008;
localparam [8:0] TQC_REG_ERR         = 9'h00C;
localparam [8:0] TQC_REG_IRQ_EN      = 9'h010;
localparam [8:0] TQC_REG_ABORT       = 9'h014;
localparam [8:0] TQC_REG_Q_LEVEL     = 9'h018;
localparam [8:0] TQC_REG_SLICE_A     = 9'h020;
localparam [8:0] TQC_REG_SLICE_B     = 9'h024;
localparam [8:0] TQC_REG_SLICE_C     = 9'h028;
localparam [8:0] TQC_REG_PUSH        = 9'h02C;
localparam [8:0] TQC_REG_LAST_PIC    = 9'h030;
localparam [8:0] TQC_REG_LAST_BINS   = 9'h034;
localparam [8:0] TQC_REG_LAST_BYTES  = 9'h038;
localparam [8:0] TQC_REG_PIC_COUNT   = 9'h03C;
localparam [8:0] TQC_REG_HDR         = 9'h100;   // 32 words to 0x17C

localparam [31:0] TQC_ID_VALUE       = 32'h5451_4341;
localparam [31:0] TQC_VERSION_VALUE  = 32'h0001_0000;

// error flags (ERR and IRQ_EN bits)
localparam integer TQC_ERR_W         = 11;
localparam integer TQC_ERR_QUEUE_FULL = 0;
localparam integer TQC_ERR_PUSH_DISCARD = 1;
localparam integer TQC_ERR_BAD_PARAM = 2;
localparam integer TQC_ERR_PIC_DROPPED = 3;
localparam integer TQC_ERR_ENTRY_DISCARD = 4;
localparam integer TQC_ERR_PIC_CUT   = 5;
localparam integer TQC_ERR_FRAMING   = 6;
localparam integer TQC_ERR_ORDER     = 7;
localparam integer TQC_ERR_RECORD    = 8;
localparam integer TQC_ERR_BAD_ADDRESS = 9;
localparam integer TQC_ERR_LAST_MISMATCH = 10;

/* verilator lint_on UNUSEDPARAM */
