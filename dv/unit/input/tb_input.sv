// =============================================================================
// tb_input.sv : stimulus player and capture harness for vz_input
// =============================================================================

`include "vz_ports.vh"

module tb_input #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter DEPTH     = 1 << 18
) (
  input  wire        clk,
  input  wire        load,
  input  wire [31:0] play_len,
  output reg         done,

  // direct drive for closed-loop tests when no file is playing
  input  wire        drv_rst_n,
  input  wire [3:0]  drv_adc_valid,
  input  wire [63:0] drv_adc_i,
  input  wire [63:0] drv_adc_q,
  input  wire [42:0] drv_ctrl,
  input  wire [31:0] drv_acq_cfo_inc,
  input  wire [31:0] drv_est_inc,
  input  wire [31:0] drv_est_start,

  output wire        in_td_valid,
  output wire [1:0]  in_td_slot,
  output wire [15:0] in_td_i,
  output wire [15:0] in_td_q,
  output wire [31:0] in_td_time,
  output wire [31:0] in_nco_inc
);

  localparam WORD_W = 384;

  reg  [WORD_W-1:0] stim [0:DEPTH-1];
  reg  [31:0]       index;
  reg               playing;
  integer           fd;
  wire [WORD_W-1:0] word;
  wire [WORD_W-1:0] drive;

  assign word  = playing ? stim[index] : {WORD_W{1'b0}};
  assign drive = playing ? word : {96'd0, drv_est_start, 21'd0, drv_adc_q, drv_adc_i,
                                   drv_est_inc, drv_acq_cfo_inc, drv_ctrl[42:5],
                                   drv_adc_valid, drv_rst_n};

  initial begin
    playing = 1'b0;
    done    = 1'b0;
    index   = 32'd0;
    fd      = 0;
  end

  always @(posedge clk) begin
    if (load) begin
      $readmemh("stim.hex", stim);
      fd      = $fopen("capture.txt", "w");
      index   <= 32'd0;
      playing <= 1'b1;
      done    <= 1'b0;
    end else if (playing) begin
      if (index + 1 == play_len) begin
        playing <= 1'b0;
        done    <= 1'b1;
        $fclose(fd);
      end
      index <= index + 1;
    end
  end

  wire                            rst_n;
  wire [NUM_ANT-1:0]              adc_valid;
  wire [NUM_ANT*16-1:0]           adc_i;
  wire [NUM_ANT*16-1:0]           adc_q;
  wire [NUM_ANT-1:0]              in_ant_en;
  wire [NUM_ANT*32-1:0]           in_pwr;
  wire                            in_pwr_valid;
  wire [NUM_ANT-1:0]              in_ovf;
  wire [NUM_ANT-1:0]              in_clip;
  wire                            in_lop;
  wire                            in_dc_hold;

  assign rst_n     = drive[0];
  assign adc_valid = drive[1+:NUM_ANT];
  assign adc_i     = drive[107+:NUM_ANT*16];
  assign adc_q     = drive[171+:NUM_ANT*16];

  vz_input #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .adc_valid        (adc_valid),
    .adc_i            (adc_i),
    .adc_q            (adc_q),
    .reg_ant_en       (drive[11+:NUM_ANT]),
    .reg_dc_shift     (drive[18:15]),
    .reg_act_ncode    (drive[237:235]),
    .reg_pwr_len      (drive[22:19]),
    .reg_lop_level    (drive[42:27]),
    .reg_cfo_shift    (drive[26:23]),
    .seq_search_start (drive[5]),
    .seq_lock         (drive[6]),
    .win_sym_bound    (drive[7]),
    .acq_found        (drive[8]),
    .acq_cfo_inc      (drive[74:43]),
    .sbc_est_valid    (drive[9]),
    .sbc_est_cfo_ok   (drive[10]),
    .sbc_est_cfo_inc  (drive[106:75]),
    .sbc_est_start    (drive[287:256]),
    .win_dcw_valid    (drive[288]),
    .win_dcw_sched    (drive[351:320]),
    .win_dcw_start    (drive[383:352]),
    .win_dcw_ncode    (drive[292:290]),
    .win_dcw_pre      (drive[289]),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_i          (in_td_i),
    .in_td_q          (in_td_q),
    .in_td_time       (in_td_time),
    .in_ant_en        (in_ant_en),
    .in_nco_inc       (in_nco_inc),
    .in_pwr           (in_pwr),
    .in_pwr_valid     (in_pwr_valid),
    .in_ovf           (in_ovf),
    .in_clip          (in_clip),
    .in_lop           (in_lop),
    .in_dc_hold       (in_dc_hold)
  );

  // one line per played cycle, sampled before the next edge
  always @(negedge clk) begin
    if (playing)
      $fwrite(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h\n", in_td_valid, in_td_slot,
              in_td_i, in_td_q, in_td_time, in_nco_inc, in_ovf, in_clip, in_lop,
              in_pwr_valid, in_pwr, in_ant_en, in_dc_hold);
  end

endmodule
