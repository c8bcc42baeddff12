// =============================================================================
// tb_sbc.sv : correlator harness with a file-driven stream player
// =============================================================================

`include "vz_ports.vh"

module tb_sbc #(
  parameter NUM_ANT    = 2,
  parameter LOG2_NMAX  = 11,
  parameter STIM_DEPTH = 1 << 19,
  parameter RGN_DEPTH  = 1024
) (
  input  wire clk,
  input  wire start,
  output reg  done
);

  localparam FRAME_W = 192;
  localparam RGN_W   = 224;
  localparam SAMP2_W = 32;
  localparam REF_W   = 64;

  // ---------------------------------------------------------------------------
  // Stimulus memories
  // ---------------------------------------------------------------------------
  reg [FRAME_W-1:0] stim [0:STIM_DEPTH-1];
  reg [RGN_W-1:0]   rgns [0:RGN_DEPTH-1];
  reg [31:0]        cfg  [0:3];
  reg [REF_W-1:0]   refs [0:RGN_DEPTH-1];

  integer est_fd;
  integer tap_fd;
  integer frames;
  integer cap_taps;

  // ---------------------------------------------------------------------------
  // Player
  // ---------------------------------------------------------------------------
  reg                           running;
  reg  [1:0]                    slot;
  integer                       frame;
  integer                       rgn_index;
  integer                       ref_index;
  integer                       tail;
  reg  [FRAME_W-1:0]            rec;
  reg  [31:0]                   time_base;
  longint                       cycle;

  reg                           rst_n;
  reg                           in_td_valid;
  reg  [1:0]                    in_td_slot;
  reg  [`VZ_SAMPLE_W-1:0]       in_td_i;
  reg  [`VZ_SAMPLE_W-1:0]       in_td_q;
  reg  [`VZ_TIME_W-1:0]         in_td_time;
  reg  [NUM_ANT-1:0]            in_ant_en;
  reg                           seq_lock;
  reg  [`VZ_CFG_W-1:0]          reg_act_cfg;
  reg  [15:0]                   reg_sbc_thresh;
  reg                           reg_sbc_mode;
  reg                           acq_ref_valid;
  reg  [15:0]                   acq_ref_num;
  reg  [7:0]                    acq_ref_num_exp;
  reg  [15:0]                   acq_ref_den;
  reg  [7:0]                    acq_ref_den_exp;
  reg  [4*NUM_ANT-1:0]          acq_ref_shift;
  reg  [4:0]                    reg_sbc_avg;
  reg                           win_rgn_valid;
  reg  [`VZ_TIME_W-1:0]         win_rgn_start;
  reg  [`VZ_TIME_W-1:0]         win_rgn_end;
  reg  [`VZ_TIME_W-1:0]         win_rgn_sched;
  reg                           win_rgn_first;
  reg  [`VZ_DESC_W-1:0]         win_rgn_desc;

  wire [FRAME_W-1:0]            cur_rec;
  wire [SAMP2_W-1:0]            cur_sample;
  wire                          ref_now;

  assign cur_rec    = (slot == 2'd3) ? stim[frame + 1] : rec;
  assign cur_sample = rec[64 + slot * SAMP2_W +: SAMP2_W];
  assign ref_now    = rec[33] && (slot == rec[35:34]);

  initial begin
    done          = 1'b0;
    running       = 1'b0;
    rst_n         = 1'b0;
    slot          = 2'd0;
    in_td_valid   = 1'b0;
    win_rgn_valid = 1'b0;
    acq_ref_valid = 1'b0;
    cycle         = 0;
  end

  always @(posedge start) begin
    $readmemh("sbc_stim.hex", stim);
    $readmemh("sbc_rgn.hex", rgns);
    $readmemh("sbc_cfg.hex", cfg);
    $readmemh("sbc_ref.hex", refs);
    frames    = cfg[0];
    time_base = cfg[1];
    cap_taps  = cfg[2];
    est_fd    = $fopen("sbc_est.txt", "w");
    tap_fd    = $fopen("sbc_taps.txt", "w");
    frame     = 0;
    rgn_index = 0;
    ref_index = 0;
    tail      = 0;
    rec       = stim[0];
    done      = 1'b0;
    running   = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (running) begin
      // frame fields
      if (slot == 2'd0) begin
        rst_n          <= rec[1];
        seq_lock       <= rec[2];
        reg_sbc_thresh <= rec[19:4];
        reg_sbc_mode   <= rec[32];
        reg_sbc_avg    <= rec[24:20];
        reg_act_cfg    <= {{(`VZ_CFG_W-3){1'b0}}, rec[27:25]};
        in_ant_en      <= rec[28 +: NUM_ANT];
        win_rgn_valid  <= rec[3];
        if (rec[3]) begin
          win_rgn_start <= rgns[rgn_index][31:0];
          win_rgn_end   <= rgns[rgn_index][63:32];
          win_rgn_sched <= rgns[rgn_index][95:64];
          win_rgn_first <= rgns[rgn_index][96];
          win_rgn_desc  <= rgns[rgn_index][128 +: `VZ_DESC_W];
          rgn_index     <= rgn_index + 1;
        end
      end else begin
        win_rgn_valid <= 1'b0;
      end

      // reference strobe in the slot named by the frame
      acq_ref_valid <= ref_now;
      if (ref_now) begin
        acq_ref_num     <= refs[ref_index][15:0];
        acq_ref_num_exp <= refs[ref_index][23:16];
        acq_ref_den     <= refs[ref_index][39:24];
        acq_ref_den_exp <= refs[ref_index][47:40];
        acq_ref_shift   <= refs[ref_index][48+:4*NUM_ANT];
        ref_index       <= ref_index + 1;
      end

      // samples
      in_td_slot  <= slot;
      in_td_valid <= rec[0] && (slot < NUM_ANT);
      in_td_i     <= cur_sample[15:0];
      in_td_q     <= cur_sample[31:16];
      in_td_time  <= time_base;

      slot <= slot + 2'd1;
      if (slot == 2'd3) begin
        if (rec[0])
          time_base <= time_base + 1;
        if (frame + 1 >= frames) begin
          running <= 1'b0;
        end else begin
          frame <= frame + 1;
          rec   <= cur_rec;
        end
      end
    end else if (frame > 0 && !done) begin
      slot          <= slot + 2'd1;
      in_td_slot    <= slot;
      in_td_valid   <= 1'b0;
      win_rgn_valid <= 1'b0;
      acq_ref_valid <= 1'b0;
      tail          <= tail + 1;
      if (tail == 400) begin
        $fflush(est_fd);
        $fflush(tap_fd);
        done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  wire                        sbc_tap_valid;
  wire [1:0]                  sbc_tap_slot;
  wire [`VZ_TIME_W-1:0]       sbc_tap_time;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_cur_i;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_cur_q;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_half_i;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_half_q;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_full_i;
  wire [`VZ_SAMPLE_W-1:0]     sbc_tap_full_q;
  wire                        sbc_est_valid;
  wire [`VZ_SEQ_W-1:0]        sbc_est_seq;
  wire [`VZ_TAG_W-1:0]        sbc_est_tag;
  wire [`VZ_OFFSET_W-1:0]     sbc_est_max;
  wire [`VZ_OFFSET_W-1:0]     sbc_est_isi;
  wire [`VZ_OFFSET_W-1:0]     sbc_est_end;
  wire                        sbc_est_noisi;
  wire                        sbc_est_cfo_ok;
  wire [`VZ_NCO_W-1:0]        sbc_est_cfo_inc;

  vz_sbc #(
    .NUM_ANT         (NUM_ANT),
    .LOG2_NMAX       (LOG2_NMAX)
  ) u_sbc (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_td_valid     (in_td_valid),
    .in_td_slot      (in_td_slot),
    .in_td_i         (in_td_i),
    .in_td_q         (in_td_q),
    .in_td_time      (in_td_time),
    .in_ant_en       (in_ant_en),
    .seq_lock        (seq_lock),
    .reg_act_cfg     (reg_act_cfg),
    .reg_sbc_thresh  (reg_sbc_thresh),
    .reg_sbc_mode    (reg_sbc_mode),
    .acq_ref_valid   (acq_ref_valid),
    .acq_ref_num     (acq_ref_num),
    .acq_ref_num_exp (acq_ref_num_exp),
    .acq_ref_den     (acq_ref_den),
    .acq_ref_den_exp (acq_ref_den_exp),
    .acq_ref_shift   (acq_ref_shift),
    .reg_sbc_avg     (reg_sbc_avg),
    .win_rgn_valid   (win_rgn_valid),
    .win_rgn_start   (win_rgn_start),
    .win_rgn_end     (win_rgn_end),
    .win_rgn_sched   (win_rgn_sched),
    .win_rgn_first   (win_rgn_first),
    .win_rgn_desc    (win_rgn_desc),
    .sbc_tap_valid   (sbc_tap_valid),
    .sbc_tap_slot    (sbc_tap_slot),
    .sbc_tap_time    (sbc_tap_time),
    .sbc_tap_cur_i   (sbc_tap_cur_i),
    .sbc_tap_cur_q   (sbc_tap_cur_q),
    .sbc_tap_half_i  (sbc_tap_half_i),
    .sbc_tap_half_q  (sbc_tap_half_q),
    .sbc_tap_full_i  (sbc_tap_full_i),
    .sbc_tap_full_q  (sbc_tap_full_q),
    .sbc_est_valid   (sbc_est_valid),
    .sbc_est_seq     (sbc_est_seq),
    .sbc_est_tag     (sbc_est_tag),
    .sbc_est_max     (sbc_est_max),
    .sbc_est_isi     (sbc_est_isi),
    .sbc_est_end     (sbc_est_end),
    .sbc_est_noisi   (sbc_est_noisi),
    .sbc_est_cfo_ok  (sbc_est_cfo_ok),
    .sbc_est_cfo_inc (sbc_est_cfo_inc)
  );

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (running || (frame > 0 && !done)) begin
      if (sbc_est_valid)
        $fdisplay(est_fd, "%0d %h %h %h %h %h %b %b %h", cycle, sbc_est_seq, sbc_est_tag,
                  sbc_est_max, sbc_est_isi, sbc_est_end, sbc_est_noisi, sbc_est_cfo_ok,
                  sbc_est_cfo_inc);
      if (cap_taps != 0 && sbc_tap_valid)
        $fdisplay(tap_fd, "%h %h %h %h %h %h %h %h", sbc_tap_time, sbc_tap_slot,
                  sbc_tap_cur_i, sbc_tap_cur_q, sbc_tap_half_i, sbc_tap_half_q,
                  sbc_tap_full_i, sbc_tap_full_q);
    end
  end

endmodule
