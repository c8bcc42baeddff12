// =============================================================================
// vz_desc.vh : symbol descriptor layout (include after vz_defs.vh)
// =============================================================================

// Every unit includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */
// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam DESC_MOVE_W     = 12;
localparam DESC_FLAG_W     = 8;
localparam DESC_BEXP_W     = 6;

// -----------------------------------------------------------------------------
// Field positions
// -----------------------------------------------------------------------------
localparam DESC_SEQ_LSB    = 0;
localparam DESC_FRAME_LSB  = DESC_SEQ_LSB    + SEQ_W;
localparam DESC_SYM_LSB    = DESC_FRAME_LSB  + FRAME_W;
localparam DESC_TAG_LSB    = DESC_SYM_LSB    + SYMIDX_W;
localparam DESC_N_LSB      = DESC_TAG_LSB    + TAG_W;
localparam DESC_L_LSB      = DESC_N_LSB      + NCODE_W;
localparam DESC_B_LSB      = DESC_L_LSB      + LCODE_W;
localparam DESC_D_LSB      = DESC_B_LSB      + BCODE_W;
localparam DESC_M_LSB      = DESC_D_LSB      + DCODE_W;
localparam DESC_K_LSB      = DESC_M_LSB      + MCODE_W;
localparam DESC_MOVE_LSB   = DESC_K_LSB      + KDATA_W;
localparam DESC_FLAG_LSB   = DESC_MOVE_LSB   + DESC_MOVE_W;
localparam DESC_BEXP_LSB   = DESC_FLAG_LSB   + DESC_FLAG_W;
localparam DESC_W          = DESC_BEXP_LSB   + DESC_BEXP_W;

// -----------------------------------------------------------------------------
// Flag bits
// -----------------------------------------------------------------------------
localparam FLAG_NOISI      = 0;
localparam FLAG_FFT_SAT    = 1;
localparam FLAG_ABORT      = 2;
localparam FLAG_LATE       = 3;
localparam FLAG_CFG_NEW    = 4;
localparam FLAG_LOCK_FIRST = 5;
localparam FLAG_TRAIN      = 6;

/* verilator lint_on UNUSEDPARAM */
