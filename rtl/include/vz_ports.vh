// =============================================================================
// vz_ports.vh : widths that appear in port lists
// =============================================================================

// Port declarations come before a module's own localparams, so the widths they
// need are macros here. vz_defs.vh and vz_desc.vh derive their localparams from
// these and a bound check in the top compares the descriptor sum against them.
`ifndef VZ_PORTS_VH
`define VZ_PORTS_VH

`define VZ_SAMPLE_W    16
`define VZ_TIME_W      32
`define VZ_SEQ_W       16
`define VZ_FRAME_W     16
`define VZ_TAG_W       4
`define VZ_SC_W        13
`define VZ_OFFSET_W    16
`define VZ_NCO_W       32
`define VZ_CFG_W       26
`define VZ_DESC_W      96
`define VZ_KIND_W      2
`define VZ_MRC_Y_W     18
`define VZ_MRC_G_W     18
`define VZ_CSI_W       8
`define VZ_SB_DATA_W   64
`define VZ_SB_USER_W   48
`define VZ_RP_DATA_W   64
`define VZ_RP_USER_W   1
`define VZ_APB_ADDR_W  12
`define VZ_APB_DATA_W  32
`define VZ_SNR_W       16
`define VZ_PWR_W       32

`endif
