// =============================================================================
// vz_regmap.vh : register offsets, fields and reset values
// =============================================================================

// Every unit includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */
// Include after vz_defs.vh and vz_events.vh. Names follow one pattern so that
// the software header can be checked against this file: RA_ offset, RS_ array
// stride, RN_ array length, RF_<reg>_<field>_LSB and _W field, RV_ reset
// word, RC_ constant.

// -----------------------------------------------------------------------------
// Identification and control
// -----------------------------------------------------------------------------
localparam [11:0] RA_ID                    = 12'h000;
localparam        RF_ID_REV_LSB            = 0;
localparam        RF_ID_REV_W              = 8;
localparam        RF_ID_ANT_LSB            = 8;
localparam        RF_ID_ANT_W              = 4;
localparam        RF_ID_LOG2_NMAX_LSB      = 12;
localparam        RF_ID_LOG2_NMAX_W        = 4;
localparam        RF_ID_MAGIC_LSB          = 16;
localparam        RF_ID_MAGIC_W            = 16;
localparam [7:0]  RC_ID_REV                = 8'h10;
localparam [15:0] RC_ID_MAGIC              = 16'h565A;

localparam [11:0] RA_CTRL                  = 12'h004;
localparam        RF_CTRL_RX_ENABLE_LSB    = 0;
localparam        RF_CTRL_RX_ENABLE_W      = 1;
localparam        RF_CTRL_SOFT_RESET_LSB   = 1;
localparam        RF_CTRL_SOFT_RESET_W     = 1;
localparam [31:0] RV_CTRL                  = 32'h0000_0000;

// -----------------------------------------------------------------------------
// Receiver status
// -----------------------------------------------------------------------------
localparam [11:0] RA_STATUS                = 12'h008;
localparam        RF_STATUS_SEARCH_LSB     = 0;
localparam        RF_STATUS_SEARCH_W       = 1;
localparam        RF_STATUS_LOCK_LSB       = 1;
localparam        RF_STATUS_LOCK_W         = 1;
localparam        RF_STATUS_DEMOD_LSB      = 2;
localparam        RF_STATUS_DEMOD_W        = 1;
localparam        RF_STATUS_SRST_DONE_LSB  = 3;
localparam        RF_STATUS_SRST_DONE_W    = 1;
localparam        RF_STATUS_TAG_LSB        = 4;
localparam        RF_STATUS_TAG_W          = 4;
localparam        RF_STATUS_FRAME_LSB      = 16;
localparam        RF_STATUS_FRAME_W        = 16;

localparam [11:0] RA_CFG_STATUS                = 12'h00C;
localparam        RF_CFG_STATUS_PEND_VALID_LSB = 0;
localparam        RF_CFG_STATUS_PEND_VALID_W   = 1;
localparam        RF_CFG_STATUS_PEND_NOW_LSB   = 1;
localparam        RF_CFG_STATUS_PEND_NOW_W     = 1;
localparam        RF_CFG_STATUS_LATE_LSB       = 2;
localparam        RF_CFG_STATUS_LATE_W         = 1;
localparam        RF_CFG_STATUS_ILLEGAL_LSB    = 3;
localparam        RF_CFG_STATUS_ILLEGAL_W      = 1;
localparam        RF_CFG_STATUS_ERR_N_LSB      = 4;
localparam        RF_CFG_STATUS_ERR_N_W        = 1;
localparam        RF_CFG_STATUS_ERR_CODE_LSB   = 5;
localparam        RF_CFG_STATUS_ERR_CODE_W     = 1;
localparam        RF_CFG_STATUS_ERR_L_LSB      = 6;
localparam        RF_CFG_STATUS_ERR_L_W        = 1;
localparam        RF_CFG_STATUS_ERR_K_LSB      = 7;
localparam        RF_CFG_STATUS_ERR_K_W        = 1;
localparam        RF_CFG_STATUS_ACT_TAG_LSB    = 8;
localparam        RF_CFG_STATUS_ACT_TAG_W      = 4;
localparam        RF_CFG_STATUS_PEND_FRAME_LSB = 16;
localparam        RF_CFG_STATUS_PEND_FRAME_W   = 16;
localparam [31:0] RV_CFG_STATUS                = 32'h0000_0000;

