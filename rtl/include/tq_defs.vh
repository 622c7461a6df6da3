// =============================================================================
// tq_defs.vh : shared widths, fields and encodings
// =============================================================================
// Included inside module bodies. Every name is a localparam. Each module uses
// only part of them, so unused ones are not reported by lint.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Picture, stream and identity
// -----------------------------------------------------------------------------
localparam integer TQ_STREAMS       = 8;
localparam integer TQ_STREAM_W      = 3;
localparam integer TQ_BANKS         = 16;   // two per stream
localparam integer TQ_BANK_W        = 4;    // {stream, bank}
localparam integer TQ_TAG_W         = 4;    // picture tag
localparam integer TQ_GEN_W         = 8;    // configuration generation
localparam integer TQ_ID_W          = 3;    // strapped instance ID
localparam integer TQ_MBX_W         = 8;
localparam integer TQ_MBY_W         = 8;
localparam integer TQ_MBADDR_W      = 16;
localparam integer TQ_WIDTH_MB_W    = 9;    // 4..256
localparam integer TQ_HEIGHT_MB_W   = 8;    // 1..144
localparam integer TQ_MAX_WIDTH_MB  = 256;
localparam integer TQ_MIN_WIDTH_MB  = 4;
localparam integer TQ_MAX_HEIGHT_MB = 144;
localparam integer TQ_QP_W          = 6;
localparam integer TQ_QPD_W         = 7;    // signed QP delta
localparam integer TQ_QP_MAX        = 51;

// -----------------------------------------------------------------------------
// Stream widths
// -----------------------------------------------------------------------------
localparam integer TQ_SRC_W         = 64;
localparam integer TQ_CAND_W        = 128;
localparam integer TQ_REC_W         = 128;
localparam integer TQ_PIX_W         = 128;
localparam integer TQ_SRC_BEATS     = 49;   // descriptor + 32 Y + 8 Cb + 8 Cr
localparam integer TQ_CAND_BEATS    = 25;   // header + 16 Y + 4 Cb + 4 Cr
localparam integer TQ_REC_BEATS     = 56;
localparam integer TQ_PIX_BEATS     = 25;
localparam integer TQ_MAX_CANDS     = 4;

// -----------------------------------------------------------------------------
// Source descriptor (beat 0 of a source packet, 64 bits)
// -----------------------------------------------------------------------------
localparam integer TQ_SD_STREAM_LSB = 0;    // [2:0]
localparam integer TQ_SD_TAG_LSB    = 4;    // [7:4]
localparam integer TQ_SD_MBX_LSB    = 8;    // [15:8]
localparam integer TQ_SD_MBY_LSB    = 16;   // [23:16]
localparam integer TQ_SD_SLICE_BIT  = 24;
localparam integer TQ_SD_QPD_LSB    = 32;   // [38:32] signed

// -----------------------------------------------------------------------------
// Candidate group header and candidate header (128 bits)
// -----------------------------------------------------------------------------
localparam integer TQ_GH_STREAM_LSB = 0;    // [2:0]
localparam integer TQ_GH_TAG_LSB    = 4;    // [7:4]
localparam integer TQ_GH_MBX_LSB    = 8;    // [15:8]
localparam integer TQ_GH_MBY_LSB    = 16;   // [23:16]
localparam integer TQ_GH_COUNT_LSB  = 24;   // [26:24]
localparam integer TQ_CH_SHAPE_LSB  = 0;    // [1:0]
localparam integer TQ_CH_MV_LSB     = 16;   // partition p: mvx at 16+28p, mvy at 30+28p
localparam integer TQ_MV_W          = 14;   // signed, quarter-pel
localparam integer TQ_MVP_W         = 28;   // one partition's {mvy, mvx}
localparam integer TQ_MVD_W         = 15;   // signed

