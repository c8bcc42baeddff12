// =============================================================================
// vz_win.v : window control
// =============================================================================

`include "vz_ports.vh"

module vz_win #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                        clk,
  input  wire                        rst_n,

  // ---------------------------------------------------------------------------
  // Time-domain bus
  // ---------------------------------------------------------------------------
  input  wire                        in_td_valid,
  input  wire [1:0]                  in_td_slot,
  input  wire [`VZ_SAMPLE_W-1:0]     in_td_i,
  input  wire [`VZ_SAMPLE_W-1:0]     in_td_q,
  input  wire [`VZ_TIME_W-1:0]       in_td_time,

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  input  wire [`VZ_CFG_W-1:0]        reg_act_cfg,
  input  wire [`VZ_TAG_W-1:0]        reg_act_tag,
  input  wire [9:0]                  reg_win_backoff,
  input  wire [7:0]                  reg_win_hyst,
  input  wire [4:0]                  reg_sbc_avg,

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  input  wire                        seq_lock,
  input  wire                        seq_lock_acq,
  input  wire                        seq_apply,
  input  wire                        seq_apply_late,
  input  wire [`VZ_FRAME_W-1:0]      seq_frame,
  input  wire                        seq_frame_go,

  // ---------------------------------------------------------------------------
  // Acquisition and correlator
  // ---------------------------------------------------------------------------
  input  wire                        acq_found,
  input  wire [`VZ_TIME_W-1:0]       acq_pre_time,
  input  wire                        sbc_est_valid,
  input  wire [`VZ_SEQ_W-1:0]        sbc_est_seq,
  input  wire [`VZ_TAG_W-1:0]        sbc_est_tag,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_max,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_isi,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_end,
  input  wire                        sbc_est_noisi,

  // ---------------------------------------------------------------------------
  // Frame schedule to the sequencer
  // ---------------------------------------------------------------------------
  output wire                        win_frame_valid,
  output wire [`VZ_TIME_W-1:0]       win_frame_pre,
  output wire                        win_frame_start,
  output wire                        win_frame_demod,

  // ---------------------------------------------------------------------------
  // Region descriptor
  // ---------------------------------------------------------------------------
  output wire                        win_rgn_valid,
  output wire [`VZ_TIME_W-1:0]       win_rgn_start,
  output wire [`VZ_TIME_W-1:0]       win_rgn_end,
  output wire [`VZ_TIME_W-1:0]       win_rgn_sched,
  output wire                        win_rgn_first,
  output wire [`VZ_DESC_W-1:0]       win_rgn_desc,
  output wire                        win_sym_bound,

  // ---------------------------------------------------------------------------
  // Windows for the DC measurement
  // ---------------------------------------------------------------------------
  output wire                        win_dcw_valid,
  output wire [`VZ_TIME_W-1:0]       win_dcw_sched,
  output wire [`VZ_TIME_W-1:0]       win_dcw_start,
  output wire [2:0]                  win_dcw_ncode,
  output wire                        win_dcw_pre,

  // ---------------------------------------------------------------------------
  // FFT input
  // ---------------------------------------------------------------------------
  output wire                        win_push,
  output wire                        win_valid,
  output wire                        win_sos,
  output wire [1:0]                  win_slot,
  output wire [`VZ_SAMPLE_W-1:0]     win_i,
  output wire [`VZ_SAMPLE_W-1:0]     win_q,
  output wire [`VZ_DESC_W-1:0]       win_desc,

  // ---------------------------------------------------------------------------
  // Report half
  // ---------------------------------------------------------------------------
  output wire                        win_rpt_valid,
  output wire [`VZ_DESC_W-1:0]       win_rpt_desc,
  output wire [`VZ_OFFSET_W-1:0]     win_rpt_timing,
  output wire [`VZ_OFFSET_W-1:0]     win_rpt_spread,
  output wire                        win_rpt_demod
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  wire [SEQ_W-1:0]    epoch_seq;
  wire [4:0]          epoch_m;
  wire                step_done;
  wire                dec_wr;
  wire [SEQ_W-1:0]    dec_seq;
  wire [1:0]          dec_mv;
  wire                dec_upd;
  wire [OFFSET_W-1:0] dec_spread;
  wire                dec_noisi;
  wire [OFFSET_W-1:0] dec_err;
  wire [SEQ_W-1:0]    dec_epoch;
  wire                step_wr;
  wire [OFFSET_W-1:0] step_val;
  wire [SEQ_W-1:0]    step_min;
  wire [OFFSET_W-1:0] step_spread;
  wire                step_noisi;
  wire                step_skip;
  wire                iss_valid;
  wire [SEQ_W-1:0]    iss_seq;
  wire [`VZ_DESC_W-1:0] iss_desc;
  wire [OFFSET_W-1:0] iss_w;
  wire                iss_demod;
  wire                iss_window;
  wire                iss_first;
  wire [1:0]          iss_mv;
  wire [TIME_W-1:0]   iss_wstart;
  wire [LOG2_NMAX:0]  iss_len;
  wire                bnd_push;
  wire [TIME_W-1:0]   bnd_time;
  wire                pend_valid;
  wire [SEQ_W-1:0]    pend_seq;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  vz_win_sched #(
    .LOG2_NMAX       (LOG2_NMAX)
  ) u_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_td_valid     (in_td_valid),
    .in_td_slot      (in_td_slot),
    .in_td_time      (in_td_time),
    .reg_act_cfg     (reg_act_cfg),
    .reg_act_tag     (reg_act_tag),
    .reg_win_backoff (reg_win_backoff),
    .reg_sbc_avg     (reg_sbc_avg),
    .seq_lock        (seq_lock),
    .seq_lock_acq    (seq_lock_acq),
    .seq_apply       (seq_apply),
    .seq_apply_late  (seq_apply_late),
    .seq_frame       (seq_frame),
    .seq_frame_go    (seq_frame_go),
    .acq_found       (acq_found),
    .acq_pre_time    (acq_pre_time),
    .dec_wr          (dec_wr),
    .dec_seq         (dec_seq),
    .dec_mv          (dec_mv),
    .dec_upd         (dec_upd),
    .dec_spread      (dec_spread),
    .dec_noisi       (dec_noisi),
    .dec_err         (dec_err),
    .dec_epoch       (dec_epoch),
    .step_wr         (step_wr),
    .step_val        (step_val),
    .step_min        (step_min),
    .step_spread     (step_spread),
    .step_noisi      (step_noisi),
    .step_skip       (step_skip),
    .epoch_seq       (epoch_seq),
    .epoch_m         (epoch_m),
    .step_done       (step_done),
    .iss_valid       (iss_valid),
    .iss_seq         (iss_seq),
    .iss_desc        (iss_desc),
    .iss_w           (iss_w),
    .iss_demod       (iss_demod),
    .iss_window      (iss_window),
    .iss_first       (iss_first),
    .iss_mv          (iss_mv),
    .iss_wstart      (iss_wstart),
    .iss_len         (iss_len),
    .bnd_push        (bnd_push),
    .bnd_time        (bnd_time),
    .dcw_valid       (win_dcw_valid),
    .dcw_sched       (win_dcw_sched),
    .dcw_start       (win_dcw_start),
    .dcw_ncode       (win_dcw_ncode),
    .dcw_pre         (win_dcw_pre),
    .win_rgn_valid   (win_rgn_valid),
    .win_rgn_start   (win_rgn_start),
    .win_rgn_end     (win_rgn_end),
    .win_rgn_sched   (win_rgn_sched),
    .win_rgn_first   (win_rgn_first),
    .win_rgn_desc    (win_rgn_desc),
    .win_frame_valid (win_frame_valid),
    .win_frame_pre   (win_frame_pre),
    .win_frame_start (win_frame_start),
    .win_frame_demod (win_frame_demod)
  );

  // ===========================================================================
  // Estimates and reports
  // ===========================================================================
  vz_win_est u_est (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_lock        (seq_lock),
    .reg_win_hyst    (reg_win_hyst),
    .sbc_est_valid   (sbc_est_valid),
    .sbc_est_seq     (sbc_est_seq),
    .sbc_est_max     (sbc_est_max),
    .sbc_est_isi     (sbc_est_isi),
    .sbc_est_end     (sbc_est_end),
    .sbc_est_noisi   (sbc_est_noisi),
    .iss_valid       (iss_valid),
    .iss_seq         (iss_seq),
    .iss_desc        (iss_desc),
    .iss_w           (iss_w),
    .iss_demod       (iss_demod),
    .iss_first       (iss_first),
    .iss_mv          (iss_mv),
    .epoch_seq       (epoch_seq),
    .epoch_m         (epoch_m),
    .step_done       (step_done),
    .fwd_pend_valid  (pend_valid),
    .fwd_pend_seq    (pend_seq),
    .dec_wr          (dec_wr),
    .dec_seq         (dec_seq),
    .dec_mv          (dec_mv),
    .dec_upd         (dec_upd),
    .dec_spread      (dec_spread),
    .dec_noisi       (dec_noisi),
    .dec_err         (dec_err),
    .dec_epoch       (dec_epoch),
    .step_wr         (step_wr),
    .step_val        (step_val),
    .step_min        (step_min),
    .step_spread     (step_spread),
    .step_noisi      (step_noisi),
    .step_skip       (step_skip),
    .win_rpt_valid   (win_rpt_valid),
    .win_rpt_desc    (win_rpt_desc),
    .win_rpt_timing  (win_rpt_timing),
    .win_rpt_spread  (win_rpt_spread),
    .win_rpt_demod   (win_rpt_demod)
  );

  // ===========================================================================
  // FFT forwarding
  // ===========================================================================
  vz_win_fwd #(
    .NUM_ANT         (NUM_ANT),
    .LOG2_NMAX       (LOG2_NMAX)
  ) u_fwd (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_td_valid     (in_td_valid),
    .in_td_slot      (in_td_slot),
    .in_td_i         (in_td_i),
    .in_td_q         (in_td_q),
    .in_td_time      (in_td_time),
    .seq_lock        (seq_lock),
    .ld_valid        (iss_valid & iss_window),
    .ld_start        (iss_wstart),
    .ld_len          (iss_len),
    .ld_desc         (iss_desc),
    .bnd_push        (bnd_push),
    .bnd_time        (bnd_time),
    .pend_valid      (pend_valid),
    .pend_seq        (pend_seq),
    .win_push        (win_push),
    .win_valid       (win_valid),
    .win_sos         (win_sos),
    .win_slot        (win_slot),
    .win_i           (win_i),
    .win_q           (win_q),
    .win_desc        (win_desc),
    .win_sym_bound   (win_sym_bound)
  );

  // the estimate tag is checked by the bound assertions
  wire unused_ok = &{1'b0, sbc_est_tag};

endmodule