// -----------------------------------------------------------------------------
// Configuration words (shadow, active and pending share one layout)
// -----------------------------------------------------------------------------
localparam        RF_CFG0_N_LSB            = 0;
localparam        RF_CFG0_N_W              = 3;
localparam        RF_CFG0_B_LSB            = 8;
localparam        RF_CFG0_B_W              = 2;
localparam        RF_CFG0_D_LSB            = 16;
localparam        RF_CFG0_D_W              = 2;
localparam        RF_CFG0_MOD_LSB          = 24;
localparam        RF_CFG0_MOD_W            = 3;
localparam        RF_CFG1_L_LSB            = 0;
localparam        RF_CFG1_L_W              = 8;
localparam        RF_CFG1_K_LSB            = 16;
localparam        RF_CFG1_K_W              = 8;

// defaults of vz_defs.vh (CFG_DEF_*) in register layout
localparam [31:0] RV_CFG0                  = 32'h0101_0102;
localparam [31:0] RV_CFG1                  = 32'h0010_0020;

localparam [11:0] RA_SHD_CFG0              = 12'h010;
localparam [11:0] RA_SHD_CFG1              = 12'h014;
localparam [11:0] RA_ACT_CFG0              = 12'h020;
localparam [11:0] RA_ACT_CFG1              = 12'h024;
localparam [11:0] RA_PEND_CFG0             = 12'h028;
localparam [11:0] RA_PEND_CFG1             = 12'h02C;

localparam [11:0] RA_COMMIT                = 12'h018;
localparam        RF_COMMIT_FRAME_LSB      = 0;
localparam        RF_COMMIT_FRAME_W        = 16;
localparam        RF_COMMIT_IMMEDIATE_LSB  = 16;
localparam        RF_COMMIT_IMMEDIATE_W    = 1;

// -----------------------------------------------------------------------------
// Measurements
// -----------------------------------------------------------------------------
localparam [11:0] RA_NCO_INC               = 12'h030;
localparam [11:0] RA_IN_PWR                = 12'h040;
localparam        RS_IN_PWR                = 4;
localparam        RN_IN_PWR                = 4;
localparam [31:0] RV_IN_PWR                = 32'h0000_0000;

// -----------------------------------------------------------------------------
// Receiver parameters (one field at bit 0 of each word)
// -----------------------------------------------------------------------------
localparam [11:0] RA_ANT_EN                = 12'h080;
localparam        RF_ANT_EN_VALUE_LSB      = 0;
localparam        RF_ANT_EN_VALUE_W        = 4;
localparam [31:0] RV_ANT_EN                = 32'h0000_000F;

localparam [11:0] RA_DC_SHIFT              = 12'h084;
localparam        RF_DC_SHIFT_VALUE_LSB    = 0;
localparam        RF_DC_SHIFT_VALUE_W      = 4;
localparam [31:0] RV_DC_SHIFT              = 32'd14;

localparam [11:0] RA_PWR_LEN               = 12'h088;
localparam        RF_PWR_LEN_VALUE_LSB     = 0;
localparam        RF_PWR_LEN_VALUE_W       = 4;
localparam [31:0] RV_PWR_LEN               = 32'd10;

localparam [11:0] RA_LOP_LEVEL             = 12'h08C;
localparam        RF_LOP_LEVEL_VALUE_LSB   = 0;
localparam        RF_LOP_LEVEL_VALUE_W     = 16;
localparam [31:0] RV_LOP_LEVEL             = 32'd16;

localparam [11:0] RA_CFO_SHIFT             = 12'h090;
localparam        RF_CFO_SHIFT_VALUE_LSB   = 0;
localparam        RF_CFO_SHIFT_VALUE_W     = 4;
localparam [31:0] RV_CFO_SHIFT             = 32'd4;

localparam [11:0] RA_ACQ_THRESH            = 12'h094;
localparam        RF_ACQ_THRESH_VALUE_LSB  = 0;
localparam        RF_ACQ_THRESH_VALUE_W    = 16;
localparam [31:0] RV_ACQ_THRESH            = 32'h0000_4000;

localparam [11:0] RA_ACQ_PLATEAU           = 12'h098;
localparam        RF_ACQ_PLATEAU_VALUE_LSB = 0;
localparam        RF_ACQ_PLATEAU_VALUE_W   = 12;
localparam [31:0] RV_ACQ_PLATEAU           = 32'd16;

