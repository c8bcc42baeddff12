// =============================================================================
// tb_sbcwin.sv : correlator with window control, sequencer and registers
// =============================================================================

`include "vz_ports.vh"

module tb_sbcwin #(
  parameter NUM_ANT    = 2,
  parameter LOG2_NMAX  = 11,
  parameter STIM_DEPTH = 1 << 19,
  parameter PRE_DEPTH  = 64
) (
  input  wire                          clk,
  input  wire                          rst_n,
  input  wire                          rx_rst_n,

  // APB
  input  wire                          apb_psel,
  input  wire                          apb_penable,
  input  wire                          apb_pwrite,
  input  wire [`VZ_APB_ADDR_W-1:0]     apb_paddr,
  input  wire [`VZ_APB_DATA_W-1:0]     apb_pwdata,
  output wire [`VZ_APB_DATA_W-1:0]     apb_prdata,
  output wire                          apb_pready,
  output wire                          apb_pslverr,

  // player
  input  wire                          start,
  output reg                           done
);

`include "vz_defs.vh"
`include "vz_desc.vh"

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // stim: I and Q of antenna 0 per group; cfg: group count, first time base,
  // preamble count, timing error of the acquisition stand-in, report lag
  reg [31:0] stim   [0:STIM_DEPTH-1];
  reg [31:0] pre_t  [0:PRE_DEPTH-1];
  reg [47:0] pre_ref[0:PRE_DEPTH-1];
  reg [31:0] cfg    [0:7];

  integer    groups;
  integer    pre_count;
  reg [31:0] t0;
  reg [31:0] acq_err;
  reg [31:0] found_lag;

  integer    rgn_fd;
  integer    est_fd;
  integer    win_fd;
  integer    rpt_fd;
  integer    ev_fd;
  integer    ref_fd;

  reg        loaded;

  initial loaded = 1'b0;

  always @(posedge start) begin
    $readmemh("sbcwin_stim.hex", stim);
    $readmemh("sbcwin_pre.hex", pre_t);
    $readmemh("sbcwin_ref.hex", pre_ref);
    $readmemh("sbcwin_cfg.hex", cfg);
    groups    = cfg[0];
    t0        = cfg[1];
    pre_count = cfg[2];
    acq_err   = cfg[3];
    found_lag = cfg[4];
    rgn_fd    = $fopen("sbcwin_rgn.txt", "w");
    est_fd    = $fopen("sbcwin_est.txt", "w");
    win_fd    = $fopen("sbcwin_win.txt", "w");
    rpt_fd    = $fopen("sbcwin_rpt.txt", "w");
    ev_fd     = $fopen("sbcwin_ev.txt", "w");
    ref_fd    = $fopen("sbcwin_ref.txt", "w");
    loaded    = 1'b1;
  end

  // ===========================================================================
  // Sample player
  // ===========================================================================
  reg  [1:0]         slot;
  reg                rel;
  integer            next_group;
  integer            tail;
  reg  [31:0]        cur_time;
  reg  [31:0]        cur_sample;
  reg  [31:0]        cycle;

  wire               in_td_valid = rel && ({30'd0, slot} < NUM_ANT);
  wire [1:0]         in_td_slot  = slot;
  wire [TIME_W-1:0]  in_td_time  = cur_time;
  wire [15:0]        in_td_i     = (slot == 2'd0) ? cur_sample[15:0] : 16'd0;
  wire [15:0]        in_td_q     = (slot == 2'd0) ? cur_sample[31:16] : 16'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot       <= 2'd0;
      rel        <= 1'b0;
      next_group <= 0;
      tail       <= 0;
      cur_time   <= 32'd0;
      cur_sample <= 32'd0;
      cycle      <= 32'd0;
      done       <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      slot  <= slot + 1'b1;
      if (slot == 2'd3) begin
        if (loaded && start && next_group < groups) begin
          rel        <= 1'b1;
          cur_time   <= t0 + next_group;
          cur_sample <= stim[next_group];
          next_group <= next_group + 1;
        end else begin
          rel <= 1'b0;
          if (loaded && next_group >= groups && !done) begin
            tail <= tail + 1;
            if (tail == 200) begin
              $fflush(rgn_fd);
              $fflush(est_fd);
              $fflush(win_fd);
              $fflush(rpt_fd);
              $fflush(ev_fd);
              $fflush(ref_fd);
              done <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Acquisition stand-in
  // ===========================================================================
  // Every preamble is reported in search found_lag groups after its true
  // prefix start, at that start plus acq_err. While tracking, every preamble
  // region is confirmed at the first group past the check window. Each found
  // preamble and each confirmed check carries the next plateau reference.
  reg                acq_found;
  reg                acq_ref_valid;
  reg  [15:0]        acq_ref_num;
  reg  [7:0]         acq_ref_num_exp;
  reg  [15:0]        acq_ref_den;
  reg  [7:0]         acq_ref_den_exp;
  integer            ref_next;
  reg  [TIME_W-1:0]  acq_pre_time;
  reg                acq_chk_valid;
  reg                acq_chk_ok;
  integer            pre_next;
  reg                chk_armed;
  reg  [TIME_W-1:0]  chk_at;

  wire               seq_search;
  wire               win_rgn_valid;
  wire [TIME_W-1:0]  win_rgn_sched;
  wire [DESC_W-1:0]  win_rgn_desc;
  wire [TIME_W-1:0]  found_diff = cur_time - (pre_t[pre_next] + found_lag);
  wire [TIME_W-1:0]  chk_diff   = cur_time - chk_at;
  wire [12:0]        rgn_n      = 13'd256 << win_rgn_desc[DESC_N_LSB +: NCODE_W];
  wire [12:0]        rgn_l      = {2'b00, win_rgn_desc[DESC_L_LSB +: LCODE_W], 3'b000};

  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      acq_found     <= 1'b0;
      acq_pre_time  <= {TIME_W{1'b0}};
      acq_chk_valid <= 1'b0;
      acq_chk_ok    <= 1'b0;
      acq_ref_valid <= 1'b0;
      acq_ref_num     <= 16'd0;
      acq_ref_num_exp <= 8'd0;
      acq_ref_den     <= 16'd0;
      acq_ref_den_exp <= 8'd0;
      ref_next      <= 0;
      pre_next      <= 0;
      chk_armed     <= 1'b0;
      chk_at        <= {TIME_W{1'b0}};
    end else begin
      acq_found     <= 1'b0;
      acq_chk_valid <= 1'b0;
      acq_ref_valid <= 1'b0;
      if (rel && slot == 2'd3 && pre_next < pre_count && !found_diff[TIME_W-1]) begin
        pre_next <= pre_next + 1;
        if (seq_search) begin
          acq_found       <= 1'b1;
          acq_pre_time    <= pre_t[pre_next] + acq_err;
          acq_ref_valid   <= 1'b1;
          acq_ref_num     <= pre_ref[ref_next][15:0];
          acq_ref_num_exp <= pre_ref[ref_next][23:16];
          acq_ref_den     <= pre_ref[ref_next][39:24];
          acq_ref_den_exp <= pre_ref[ref_next][47:40];
          ref_next        <= ref_next + 1;
        end
      end
      if (seq_search) begin
        chk_armed <= 1'b0;
      end else if (win_rgn_valid && win_rgn_desc[DESC_SYM_LSB +: SYMIDX_W] == {SYMIDX_W{1'b0}}) begin
        chk_armed <= 1'b1;
        chk_at    <= win_rgn_sched + {19'd0, rgn_n} + {19'd0, rgn_l} + {23'd0, rgn_n[12:4]};
      end else if (chk_armed && rel && slot == 2'd2 && !chk_diff[TIME_W-1]) begin
        chk_armed       <= 1'b0;
        acq_chk_valid   <= 1'b1;
        acq_chk_ok      <= 1'b1;
        acq_ref_valid   <= 1'b1;
        acq_ref_num     <= pre_ref[ref_next][15:0];
        acq_ref_num_exp <= pre_ref[ref_next][23:16];
        acq_ref_den     <= pre_ref[ref_next][39:24];
        acq_ref_den_exp <= pre_ref[ref_next][47:40];
        ref_next        <= ref_next + 1;
      end
    end
  end

  // ===========================================================================
  // Registers, sequencer, window control and correlator
  // ===========================================================================
  wire                reg_rx_enable, reg_srst_req, reg_rx_hold;
  wire [NUM_ANT-1:0]  reg_ant_en;
  wire [3:0]          reg_dc_shift, reg_pwr_len, reg_cfo_shift, reg_lol_count;
  wire [15:0]         reg_lop_level, reg_acq_thresh, reg_sbc_thresh, reg_ce_noise_floor;
  wire                reg_sbc_mode;
  wire [11:0]         reg_acq_plateau;
  wire [4:0]          reg_sbc_avg;
  wire [9:0]          reg_win_backoff;
  wire [7:0]          reg_win_hyst, reg_llr_scale;
  wire [2:0]          reg_ce_tf_shift;
  wire                reg_out_mode;
  wire [CFG_W-1:0]    reg_act_cfg, reg_pend_cfg;
  wire [TAG_W-1:0]    reg_act_tag;
  wire [FRAME_W-1:0]  reg_pend_frame;
  wire                reg_pend_valid, reg_pend_now;
  wire [15:0]         reg_events;
  wire [`VZ_APB_ADDR_W-1:0] st_rd_addr;
  wire                st_clear;
  wire [15:0]         irq_enable, irq_w1c;

  wire seq_search_start, seq_lock, seq_demod, seq_apply, seq_apply_late;
  wire [TAG_W-1:0]    seq_tag;
  wire [FRAME_W-1:0]  seq_frame;
  wire seq_frame_go, seq_lock_acq, seq_lock_lost, seq_pre_miss, seq_frame_skip;
  wire win_frame_valid, win_frame_start, win_frame_demod;
  wire [TIME_W-1:0]   win_frame_pre;
  wire                win_rgn_first, win_sym_bound;
  wire [TIME_W-1:0]   win_rgn_start, win_rgn_end;
  wire [DESC_W-1:0]   win_desc, win_rpt_desc;
  wire                win_push, win_valid, win_sos;
  wire [1:0]          win_slot;
  wire [15:0]         win_i, win_q;
  wire                win_rpt_valid, win_rpt_demod;
  wire [OFFSET_W-1:0] win_rpt_timing, win_rpt_spread;

  wire                    sbc_tap_valid;
  wire [1:0]              sbc_tap_slot;
  wire [TIME_W-1:0]       sbc_tap_time;
  wire [15:0]             sbc_tap_cur_i, sbc_tap_cur_q;
  wire [15:0]             sbc_tap_half_i, sbc_tap_half_q;
  wire [15:0]             sbc_tap_full_i, sbc_tap_full_q;
  wire                    sbc_est_valid;
  wire [SEQ_W-1:0]        sbc_est_seq;
  wire [TAG_W-1:0]        sbc_est_tag;
  wire [OFFSET_W-1:0]     sbc_est_max, sbc_est_isi, sbc_est_end;
  wire                    sbc_est_noisi, sbc_est_cfo_ok;
  wire [NCO_W-1:0]        sbc_est_cfo_inc;

  vz_regs #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_regs (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (4'hF),
    .apb_pprot          (3'd0),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .rx_rst_n           (rx_rst_n),
    .ob_quiet           (1'b1),
    .rp_quiet           (1'b1),
    .seq_lock           (seq_lock),
    .seq_search         (seq_search),
    .seq_demod          (seq_demod),
    .seq_frame          (seq_frame),
    .seq_tag            (seq_tag),
    .seq_apply          (seq_apply),
    .seq_apply_late     (seq_apply_late),
    .in_pwr             ({(NUM_ANT*`VZ_PWR_W){1'b0}}),
    .in_pwr_valid       (1'b0),
    .in_nco_inc         (32'd0),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (32'd0),
    .st_rd_hit          (1'b0),
    .st_clear           (st_clear),
    .irq_status         (16'd0),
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
    .reg_sbc_mode       (reg_sbc_mode),
    .reg_sbc_avg        (reg_sbc_avg),
    .reg_win_backoff    (reg_win_backoff),
    .reg_win_hyst       (reg_win_hyst),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .reg_llr_scale      (reg_llr_scale),
    .reg_out_mode       (reg_out_mode),
    .reg_lol_count      (reg_lol_count),
    .reg_act_cfg        (reg_act_cfg),
    .reg_act_tag        (reg_act_tag),
    .reg_pend_cfg       (reg_pend_cfg),
    .reg_pend_frame     (reg_pend_frame),
    .reg_pend_valid     (reg_pend_valid),
    .reg_pend_now       (reg_pend_now),
    .reg_events         (reg_events)
  );

  vz_seq #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_seq (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_time       (in_td_time),
    .in_ovf           ({NUM_ANT{1'b0}}),
    .in_lop           (1'b0),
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

  vz_sbc #(
    .NUM_ANT         (NUM_ANT),
    .LOG2_NMAX       (LOG2_NMAX)
  ) u_sbc (
    .clk             (clk),
    .rst_n           (rx_rst_n),
    .in_td_valid     (in_td_valid),
    .in_td_slot      (in_td_slot),
    .in_td_i         (in_td_i),
    .in_td_q         (in_td_q),
    .in_td_time      (in_td_time),
    .in_ant_en       (reg_ant_en),
    .seq_lock        (seq_lock),
    .reg_act_cfg     (reg_act_cfg),
    .reg_sbc_thresh  (reg_sbc_thresh),
    .reg_sbc_mode    (reg_sbc_mode),
    .acq_ref_valid   (acq_ref_valid),
    .acq_ref_num     (acq_ref_num),
    .acq_ref_num_exp (acq_ref_num_exp),
    .acq_ref_den     (acq_ref_den),
    .acq_ref_den_exp (acq_ref_den_exp),
    .acq_ref_shift   ({(4 * NUM_ANT) {1'b0}}),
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

  // ===========================================================================
  // Capture
  // ===========================================================================
  // The FFT input follows the TD bus by two cycles, so the time base of the
  // group pushed with win_sos is that of the TD bus two cycles earlier.
  reg [TIME_W-1:0] time_d1;
  reg [TIME_W-1:0] time_d2;

  always @(posedge clk) begin
    time_d1 <= in_td_time;
    time_d2 <= time_d1;
  end

  // Each unit's M for a region is read in the cycle after the strobe, once
  // both have taken it. The region fields hold until the next issue.
  reg        rgn_d1;
  reg [31:0] rgn_cycle_d1;
  reg [4:0]  rgn_avg_d1;
  reg        rgn_mode_d1;
  reg [15:0] rgn_thresh_d1;

  always @(posedge clk) begin
    rgn_d1       <= win_rgn_valid;
    rgn_cycle_d1 <= cycle;
    rgn_avg_d1   <= reg_sbc_avg;
    rgn_mode_d1   <= reg_sbc_mode;
    rgn_thresh_d1 <= reg_sbc_thresh;
  end

  always @(posedge clk) begin
    if (loaded && !done && rx_rst_n) begin
      if (rgn_d1)
        $fdisplay(rgn_fd, "%0d %0d %0d %0d %0d %h %h %h %h %0d %0d %0d %0d %0d", rgn_cycle_d1,
                  win_rgn_desc[DESC_SEQ_LSB +: SEQ_W], win_rgn_desc[DESC_FRAME_LSB +: FRAME_W],
                  win_rgn_desc[DESC_SYM_LSB +: SYMIDX_W], win_rgn_first, win_rgn_start,
                  win_rgn_end, win_rgn_sched, win_rgn_desc[DESC_TAG_LSB +: TAG_W],
                  rgn_avg_d1, u_win.epoch_m, u_sbc.u_rgn.in_avg, rgn_mode_d1, rgn_thresh_d1);
      if (sbc_est_valid)
        $fdisplay(est_fd, "%0d %0d %0d %h %h %h %b %b %h", cycle, sbc_est_seq, sbc_est_tag,
                  sbc_est_max, sbc_est_isi, sbc_est_end, sbc_est_noisi, sbc_est_cfo_ok,
                  sbc_est_cfo_inc);
      if (win_push && win_sos)
        $fdisplay(win_fd, "%0d %0d %0d %0d %h %h %h %h %h", cycle,
                  win_desc[DESC_SEQ_LSB +: SEQ_W], win_desc[DESC_FRAME_LSB +: FRAME_W],
                  win_desc[DESC_SYM_LSB +: SYMIDX_W], time_d2, win_i, win_q,
                  win_desc[DESC_MOVE_LSB +: DESC_MOVE_W], win_desc[DESC_FLAG_LSB +: DESC_FLAG_W]);
      if (win_rpt_valid)
        $fdisplay(rpt_fd, "%0d %0d %0d %0d %h %h %b %h", cycle,
                  win_rpt_desc[DESC_SEQ_LSB +: SEQ_W], win_rpt_desc[DESC_FRAME_LSB +: FRAME_W],
                  win_rpt_desc[DESC_SYM_LSB +: SYMIDX_W], win_rpt_timing, win_rpt_spread,
                  win_rpt_demod, win_rpt_desc[DESC_FLAG_LSB +: DESC_FLAG_W]);
      if (acq_ref_valid)
        $fdisplay(ref_fd, "%0d %h %h %h %h %h", cycle, in_td_time, acq_ref_num, acq_ref_num_exp,
                  acq_ref_den, acq_ref_den_exp);
      if (seq_lock_acq)
        $fdisplay(ev_fd, "%0d lock %0d %h", cycle, seq_frame, in_td_time);
      if (seq_lock_lost)
        $fdisplay(ev_fd, "%0d lost %0d %h", cycle, seq_frame, in_td_time);
      if (seq_pre_miss)
        $fdisplay(ev_fd, "%0d miss %0d %h", cycle, seq_frame, in_td_time);
    end
  end

endmodule
