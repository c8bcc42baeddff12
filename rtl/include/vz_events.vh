// =============================================================================
// vz_events.vh : event vector feeding statistics and interrupts
// =============================================================================

// Every unit includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */
// -----------------------------------------------------------------------------
// Event bit positions
// -----------------------------------------------------------------------------
localparam EV_SYM_IN     = 0;
localparam EV_SYM_OUT    = 1;
localparam EV_FFT_SAT    = 2;
localparam EV_NOISI      = 3;
localparam EV_PRE_MISS   = 4;
localparam EV_LOCK_ACQ   = 5;
localparam EV_LOCK_LOST  = 6;
localparam EV_FRAME_SKIP = 7;
localparam EV_CFG_APPLY  = 8;
localparam EV_CFG_LATE   = 9;
localparam EV_CFG_ILLEGAL = 10;
localparam EV_OB_DROP    = 11;
localparam EV_RP_DROP    = 12;
localparam EV_LOP        = 13;
localparam EV_OVF        = 14;
localparam EV_CLIP       = 15;
localparam EV_W          = 16;

/* verilator lint_on UNUSEDPARAM */
