// =============================================================================
// vz_dft.vh : constants of the DFT estimate-set path
// =============================================================================

// Each module of the set path uses a part of the set
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Events on ce_dft_event
// -----------------------------------------------------------------------------
localparam DFT_EV_PUBLISH = 0;
localparam DFT_EV_REFUSE  = 1;
localparam DFT_EV_SKIP    = 2;
localparam DFT_EV_ABANDON = 3;
localparam DFT_EV_W       = 4;

// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam DFT_REG_W      = 11;
localparam DFT_TAP_W      = 14;
localparam DFT_ESET_W     = 6;
localparam DFT_LANE_W     = 36;
localparam DFT_LOG2M_MIN  = 5;

// -----------------------------------------------------------------------------
// Pipeline latencies, item issue to engine input
// -----------------------------------------------------------------------------
localparam DFT_ROT_LAT    = 5;
localparam DFT_FILL_LAT   = DFT_ROT_LAT + 1;
localparam DFT_TURN_LAT   = DFT_ROT_LAT + 2;

// -----------------------------------------------------------------------------
// DC weights of stencil 5 at f = 0, 2^16 = 1.0
// -----------------------------------------------------------------------------
localparam signed [17:0] DFT_DC_OUTER = -18'sd10923;
localparam signed [17:0] DFT_DC_INNER =  18'sd43691;

/* verilator lint_on UNUSEDPARAM */
