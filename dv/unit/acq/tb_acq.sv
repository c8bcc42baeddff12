// =============================================================================
// tb_acq.sv : tap player and event capture harness for vz_acq
// =============================================================================

`include "vz_ports.vh"

module tb_acq #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter DEPTH     = 1 << 19
) (
  input  wire        clk,
  input  wire        load,
  input  wire [31:0] play_len,
  output reg         done
);

  localparam WORD_W = 320;

  reg  [WORD_W-1:0] stim [0:DEPTH-1];
  reg  [31:0]       index;
  reg               playing;
  integer           fd;
  wire [WORD_W-1:0] word;

  assign word = playing ? stim[index] : {WORD_W{1'b0}};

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

  wire        acq_found;
  wire [31:0] acq_pre_time;
  wire [31:0] acq_cfo_inc;
  wire        acq_chk_valid;
  wire        acq_chk_ok;
  wire        acq_ref_valid;
  wire [15:0] acq_ref_num;
  wire [7:0]  acq_ref_num_exp;
  wire [15:0] acq_ref_den;
  wire [7:0]  acq_ref_den_exp;
  wire [4*NUM_ANT-1:0] acq_ref_shift;

  vz_acq #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_dut (
    .clk              (clk),
    .rst_n            (word[0]),
    .sbc_tap_valid    (word[4]),
    .sbc_tap_slot     (word[6:5]),
    .sbc_tap_time     (word[38:7]),
    .sbc_tap_cur_i    (word[54:39]),
    .sbc_tap_cur_q    (word[70:55]),
    .sbc_tap_half_i   (word[86:71]),
    .sbc_tap_half_q   (word[102:87]),
    .sbc_tap_full_i   (word[118:103]),
    .sbc_tap_full_q   (word[134:119]),
    .seq_search       (word[1]),
    .seq_search_start (word[2]),
    .reg_act_cfg      (word[160:135]),
    .reg_acq_thresh   (word[176:161]),
    .reg_acq_plateau  (word[188:177]),
    .reg_dc_shift     (4'd14),
    .in_dc_hold       (word[313]),
    .win_rgn_valid    (word[3]),
    .win_rgn_sched    (word[220:189]),
    .win_rgn_desc     (word[312:221]),
    .acq_found        (acq_found),
    .acq_pre_time     (acq_pre_time),
    .acq_cfo_inc      (acq_cfo_inc),
    .acq_chk_valid    (acq_chk_valid),
    .acq_chk_ok       (acq_chk_ok),
    .acq_ref_valid    (acq_ref_valid),
    .acq_ref_num      (acq_ref_num),
    .acq_ref_num_exp  (acq_ref_num_exp),
    .acq_ref_den      (acq_ref_den),
    .acq_ref_den_exp  (acq_ref_den_exp),
    .acq_ref_shift    (acq_ref_shift)
  );

  // events with their cycle, and the threshold decision of every group
  always @(negedge clk) begin
    if (playing) begin
      if (acq_found)
        $fwrite(fd, "F %0d %h %h\n", index, acq_pre_time, acq_cfo_inc);
      if (acq_chk_valid)
        $fwrite(fd, "C %0d %0d\n", index, acq_chk_ok);
      if (u_dut.metric_valid)
        $fwrite(fd, "A %0d %h %0d\n", index, u_dut.metric_time, u_dut.metric_above);
    end
  end

endmodule
