// =============================================================================
// vz_stream.vh : soft-bit and report stream layouts
// =============================================================================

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