localparam [11:0] RA_SBC_THRESH            = 12'h09C;
localparam        RF_SBC_THRESH_VALUE_LSB  = 0;
localparam        RF_SBC_THRESH_VALUE_W    = 16;
localparam [31:0] RV_SBC_THRESH            = 32'h0000_F0A4;

localparam [11:0] RA_SBC_AVG               = 12'h0A0;
localparam        RF_SBC_AVG_VALUE_LSB     = 0;
localparam        RF_SBC_AVG_VALUE_W       = 5;
localparam [31:0] RV_SBC_AVG               = 32'd4;
localparam [4:0]  RC_SBC_AVG_MIN           = 5'd1;
localparam [4:0]  RC_SBC_AVG_MAX           = 5'd16;

localparam [11:0] RA_WIN_BACKOFF           = 12'h0A4;
localparam        RF_WIN_BACKOFF_VALUE_LSB = 0;
localparam        RF_WIN_BACKOFF_VALUE_W   = 10;
localparam [31:0] RV_WIN_BACKOFF           = 32'd8;

localparam [11:0] RA_WIN_HYST              = 12'h0A8;
localparam        RF_WIN_HYST_VALUE_LSB    = 0;
localparam        RF_WIN_HYST_VALUE_W      = 8;
localparam [31:0] RV_WIN_HYST              = 32'd2;

localparam [11:0] RA_CE_TF_SHIFT           = 12'h0AC;
localparam        RF_CE_TF_SHIFT_VALUE_LSB = 0;
localparam        RF_CE_TF_SHIFT_VALUE_W   = 3;
localparam [31:0] RV_CE_TF_SHIFT           = 32'd1;

localparam [11:0] RA_CE_NOISE_FLOOR        = 12'h0B0;
localparam        RF_CE_NOISE_FLOOR_VALUE_LSB = 0;
localparam        RF_CE_NOISE_FLOOR_VALUE_W = 16;
localparam [31:0] RV_CE_NOISE_FLOOR        = 32'd16;

localparam [11:0] RA_LLR_SCALE             = 12'h0B4;
localparam        RF_LLR_SCALE_VALUE_LSB   = 0;
localparam        RF_LLR_SCALE_VALUE_W     = 8;
localparam [31:0] RV_LLR_SCALE             = 32'h0000_0010;

localparam [11:0] RA_OUT_MODE              = 12'h0B8;
localparam        RF_OUT_MODE_VALUE_LSB    = 0;
localparam        RF_OUT_MODE_VALUE_W      = 1;
localparam [31:0] RV_OUT_MODE              = 32'd0;

localparam [11:0] RA_LOL_COUNT             = 12'h0BC;
localparam        RF_LOL_COUNT_VALUE_LSB   = 0;
localparam        RF_LOL_COUNT_VALUE_W     = 4;
localparam [31:0] RV_LOL_COUNT             = 32'd3;

localparam [11:0] RA_SBC_MODE              = 12'h0C8;
localparam        RF_SBC_MODE_REL_LSB      = 0;
localparam        RF_SBC_MODE_REL_W        = 1;
localparam [31:0] RV_SBC_MODE              = 32'd1;

// -----------------------------------------------------------------------------
// Interrupt
// -----------------------------------------------------------------------------
localparam [11:0] RA_IRQ_STATUS            = 12'h0C0;
localparam [31:0] RV_IRQ_STATUS            = 32'h0000_0000;
localparam [11:0] RA_IRQ_ENABLE            = 12'h0C4;
localparam [31:0] RV_IRQ_ENABLE            = 32'h0000_0000;

// -----------------------------------------------------------------------------
// Statistics
// -----------------------------------------------------------------------------
localparam [11:0] RA_STAT_CTRL             = 12'h0D0;
localparam        RF_STAT_CTRL_CLEAR_LSB   = 0;
localparam        RF_STAT_CTRL_CLEAR_W     = 1;

localparam [11:0] RA_STAT_EVENT            = 12'h100;
localparam        RS_STAT_EVENT            = 4;
localparam        RN_STAT_EVENT            = 16;
localparam [11:0] RA_STAT_CLIP             = 12'h140;
localparam        RS_STAT_CLIP             = 4;
localparam        RN_STAT_CLIP             = 4;
localparam [11:0] RA_STAT_OVF              = 12'h160;
localparam        RS_STAT_OVF              = 4;
localparam        RN_STAT_OVF              = 4;
localparam [31:0] RV_STAT                  = 32'h0000_0000;

/* verilator lint_on UNUSEDPARAM */
