// =============================================================================
// vz_acq.v : preamble autocorrelation, plateau detection and coarse CFO
// =============================================================================

`include "vz_ports.vh"

/* verilator lint_off UNUSEDPARAM */
module vz_acq #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    input wire                    sbc_tap_valid,
    input wire [             1:0] sbc_tap_slot,
    input wire [  `VZ_TIME_W-1:0] sbc_tap_time,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_cur_i,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_cur_q,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_half_i,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_half_q,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_full_i,
    input wire [`VZ_SAMPLE_W-1:0] sbc_tap_full_q,

    input wire                 seq_search,
    input wire                 seq_search_start,
    // only N and L of the configuration and descriptor are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VZ_CFG_W-1:0] reg_act_cfg,
    input wire [         15:0] reg_acq_thresh,
    input wire [         11:0] reg_acq_plateau,
    input wire [          3:0] reg_dc_shift,
    input wire                 in_dc_hold,

    input wire                  win_rgn_valid,
    input wire [`VZ_TIME_W-1:0] win_rgn_sched,
    input wire [`VZ_DESC_W-1:0] win_rgn_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                  acq_found,
    output wire [`VZ_TIME_W-1:0] acq_pre_time,
    output wire [ `VZ_NCO_W-1:0] acq_cfo_inc,
    output wire                  acq_chk_valid,
    output wire                  acq_chk_ok,
    output wire                  acq_ref_valid,
    output wire [          15:0] acq_ref_num,
    output wire [           7:0] acq_ref_num_exp,
    output wire [          15:0] acq_ref_den,
    output wire [           7:0] acq_ref_den_exp,
    output wire [ 4*NUM_ANT-1:0] acq_ref_shift
);

  // The shared includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  `include "vz_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam PM_W = 18;  // normalized P mantissa, signed
  localparam SUM_W = 46;  // exact window sums
  localparam DC_SUM_W = 30;  // sample sums of the DC share
  localparam CSUM_W = 32;  // CFO sum over a run
  localparam FILL_W = LOG2_NMAX;
  localparam CLR_GUARD = 8;

  // ===========================================================================
  // Configuration in force
  // ===========================================================================
  wire [ NCODE_W-1:0] act_ncode;
  wire [ LCODE_W-1:0] act_lcode;
  wire [SYMIDX_W-1:0] desc_sym;
  wire [ NCODE_W-1:0] desc_ncode;
  wire [ LCODE_W-1:0] desc_lcode;
  wire [ BCODE_W-1:0] desc_bcode;

  assign act_ncode  = reg_act_cfg[CFG_N_LSB+:NCODE_W];
  assign act_lcode  = reg_act_cfg[CFG_L_LSB+:LCODE_W];
  assign desc_sym   = win_rgn_desc[DESC_SYM_LSB+:SYMIDX_W];
  assign desc_ncode = win_rgn_desc[DESC_N_LSB+:NCODE_W];
  assign desc_lcode = win_rgn_desc[DESC_L_LSB+:LCODE_W];
  assign desc_bcode = win_rgn_desc[DESC_B_LSB+:BCODE_W];

  reg  [NCODE_W-1:0] ncode_q;
  reg  [NCODE_W-1:0] act_prev_q;
  reg                restart_pending_q;
  reg                restart_timed_q;
  reg  [        3:0] restart_count_q;
  reg  [ TIME_W-1:0] restart_time_q;
  reg  [NCODE_W-1:0] restart_ncode_q;
  reg  [ FILL_W-1:0] fill_q;
  reg                group_sub_q;
  reg                group_full_q;
  wire [ FILL_W-1:0] half_n;
  wire               group_start;
  wire               restart_reach;
  wire               restart_due;
  wire [ TIME_W-1:0] restart_diff;
  wire               pre_rgn;
  wire [ TIME_W-1:0] region_lead;
  wire [ TIME_W-1:0] region_restart;
  wire               search_change;
  wire               hold_search;
  wire               search_restart;

  assign half_n         = {{(FILL_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN - 1 + ncode_q);
  assign group_start    = sbc_tap_valid & (sbc_tap_slot == 2'd0);
  assign restart_diff   = sbc_tap_time - restart_time_q;
  assign restart_reach  = restart_timed_q ? ~restart_diff[TIME_W-1] : (restart_count_q == 4'd0);
  assign restart_due    = restart_pending_q & restart_reach;
  assign pre_rgn        = win_rgn_valid & (desc_sym == {SYMIDX_W{1'b0}});
  assign region_lead    = {{(TIME_W - 6) {1'b0}}, 6'd16} << desc_bcode;
  assign region_restart = win_rgn_sched - region_lead + CLR_GUARD;
  assign search_change  = seq_search & (act_ncode != act_prev_q);
  assign hold_search    = seq_search & in_dc_hold;
  assign search_restart = seq_search_start | hold_search;

  // A lag change restarts the sums CLR_GUARD groups after the taps switch,
  // so that no product of the old lag is ever added. In search the restart
  // counts groups and takes the active N; while tracking it waits for the
  // time base of the preamble region start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ncode_q           <= NCODE_1K;
      act_prev_q        <= NCODE_1K;
      restart_pending_q <= 1'b1;
      restart_timed_q   <= 1'b0;
      restart_count_q   <= CLR_GUARD[3:0];
      restart_time_q    <= {TIME_W{1'b0}};
      restart_ncode_q   <= NCODE_1K;
      fill_q            <= {FILL_W{1'b0}};
      group_sub_q       <= 1'b0;
      group_full_q      <= 1'b0;
    end else begin
      act_prev_q <= act_ncode;

      // group bookkeeping at its first slot
      if (group_start) begin
        if (restart_due) begin
          fill_q       <= {{(FILL_W - 1) {1'b0}}, 1'b1};
          group_sub_q  <= 1'b0;
          group_full_q <= 1'b0;
        end else if (fill_q != half_n) begin
          fill_q       <= fill_q + 1'b1;
          group_sub_q  <= 1'b0;
          group_full_q <= (fill_q + 1'b1 == half_n);
        end else begin
          group_sub_q  <= 1'b1;
          group_full_q <= 1'b1;
        end
      end

      // restart requests
      if (search_restart || search_change) begin
        restart_pending_q <= 1'b1;
        restart_timed_q   <= 1'b0;
        restart_count_q   <= CLR_GUARD[3:0];
        fill_q            <= {FILL_W{1'b0}};
      end else if (pre_rgn && !seq_search && desc_ncode != ncode_q) begin
        restart_pending_q <= 1'b1;
        restart_timed_q   <= 1'b1;
        restart_time_q    <= region_restart;
        restart_ncode_q   <= desc_ncode;
      end else if (group_start && restart_due) begin
        restart_pending_q <= 1'b0;
        ncode_q           <= restart_timed_q ? restart_ncode_q : act_ncode;
      end else if (group_start && restart_pending_q && !restart_timed_q) begin
        restart_count_q <= restart_count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Group flags
  // ===========================================================================
  wire first_slot;
  wire slot_clear;
  wire slot_sub;
  wire slot_full;

  // slot 0 decides for the whole group, later slots reuse the stored flags
  assign first_slot = (sbc_tap_slot == 2'd0);
  assign slot_clear = group_start & restart_due;
  assign slot_sub = first_slot ? (~restart_due & (fill_q == half_n)) : group_sub_q;
  assign slot_full  = first_slot ? (~restart_due & ((fill_q == half_n) | (fill_q + 1'b1 == half_n))) :
                                   group_full_q;

  // ===========================================================================
  // Window sums
  // ===========================================================================
  wire                     sum_valid;
  wire                     sum_full;
  wire        [TIME_W-1:0] sum_time;
  wire signed [ SUM_W-1:0] sum_re;
  wire signed [ SUM_W-1:0] sum_im;
  wire signed [ SUM_W-1:0] sum_cur;
  wire signed [ SUM_W-1:0] sum_half;
  wire signed [DC_SUM_W-1:0] sum_dc_cur_i;
  wire signed [DC_SUM_W-1:0] sum_dc_cur_q;
  wire signed [DC_SUM_W-1:0] sum_dc_half_i;
  wire signed [DC_SUM_W-1:0] sum_dc_half_q;
  wire                     ant_valid;
  wire        [       1:0] ant_slot;
  wire                     ant_full;
  wire        [TIME_W-1:0] ant_time;
  wire signed [ SUM_W-1:0] ant_re;
  wire signed [ SUM_W-1:0] ant_im;
  wire signed [ SUM_W-1:0] ant_cur;
  wire signed [ SUM_W-1:0] ant_half;
  wire signed [DC_SUM_W-1:0] ant_dc_cur_i;
  wire signed [DC_SUM_W-1:0] ant_dc_cur_q;
  wire signed [DC_SUM_W-1:0] ant_dc_half_i;
  wire signed [DC_SUM_W-1:0] ant_dc_half_q;

  vz_acq_sums #(
      .NUM_ANT(NUM_ANT)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .tap_valid (sbc_tap_valid),
      .tap_slot  (sbc_tap_slot),
      .tap_time  (sbc_tap_time),
      .tap_cur_i (sbc_tap_cur_i),
      .tap_cur_q (sbc_tap_cur_q),
      .tap_half_i(sbc_tap_half_i),
      .tap_half_q(sbc_tap_half_q),
      .tap_full_i(sbc_tap_full_i),
      .tap_full_q(sbc_tap_full_q),
      .tap_clear (slot_clear),
      .tap_sub   (slot_sub),
      .tap_full  (slot_full),
      .sum_valid (sum_valid),
      .sum_full  (sum_full),
      .sum_time  (sum_time),
      .sum_re    (sum_re),
      .sum_im    (sum_im),
      .sum_cur   (sum_cur),
      .sum_half  (sum_half),

      .sum_dc_cur_i (sum_dc_cur_i),
      .sum_dc_cur_q (sum_dc_cur_q),
      .sum_dc_half_i(sum_dc_half_i),
      .sum_dc_half_q(sum_dc_half_q),

      .ant_valid(ant_valid),
      .ant_slot (ant_slot),
      .ant_full (ant_full),
      .ant_time (ant_time),
      .ant_re   (ant_re),
      .ant_im   (ant_im),
      .ant_cur  (ant_cur),
      .ant_half (ant_half),

      .ant_dc_cur_i (ant_dc_cur_i),
      .ant_dc_cur_q (ant_dc_cur_q),
      .ant_dc_half_i(ant_dc_half_i),
      .ant_dc_half_q(ant_dc_half_q)
  );

  // ===========================================================================
  // Normalized threshold test
  // ===========================================================================
  wire                        metric_valid;
  wire                        metric_above;
  wire                        metric_full;
  wire        [   TIME_W-1:0] metric_time;
  wire signed [     PM_W-1:0] metric_re;
  wire signed [     PM_W-1:0] metric_im;
  wire        [REF_MAN_W-1:0] metric_num;
  wire signed [REF_EXP_W-1:0] metric_num_exp;
  wire        [REF_MAN_W-1:0] metric_den;
  wire signed [REF_EXP_W-1:0] metric_den_exp;

  // Without the DC removal no settling residual exists, and a static offset
  // common to the antennas would otherwise block acquisition.
  wire                 metric_dc_on;
  wire        [  11:0] metric_dc_man;
  wire signed [   6:0] metric_dc_exp;
  wire signed [   7:0] metric_p_exp;

  assign metric_dc_on = (reg_dc_shift != 4'd0);

  vz_acq_metric u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .sum_valid     (sum_valid),
      .sum_full      (sum_full),
      .sum_tag       (2'd0),
      .sum_time      (sum_time),
      .sum_re        (sum_re),
      .sum_im        (sum_im),
      .sum_cur       (sum_cur),
      .sum_half      (sum_half),
      .thresh        (reg_acq_thresh),
      .result_valid  (metric_valid),
      .result_above  (metric_above),
      .result_full   (metric_full),
      .result_time   (metric_time),
      .result_re     (metric_re),
      .result_im     (metric_im),
      .result_num    (metric_num),
      .result_num_exp(metric_num_exp),
      .result_den    (metric_den),
      .result_den_exp(metric_den_exp),

      .ncode        (ncode_q),
      .dc_on        (metric_dc_on),
      .sum_dc_cur_i (sum_dc_cur_i),
      .sum_dc_cur_q (sum_dc_cur_q),
      .sum_dc_half_i(sum_dc_half_i),
      .sum_dc_half_q(sum_dc_half_q),
      .result_dc_man(metric_dc_man),
      .result_dc_exp(metric_dc_exp),
      .result_p_exp (metric_p_exp),
      /* verilator lint_off PINCONNECTEMPTY */
      .result_tag   (),
      .result_rm    (),
      .result_shift (),
      .result_g     (),
      .result_g_exp ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Plateau runs
  // ===========================================================================
  wire                     run_first;
  wire                     run_take;
  wire                     run_long;
  wire                     run_done;
  wire        [TIME_W-1:0] run_start;
  wire        [TIME_W-1:0] run_end;
  wire signed [CSUM_W-1:0] run_re;
  wire signed [CSUM_W-1:0] run_im;
  wire signed [  PM_W-1:0] run_ref_re;
  wire signed [  PM_W-1:0] run_ref_im;
  wire                     run_ref_high;

  vz_acq_plateau #(
      .LOG2_NMAX(LOG2_NMAX)
  ) u_plateau (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_search      (seq_search),
      .seq_search_start(search_restart),
      .ncode           (ncode_q),
      .reg_acq_plateau (reg_acq_plateau),
      .metric_valid    (metric_valid),
      .metric_above    (metric_above),
      .metric_full     (metric_full),
      .metric_time     (metric_time),
      .metric_re       (metric_re),
      .metric_im       (metric_im),
      .run_first       (run_first),
      .run_take_out    (run_take),
      .run_long        (run_long),
      .run_done        (run_done),
      .run_start       (run_start),
      .run_end         (run_end),
      .run_re          (run_re),
      .run_im          (run_im)
  );

  // ===========================================================================
  // DC run test
  // ===========================================================================
  wire run_dc;

  vz_acq_dcrun u_dcrun (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (search_restart),
      .metric_valid (metric_valid),
      .metric_above (metric_above),
      .run_first    (run_first),
      .metric_dc_man(metric_dc_man),
      .metric_dc_exp(metric_dc_exp),
      .metric_num   (metric_num),
      .metric_p_exp (metric_p_exp),
      .run_dc       (run_dc)
  );

  // ===========================================================================
  // Preamble check while tracking
  // ===========================================================================
  wire chk_arm;
  wire chk_take;
  wire chk_confirm;
  wire chk_open;
  wire [TIME_W-1:0] chk_low;
  wire [TIME_W-1:0] chk_high;

  vz_acq_check u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_search      (seq_search),
      .seq_search_start(seq_search_start),
      .pre_rgn         (pre_rgn),
      .pre_sched       (win_rgn_sched),
      .pre_ncode       (desc_ncode),
      .pre_lcode       (desc_lcode),
      .metric_valid    (metric_valid),
      .metric_above    (metric_above),
      .metric_time     (metric_time),
      .run_long        (run_long),
      .chk_arm         (chk_arm),
      .chk_take        (chk_take),
      .chk_confirm     (chk_confirm),
      .chk_valid       (acq_chk_valid),
      .chk_ok          (acq_chk_ok),
      .chk_open        (chk_open),
      .chk_low         (chk_low),
      .chk_high        (chk_high)
  );

  // ===========================================================================
  // Preamble time and coarse CFO
  // ===========================================================================
  wire cfo_launch;
  wire cfo_found;
  wire                     sel_done;
  wire        [TIME_W-1:0] sel_start;
  wire        [TIME_W-1:0] sel_end;
  wire signed [CSUM_W-1:0] sel_re;
  wire signed [CSUM_W-1:0] sel_im;
  wire signed [  PM_W-1:0] sel_ref_re;
  wire signed [  PM_W-1:0] sel_ref_im;
  wire                     sel_ref_high;

  // A result that completes during the DC hold is dropped, with its reference.
  wire cfo_search;

  assign cfo_search = seq_search & ~in_dc_hold;

  vz_acq_cfo u_cfo (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_search  (cfo_search),
      .ncode       (ncode_q),
      .act_lcode   (act_lcode),
      .run_done    (sel_done),
      .run_start   (sel_start),
      .run_end     (sel_end),
      .run_re      (sel_re),
      .run_im      (sel_im),
      .run_ref_re  (sel_ref_re),
      .run_ref_im  (sel_ref_im),
      .run_ref_high(sel_ref_high),
      .cfo_launch  (cfo_launch),
      .cfo_found   (cfo_found),
      .acq_found   (acq_found),
      .acq_pre_time(acq_pre_time),
      .acq_cfo_inc (acq_cfo_inc)
  );

  // ===========================================================================
  // Plateau reference
  // ===========================================================================
  wire [47:0] run_pair;
  wire [47:0] chk_pair;

  vz_acq_ref u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .metric_valid  (metric_valid),
      .metric_above  (metric_above),
      .metric_re     (metric_re),
      .metric_im     (metric_im),
      .metric_num    (metric_num),
      .metric_num_exp(metric_num_exp),
      .metric_den    (metric_den),
      .metric_den_exp(metric_den_exp),
      .run_first     (run_first),
      .chk_arm       (chk_arm),
      .chk_take      (chk_take),
      .run_ref_re    (run_ref_re),
      .run_ref_im    (run_ref_im),
      .run_ref_high  (run_ref_high),
      .run_pair      (run_pair),
      .chk_pair      (chk_pair)
  );

  // ===========================================================================
  // Threshold test, runs and best groups of each antenna
  // ===========================================================================
  wire                        ant_res_valid;
  wire                        ant_res_above;
  wire                        ant_res_full;
  wire        [   TIME_W-1:0] ant_res_time;
  wire signed [     PM_W-1:0] ant_res_re;
  wire signed [     PM_W-1:0] ant_res_im;
  wire        [REF_MAN_W-1:0] ant_res_num;
  wire signed [REF_EXP_W-1:0] ant_res_num_exp;
  wire        [REF_MAN_W-1:0] ant_res_den;
  wire signed [REF_EXP_W-1:0] ant_res_den_exp;
  wire        [          1:0] ant_res_tag;
  wire        [         16:0] ant_res_rm;
  wire        [          4:0] ant_res_shift;
  wire        [         15:0] ant_res_g;
  wire signed [          7:0] ant_res_g_exp;
  wire        [         11:0] ant_res_dc_man;
  wire signed [          6:0] ant_res_dc_exp;
  wire signed [          7:0] ant_res_p_exp;

  // only the threshold test and the pair of each antenna are used
  /* verilator lint_off PINCONNECTEMPTY */
  vz_acq_metric u_ant_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .sum_valid     (ant_valid),
      .sum_full      (ant_full),
      .sum_tag       (ant_slot),
      .sum_time      (ant_time),
      .sum_re        (ant_re),
      .sum_im        (ant_im),
      .sum_cur       (ant_cur),
      .sum_half      (ant_half),
      .thresh        (reg_acq_thresh),
      .result_valid  (ant_res_valid),
      .result_above  (ant_res_above),
      .result_full   (ant_res_full),
      .result_time   (ant_res_time),
      .result_re     (ant_res_re),
      .result_im     (ant_res_im),
      .result_num    (ant_res_num),
      .result_num_exp(ant_res_num_exp),
      .result_den    (ant_res_den),
      .result_den_exp(ant_res_den_exp),
      .ncode         (ncode_q),
      .dc_on         (metric_dc_on),
      .sum_dc_cur_i  (ant_dc_cur_i),
      .sum_dc_cur_q  (ant_dc_cur_q),
      .sum_dc_half_i (ant_dc_half_i),
      .sum_dc_half_q (ant_dc_half_q),
      .result_dc_man (ant_res_dc_man),
      .result_dc_exp (ant_res_dc_exp),
      .result_p_exp  (ant_res_p_exp),
      .result_tag    (ant_res_tag),
      .result_rm     (ant_res_rm),
      .result_shift  (ant_res_shift),
      .result_g      (ant_res_g),
      .result_g_exp  (ant_res_g_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire        [          1:0] rd_ant;
  wire                        rd_energy;
  wire                        rd_has;
  wire                        rd_own_has;
  wire        [         47:0] rd_own_pair;
  wire signed [     PM_W-1:0] rd_own_re;
  wire signed [     PM_W-1:0] rd_own_im;
  wire                        rd_active;
  wire        [LOG2_NMAX+1:0] rd_len;
  wire        [   TIME_W-1:0] rd_start;
  wire        [   TIME_W-1:0] rd_end;
  wire signed [   CSUM_W-1:0] rd_sum_re;
  wire signed [   CSUM_W-1:0] rd_sum_im;
  wire        [         47:0] rd_pair;
  wire signed [     PM_W-1:0] rd_re;
  wire signed [     PM_W-1:0] rd_im;
  wire        [         16:0] rd_rm;
  wire        [          4:0] rd_shift;
  wire                        rd_chk_has;
  wire        [         47:0] rd_chk_pair;
  wire signed [     PM_W-1:0] rd_chk_re;
  wire signed [     PM_W-1:0] rd_chk_im;
  wire        [         16:0] rd_chk_rm;
  wire        [          4:0] rd_chk_shift;
  wire        [         23:0] rd_g;
  wire        [         42:0] rd_dc;
  wire        [         23:0] rd_chk_g;
  wire        [         42:0] rd_chk_dc;

  vz_acq_ant #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_ant (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_search      (seq_search),
      .seq_search_start(search_restart),
      .ncode           (ncode_q),
      .res_valid       (ant_res_valid),
      .res_ant         (ant_res_tag),
      .res_above       (ant_res_above),
      .res_full        (ant_res_full),
      .res_time        (ant_res_time),
      .res_re          (ant_res_re),
      .res_im          (ant_res_im),
      .res_num         (ant_res_num),
      .res_num_exp     (ant_res_num_exp),
      .res_den         (ant_res_den),
      .res_den_exp     (ant_res_den_exp),
      .res_rm          (ant_res_rm),
      .res_shift       (ant_res_shift),
      .res_g           (ant_res_g),
      .res_g_exp       (ant_res_g_exp),
      .res_dc_man      (ant_res_dc_man),
      .res_dc_exp      (ant_res_dc_exp),
      .res_p_exp       (ant_res_p_exp),
      .rel_valid       (metric_valid),
      .rel_take        (run_take),
      .rel_first       (run_take & run_first),
      .chk_arm         (chk_arm),
      .chk_open        (chk_open),
      .chk_low         (chk_low),
      .chk_high        (chk_high),
      .rd_ant          (rd_ant),
      .rd_energy       (rd_energy),
      .rd_has          (rd_has),
      .rd_own_has      (rd_own_has),
      .rd_own_pair     (rd_own_pair),
      .rd_own_re       (rd_own_re),
      .rd_own_im       (rd_own_im),
      .rd_active       (rd_active),
      .rd_len          (rd_len),
      .rd_start        (rd_start),
      .rd_end          (rd_end),
      .rd_sum_re       (rd_sum_re),
      .rd_sum_im       (rd_sum_im),
      .rd_pair         (rd_pair),
      .rd_re           (rd_re),
      .rd_im           (rd_im),
      .rd_rm           (rd_rm),
      .rd_shift        (rd_shift),
      .rd_g            (rd_g),
      .rd_dc           (rd_dc),
      .rd_chk_has      (rd_chk_has),
      .rd_chk_pair     (rd_chk_pair),
      .rd_chk_re       (rd_chk_re),
      .rd_chk_im       (rd_chk_im),
      .rd_chk_rm       (rd_chk_rm),
      .rd_chk_shift    (rd_chk_shift),
      .rd_chk_g        (rd_chk_g),
      .rd_chk_dc       (rd_chk_dc)
  );

  // ===========================================================================
  // Shift vector, lead antenna and the values of a result
  // ===========================================================================
  vz_acq_wvec #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_wvec (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_search     (seq_search),
      .search_restart (search_restart),
      .ncode          (ncode_q),
      .act_bcode      (reg_act_cfg[CFG_B_LSB+:BCODE_W]),
      .reg_acq_plateau(reg_acq_plateau),
      .run_done       (run_done),
      .run_dc         (run_dc),
      .run_start      (run_start),
      .run_end        (run_end),
      .run_re         (run_re),
      .run_im         (run_im),
      .run_ref_re     (run_ref_re),
      .run_ref_im     (run_ref_im),
      .run_ref_high   (run_ref_high),
      .run_pair       (run_pair),
      .chk_confirm    (chk_confirm),
      .chk_pair       (chk_pair),
      .metric_valid   (metric_valid),
      .metric_time    (metric_time),
      .rd_ant         (rd_ant),
      .rd_energy      (rd_energy),
      .rd_has         (rd_has),
      .rd_own_has     (rd_own_has),
      .rd_own_pair    (rd_own_pair),
      .rd_own_re      (rd_own_re),
      .rd_own_im      (rd_own_im),
      .rd_active      (rd_active),
      .rd_len         (rd_len),
      .rd_start       (rd_start),
      .rd_end         (rd_end),
      .rd_sum_re      (rd_sum_re),
      .rd_sum_im      (rd_sum_im),
      .rd_pair        (rd_pair),
      .rd_re          (rd_re),
      .rd_im          (rd_im),
      .rd_rm          (rd_rm),
      .rd_shift       (rd_shift),
      .rd_g           (rd_g),
      .rd_dc          (rd_dc),
      .rd_chk_has     (rd_chk_has),
      .rd_chk_pair    (rd_chk_pair),
      .rd_chk_re      (rd_chk_re),
      .rd_chk_im      (rd_chk_im),
      .rd_chk_rm      (rd_chk_rm),
      .rd_chk_shift   (rd_chk_shift),
      .rd_chk_g       (rd_chk_g),
      .rd_chk_dc      (rd_chk_dc),
      .sel_done       (sel_done),
      .sel_start      (sel_start),
      .sel_end        (sel_end),
      .sel_re         (sel_re),
      .sel_im         (sel_im),
      .sel_ref_re     (sel_ref_re),
      .sel_ref_im     (sel_ref_im),
      .sel_ref_high   (sel_ref_high),
      .cfo_launch     (cfo_launch),
      .cfo_found      (cfo_found),
      .ref_valid      (acq_ref_valid),
      .ref_num        (acq_ref_num),
      .ref_num_exp    (acq_ref_num_exp),
      .ref_den        (acq_ref_den),
      .ref_den_exp    (acq_ref_den_exp),
      .ref_shift      (acq_ref_shift)
  );

endmodule
