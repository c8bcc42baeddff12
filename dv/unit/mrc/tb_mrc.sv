// =============================================================================
// tb_mrc.sv : combiner harness with estimator-bus player and logger
// =============================================================================

`timescale 1ns / 1ps
`include "vz_ports.vh"

module tb_mrc #(
  parameter NUM_ANT = 4,
  parameter MAX_CYC = 1 << 18,
  parameter MAX_SYM = 256
) (
  input  wire               clk,
  input  wire               rst_n,
  input  wire               play,
  input  wire               load,
  input  wire               close,
  input  wire [NUM_ANT-1:0] in_ant_en,
  output reg  [31:0]        cycle
);

  localparam SYM_W = `VZ_DESC_W + NUM_ANT * 22 + 6;

  reg  [95:0]               stim [0:MAX_CYC-1];
  reg  [SYM_W-1:0]          syms [0:MAX_SYM-1];
  wire [95:0]               cur = stim[cycle];
  wire [SYM_W-1:0]          sym = syms[cur[71:64]];
  integer                   fd;

  reg                       ce_valid;
  reg                       ce_sos;
  reg                       ce_eos;
  reg  [`VZ_SC_W-1:0]       ce_sc;
  reg  [1:0]                ce_ant;
  reg  [`VZ_KIND_W-1:0]     ce_kind;
  reg  [15:0]               ce_r_i;
  reg  [15:0]               ce_r_q;
  reg  [15:0]               ce_h_i;
  reg  [15:0]               ce_h_q;
  reg  [`VZ_DESC_W-1:0]     ce_desc;
  reg  [NUM_ANT*16-1:0]     ce_w_man;
  reg  [NUM_ANT*6-1:0]      ce_w_exp;
  reg  [5:0]                ce_g_exp;

  always @(posedge load) begin
    $readmemh("mrc_stim.hex", stim);
    $readmemh("mrc_sym.hex", syms);
    fd = $fopen("mrc_out.txt", "w");
  end

  always @(posedge close) $fclose(fd);

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!play) begin
      cycle    <= 32'd0;
      ce_valid <= 1'b0;
      ce_sos   <= 1'b0;
      ce_eos   <= 1'b0;
    end else begin
      cycle    <= cycle + 32'd1;
      ce_valid <= cur[95];
      ce_sos   <= cur[94];
      ce_eos   <= cur[93];
      ce_ant   <= cur[92:91];
      ce_kind  <= cur[90:89];
      ce_sc    <= cur[88:76];
      ce_r_i   <= cur[63:48];
      ce_r_q   <= cur[47:32];
      ce_h_i   <= cur[31:16];
      ce_h_q   <= cur[15:0];
      ce_desc  <= sym[SYM_W-1-:`VZ_DESC_W];
      ce_w_man <= sym[NUM_ANT*6+6+:NUM_ANT*16];
      ce_w_exp <= sym[6+:NUM_ANT*6];
      ce_g_exp <= sym[5:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  wire                      mrc_valid;
  wire                      mrc_sos;
  wire                      mrc_eos;
  wire [`VZ_SC_W-1:0]       mrc_sc;
  wire [`VZ_MRC_Y_W-1:0]    mrc_y_i;
  wire [`VZ_MRC_Y_W-1:0]    mrc_y_q;
  wire [`VZ_MRC_G_W-1:0]    mrc_g;
  wire [`VZ_DESC_W-1:0]     mrc_desc;

  vz_mrc #(
    .NUM_ANT   (NUM_ANT)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_ant_en (in_ant_en),
    .ce_valid  (ce_valid),
    .ce_sos    (ce_sos),
    .ce_eos    (ce_eos),
    .ce_sc     (ce_sc),
    .ce_ant    (ce_ant),
    .ce_kind   (ce_kind),
    .ce_r_i    (ce_r_i),
    .ce_r_q    (ce_r_q),
    .ce_h_i    (ce_h_i),
    .ce_h_q    (ce_h_q),
    .ce_desc   (ce_desc),
    .ce_w_man  (ce_w_man),
    .ce_w_exp  (ce_w_exp),
    .ce_g_exp  (ce_g_exp),
    .mrc_valid (mrc_valid),
    .mrc_sos   (mrc_sos),
    .mrc_eos   (mrc_eos),
    .mrc_sc    (mrc_sc),
    .mrc_y_i   (mrc_y_i),
    .mrc_y_q   (mrc_y_q),
    .mrc_g     (mrc_g),
    .mrc_desc  (mrc_desc)
  );

  // ---------------------------------------------------------------------------
  // Logger
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (play && rst_n && mrc_valid)
      $fwrite(fd, "M %h %h %h %h %h %h\n", {mrc_sos, mrc_eos}, mrc_sc, mrc_y_i, mrc_y_q,
              mrc_g, mrc_desc);
  end

endmodule
