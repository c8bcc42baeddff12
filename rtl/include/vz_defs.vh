// =============================================================================
// vz_defs.vh : shared widths, codes and limits of the receiver
// =============================================================================

// Every unit includes the whole set and uses a part of it
/* verilator lint_off UNUSEDPARAM */
`include "vz_ports.vh"

// -----------------------------------------------------------------------------
// Sample and time-base widths
// -----------------------------------------------------------------------------
localparam SAMPLE_W     = `VZ_SAMPLE_W;
localparam SLOT_W       = 2;
localparam SLOTS        = 4;
localparam TIME_W       = `VZ_TIME_W;
localparam SEQ_W        = `VZ_SEQ_W;
localparam FRAME_W      = `VZ_FRAME_W;
localparam SYMIDX_W     = 8;
localparam TAG_W        = `VZ_TAG_W;
localparam SC_W         = `VZ_SC_W;
localparam OFFSET_W     = `VZ_OFFSET_W;
localparam NCO_W        = `VZ_NCO_W;

// -----------------------------------------------------------------------------
// Configuration codes
// -----------------------------------------------------------------------------
localparam NCODE_W      = 3;
localparam LCODE_W      = 8;
localparam BCODE_W      = 2;
localparam DCODE_W      = 2;
localparam MCODE_W      = 3;
localparam KDATA_W      = 8;

localparam [NCODE_W-1:0] NCODE_256  = 3'd0;
localparam [NCODE_W-1:0] NCODE_512  = 3'd1;
localparam [NCODE_W-1:0] NCODE_1K   = 3'd2;
localparam [NCODE_W-1:0] NCODE_2K   = 3'd3;
localparam [NCODE_W-1:0] NCODE_4K   = 3'd4;
localparam               LOG2_NMIN  = 8;

localparam [BCODE_W-1:0] BCODE_8    = 2'd0;
localparam [BCODE_W-1:0] BCODE_16   = 2'd1;
localparam [BCODE_W-1:0] BCODE_32   = 2'd2;

localparam [DCODE_W-1:0] DCODE_6    = 2'd0;
localparam [DCODE_W-1:0] DCODE_12   = 2'd1;
localparam [DCODE_W-1:0] DCODE_24   = 2'd2;

localparam [MCODE_W-1:0] MCODE_QPSK = 3'd0;
localparam [MCODE_W-1:0] MCODE_16Q  = 3'd1;
localparam [MCODE_W-1:0] MCODE_64Q  = 3'd2;
localparam [MCODE_W-1:0] MCODE_256Q = 3'd3;
localparam [MCODE_W-1:0] MCODE_1KQ  = 3'd4;

// -----------------------------------------------------------------------------
// Configuration set (cfg bus), tag excluded
// -----------------------------------------------------------------------------
localparam CFG_N_LSB    = 0;
localparam CFG_L_LSB    = CFG_N_LSB + NCODE_W;
localparam CFG_B_LSB    = CFG_L_LSB + LCODE_W;
localparam CFG_D_LSB    = CFG_B_LSB + BCODE_W;
localparam CFG_M_LSB    = CFG_D_LSB + DCODE_W;
localparam CFG_K_LSB    = CFG_M_LSB + MCODE_W;
localparam CFG_W        = CFG_K_LSB + KDATA_W;

// -----------------------------------------------------------------------------
// Frequency-domain item kinds
// -----------------------------------------------------------------------------
localparam KIND_W       = `VZ_KIND_W;
localparam [KIND_W-1:0] KIND_GUARD  = 2'd0;
localparam [KIND_W-1:0] KIND_DATA   = 2'd1;
localparam [KIND_W-1:0] KIND_PILOT  = 2'd2;
localparam [KIND_W-1:0] KIND_PRE    = 2'd3;

// -----------------------------------------------------------------------------
// Combiner output and soft bits
// -----------------------------------------------------------------------------
localparam MRC_Y_W      = `VZ_MRC_Y_W;
localparam MRC_G_W      = `VZ_MRC_G_W;
localparam LLR_W        = 6;
localparam LLR_MAX_N    = 10;
localparam CSI_W        = `VZ_CSI_W;
localparam SB_DATA_W    = `VZ_SB_DATA_W;
localparam RP_DATA_W    = `VZ_RP_DATA_W;

// -----------------------------------------------------------------------------
// Plateau reference from acquisition to the correlator
// -----------------------------------------------------------------------------
localparam REF_MAN_W     = 16;
localparam REF_EXP_W     = 8;

// -----------------------------------------------------------------------------
// Acquisition timing error bound
// -----------------------------------------------------------------------------
// The first correlator region after lock is widened on both sides by N >> 4
// groups, the bound the acquisition guarantees on its preamble position.
localparam ACQ_ERR_SHIFT = 4;

// -----------------------------------------------------------------------------
// DC removal gears and acquisition hold
// -----------------------------------------------------------------------------
// The search gear keeps the lag-N/2 metric of a settling offset below e^-2,
// half the reset threshold, at every N.
localparam [3:0] DC_SEARCH_SHIFT = 4'd6;
localparam       DC_HOLD_LOG2    = 1;  // hold of 2N groups

// -----------------------------------------------------------------------------
// Default configuration after rst_n (N 1,024, L 256, B 16, D 12, 16-QAM, K 16)
// -----------------------------------------------------------------------------
localparam [NCODE_W-1:0] CFG_DEF_N = NCODE_1K;
localparam [LCODE_W-1:0] CFG_DEF_L = 8'd32;
localparam [BCODE_W-1:0] CFG_DEF_B = BCODE_16;
localparam [DCODE_W-1:0] CFG_DEF_D = DCODE_12;
localparam [MCODE_W-1:0] CFG_DEF_M = MCODE_16Q;
localparam [KDATA_W-1:0] CFG_DEF_K = 8'd16;

/* verilator lint_on UNUSEDPARAM */
