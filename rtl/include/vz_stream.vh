// =============================================================================
// vz_stream.vh : soft-bit and report stream layouts
// =============================================================================

// Every unit includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */
// -----------------------------------------------------------------------------
// Soft-bit TDATA
// -----------------------------------------------------------------------------
// Soft bits: LLR i in bits [6i+5:6i]. Symbol mode: y, G, the combiner's
// exponent g (descriptor width) and the mode bit.
localparam SBD_YI_LSB      = 0;
localparam SBD_YQ_LSB      = 18;
localparam SBD_G_LSB       = 36;
localparam SBD_GEXP_LSB    = 54;
localparam SBD_MODE_BIT    = 63;

// -----------------------------------------------------------------------------
// Soft-bit TUSER
// -----------------------------------------------------------------------------
localparam SBU_SEQ_LSB     = 0;
localparam SBU_SC_LSB      = 16;
localparam SBU_CSI_LSB     = 29;
localparam SBU_TAG_LSB     = 37;
localparam SBU_DROP_BIT    = 41;
localparam SBU_ABORT_BIT   = 42;
localparam SBU_SYMMODE_BIT = 43;
localparam SBU_FIRST_BIT   = 44;
localparam SB_USER_W       = `VZ_SB_USER_W;

// -----------------------------------------------------------------------------
// Report TUSER
// -----------------------------------------------------------------------------
localparam RPU_ABORT_BIT   = 0;
localparam RP_USER_W       = `VZ_RP_USER_W;

// -----------------------------------------------------------------------------
// Report TDATA, three beats per report
// -----------------------------------------------------------------------------
localparam RP_BEATS        = 3;

// beat 0: identity and flags
localparam RPD_SEQ_LSB     = 0;
localparam RPD_FRAME_LSB   = 16;
localparam RPD_SYM_LSB     = 32;
localparam RPD_TAG_LSB     = 40;
localparam RPD_FLAG_LSB    = 44;
localparam RPD_SNROK_BIT   = 52;
localparam RPD_DEMOD_BIT   = 53;

// beat 1: measurements
localparam RPD_TIMING_LSB  = 0;
localparam RPD_SPREAD_LSB  = 16;
localparam RPD_SNR_LSB     = 32;
localparam RPD_MOVE_LSB    = 48;

// beat 2: CFO and configuration codes
localparam RPD_CFO_LSB     = 0;
localparam RPD_N_LSB       = 32;
localparam RPD_L_LSB       = 35;
localparam RPD_B_LSB       = 43;
localparam RPD_D_LSB       = 45;
localparam RPD_M_LSB       = 47;

/* verilator lint_on UNUSEDPARAM */
