// =============================================================================
// vz_ofdmrx_gate.sv : harness stand-in that holds the small-build netlist
// =============================================================================

`include "vz_ports.vh"

// The netlist keeps no window bus, so the harness probe of it reads zeros.
// Window capture stays off in the gate-level test.
module vz_ofdmrx #(
  parameter NUM_ANT   = 2,
  parameter LOG2_NMAX = 11
) (
  input  wire                              clk,
  input  wire                              rst_n,
  input  wire [NUM_ANT-1:0]                adc_valid,
  input  wire [NUM_ANT*`VZ_SAMPLE_W-1:0]   adc_i,
  input  wire [NUM_ANT*`VZ_SAMPLE_W-1:0]   adc_q,
  output wire                              sb_tvalid,
  input  wire                              sb_tready,
  output wire [`VZ_SB_DATA_W-1:0]          sb_tdata,
  output wire [`VZ_SB_USER_W-1:0]          sb_tuser,
  output wire                              sb_tlast,
  output wire                              rp_tvalid,
  input  wire                              rp_tready,
  output wire [`VZ_RP_DATA_W-1:0]          rp_tdata,
  output wire [`VZ_RP_USER_W-1:0]          rp_tuser,
  output wire                              rp_tlast,
  input  wire                              apb_psel,
  input  wire                              apb_penable,
  input  wire                              apb_pwrite,
  input  wire [`VZ_APB_ADDR_W-1:0]         apb_paddr,
  input  wire [`VZ_APB_DATA_W-1:0]         apb_pwdata,
  input  wire [`VZ_APB_DATA_W/8-1:0]       apb_pstrb,
  input  wire [2:0]                        apb_pprot,
  output wire [`VZ_APB_DATA_W-1:0]         apb_prdata,
  output wire                              apb_pready,
  output wire                              apb_pslverr,
  output wire                              irq
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"

  // Window probe
  wire                win_push = 1'b0;
  wire                win_valid = 1'b0;
  wire                win_sos = 1'b0;
  wire [DESC_W-1:0]   win_desc = {DESC_W{1'b0}};
  wire [SAMPLE_W-1:0] win_i = {SAMPLE_W{1'b0}};
  wire [SAMPLE_W-1:0] win_q = {SAMPLE_W{1'b0}};

  vz_ofdmrx_small u_netlist (
    .clk         (clk),
    .rst_n       (rst_n),
    .adc_valid   (adc_valid),
    .adc_i       (adc_i),
    .adc_q       (adc_q),
    .sb_tvalid   (sb_tvalid),
    .sb_tready   (sb_tready),
    .sb_tdata    (sb_tdata),
    .sb_tuser    (sb_tuser),
    .sb_tlast    (sb_tlast),
    .rp_tvalid   (rp_tvalid),
    .rp_tready   (rp_tready),
    .rp_tdata    (rp_tdata),
    .rp_tuser    (rp_tuser),
    .rp_tlast    (rp_tlast),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_pprot   (apb_pprot),
    .apb_prdata  (apb_prdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .irq         (irq)
  );

endmodule
