// =============================================================================
// vz_sbc.v : subblock correlator with the delay line
// =============================================================================

`include "vz_ports.vh"

module vz_sbc #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    // ---------------------------------------------------------------------------
    // TD bus
    // ---------------------------------------------------------------------------
    input wire                    in_td_valid,
    input wire [             1:0] in_td_slot,
    input wire [`VZ_SAMPLE_W-1:0] in_td_i,
    input wire [`VZ_SAMPLE_W-1:0] in_td_q,
    input wire [  `VZ_TIME_W-1:0] in_td_time,
    input wire [     NUM_ANT-1:0] in_ant_en,

    // ---------------------------------------------------------------------------
    // Control
    // ---------------------------------------------------------------------------
    input wire                 seq_lock,
    input wire [`VZ_CFG_W-1:0] reg_act_cfg,
    input wire [         15:0] reg_sbc_thresh,
    input wire                 reg_sbc_mode,
    input wire [          4:0] reg_sbc_avg,

    // ---------------------------------------------------------------------------
    // Plateau reference
    // ---------------------------------------------------------------------------
    input wire        acq_ref_valid,
    input wire [15:0] acq_ref_num,
    input wire [ 7:0] acq_ref_num_exp,
    input wire [15:0] acq_ref_den,
    input wire [ 7:0] acq_ref_den_exp,
    input wire [4*NUM_ANT-1:0] acq_ref_shift,

    // ---------------------------------------------------------------------------
    // Region descriptor
    // ---------------------------------------------------------------------------
    input wire                  win_rgn_valid,
    input wire [`VZ_TIME_W-1:0] win_rgn_start,
    input wire [`VZ_TIME_W-1:0] win_rgn_end,
    input wire [`VZ_TIME_W-1:0] win_rgn_sched,
    input wire                  win_rgn_first,
    input wire [`VZ_DESC_W-1:0] win_rgn_desc,

    // ---------------------------------------------------------------------------
    // Delay-line taps
    // ---------------------------------------------------------------------------
    output wire                    sbc_tap_valid,
    output wire [             1:0] sbc_tap_slot,
    output wire [  `VZ_TIME_W-1:0] sbc_tap_time,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_cur_i,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_cur_q,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_half_i,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_half_q,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_full_i,
    output wire [`VZ_SAMPLE_W-1:0] sbc_tap_full_q,

    // ---------------------------------------------------------------------------
    // Estimates
    // ---------------------------------------------------------------------------
    output wire                    sbc_est_valid,
    output wire [   `VZ_SEQ_W-1:0] sbc_est_seq,
    output wire [   `VZ_TAG_W-1:0] sbc_est_tag,
    output wire [`VZ_OFFSET_W-1:0] sbc_est_max,
    output wire [`VZ_OFFSET_W-1:0] sbc_est_isi,
    output wire [`VZ_OFFSET_W-1:0] sbc_est_end,
    output wire                    sbc_est_noisi,
    output wire                    sbc_est_cfo_ok,
    output wire [   `VZ_NCO_W-1:0] sbc_est_cfo_inc,
    output wire [  `VZ_TIME_W-1:0] sbc_est_start
);

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = LOG2_NMAX - 2;
  localparam TRI_W = 40;
  localparam SUM_W = 44;

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  wire [ NCODE_W-1:0] tap_ncode;
  wire [ NCODE_W-1:0] proc_ncode;
  wire [SAMPLE_W-1:0] dl_lag_i;
  wire [SAMPLE_W-1:0] dl_lag_q;

  wire                grp_acc;
  wire                grp_clear;
  wire                grp_half_end;
  wire                grp_emit;
  wire                grp_pos_first;
  wire                grp_pos_last;
  wire [   POS_W-1:0] grp_pos;
  wire [OFFSET_W-1:0] grp_off;

  wire                ctx_start;
  wire [        15:0] ctx_thresh;
  wire                ctx_mode;
  wire [         4:0] ctx_avg;
  wire                ctx_use_hist;
  wire                ctx_hist_clear;
  wire [   POS_W-1:0] ctx_npos;
  wire [ NCODE_W-1:0] ctx_ncode;
  wire [ LCODE_W-1:0] ctx_lcode;
  wire [ BCODE_W-1:0] ctx_bcode;
  wire [   SEQ_W-1:0] ctx_seq;
  wire [   TAG_W-1:0] ctx_tag;
  wire [  TIME_W-1:0] ctx_rgn_start;
  wire [4*NUM_ANT-1:0] ctx_shift;

  wire                tri_valid;
  wire [   TRI_W-1:0] tri_cr;
  wire [   TRI_W-1:0] tri_ci;
  wire [   TRI_W-1:0] tri_p1;
  wire [   TRI_W-1:0] tri_p2;
  wire                tri_first;
  wire                tri_last;
  wire [   POS_W-1:0] tri_pos;
  wire [OFFSET_W-1:0] tri_off;

  wire                sum_valid;
  wire [   SUM_W-1:0] sum_cr;
  wire [   SUM_W-1:0] sum_ci;
  wire [   SUM_W-1:0] sum_p1;
  wire [   SUM_W-1:0] sum_p2;
  wire [   SUM_W-1:0] cur_cr;
  wire [   SUM_W-1:0] cur_ci;
  wire [   SUM_W-1:0] cur_p2;
  wire                sum_first;
  wire                sum_last;
  wire [OFFSET_W-1:0] sum_off;

  // checker view
  // only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire                rgn_active;
  wire [         2:0] rgn_count;
  wire                rgn_drop;
  wire                rgn_pop_unstarted;
  wire [         4:0] hist_count;
  wire                eval_busy;
  wire                ref_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Delay line
  // ===========================================================================
  vz_sbc_dline #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_dline (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_td_valid   (in_td_valid),
      .in_td_slot    (in_td_slot),
      .in_td_i       (in_td_i),
      .in_td_q       (in_td_q),
      .in_td_time    (in_td_time),
      .tap_ncode     (tap_ncode),
      .proc_ncode    (proc_ncode),
      .sbc_tap_valid (sbc_tap_valid),
      .sbc_tap_slot  (sbc_tap_slot),
      .sbc_tap_time  (sbc_tap_time),
      .sbc_tap_cur_i (sbc_tap_cur_i),
      .sbc_tap_cur_q (sbc_tap_cur_q),
      .sbc_tap_half_i(sbc_tap_half_i),
      .sbc_tap_half_q(sbc_tap_half_q),
      .sbc_tap_full_i(sbc_tap_full_i),
      .sbc_tap_full_q(sbc_tap_full_q),
      .dl_lag_i      (dl_lag_i),
      .dl_lag_q      (dl_lag_q)
  );

  // ===========================================================================
  // Region queue and position sequencer
  // ===========================================================================
  vz_sbc_rgn #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_rgn (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_td_valid      (in_td_valid),
      .in_td_slot       (in_td_slot),
      .in_td_time       (in_td_time),
      .dl_valid         (sbc_tap_valid),
      .dl_slot          (sbc_tap_slot),
      .dl_time          (sbc_tap_time),
      .seq_lock         (seq_lock),
      .acq_ref_valid    (acq_ref_valid),
      .acq_ref_shift    (acq_ref_shift),
      .reg_act_cfg      (reg_act_cfg),
      .reg_sbc_thresh   (reg_sbc_thresh),
      .reg_sbc_mode     (reg_sbc_mode),
      .reg_sbc_avg      (reg_sbc_avg),
      .win_rgn_valid    (win_rgn_valid),
      .win_rgn_start    (win_rgn_start),
      .win_rgn_end      (win_rgn_end),
      .win_rgn_sched    (win_rgn_sched),
      .win_rgn_first    (win_rgn_first),
      .win_rgn_desc     (win_rgn_desc),
      .tap_ncode        (tap_ncode),
      .proc_ncode       (proc_ncode),
      .grp_acc          (grp_acc),
      .grp_clear        (grp_clear),
      .grp_half_end     (grp_half_end),
      .grp_emit         (grp_emit),
      .grp_pos_first    (grp_pos_first),
      .grp_pos_last     (grp_pos_last),
      .grp_pos          (grp_pos),
      .grp_off          (grp_off),
      .ctx_start        (ctx_start),
      .ctx_thresh       (ctx_thresh),
      .ctx_mode         (ctx_mode),
      .ctx_avg          (ctx_avg),
      .ctx_use_hist     (ctx_use_hist),
      .ctx_hist_clear   (ctx_hist_clear),
      .ctx_npos         (ctx_npos),
      .ctx_ncode        (ctx_ncode),
      .ctx_lcode        (ctx_lcode),
      .ctx_bcode        (ctx_bcode),
      .ctx_seq          (ctx_seq),
      .ctx_tag          (ctx_tag),
      .ctx_rgn_start    (ctx_rgn_start),
      .ctx_shift        (ctx_shift),
      .rgn_active       (rgn_active),
      .rgn_count        (rgn_count),
      .rgn_drop         (rgn_drop),
      .rgn_pop_unstarted(rgn_pop_unstarted)
  );

  // ===========================================================================
  // Correlator banks
  // ===========================================================================
  vz_sbc_bank #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .dl_valid     (sbc_tap_valid),
      .dl_slot      (sbc_tap_slot),
      .dl_cur_i     (sbc_tap_cur_i),
      .dl_cur_q     (sbc_tap_cur_q),
      .dl_lag_i     (dl_lag_i),
      .dl_lag_q     (dl_lag_q),
      .in_ant_en    (in_ant_en),
      .ctx_shift    (ctx_shift),
      .grp_acc      (grp_acc),
      .grp_clear    (grp_clear),
      .grp_half_end (grp_half_end),
      .grp_emit     (grp_emit),
      .grp_pos_first(grp_pos_first),
      .grp_pos_last (grp_pos_last),
      .grp_pos      (grp_pos),
      .grp_off      (grp_off),
      .tri_valid    (tri_valid),
      .tri_cr       (tri_cr),
      .tri_ci       (tri_ci),
      .tri_p1       (tri_p1),
      .tri_p2       (tri_p2),
      .tri_first    (tri_first),
      .tri_last     (tri_last),
      .tri_pos      (tri_pos),
      .tri_off      (tri_off)
  );

  // ===========================================================================
  // History and moving average
  // ===========================================================================
  vz_sbc_hist #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_hist (
      .clk           (clk),
      .rst_n         (rst_n),
      .tri_valid     (tri_valid),
      .tri_cr        (tri_cr),
      .tri_ci        (tri_ci),
      .tri_p1        (tri_p1),
      .tri_p2        (tri_p2),
      .tri_first     (tri_first),
      .tri_last      (tri_last),
      .tri_pos       (tri_pos),
      .tri_off       (tri_off),
      .ctx_start     (ctx_start),
      .ctx_use_hist  (ctx_use_hist),
      .ctx_hist_clear(ctx_hist_clear),
      .ctx_avg       (ctx_avg),
      .ctx_npos      (ctx_npos),
      .sum_valid     (sum_valid),
      .sum_cr        (sum_cr),
      .sum_ci        (sum_ci),
      .sum_p1        (sum_p1),
      .sum_p2        (sum_p2),
      .cur_cr        (cur_cr),
      .cur_ci        (cur_ci),
      .cur_p2        (cur_p2),
      .sum_first     (sum_first),
      .sum_last      (sum_last),
      .sum_off       (sum_off),
      .hist_count    (hist_count)
  );

  // ===========================================================================
  // Evaluation and CFO
  // ===========================================================================
  vz_sbc_eval #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_eval (
      .clk            (clk),
      .rst_n          (rst_n),
      .sum_valid      (sum_valid),
      .sum_cr         (sum_cr),
      .sum_ci         (sum_ci),
      .sum_p1         (sum_p1),
      .sum_p2         (sum_p2),
      .cur_cr         (cur_cr),
      .cur_ci         (cur_ci),
      .cur_p2         (cur_p2),
      .sum_first      (sum_first),
      .sum_last       (sum_last),
      .sum_off        (sum_off),
      .seq_lock       (seq_lock),
      .ctx_start      (ctx_start),
      .ctx_thresh     (ctx_thresh),
      .ctx_mode       (ctx_mode),
      .acq_ref_valid  (acq_ref_valid),
      .acq_ref_num    (acq_ref_num),
      .acq_ref_num_exp(acq_ref_num_exp),
      .acq_ref_den    (acq_ref_den),
      .acq_ref_den_exp(acq_ref_den_exp),
      .ctx_avg        (ctx_avg),
      .ctx_ncode      (ctx_ncode),
      .ctx_lcode      (ctx_lcode),
      .ctx_bcode      (ctx_bcode),
      .ctx_seq        (ctx_seq),
      .ctx_tag        (ctx_tag),
      .ctx_rgn_start  (ctx_rgn_start),
      .sbc_est_valid  (sbc_est_valid),
      .sbc_est_seq    (sbc_est_seq),
      .sbc_est_tag    (sbc_est_tag),
      .sbc_est_max    (sbc_est_max),
      .sbc_est_isi    (sbc_est_isi),
      .sbc_est_end    (sbc_est_end),
      .sbc_est_noisi  (sbc_est_noisi),
      .sbc_est_cfo_ok (sbc_est_cfo_ok),
      .sbc_est_cfo_inc(sbc_est_cfo_inc),
      .sbc_est_start  (sbc_est_start),
      .eval_busy      (eval_busy),
      .ref_valid      (ref_valid)
  );

endmodule
