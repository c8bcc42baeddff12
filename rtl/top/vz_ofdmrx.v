// =============================================================================
// vz_ofdmrx.v : OFDM inner receiver top level
// =============================================================================

`include "vz_ports.vh"

module vz_ofdmrx #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                              clk,
  input  wire                              rst_n,

  // ---------------------------------------------------------------------------
  // Front-end samples
  // ---------------------------------------------------------------------------
  input  wire [NUM_ANT-1:0]                adc_valid,
  input  wire [NUM_ANT*`VZ_SAMPLE_W-1:0]   adc_i,
  input  wire [NUM_ANT*`VZ_SAMPLE_W-1:0]   adc_q,

  // ---------------------------------------------------------------------------
  // Soft-bit stream
  // ---------------------------------------------------------------------------
  output wire                              sb_tvalid,
  input  wire                              sb_tready,
  output wire [`VZ_SB_DATA_W-1:0]          sb_tdata,
  output wire [`VZ_SB_USER_W-1:0]          sb_tuser,
  output wire                              sb_tlast,

  // ---------------------------------------------------------------------------
  // Report stream
  // ---------------------------------------------------------------------------
  output wire                              rp_tvalid,
  input  wire                              rp_tready,
  output wire [`VZ_RP_DATA_W-1:0]          rp_tdata,
  output wire [`VZ_RP_USER_W-1:0]          rp_tuser,
  output wire                              rp_tlast,

  // ---------------------------------------------------------------------------
  // APB4 control port
  // ---------------------------------------------------------------------------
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
`include "vz_events.vh"

  localparam PWR_W     = `VZ_PWR_W;
  localparam SNR_W     = `VZ_SNR_W;
  localparam WMAN_W    = 16;
  localparam WEXP_W    = 6;

  // ===========================================================================
  // Resets
  // ===========================================================================
  wire                        sys_rst_n;
  wire                        rx_rst_n;
  wire                        reg_rx_hold;
  wire                        rx_rst_req_n;

  vz_reset_sync u_rst_sys (
    .clk       (clk),
    .rst_in_n  (rst_n),
    .rst_out_n (sys_rst_n)
  );

  // Soft reset holds the receive path once both streams have closed out
  assign rx_rst_req_n = sys_rst_n & ~reg_rx_hold;

  vz_reset_sync u_rst_rx (
    .clk       (clk),
    .rst_in_n  (rx_rst_req_n),
    .rst_out_n (rx_rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // register outputs
  wire                        reg_rx_enable;
  wire                        reg_srst_req;
  wire [NUM_ANT-1:0]          reg_ant_en;
  wire [3:0]                  reg_dc_shift;
  wire [3:0]                  reg_pwr_len;
  wire [15:0]                 reg_lop_level;
  wire [3:0]                  reg_cfo_shift;
  wire [15:0]                 reg_acq_thresh;
  wire [11:0]                 reg_acq_plateau;
  wire [15:0]                 reg_sbc_thresh;
  wire [4:0]                  reg_sbc_avg;
  wire [9:0]                  reg_win_backoff;
  wire [7:0]                  reg_win_hyst;
  wire [2:0]                  reg_ce_tf_shift;
  wire [15:0]                 reg_ce_noise_floor;
  wire [7:0]                  reg_llr_scale;
  wire                        reg_out_mode;
  wire [3:0]                  reg_lol_count;
  wire                        reg_sbc_mode;
  wire [CFG_W-1:0]            reg_act_cfg;
  wire [TAG_W-1:0]            reg_act_tag;
  wire [CFG_W-1:0]            reg_pend_cfg;
  wire [FRAME_W-1:0]          reg_pend_frame;
  wire                        reg_pend_valid;
  wire                        reg_pend_now;
  wire [EV_W-1:0]             reg_events;

  // input stage
  wire                        in_td_valid;
  wire [SLOT_W-1:0]           in_td_slot;
  wire [SAMPLE_W-1:0]         in_td_i;
  wire [SAMPLE_W-1:0]         in_td_q;
  wire [TIME_W-1:0]           in_td_time;
  wire [NUM_ANT-1:0]          in_ant_en;
  wire [NCO_W-1:0]            in_nco_inc;
  wire [NUM_ANT*PWR_W-1:0]    in_pwr;
  wire                        in_pwr_valid;
  wire [NUM_ANT-1:0]          in_ovf;
  wire [NUM_ANT-1:0]          in_clip;
  wire                        in_lop;
  wire                        in_dc_hold;

  // subblock correlator
  wire                        sbc_tap_valid;
  wire [SLOT_W-1:0]           sbc_tap_slot;
  wire [TIME_W-1:0]           sbc_tap_time;
  wire [SAMPLE_W-1:0]         sbc_tap_cur_i;
  wire [SAMPLE_W-1:0]         sbc_tap_cur_q;
  wire [SAMPLE_W-1:0]         sbc_tap_half_i;
  wire [SAMPLE_W-1:0]         sbc_tap_half_q;
  wire [SAMPLE_W-1:0]         sbc_tap_full_i;
  wire [SAMPLE_W-1:0]         sbc_tap_full_q;
  wire                        sbc_est_valid;
  wire [SEQ_W-1:0]            sbc_est_seq;
  wire [TAG_W-1:0]            sbc_est_tag;
  wire [OFFSET_W-1:0]         sbc_est_max;
  wire [OFFSET_W-1:0]         sbc_est_isi;
  wire [OFFSET_W-1:0]         sbc_est_end;
  wire                        sbc_est_noisi;
  wire                        sbc_est_cfo_ok;
  wire [NCO_W-1:0]            sbc_est_cfo_inc;
  wire [TIME_W-1:0]           sbc_est_start;

  // acquisition
  wire                        acq_found;
  wire [TIME_W-1:0]           acq_pre_time;
  wire [NCO_W-1:0]            acq_cfo_inc;
  wire                        acq_chk_valid;
  wire                        acq_chk_ok;
  wire                        acq_ref_valid;
  wire [REF_MAN_W-1:0]        acq_ref_num;
  wire [REF_EXP_W-1:0]        acq_ref_num_exp;
  wire [REF_MAN_W-1:0]        acq_ref_den;
  wire [REF_EXP_W-1:0]        acq_ref_den_exp;
  wire [4*NUM_ANT-1:0]        acq_ref_shift;

  // sequencer
  wire                        seq_search;
  wire                        seq_search_start;
  wire                        seq_lock;
  wire                        seq_demod;
  wire                        seq_apply;
  wire                        seq_apply_late;
  wire [TAG_W-1:0]            seq_tag;
  wire [FRAME_W-1:0]          seq_frame;
  wire                        seq_lock_acq;
  wire                        seq_lock_lost;
  wire                        seq_pre_miss;
  wire                        seq_frame_skip;
  wire                        seq_frame_go;

  // window control
  wire                        win_frame_valid;
  wire [TIME_W-1:0]           win_frame_pre;
  wire                        win_frame_start;
  wire                        win_frame_demod;
  wire                        win_rgn_valid;
  wire [TIME_W-1:0]           win_rgn_start;
  wire [TIME_W-1:0]           win_rgn_end;
  wire [TIME_W-1:0]           win_rgn_sched;
  wire                        win_rgn_first;
  wire [DESC_W-1:0]           win_rgn_desc;
  wire                        win_sym_bound;
  wire                        win_dcw_valid;
  wire [TIME_W-1:0]           win_dcw_sched;
  wire [TIME_W-1:0]           win_dcw_start;
  wire [NCODE_W-1:0]          win_dcw_ncode;
  wire                        win_dcw_pre;
  wire                        win_push;
  wire                        win_valid;
  wire                        win_sos;
  wire [SLOT_W-1:0]           win_slot;
  wire [SAMPLE_W-1:0]         win_i;
  wire [SAMPLE_W-1:0]         win_q;
  wire [DESC_W-1:0]           win_desc;
  wire                        win_rpt_valid;
  wire [DESC_W-1:0]           win_rpt_desc;
  wire [OFFSET_W-1:0]         win_rpt_timing;
  wire [OFFSET_W-1:0]         win_rpt_spread;
  wire                        win_rpt_demod;

  // FFT
  wire                        fft_valid;
  wire                        fft_sos;
  wire                        fft_eos;
  wire [SC_W-1:0]             fft_sc;
  wire [SLOT_W-1:0]           fft_ant;
  wire [SAMPLE_W-1:0]         fft_i;
  wire [SAMPLE_W-1:0]         fft_q;
  wire [DESC_W-1:0]           fft_desc;
  wire                        fft_sat;

  // channel estimator
  wire                        ce_valid;
  wire                        ce_sos;
  wire                        ce_eos;
  wire [SC_W-1:0]             ce_sc;
  wire [SLOT_W-1:0]           ce_ant;
  wire [KIND_W-1:0]           ce_kind;
  wire [SAMPLE_W-1:0]         ce_r_i;
  wire [SAMPLE_W-1:0]         ce_r_q;
  wire [SAMPLE_W-1:0]         ce_h_i;
  wire [SAMPLE_W-1:0]         ce_h_q;
  wire [DESC_W-1:0]           ce_desc;
  wire [NUM_ANT*WMAN_W-1:0]   ce_w_man;
  wire [NUM_ANT*WEXP_W-1:0]   ce_w_exp;
  wire [WEXP_W-1:0]           ce_g_exp;
  wire                        ce_snr_valid;
  wire [SEQ_W-1:0]            ce_snr_seq;
  wire [SNR_W-1:0]            ce_snr;

  // combiner
  wire                        mrc_valid;
  wire                        mrc_sos;
  wire                        mrc_eos;
  wire [SC_W-1:0]             mrc_sc;
  wire [MRC_Y_W-1:0]          mrc_y_i;
  wire [MRC_Y_W-1:0]          mrc_y_q;
  wire [MRC_G_W-1:0]          mrc_g;
  wire [DESC_W-1:0]           mrc_desc;

  // demapper
  wire                        dm_valid;
  wire                        dm_sos;
  wire                        dm_eos;
  wire [SC_W-1:0]             dm_sc;
  wire [SB_DATA_W-1:0]        dm_data;
  wire [CSI_W-1:0]            dm_csi;
  wire [DESC_W-1:0]           dm_desc;

  // output buffer and reports
  wire                        ob_drop;
  wire                        ob_sym_out;
  wire                        ob_quiet;
  wire                        rp_drop;
  wire                        rp_quiet;

  // ===========================================================================
  // Input stage
  // ===========================================================================
  vz_input #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_input (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .adc_valid        (adc_valid),
    .adc_i            (adc_i),
    .adc_q            (adc_q),
    .reg_ant_en       (reg_ant_en),
    .reg_dc_shift     (reg_dc_shift),
    .reg_act_ncode    (reg_act_cfg[CFG_N_LSB+:NCODE_W]),
    .reg_pwr_len      (reg_pwr_len),
    .reg_lop_level    (reg_lop_level),
    .reg_cfo_shift    (reg_cfo_shift),
    .seq_search_start (seq_search_start),
    .seq_lock         (seq_lock),
    .win_sym_bound    (win_sym_bound),
    .acq_found        (acq_found),
    .acq_cfo_inc      (acq_cfo_inc),
    .sbc_est_valid    (sbc_est_valid),
    .sbc_est_cfo_ok   (sbc_est_cfo_ok),
    .sbc_est_cfo_inc  (sbc_est_cfo_inc),
    .sbc_est_start    (sbc_est_start),
    .win_dcw_valid    (win_dcw_valid),
    .win_dcw_sched    (win_dcw_sched),
    .win_dcw_start    (win_dcw_start),
    .win_dcw_ncode    (win_dcw_ncode),
    .win_dcw_pre      (win_dcw_pre),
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

  // ===========================================================================
  // Subblock correlator (owns the delay line)
  // ===========================================================================
  vz_sbc #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_sbc (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_i          (in_td_i),
    .in_td_q          (in_td_q),
    .in_td_time       (in_td_time),
    .in_ant_en        (in_ant_en),
    .seq_lock         (seq_lock),
    .reg_act_cfg      (reg_act_cfg),
    .reg_sbc_thresh   (reg_sbc_thresh),
    .reg_sbc_mode     (reg_sbc_mode),
    .reg_sbc_avg      (reg_sbc_avg),
    .acq_ref_valid    (acq_ref_valid),
    .acq_ref_num      (acq_ref_num),
    .acq_ref_num_exp  (acq_ref_num_exp),
    .acq_ref_den      (acq_ref_den),
    .acq_ref_den_exp  (acq_ref_den_exp),
    .acq_ref_shift    (acq_ref_shift),
    .win_rgn_valid    (win_rgn_valid),
    .win_rgn_start    (win_rgn_start),
    .win_rgn_end      (win_rgn_end),
    .win_rgn_sched    (win_rgn_sched),
    .win_rgn_first    (win_rgn_first),
    .win_rgn_desc     (win_rgn_desc),
    .sbc_tap_valid    (sbc_tap_valid),
    .sbc_tap_slot     (sbc_tap_slot),
    .sbc_tap_time     (sbc_tap_time),
    .sbc_tap_cur_i    (sbc_tap_cur_i),
    .sbc_tap_cur_q    (sbc_tap_cur_q),
    .sbc_tap_half_i   (sbc_tap_half_i),
    .sbc_tap_half_q   (sbc_tap_half_q),
    .sbc_tap_full_i   (sbc_tap_full_i),
    .sbc_tap_full_q   (sbc_tap_full_q),
    .sbc_est_valid    (sbc_est_valid),
    .sbc_est_seq      (sbc_est_seq),
    .sbc_est_tag      (sbc_est_tag),
    .sbc_est_max      (sbc_est_max),
    .sbc_est_isi      (sbc_est_isi),
    .sbc_est_end      (sbc_est_end),
    .sbc_est_noisi    (sbc_est_noisi),
    .sbc_est_cfo_ok   (sbc_est_cfo_ok),
    .sbc_est_cfo_inc  (sbc_est_cfo_inc),
    .sbc_est_start    (sbc_est_start)
  );

  // ===========================================================================
  // Acquisition
  // ===========================================================================
  vz_acq #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_acq (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .sbc_tap_valid    (sbc_tap_valid),
    .sbc_tap_slot     (sbc_tap_slot),
    .sbc_tap_time     (sbc_tap_time),
    .sbc_tap_cur_i    (sbc_tap_cur_i),
    .sbc_tap_cur_q    (sbc_tap_cur_q),
    .sbc_tap_half_i   (sbc_tap_half_i),
    .sbc_tap_half_q   (sbc_tap_half_q),
    .sbc_tap_full_i   (sbc_tap_full_i),
    .sbc_tap_full_q   (sbc_tap_full_q),
    .seq_search       (seq_search),
    .seq_search_start (seq_search_start),
    .reg_act_cfg      (reg_act_cfg),
    .reg_acq_thresh   (reg_acq_thresh),
    .reg_acq_plateau  (reg_acq_plateau),
    .reg_dc_shift     (reg_dc_shift),
    .in_dc_hold       (in_dc_hold),
    .win_rgn_valid    (win_rgn_valid),
    .win_rgn_sched    (win_rgn_sched),
    .win_rgn_desc     (win_rgn_desc),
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

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  vz_seq #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_seq (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_time       (in_td_time),
    .in_ovf           (in_ovf),
    .in_lop           (in_lop),
    .reg_rx_enable    (reg_rx_enable),
    .reg_lol_count    (reg_lol_count),
    .reg_act_cfg      (reg_act_cfg),
    .reg_act_tag      (reg_act_tag),
    .reg_pend_valid   (reg_pend_valid),
    .reg_pend_cfg     (reg_pend_cfg),
    .reg_pend_frame   (reg_pend_frame),
    .reg_pend_now     (reg_pend_now),
    .acq_found        (acq_found),
    .acq_pre_time     (acq_pre_time),
    .acq_chk_valid    (acq_chk_valid),
    .acq_chk_ok       (acq_chk_ok),
    .win_frame_valid  (win_frame_valid),
    .win_frame_pre    (win_frame_pre),
    .win_frame_start  (win_frame_start),
    .win_frame_demod  (win_frame_demod),
    .seq_search       (seq_search),
    .seq_search_start (seq_search_start),
    .seq_lock         (seq_lock),
    .seq_demod        (seq_demod),
    .seq_apply        (seq_apply),
    .seq_apply_late   (seq_apply_late),
    .seq_tag          (seq_tag),
    .seq_frame        (seq_frame),
    .seq_frame_go     (seq_frame_go),
    .seq_lock_acq     (seq_lock_acq),
    .seq_lock_lost    (seq_lock_lost),
    .seq_pre_miss     (seq_pre_miss),
    .seq_frame_skip   (seq_frame_skip)
  );

  // ===========================================================================
  // Window control
  // ===========================================================================
  vz_win #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_win (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_i          (in_td_i),
    .in_td_q          (in_td_q),
    .in_td_time       (in_td_time),
    .reg_act_cfg      (reg_act_cfg),
    .reg_act_tag      (reg_act_tag),
    .reg_win_backoff  (reg_win_backoff),
    .reg_win_hyst     (reg_win_hyst),
    .reg_sbc_avg      (reg_sbc_avg),
    .seq_lock         (seq_lock),
    .seq_lock_acq     (seq_lock_acq),
    .seq_apply        (seq_apply),
    .seq_apply_late   (seq_apply_late),
    .seq_frame        (seq_frame),
    .seq_frame_go     (seq_frame_go),
    .acq_found        (acq_found),
    .acq_pre_time     (acq_pre_time),
    .sbc_est_valid    (sbc_est_valid),
    .sbc_est_seq      (sbc_est_seq),
    .sbc_est_tag      (sbc_est_tag),
    .sbc_est_max      (sbc_est_max),
    .sbc_est_isi      (sbc_est_isi),
    .sbc_est_end      (sbc_est_end),
    .sbc_est_noisi    (sbc_est_noisi),
    .win_frame_valid  (win_frame_valid),
    .win_frame_pre    (win_frame_pre),
    .win_frame_start  (win_frame_start),
    .win_frame_demod  (win_frame_demod),
    .win_rgn_valid    (win_rgn_valid),
    .win_rgn_start    (win_rgn_start),
    .win_rgn_end      (win_rgn_end),
    .win_rgn_sched    (win_rgn_sched),
    .win_rgn_first    (win_rgn_first),
    .win_rgn_desc     (win_rgn_desc),
    .win_sym_bound    (win_sym_bound),
    .win_dcw_valid    (win_dcw_valid),
    .win_dcw_sched    (win_dcw_sched),
    .win_dcw_start    (win_dcw_start),
    .win_dcw_ncode    (win_dcw_ncode),
    .win_dcw_pre      (win_dcw_pre),
    .win_push         (win_push),
    .win_valid        (win_valid),
    .win_sos          (win_sos),
    .win_slot         (win_slot),
    .win_i            (win_i),
    .win_q            (win_q),
    .win_desc         (win_desc),
    .win_rpt_valid    (win_rpt_valid),
    .win_rpt_desc     (win_rpt_desc),
    .win_rpt_timing   (win_rpt_timing),
    .win_rpt_spread   (win_rpt_spread),
    .win_rpt_demod    (win_rpt_demod)
  );

  // ===========================================================================
  // FFT
  // ===========================================================================
  vz_fft #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_fft (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .win_push         (win_push),
    .win_valid        (win_valid),
    .win_sos          (win_sos),
    .win_slot         (win_slot),
    .win_i            (win_i),
    .win_q            (win_q),
    .win_desc         (win_desc),
    .fft_valid        (fft_valid),
    .fft_sos          (fft_sos),
    .fft_eos          (fft_eos),
    .fft_sc           (fft_sc),
    .fft_ant          (fft_ant),
    .fft_i            (fft_i),
    .fft_q            (fft_q),
    .fft_desc         (fft_desc),
    .fft_sat          (fft_sat)
  );

  // ===========================================================================
  // Channel estimator
  // ===========================================================================
  vz_chest #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_chest (
    .clk                (clk),
    .rst_n              (rx_rst_n),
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

  // ===========================================================================
  // Combiner
  // ===========================================================================
  vz_mrc #(
    .NUM_ANT          (NUM_ANT)
  ) u_mrc (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_ant_en        (in_ant_en),
    .ce_valid         (ce_valid),
    .ce_sos           (ce_sos),
    .ce_eos           (ce_eos),
    .ce_sc            (ce_sc),
    .ce_ant           (ce_ant),
    .ce_kind          (ce_kind),
    .ce_r_i           (ce_r_i),
    .ce_r_q           (ce_r_q),
    .ce_h_i           (ce_h_i),
    .ce_h_q           (ce_h_q),
    .ce_desc          (ce_desc),
    .ce_w_man         (ce_w_man),
    .ce_w_exp         (ce_w_exp),
    .ce_g_exp         (ce_g_exp),
    .mrc_valid        (mrc_valid),
    .mrc_sos          (mrc_sos),
    .mrc_eos          (mrc_eos),
    .mrc_sc           (mrc_sc),
    .mrc_y_i          (mrc_y_i),
    .mrc_y_q          (mrc_y_q),
    .mrc_g            (mrc_g),
    .mrc_desc         (mrc_desc)
  );

  // ===========================================================================
  // Demapper
  // ===========================================================================
  vz_demap u_demap (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .reg_llr_scale    (reg_llr_scale),
    .reg_out_mode     (reg_out_mode),
    .mrc_valid        (mrc_valid),
    .mrc_sos          (mrc_sos),
    .mrc_eos          (mrc_eos),
    .mrc_sc           (mrc_sc),
    .mrc_y_i          (mrc_y_i),
    .mrc_y_q          (mrc_y_q),
    .mrc_g            (mrc_g),
    .mrc_desc         (mrc_desc),
    .dm_valid         (dm_valid),
    .dm_sos           (dm_sos),
    .dm_eos           (dm_eos),
    .dm_sc            (dm_sc),
    .dm_data          (dm_data),
    .dm_csi           (dm_csi),
    .dm_desc          (dm_desc)
  );

  // ===========================================================================
  // Output buffer
  // ===========================================================================
  vz_obuf #(
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_obuf (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .reg_srst_req     (reg_srst_req),
    .reg_out_mode     (reg_out_mode),
    .dm_valid         (dm_valid),
    .dm_sos           (dm_sos),
    .dm_eos           (dm_eos),
    .dm_sc            (dm_sc),
    .dm_data          (dm_data),
    .dm_csi           (dm_csi),
    .dm_desc          (dm_desc),
    .sb_tvalid        (sb_tvalid),
    .sb_tready        (sb_tready),
    .sb_tdata         (sb_tdata),
    .sb_tuser         (sb_tuser),
    .sb_tlast         (sb_tlast),
    .ob_drop          (ob_drop),
    .ob_sym_out       (ob_sym_out),
    .ob_quiet         (ob_quiet)
  );

  // ===========================================================================
  // Report assembler
  // ===========================================================================
  vz_report #(
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_report (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .reg_srst_req     (reg_srst_req),
    .in_nco_inc       (in_nco_inc),
    .win_rpt_valid    (win_rpt_valid),
    .win_rpt_desc     (win_rpt_desc),
    .win_rpt_timing   (win_rpt_timing),
    .win_rpt_spread   (win_rpt_spread),
    .win_rpt_demod    (win_rpt_demod),
    .fft_valid        (fft_valid),
    .fft_sos          (fft_sos),
    .fft_desc         (fft_desc),
    .ce_snr_valid     (ce_snr_valid),
    .ce_snr_seq       (ce_snr_seq),
    .ce_snr           (ce_snr),
    .rp_tvalid        (rp_tvalid),
    .rp_tready        (rp_tready),
    .rp_tdata         (rp_tdata),
    .rp_tuser         (rp_tuser),
    .rp_tlast         (rp_tlast),
    .rp_drop          (rp_drop),
    .rp_quiet         (rp_quiet)
  );

  // ===========================================================================
  // Events
  // ===========================================================================
  wire [EV_W-1:0] ev_vec;

  assign ev_vec[EV_SYM_IN]      = win_sos & win_push;
  assign ev_vec[EV_SYM_OUT]     = ob_sym_out;
  assign ev_vec[EV_FFT_SAT]     = fft_sat;
  assign ev_vec[EV_NOISI]       = sbc_est_valid & sbc_est_noisi;
  assign ev_vec[EV_PRE_MISS]    = seq_pre_miss;
  assign ev_vec[EV_LOCK_ACQ]    = seq_lock_acq;
  assign ev_vec[EV_LOCK_LOST]   = seq_lock_lost;
  assign ev_vec[EV_FRAME_SKIP]  = seq_frame_skip;
  assign ev_vec[EV_CFG_APPLY]   = seq_apply;
  assign ev_vec[EV_CFG_LATE]    = seq_apply & seq_apply_late;
  assign ev_vec[EV_CFG_ILLEGAL] = reg_events[EV_CFG_ILLEGAL];
  assign ev_vec[EV_OB_DROP]     = ob_drop;
  assign ev_vec[EV_RP_DROP]     = rp_drop;
  assign ev_vec[EV_LOP]         = in_lop;
  assign ev_vec[EV_OVF]         = |in_ovf;
  assign ev_vec[EV_CLIP]        = |in_clip;

  // ===========================================================================
  // Registers, statistics and interrupt
  // ===========================================================================
  wire [`VZ_APB_ADDR_W-1:0]   st_rd_addr;
  wire [`VZ_APB_DATA_W-1:0]   st_rd_data;
  wire                        st_rd_hit;
  wire                        st_clear;
  wire [EV_W-1:0]             irq_status;
  wire [EV_W-1:0]             irq_enable;
  wire [EV_W-1:0]             irq_w1c;

  vz_regs #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_regs (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .rx_rst_n           (rx_rst_n),
    .ob_quiet           (ob_quiet),
    .rp_quiet           (rp_quiet),
    .seq_lock           (seq_lock),
    .seq_search         (seq_search),
    .seq_demod          (seq_demod),
    .seq_frame          (seq_frame),
    .seq_tag            (seq_tag),
    .seq_apply          (seq_apply),
    .seq_apply_late     (seq_apply_late),
    .in_pwr             (in_pwr),
    .in_pwr_valid       (in_pwr_valid),
    .in_nco_inc         (in_nco_inc),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (st_rd_data),
    .st_rd_hit          (st_rd_hit),
    .st_clear           (st_clear),
    .irq_status         (irq_status),
    .irq_enable         (irq_enable),
    .irq_w1c            (irq_w1c),
    .reg_rx_enable      (reg_rx_enable),
    .reg_srst_req       (reg_srst_req),
    .reg_rx_hold        (reg_rx_hold),
    .reg_ant_en         (reg_ant_en),
    .reg_dc_shift       (reg_dc_shift),
    .reg_pwr_len        (reg_pwr_len),
    .reg_lop_level      (reg_lop_level),
    .reg_cfo_shift      (reg_cfo_shift),
    .reg_acq_thresh     (reg_acq_thresh),
    .reg_acq_plateau    (reg_acq_plateau),
    .reg_sbc_thresh     (reg_sbc_thresh),
    .reg_sbc_avg        (reg_sbc_avg),
    .reg_win_backoff    (reg_win_backoff),
    .reg_win_hyst       (reg_win_hyst),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .reg_llr_scale      (reg_llr_scale),
    .reg_out_mode       (reg_out_mode),
    .reg_lol_count      (reg_lol_count),
    .reg_sbc_mode       (reg_sbc_mode),
    .reg_act_cfg        (reg_act_cfg),
    .reg_act_tag        (reg_act_tag),
    .reg_pend_cfg       (reg_pend_cfg),
    .reg_pend_frame     (reg_pend_frame),
    .reg_pend_valid     (reg_pend_valid),
    .reg_pend_now       (reg_pend_now),
    .reg_events         (reg_events)
  );

  vz_stats #(
    .NUM_ANT            (NUM_ANT)
  ) u_stats (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .ev_vec             (ev_vec),
    .in_ovf             (in_ovf),
    .in_clip            (in_clip),
    .st_clear           (st_clear),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (st_rd_data),
    .st_rd_hit          (st_rd_hit)
  );

  vz_irq u_irq (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .ev_vec             (ev_vec),
    .irq_enable         (irq_enable),
    .irq_w1c            (irq_w1c),
    .irq_status         (irq_status),
    .irq                (irq)
  );

endmodule