localparam [1:0] TQ_SHAPE_16X16     = 2'd0;
localparam [1:0] TQ_SHAPE_16X8      = 2'd1;
localparam [1:0] TQ_SHAPE_8X16      = 2'd2;
localparam [1:0] TQ_SHAPE_8X8       = 2'd3;

// -----------------------------------------------------------------------------
// Output header beat (record and pixel packet, 128 bits)
// -----------------------------------------------------------------------------
localparam integer TQ_OH_KIND_LSB   = 0;    // [1:0]
localparam integer TQ_OH_STREAM_LSB = 2;    // [4:2]
localparam integer TQ_OH_TAG_LSB    = 5;    // [8:5]
localparam integer TQ_OH_MBX_LSB    = 9;    // [16:9]
localparam integer TQ_OH_MBY_LSB    = 17;   // [24:17]
localparam integer TQ_OH_ID_LSB     = 25;   // [27:25]
localparam integer TQ_OH_GEN_LSB    = 28;   // [35:28]
localparam integer TQ_RH_MBTYPE_LSB = 36;   // [38:36]
localparam integer TQ_RH_QP_LSB     = 39;   // [44:39]
localparam integer TQ_RH_SLICE_BIT  = 45;
localparam integer TQ_RH_PTYPE_BIT  = 46;
localparam integer TQ_RH_CBP_LSB    = 47;   // [52:47] {chroma[1:0], luma[3:0]}
localparam integer TQ_RH_CMODE_LSB  = 53;   // [54:53]
localparam integer TQ_RH_I16M_LSB   = 55;   // [56:55]
localparam integer TQ_RH_FLAGS_LSB  = 57;   // [63:57]
localparam integer TQ_RH_CIDX_LSB   = 64;   // [65:64]
localparam integer TQ_RH_NCAND_LSB  = 66;   // [68:66]
localparam integer TQ_RH_COST_LSB   = 72;   // [103:72]

localparam [1:0] TQ_KIND_MB         = 2'd0;
localparam [1:0] TQ_KIND_ABORT      = 2'd1;

// record flags
localparam integer TQ_FLAG_NOCAND   = 0;    // group missing, later or malformed: intra-only
localparam integer TQ_FLAG_IGNORED  = 1;    // candidates in an I picture ignored
localparam integer TQ_FLAG_W        = 7;

// -----------------------------------------------------------------------------
// Macroblock types in tie order (lowest wins a tie)
// -----------------------------------------------------------------------------
localparam integer TQ_MBTYPE_W      = 3;
localparam [2:0] TQ_MB_P16X16       = 3'd0;
localparam [2:0] TQ_MB_P16X8        = 3'd1;
localparam [2:0] TQ_MB_P8X16        = 3'd2;
localparam [2:0] TQ_MB_P8X8         = 3'd3;
localparam [2:0] TQ_MB_I4           = 3'd4;
localparam [2:0] TQ_MB_I16          = 3'd5;

// neighbor MB kind in the column-info store and left context
localparam integer TQ_KIND_W        = 2;
localparam [1:0] TQ_NK_I4           = 2'd0;
localparam [1:0] TQ_NK_I16          = 2'd1;
localparam [1:0] TQ_NK_INTER        = 2'd2;

// -----------------------------------------------------------------------------
// Prediction modes
// -----------------------------------------------------------------------------
localparam integer TQ_I4MODE_W      = 4;
localparam [3:0] TQ_I4_V            = 4'd0;
localparam [3:0] TQ_I4_H            = 4'd1;
localparam [3:0] TQ_I4_DC           = 4'd2;
localparam [3:0] TQ_I4_DDL          = 4'd3;
localparam [3:0] TQ_I4_DDR          = 4'd4;
localparam [3:0] TQ_I4_VR           = 4'd5;
localparam [3:0] TQ_I4_HD           = 4'd6;
localparam [3:0] TQ_I4_VL           = 4'd7;
localparam [3:0] TQ_I4_HU           = 4'd8;
localparam [1:0] TQ_I16_V           = 2'd0;
localparam [1:0] TQ_I16_H           = 2'd1;
localparam [1:0] TQ_I16_DC          = 2'd2;
localparam [1:0] TQ_I16_PLANE       = 2'd3;
localparam [1:0] TQ_CH_DC           = 2'd0;
localparam [1:0] TQ_CH_H            = 2'd1;
localparam [1:0] TQ_CH_V            = 2'd2;
localparam [1:0] TQ_CH_PLANE        = 2'd3;

