// =============================================================================
// tb_top.sv : top-level harness of the receiver
// =============================================================================

`include "vz_ports.vh"

// rst_n also clears the bound checkers asynchronously, which lint reports as
// mixed use; the harness has no synchronous logic on it.
/* verilator lint_off SYNCASYNCNET */
module tb_top #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter CHUNK     = 262144
) (
  input  wire                            clk,
  input  wire                            rst_n,

  // APB4, driven by the test
  input  wire                            apb_psel,
  input  wire                            apb_penable,
  input  wire                            apb_pwrite,
  input  wire [`VZ_APB_ADDR_W-1:0]       apb_paddr,
  input  wire [`VZ_APB_DATA_W-1:0]       apb_pwdata,
  input  wire [`VZ_APB_DATA_W/8-1:0]     apb_pstrb,
  input  wire [2:0]                      apb_pprot,
  output wire [`VZ_APB_DATA_W-1:0]       apb_prdata,
  output wire                            apb_pready,
  output wire                            apb_pslverr,
  output wire                            irq,

  // Player
  input  wire                            player_start,
  input  wire [31:0]                     player_cycles,
  output wire                            player_busy,
  output wire [31:0]                     player_position,

  // TREADY patterns
  input  wire                            ready_load,
  input  wire [31:0]                     sb_ready_seed,
  input  wire [1:0]                      sb_ready_mode,
  input  wire [15:0]                     sb_ready_chance,
  input  wire [31:0]                     sb_stall_len,
  input  wire [31:0]                     sb_stall_period,
  input  wire                            sb_ready_low,
  input  wire                            sb_stall_at_last,
  input  wire [31:0]                     rp_ready_seed,
  input  wire [1:0]                      rp_ready_mode,
  input  wire [15:0]                     rp_ready_chance,
  input  wire                            rp_ready_low,

  // Capture
  input  wire [15:0]                     capture_epoch,
  input  wire                            capture_flush,
  input  wire                            capture_windows,

  // Observation
  output reg  [31:0]                     cycle,
  output reg  [31:0]                     sb_count,
  output reg  [31:0]                     rp_count,
  output wire                            sb_tvalid,
  output wire                            sb_tready,
  output wire                            sb_tlast,
  output wire [`VZ_SB_USER_W-1:0]        sb_tuser,
  output wire                            rp_tvalid,
  output wire                            rp_tready,
  output wire [NUM_ANT-1:0]              adc_valid
);

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_i;
  wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_q;
  wire [`VZ_SB_DATA_W-1:0]        sb_tdata;
  wire [`VZ_RP_DATA_W-1:0]        rp_tdata;
  wire [`VZ_RP_USER_W-1:0]        rp_tuser;
  wire                            rp_tlast;

  initial begin
    cycle    = 32'd0;
    sb_count = 32'd0;
    rp_count = 32'd0;
  end

  // cycle and transfer counters for the test
  always @(posedge clk) begin
    cycle    <= cycle + 32'd1;
    sb_count <= sb_count + {31'd0, sb_tvalid && sb_tready};
    rp_count <= rp_count + {31'd0, rp_tvalid && rp_tready};
  end

  vz_tb_player #(
    .NUM_ANT   (NUM_ANT),
    .CHUNK     (CHUNK)
  ) u_player (
    .clk       (clk),
    .start     (player_start),
    .cycles    (player_cycles),
    .busy      (player_busy),
    .position  (player_position),
    .adc_valid (adc_valid),
    .adc_i     (adc_i),
    .adc_q     (adc_q)
  );

  vz_tb_ready u_sb_ready (
    .clk          (clk),
    .load         (ready_load),
    .seed         (sb_ready_seed),
    .mode         (sb_ready_mode),
    .chance       (sb_ready_chance),
    .stall_len    (sb_stall_len),
    .stall_period (sb_stall_period),
    .restart      (sb_stall_at_last && sb_tvalid && sb_tready && sb_tlast),
    .force_low    (sb_ready_low),
    .tready       (sb_tready)
  );

  vz_tb_ready u_rp_ready (
    .clk          (clk),
    .load         (ready_load),
    .seed         (rp_ready_seed),
    .mode         (rp_ready_mode),
    .chance       (rp_ready_chance),
    .stall_len    (32'd0),
    .stall_period (32'd1),
    .restart      (1'b0),
    .force_low    (rp_ready_low),
    .tready       (rp_tready)
  );

  // ---------------------------------------------------------------------------
  // Receiver
  // ---------------------------------------------------------------------------
  vz_ofdmrx #(
    .NUM_ANT     (NUM_ANT),
    .LOG2_NMAX   (LOG2_NMAX)
  ) u_dut (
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

  // ---------------------------------------------------------------------------
  // Capture and protocol checks
  // ---------------------------------------------------------------------------
  vz_tb_capture #(
    .DATA_W (`VZ_SB_DATA_W),
    .USER_W (`VZ_SB_USER_W),
    .FILE   ("sb_capture.txt")
  ) u_sb_capture (
    .clk    (clk),
    .cycle  (cycle),
    .epoch  (capture_epoch),
    .flush  (capture_flush),
    .tvalid (sb_tvalid),
    .tready (sb_tready),
    .tdata  (sb_tdata),
    .tuser  (sb_tuser),
    .tlast  (sb_tlast)
  );

  vz_tb_capture #(
    .DATA_W (`VZ_RP_DATA_W),
    .USER_W (`VZ_RP_USER_W),
    .FILE   ("rp_capture.txt")
  ) u_rp_capture (
    .clk    (clk),
    .cycle  (cycle),
    .epoch  (capture_epoch),
    .flush  (capture_flush),
    .tvalid (rp_tvalid),
    .tready (rp_tready),
    .tdata  (rp_tdata),
    .tuser  (rp_tuser),
    .tlast  (rp_tlast)
  );

  vz_tb_axis_sva #(
    .DATA_W (`VZ_SB_DATA_W),
    .USER_W (`VZ_SB_USER_W)
  ) u_sb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (sb_tvalid),
    .tready (sb_tready),
    .tdata  (sb_tdata),
    .tuser  (sb_tuser),
    .tlast  (sb_tlast)
  );

  vz_tb_axis_sva #(
    .DATA_W (`VZ_RP_DATA_W),
    .USER_W (`VZ_RP_USER_W)
  ) u_rp_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (rp_tvalid),
    .tready (rp_tready),
    .tdata  (rp_tdata),
    .tuser  (rp_tuser),
    .tlast  (rp_tlast)
  );

  // The FFT input is read through the top's own wires, so the chain from the
  // FFT on can be checked against the unit models on the exact windows.
  vz_tb_win_capture u_win_capture (
    .clk    (clk),
    .rst_n  (rst_n),
    .enable (capture_windows),
    .epoch  (capture_epoch),
    .flush  (capture_flush),
    .push   (u_dut.win_push),
    .valid  (u_dut.win_valid),
    .sos    (u_dut.win_sos),
    .desc   (u_dut.win_desc),
    .data_i (u_dut.win_i),
    .data_q (u_dut.win_q)
  );

  // ---------------------------------------------------------------------------
  // APB4 requester checks
  // ---------------------------------------------------------------------------
  a_apb_known: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable |-> !$isunknown({apb_pready, apb_pslverr}));
  a_apb_rdata_known: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite && !apb_pslverr
      |-> !$isunknown(apb_prdata));
  a_irq_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(irq));

endmodule
/* verilator lint_on SYNCASYNCNET */
