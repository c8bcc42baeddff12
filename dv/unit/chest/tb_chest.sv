// =============================================================================
// tb_chest.sv : estimator and combiner harness with file player and logger
// =============================================================================

`timescale 1ns / 1ps
`include "vz_ports.vh"

module tb_chest #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter MAX_CYC   = 1 << 20,
  parameter MAX_SYM   = 256
) (
  input  wire                   clk,
  input  wire                   rst_n,
  input  wire                   play,
  input  wire                   load,
  input  wire                   close,
  input  wire [NUM_ANT-1:0]     in_ant_en,
  input  wire [2:0]             reg_ce_tf_shift,
  input  wire [15:0]            reg_ce_noise_floor,
  output reg  [31:0]            cycle
);

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  reg  [63:0]             stim [0:MAX_CYC-1];
  reg  [`VZ_DESC_W-1:0]   descs [0:MAX_SYM-1];
  reg                     fft_valid;
  reg                     fft_sos;
  reg                     fft_eos;
  reg  [`VZ_SC_W-1:0]     fft_sc;
  reg  [1:0]              fft_ant;
  reg  [15:0]             fft_i;
  reg  [15:0]             fft_q;
  reg  [`VZ_DESC_W-1:0]   fft_desc;
  wire [63:0]             cur = stim[cycle];
  integer                 fd;

  always @(posedge load) begin
    $readmemh("chest_stim.hex", stim);
    $readmemh("chest_desc.hex", descs);
    fd = $fopen("chest_out.txt", "w");
  end

  always @(posedge close) $fclose(fd);

  always @(posedge clk) begin
    if (!play) begin
      cycle     <= 32'd0;
      fft_valid <= 1'b0;
      fft_sos   <= 1'b0;
      fft_eos   <= 1'b0;
    end else begin
      cycle     <= cycle + 32'd1;
      fft_valid <= cur[63];
      fft_sos   <= cur[62];
      fft_eos   <= cur[61];
      fft_ant   <= cur[60:59];
      fft_sc    <= cur[58:46];
      fft_i     <= cur[31:16];
      fft_q     <= cur[15:0];
      fft_desc  <= descs[cur[45:38]];
    end
  end

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  wire                          ce_valid;
  wire                          ce_sos;
  wire                          ce_eos;
  wire [`VZ_SC_W-1:0]           ce_sc;
  wire [1:0]                    ce_ant;
  wire [`VZ_KIND_W-1:0]         ce_kind;
  wire [15:0]                   ce_r_i;
  wire [15:0]                   ce_r_q;
  wire [15:0]                   ce_h_i;
  wire [15:0]                   ce_h_q;
  wire [`VZ_DESC_W-1:0]         ce_desc;
  wire [NUM_ANT*16-1:0]         ce_w_man;
  wire [NUM_ANT*6-1:0]          ce_w_exp;
  wire [5:0]                    ce_g_exp;
  wire                          ce_snr_valid;
  wire [`VZ_SEQ_W-1:0]          ce_snr_seq;
  wire [`VZ_SNR_W-1:0]          ce_snr;
  wire                          mrc_valid;
  wire                          mrc_sos;
  wire                          mrc_eos;
  wire [`VZ_SC_W-1:0]           mrc_sc;
  wire [`VZ_MRC_Y_W-1:0]        mrc_y_i;
  wire [`VZ_MRC_Y_W-1:0]        mrc_y_q;
  wire [`VZ_MRC_G_W-1:0]        mrc_g;
  wire [`VZ_DESC_W-1:0]         mrc_desc;

  vz_chest #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .fft_valid          (fft_valid),
    .fft_sos            (fft_sos),
    .fft_eos            (fft_eos),
    .fft_sc             (fft_sc),
    .fft_ant            (fft_ant),
    .fft_i              (fft_i),
    .fft_q              (fft_q),
    .fft_desc           (fft_desc),
    .in_ant_en          (in_ant_en),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .ce_valid           (ce_valid),
    .ce_sos             (ce_sos),
    .ce_eos             (ce_eos),
    .ce_sc              (ce_sc),
    .ce_ant             (ce_ant),
    .ce_kind            (ce_kind),
    .ce_r_i             (ce_r_i),
    .ce_r_q             (ce_r_q),
    .ce_h_i             (ce_h_i),
    .ce_h_q             (ce_h_q),
    .ce_desc            (ce_desc),
    .ce_w_man           (ce_w_man),
    .ce_w_exp           (ce_w_exp),
    .ce_g_exp           (ce_g_exp),
    .ce_snr_valid       (ce_snr_valid),
    .ce_snr_seq         (ce_snr_seq),
    .ce_snr             (ce_snr)
  );

  vz_mrc #(
    .NUM_ANT   (NUM_ANT)
  ) u_mrc (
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
    if (play && rst_n) begin
      if (ce_valid && ce_sos)
        $fwrite(fd, "S %h %h %h %h\n", ce_desc, ce_w_man, ce_w_exp, ce_g_exp);
      if (ce_valid)
        $fwrite(fd, "C %h %h %h %h %h %h %h %h\n", {ce_sos, ce_eos}, ce_sc, ce_ant, ce_kind,
                ce_r_i, ce_r_q, ce_h_i, ce_h_q);
      if (ce_snr_valid)
        $fwrite(fd, "R %h %h\n", ce_snr_seq, ce_snr);
      if (mrc_valid)
        $fwrite(fd, "M %h %h %h %h %h %h\n", {mrc_sos, mrc_eos}, mrc_sc, mrc_y_i, mrc_y_q,
                mrc_g, mrc_desc);
    end
  end

endmodule