// availability bits {C, D, B, A}
localparam integer TQ_AV_LEFT       = 0;
localparam integer TQ_AV_TOP        = 1;
localparam integer TQ_AV_TOPLEFT    = 2;
localparam integer TQ_AV_TOPRIGHT   = 3;

// -----------------------------------------------------------------------------
// Arithmetic widths
// -----------------------------------------------------------------------------
localparam integer TQ_PIX_BITS      = 8;
localparam integer TQ_BLK_W         = 128;  // one 4x4 block of pixels, raster
localparam integer TQ_LEV_BITS      = 16;   // signed level
localparam integer TQ_BLKLEV_W      = 256;  // 16 levels
localparam integer TQ_MF_BITS       = 16;   // forward multiplier
localparam integer TQ_LS_BITS       = 16;   // level scale (list weight x base)
localparam integer TQ_NZ_BITS       = 5;    // total_coeff 0..16
localparam integer TQ_LAMBDA_BITS   = 16;   // 14.2 fixed point
localparam integer TQ_RATE_BITS     = 16;   // quarter bits, saturating
localparam integer TQ_SSD_BITS      = 26;
localparam integer TQ_COST_BITS     = 32;   // saturating
localparam integer TQ_LR_SHIFT      = 4;    // (lambda x rate) >> 4

// coefficient-bit table block categories
localparam integer TQ_CAT_W         = 3;
localparam [2:0] TQ_CAT_LUMA_DC     = 3'd0;
localparam [2:0] TQ_CAT_LUMA_AC     = 3'd1;
localparam [2:0] TQ_CAT_LUMA_4X4    = 3'd2;
localparam [2:0] TQ_CAT_CHROMA_DC   = 3'd3;
localparam [2:0] TQ_CAT_CHROMA_AC   = 3'd4;
localparam integer TQ_CATS          = 5;
localparam integer TQ_CTX_CLASSES   = 4;

// scaling lists
localparam integer TQ_LIST_INTRA_Y  = 0;
localparam integer TQ_LIST_INTRA_CB = 1;
localparam integer TQ_LIST_INTRA_CR = 2;
localparam integer TQ_LIST_INTER_Y  = 3;
localparam integer TQ_LIST_INTER_CB = 4;
localparam integer TQ_LIST_INTER_CR = 5;
localparam integer TQ_LISTS         = 6;

// 4-point transform kinds
localparam integer TQ_XF_FORWARD    = 0;
localparam integer TQ_XF_INVERSE    = 1;
localparam integer TQ_XF_HADAMARD   = 2;

