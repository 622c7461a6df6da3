// =============================================================================
// tq_stage2.vh : intra job tag and record body fields
// =============================================================================
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Intra job tag (TQR, rate and SSD units)
// -----------------------------------------------------------------------------
localparam integer TQ_ITAG_W          = 16;
localparam integer TQ_ITAG_MODE_LSB   = 0;    // [3:0]
localparam integer TQ_ITAG_MODE_W     = 4;
localparam integer TQ_ITAG_BLK_LSB    = 4;    // [7:4] raster block
localparam integer TQ_ITAG_BLK_W      = 4;
localparam integer TQ_ITAG_I16        = 8;
localparam integer TQ_ITAG_SLOT       = 9;
localparam integer TQ_ITAG_LAST       = 10;   // last mode of an I4 block
localparam integer TQ_ITAG_DC         = 11;   // luma DC block
localparam integer TQ_ITAG_SPARE_W    = 4;    // [15:12]

// -----------------------------------------------------------------------------
// Record header field widths not in tq_defs.vh
// -----------------------------------------------------------------------------
localparam integer TQ_OH_KIND_W       = 2;
localparam integer TQ_RH_CBP_W        = 6;
localparam integer TQ_RH_CMODE_W      = 2;
localparam integer TQ_RH_I16M_W       = 2;
localparam integer TQ_RH_CIDX_W       = 2;
localparam integer TQ_RH_NCAND_W      = 3;

// -----------------------------------------------------------------------------
// Record body beats 1 to 4
// -----------------------------------------------------------------------------
localparam integer TQ_RB_I4MODE_LSB   = 0;    // beat 1, 4 bits a block
localparam integer TQ_RB_MPM_LSB      = 64;   // beat 1, 1 bit a block
localparam integer TQ_RB_REM_LSB      = 80;   // beat 1, 3 bits a block
localparam integer TQ_RB_REM_W        = 3;
localparam integer TQ_RB_LUMA_NZ_LSB  = 0;    // beat 2, 5 bits a block
localparam integer TQ_RB_CHROMA_NZ_LSB = 80;  // beat 2, Cb 0 to 3 then Cr 0 to 3
localparam integer TQ_RB_CHROMA_NZ_W  = 40;
localparam integer TQ_RB_CB_NZ_W      = 20;
localparam integer TQ_RB_MV_W         = 112;  // beat 3
localparam integer TQ_RB_MVD_W        = 120;  // beat 4

/* verilator lint_on UNUSEDPARAM */
