// =============================================================================
// vz_chest.v : pilot-based channel estimator
// =============================================================================

`include "vz_ports.vh"

module vz_chest #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // frequency-domain input
  input  wire                          fft_valid,
  input  wire                          fft_sos,
  input  wire                          fft_eos,
  // index and antenna are regenerated inside and only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_SC_W-1:0]           fft_sc,
  input  wire [1:0]                    fft_ant,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [`VZ_SAMPLE_W-1:0]       fft_i,
  input  wire [`VZ_SAMPLE_W-1:0]       fft_q,
  input  wire [`VZ_DESC_W-1:0]         fft_desc,

  // configuration
  input  wire [NUM_ANT-1:0]            in_ant_en,
  input  wire [2:0]                    reg_ce_tf_shift,
  input  wire [15:0]                   reg_ce_noise_floor,

  // estimator output
  output wire                          ce_valid,
  output wire                          ce_sos,
  output wire                          ce_eos,
  output wire [`VZ_SC_W-1:0]           ce_sc,
  output wire [1:0]                    ce_ant,
  output wire [`VZ_KIND_W-1:0]         ce_kind,
  output wire [`VZ_SAMPLE_W-1:0]       ce_r_i,
  output wire [`VZ_SAMPLE_W-1:0]       ce_r_q,
  output wire [`VZ_SAMPLE_W-1:0]       ce_h_i,
  output wire [`VZ_SAMPLE_W-1:0]       ce_h_q,
  output wire [`VZ_DESC_W-1:0]         ce_desc,
  output wire [NUM_ANT*16-1:0]         ce_w_man,
  output wire [NUM_ANT*6-1:0]          ce_w_exp,
  output wire [5:0]                    ce_g_exp,

  // SNR report
  output wire                          ce_snr_valid,
  output wire [`VZ_SEQ_W-1:0]          ce_snr_seq,
  output wire [`VZ_SNR_W-1:0]          ce_snr
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  wire                       est_sos_p0;
  wire [`VZ_DESC_W-1:0]      est_desc_p0;
  wire                       trk_est;
  wire                       trk_upd;
  wire [95:0]                trk_dr;
  wire [95:0]                trk_dp;
  wire [14:0]                trk_db;
  wire [95:0]                trk_xinit;
  wire                       trk_xload;
  wire [31:0]                trk_slope;
  wire                       trk_seed;
  wire [1:0]                 trk_seed_stagger;
  wire                       trk_wload;
  wire [NUM_ANT*16-1:0]      trk_w_man;
  wire [NUM_ANT*6-1:0]       trk_w_exp;
  wire [5:0]                 trk_g_exp;
  wire [NUM_ANT*4-1:0]       trk_w_shift;

  wire                       est_valid_p9;
  wire                       est_sos_p9;
  wire                       est_eos_p9;
  wire [`VZ_SC_W-1:0]        est_k_p9;
  wire [1:0]                 est_ant_p9;
  wire [`VZ_KIND_W-1:0]      est_kind_p9;
  wire [2:0]                 est_f_p9;
  wire [1:0]                 est_lg_p9;
  wire                       est_pop_p9;
  wire                       est_dc0_p9;
  wire                       est_dc1_p9;
  wire [`VZ_SAMPLE_W-1:0]    est_ri_p9;
  wire [`VZ_SAMPLE_W-1:0]    est_rq_p9;
  wire                       est_gw_valid;
  wire [NUM_ANT*32-1:0]      est_gw_data;

  wire                       est_valid_p7;
  wire                       est_sos_p7;
  wire                       est_end_p7;
  wire                       est_pre_p7;
  wire                       est_stat_p7;
  wire                       est_odd_p7;
  wire                       est_dcmark_p7;
  wire                       est_seed_p7;
  wire                       est_lagmark_p7;
  wire [1:0]                 est_ant_p7;
  wire [`VZ_SC_W-1:0]        est_k_p7;
  wire [15:0]                est_li_p7;
  wire [15:0]                est_lq_p7;
  wire [15:0]                est_hi_p7;
  wire [15:0]                est_hq_p7;

  wire                       sts_done;
  wire [NUM_ANT*48-1:0]      sts_e;
  wire [NUM_ANT*48-1:0]      sts_a;
  wire [47:0]                sts_sp_re;
  wire [47:0]                sts_sp_im;
  wire [47:0]                sts_sd_re;
  wire [47:0]                sts_sd_im;
  wire [47:0]                sts_z0_re;
  wire [47:0]                sts_z0_im;
  wire [39:0]                sts_z1_re;
  wire [39:0]                sts_z1_im;
  wire [11:0]                sts_n;
  wire [11:0]                sts_pairs;
  wire [11:0]                sts_points;
  wire [1:0]                 sts_lag_extra;
  wire [47:0]                sts_pair_power;
  wire [1:0]                 trk_seed_dist_shift;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0]                 itp_occ;
  wire [4:0]                 itp_gq_occ;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Framing, alignment and update
  // ===========================================================================
  vz_chest_est #(
    .NUM_ANT         (NUM_ANT),
    .LOG2_NMAX       (LOG2_NMAX)
  ) u_est (
    .clk             (clk),
    .rst_n           (rst_n),
    .fft_valid       (fft_valid),
    .fft_sos         (fft_sos),
    .fft_eos         (fft_eos),
    .fft_i           (fft_i),
    .fft_q           (fft_q),
    .fft_desc        (fft_desc),
    .reg_ce_tf_shift (reg_ce_tf_shift),
    .est_sos_p0      (est_sos_p0),
    .est_desc_p0     (est_desc_p0),
    .trk_est         (trk_est),
    .trk_upd         (trk_upd),
    .trk_dr          (trk_dr),
    .trk_dp          (trk_dp),
    .trk_db          (trk_db),
    .trk_xinit       (trk_xinit),
    .trk_xload       (trk_xload),
    .trk_seed        (trk_seed),
    .trk_seed_stagger(trk_seed_stagger),
    .est_valid_p9    (est_valid_p9),
    .est_sos_p9      (est_sos_p9),
    .est_eos_p9      (est_eos_p9),
    .est_k_p9        (est_k_p9),
    .est_ant_p9      (est_ant_p9),
    .est_kind_p9     (est_kind_p9),
    .est_f_p9        (est_f_p9),
    .est_lg_p9       (est_lg_p9),
    .est_pop_p9      (est_pop_p9),
    .est_dc0_p9      (est_dc0_p9),
    .est_dc1_p9      (est_dc1_p9),
    .est_ri_p9       (est_ri_p9),
    .est_rq_p9       (est_rq_p9),
    .est_gw_valid    (est_gw_valid),
    .est_gw_data     (est_gw_data),
    .est_valid_p7    (est_valid_p7),
    .est_sos_p7      (est_sos_p7),
    .est_end_p7      (est_end_p7),
    .est_pre_p7      (est_pre_p7),
    .est_stat_p7     (est_stat_p7),
    .est_odd_p7      (est_odd_p7),
    .est_dcmark_p7   (est_dcmark_p7),
    .est_seed_p7     (est_seed_p7),
    .est_lagmark_p7  (est_lagmark_p7),
    .est_ant_p7      (est_ant_p7),
    .est_k_p7        (est_k_p7),
    .est_li_p7       (est_li_p7),
    .est_lq_p7       (est_lq_p7),
    .est_hi_p7       (est_hi_p7),
    .est_hq_p7       (est_hq_p7)
  );

  // ===========================================================================
  // Pilot statistics
  // ===========================================================================
  vz_chest_stats #(
    .NUM_ANT       (NUM_ANT),
    .LOG2_NMAX     (LOG2_NMAX)
  ) u_stats (
    .clk           (clk),
    .rst_n         (rst_n),
    .est_sos_p0    (est_sos_p0),
    .est_desc_p0   (est_desc_p0),
    .trk_w_shift   (trk_w_shift),
    .seed_dist_shift (trk_seed_dist_shift),
    .sts_lag_extra (sts_lag_extra),
    .est_valid_p7  (est_valid_p7),
    .est_sos_p7    (est_sos_p7),
    .est_end_p7    (est_end_p7),
    .est_pre_p7    (est_pre_p7),
    .est_stat_p7   (est_stat_p7),
    .est_odd_p7    (est_odd_p7),
    .est_dcmark_p7 (est_dcmark_p7),
    .est_seed_p7   (est_seed_p7),
    .est_lagmark_p7(est_lagmark_p7),
    .est_ant_p7    (est_ant_p7),
    .est_k_p7      (est_k_p7),
    .est_li_p7     (est_li_p7),
    .est_lq_p7     (est_lq_p7),
    .est_hi_p7     (est_hi_p7),
    .est_hq_p7     (est_hq_p7),
    .sts_done      (sts_done),
    .sts_e         (sts_e),
    .sts_a         (sts_a),
    .sts_sp_re     (sts_sp_re),
    .sts_sp_im     (sts_sp_im),
    .sts_sd_re     (sts_sd_re),
    .sts_sd_im     (sts_sd_im),
    .sts_z0_re     (sts_z0_re),
    .sts_z0_im     (sts_z0_im),
    .sts_z1_re     (sts_z1_re),
    .sts_z1_im     (sts_z1_im),
    .sts_n         (sts_n),
    .sts_pairs     (sts_pairs),
    .sts_points    (sts_points),
    .sts_pair_power (sts_pair_power)
  );

  // ===========================================================================
  // Trackers, weights and SNR
  // ===========================================================================
  vz_chest_track #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_track (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_ant_en          (in_ant_en),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .est_sos_p0         (est_sos_p0),
    .est_desc_p0        (est_desc_p0),
    .trk_est            (trk_est),
    .trk_upd            (trk_upd),
    .trk_dr             (trk_dr),
    .trk_dp             (trk_dp),
    .trk_db             (trk_db),
    .trk_xinit          (trk_xinit),
    .trk_xload          (trk_xload),
    .trk_slope          (trk_slope),
    .trk_seed           (trk_seed),
    .trk_seed_stagger   (trk_seed_stagger),
    .trk_seed_dist_shift (trk_seed_dist_shift),
    .trk_wload          (trk_wload),
    .trk_w_man          (trk_w_man),
    .trk_w_exp          (trk_w_exp),
    .trk_g_exp          (trk_g_exp),
    .trk_w_shift        (trk_w_shift),
    .sts_done           (sts_done),
    .sts_e              (sts_e),
    .sts_a              (sts_a),
    .sts_sp_re          (sts_sp_re),
    .sts_sp_im          (sts_sp_im),
    .sts_sd_re          (sts_sd_re),
    .sts_sd_im          (sts_sd_im),
    .sts_z0_re          (sts_z0_re),
    .sts_z0_im          (sts_z0_im),
    .sts_z1_re          (sts_z1_re),
    .sts_z1_im          (sts_z1_im),
    .sts_n              (sts_n),
    .sts_pairs          (sts_pairs),
    .sts_points         (sts_points),
    .sts_lag_extra      (sts_lag_extra),
    .sts_pair_power     (sts_pair_power),
    .ce_snr_valid       (ce_snr_valid),
    .ce_snr_seq         (ce_snr_seq),
    .ce_snr             (ce_snr)
  );

  // ===========================================================================
  // Interpolation and output
  // ===========================================================================
  vz_chest_interp #(
    .NUM_ANT      (NUM_ANT)
  ) u_interp (
    .clk          (clk),
    .rst_n        (rst_n),
    .est_valid_p9 (est_valid_p9),
    .est_sos_p9   (est_sos_p9),
    .est_eos_p9   (est_eos_p9),
    .est_k_p9     (est_k_p9),
    .est_ant_p9   (est_ant_p9),
    .est_kind_p9  (est_kind_p9),
    .est_f_p9     (est_f_p9),
    .est_lg_p9    (est_lg_p9),
    .est_pop_p9   (est_pop_p9),
    .est_dc0_p9   (est_dc0_p9),
    .est_dc1_p9   (est_dc1_p9),
    .est_ri_p9    (est_ri_p9),
    .est_rq_p9    (est_rq_p9),
    .est_gw_valid (est_gw_valid),
    .est_gw_data  (est_gw_data),
    .est_sos_p0   (est_sos_p0),
    .est_desc_p0  (est_desc_p0),
    .trk_wload    (trk_wload),
    .trk_w_man    (trk_w_man),
    .trk_w_exp    (trk_w_exp),
    .trk_g_exp    (trk_g_exp),
    .trk_slope    (trk_slope),
    .ce_valid     (ce_valid),
    .ce_sos       (ce_sos),
    .ce_eos       (ce_eos),
    .ce_sc        (ce_sc),
    .ce_ant       (ce_ant),
    .ce_kind      (ce_kind),
    .ce_r_i       (ce_r_i),
    .ce_r_q       (ce_r_q),
    .ce_h_i       (ce_h_i),
    .ce_h_q       (ce_h_q),
    .ce_desc      (ce_desc),
    .ce_w_man     (ce_w_man),
    .ce_w_exp     (ce_w_exp),
    .ce_g_exp     (ce_g_exp),
    .itp_occ      (itp_occ),
    .itp_gq_occ   (itp_gq_occ)
  );

endmodule