// -----------------------------------------------------------------------------
// Register map (byte addresses)
// -----------------------------------------------------------------------------
localparam integer TQ_PADDR_W       = 17;
localparam [16:0] TQ_REG_ID         = 17'h00000;
localparam [16:0] TQ_REG_VERSION    = 17'h00004;
localparam [16:0] TQ_REG_STATUS     = 17'h00008;
localparam [16:0] TQ_REG_ERR        = 17'h0000C;
localparam [16:0] TQ_REG_IRQ_EN     = 17'h00010;
localparam [16:0] TQ_REG_ABORT      = 17'h00014;
localparam [16:0] TQ_REG_PERF_MBS   = 17'h00020;
localparam [16:0] TQ_REG_PERF_BUSY  = 17'h00024;
localparam [16:0] TQ_REG_PERF_LAST  = 17'h00028;
localparam [16:0] TQ_REG_PERF_MAX   = 17'h0002C;
localparam [16:0] TQ_REG_PERF_CLEAR = 17'h00030;
localparam [16:0] TQ_REG_STREAM0    = 17'h00100; // + 0x20 per stream
localparam integer TQ_S_CTRL        = 'h00;
localparam integer TQ_S_COMMIT      = 'h04;
localparam integer TQ_S_STATUS      = 'h08;
localparam integer TQ_S_ERR         = 'h0C;
localparam [16:0] TQ_REG_BANK0      = 17'h01000; // + 0x40 per bank
localparam integer TQ_B_PIC_SIZE    = 'h00;
localparam integer TQ_B_PIC_CTRL    = 'h04;
localparam integer TQ_B_ROUND       = 'h08;
localparam integer TQ_B_MODEBITS0   = 'h0C;
localparam integer TQ_B_MODEBITS1   = 'h10;
localparam integer TQ_B_MODEBITS2   = 'h14;
localparam integer TQ_B_THR0        = 'h18;
localparam integer TQ_B_THR1        = 'h1C;
localparam integer TQ_B_THR2        = 'h20;
localparam [16:0] TQ_REG_TABLE0     = 17'h10000; // + 0x800 per bank
localparam [31:0] TQ_ID_VALUE       = 32'h54514D44;
localparam [31:0] TQ_VERSION_VALUE  = 32'h00010000;

// global error bits (ERR) and per-stream error bits (S_ERR)
localparam integer TQ_ERR_CAND_IGNORED = 0;
localparam integer TQ_ERR_CAND_MISSING = 1;
localparam integer TQ_ERR_CAND_FRAMING = 2;
localparam integer TQ_ERR_SRC_MALFORMED = 3;
localparam integer TQ_ERR_MB_DROPPED   = 4;
localparam integer TQ_ERR_ABORT_IGNORED = 5;
localparam integer TQ_ERR_WRITE_REJECT = 6;
localparam integer TQ_ERR_BAD_ADDRESS  = 7;
localparam integer TQ_ERR_COMMIT_IGNORED = 8;
localparam integer TQ_ERR_W            = 9;

// -----------------------------------------------------------------------------
// Table RAM layout (32-bit word offsets inside one bank's 512 words)
// -----------------------------------------------------------------------------
localparam integer TQ_TBL_WORDS     = 512;
localparam integer TQ_TBL_AW        = 13;    // 16 banks x 512 words
localparam integer TQ_TBL_LANES     = 4;     // lane = word mod 4
localparam integer TQ_TBL_ROWS      = 2048;  // row = word div 4
localparam integer TQ_TBL_ROW_AW    = 11;
localparam integer TQ_TBL_QUAD_W    = 128;
localparam integer TQ_TBL_MF        = 'h000; // 288 words, two 16-bit values each
localparam integer TQ_TBL_SLIST     = 'h120; // 24 words, four bytes each
localparam integer TQ_TBL_VBASE     = 'h138; // 6 words, three bytes each
localparam integer TQ_TBL_CQPMAP    = 'h140; // 13 words, four bytes each
localparam integer TQ_TBL_LAMBDA    = 'h150; // 26 words, two 16-bit values each
localparam integer TQ_TBL_TOKEN     = 'h170; // 85 words, four bytes each
localparam integer TQ_TBL_LEVEL     = 'h1C8; // 20 words
localparam integer TQ_TBL_LAST      = 'h1DC; // 20 words
localparam integer TQ_TOKEN_ENTRIES = 340;   // 5 cat x 4 ctx x 17
localparam integer TQ_LEVEL_ENTRIES = 80;    // 5 cat x 16
localparam integer TQ_LAST_ENTRIES  = 80;    // 5 cat x 16

/* verilator lint_on UNUSEDPARAM */
