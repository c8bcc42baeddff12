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

    input wire                  win_rgn_valid,
    input wire [`VZ_TIME_W-1:0] win_rgn_sched,
    input wire [`VZ_DESC_W-1:0] win_rgn_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                  acq_found,
    output wire [`VZ_TIME_W-1:0] acq_pre_time,
    output wire [ `VZ_NCO_W-1:0] acq_cfo_inc,
    output wire                  acq_chk_valid,
    output wire                  acq_chk_ok
);

  // The shared includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  `include "vz_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam PROD_W = 2 * SAMPLE_W;  // one 16x16 product
  localparam PAIR_W = PROD_W + 1;  // sum of two products
  localparam DELTA_W = PAIR_W + 1;  // entering minus leaving
  localparam SUM_W = 46;  // exact window sums
  localparam SHIFT_W = 5;
  localparam PM_W = 18;  // normalized P mantissa, signed
  localparam RUN_W = LOG2_NMAX + 2;
  localparam CSUM_W = 32;  // CFO sum over a run
  localparam CIN_W = 18;  // CORDIC input
  localparam ANGLE_W = 16;
  localparam FILL_W = LOG2_NMAX;
  localparam CLR_GUARD = 8;
  localparam CHK_SHIFT = ACQ_ERR_SHIFT;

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

  function [TIME_W-1:0] n_of;
    input [NCODE_W-1:0] code;
    begin
      n_of = {{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + code);
    end
  endfunction

  reg  [NCODE_W-1:0] ncode_q;
  reg  [NCODE_W-1:0] act_prev_q;
  reg                rs_pend_q;
  reg                rs_timed_q;
  reg  [        3:0] rs_count_q;
  reg  [ TIME_W-1:0] rs_time_q;
  reg  [NCODE_W-1:0] rs_ncode_q;
  reg  [ FILL_W-1:0] fill_q;
  reg                grp_sub_q;
  reg                grp_full_q;
  wire [ FILL_W-1:0] half_n;
  wire               grp_start;
  wire               rs_due;
  wire [ TIME_W-1:0] rs_diff;
  wire               pre_rgn;
  wire [ TIME_W-1:0] rgn_restart;
  wire               search_change;

  assign half_n        = {{(FILL_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN - 1 + ncode_q);
  assign grp_start     = sbc_tap_valid & (sbc_tap_slot == 2'd0);
  assign rs_diff       = sbc_tap_time - rs_time_q;
  assign rs_due        = rs_pend_q & (rs_timed_q ? ~rs_diff[TIME_W-1] : (rs_count_q == 4'd0));
  assign pre_rgn       = win_rgn_valid & (desc_sym == {SYMIDX_W{1'b0}});
  assign rgn_restart   = win_rgn_sched - ({{(TIME_W - 6) {1'b0}}, 6'd16} << desc_bcode) + CLR_GUARD;
  assign search_change = seq_search & (act_ncode != act_prev_q);

  // A lag change restarts the sums CLR_GUARD groups after the taps switch,
  // so that no product of the old lag is ever added. In search the restart
  // counts groups and takes the active N; while tracking it waits for the
  // time base of the preamble region start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ncode_q    <= NCODE_1K;
      act_prev_q <= NCODE_1K;
      rs_pend_q  <= 1'b1;
      rs_timed_q <= 1'b0;
      rs_count_q <= CLR_GUARD[3:0];
      rs_time_q  <= {TIME_W{1'b0}};
      rs_ncode_q <= NCODE_1K;
      fill_q     <= {FILL_W{1'b0}};
      grp_sub_q  <= 1'b0;
      grp_full_q <= 1'b0;
    end else begin
      act_prev_q <= act_ncode;

      // group bookkeeping at its first slot
      if (grp_start) begin
        if (rs_due) begin
          fill_q     <= {{(FILL_W - 1) {1'b0}}, 1'b1};
          grp_sub_q  <= 1'b0;
          grp_full_q <= 1'b0;
        end else if (fill_q != half_n) begin
          fill_q     <= fill_q + 1'b1;
          grp_sub_q  <= 1'b0;
          grp_full_q <= (fill_q + 1'b1 == half_n);
        end else begin
          grp_sub_q  <= 1'b1;
          grp_full_q <= 1'b1;
        end
      end

      // restart requests
      if (seq_search_start || search_change) begin
        rs_pend_q  <= 1'b1;
        rs_timed_q <= 1'b0;
        rs_count_q <= CLR_GUARD[3:0];
        fill_q     <= {FILL_W{1'b0}};
      end else if (pre_rgn && !seq_search && desc_ncode != ncode_q) begin
        rs_pend_q  <= 1'b1;
        rs_timed_q <= 1'b1;
        rs_time_q  <= rgn_restart;
        rs_ncode_q <= desc_ncode;
      end else if (grp_start && rs_due) begin
        rs_pend_q <= 1'b0;
        ncode_q   <= rs_timed_q ? rs_ncode_q : act_ncode;
      end else if (grp_start && rs_pend_q && !rs_timed_q) begin
        rs_count_q <= rs_count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // A0: tap register
  // ===========================================================================
  reg                       a0_valid;
  reg                       a0_clear;
  reg                       a0_sub;
  reg                       a0_end;
  reg                       a0_full;
  reg        [  TIME_W-1:0] a0_time;
  reg signed [SAMPLE_W-1:0] a0_ci;
  reg signed [SAMPLE_W-1:0] a0_cq;
  reg signed [SAMPLE_W-1:0] a0_hi;
  reg signed [SAMPLE_W-1:0] a0_hq;
  reg signed [SAMPLE_W-1:0] a0_fi;
  reg signed [SAMPLE_W-1:0] a0_fq;
  wire                      first_slot;
  wire                      slot_clear;
  wire                      slot_sub;
  wire                      slot_full;

  // slot 0 decides for the whole group, later slots reuse the stored flags
  assign first_slot = (sbc_tap_slot == 2'd0);
  assign slot_clear = grp_start & rs_due;
  assign slot_sub = first_slot ? (~rs_due & (fill_q == half_n)) : grp_sub_q;
  assign slot_full  = first_slot ? (~rs_due & ((fill_q == half_n) | (fill_q + 1'b1 == half_n))) :
                                   grp_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid <= 1'b0;
      a0_end   <= 1'b0;
    end else begin
      a0_valid <= sbc_tap_valid;
      a0_end   <= sbc_tap_valid & ({1'b0, sbc_tap_slot} == NUM_ANT[2:0] - 1'b1);
    end
  end

  always @(posedge clk) begin
    a0_clear <= slot_clear;
    a0_sub   <= slot_sub;
    a0_full  <= slot_full;
    a0_time  <= sbc_tap_time;
    a0_ci    <= sbc_tap_cur_i;
    a0_cq    <= sbc_tap_cur_q;
    a0_hi    <= sbc_tap_half_i;
    a0_hq    <= sbc_tap_half_q;
    a0_fi    <= sbc_tap_full_i;
    a0_fq    <= sbc_tap_full_q;
  end

  // ===========================================================================
  // A1: products
  // ===========================================================================
  reg                     a1_valid;
  reg                     a1_clear;
  reg                     a1_sub;
  reg                     a1_end;
  reg                     a1_full;
  reg        [TIME_W-1:0] a1_time;
  reg signed [PROD_W-1:0] a1_ci_hi;
  reg signed [PROD_W-1:0] a1_cq_hq;
  reg signed [PROD_W-1:0] a1_cq_hi;
  reg signed [PROD_W-1:0] a1_ci_hq;
  reg signed [PROD_W-1:0] a1_hi_fi;
  reg signed [PROD_W-1:0] a1_hq_fq;
  reg signed [PROD_W-1:0] a1_hq_fi;
  reg signed [PROD_W-1:0] a1_hi_fq;
  reg signed [PROD_W-1:0] a1_ci_ci;
  reg signed [PROD_W-1:0] a1_cq_cq;
  reg signed [PROD_W-1:0] a1_hi_hi;
  reg signed [PROD_W-1:0] a1_hq_hq;
  reg signed [PROD_W-1:0] a1_fi_fi;
  reg signed [PROD_W-1:0] a1_fq_fq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a1_end   <= 1'b0;
    end else begin
      a1_valid <= a0_valid;
      a1_end   <= a0_end;
    end
  end

  always @(posedge clk) begin
    a1_clear <= a0_clear;
    a1_sub   <= a0_sub;
    a1_full  <= a0_full;
    a1_time  <= a0_time;
    a1_ci_hi <= a0_ci * a0_hi;
    a1_cq_hq <= a0_cq * a0_hq;
    a1_cq_hi <= a0_cq * a0_hi;
    a1_ci_hq <= a0_ci * a0_hq;
    a1_hi_fi <= a0_hi * a0_fi;
    a1_hq_fq <= a0_hq * a0_fq;
    a1_hq_fi <= a0_hq * a0_fi;
    a1_hi_fq <= a0_hi * a0_fq;
    a1_ci_ci <= a0_ci * a0_ci;
    a1_cq_cq <= a0_cq * a0_cq;
    a1_hi_hi <= a0_hi * a0_hi;
    a1_hq_hq <= a0_hq * a0_hq;
    a1_fi_fi <= a0_fi * a0_fi;
    a1_fq_fq <= a0_fq * a0_fq;
  end

  // ===========================================================================
  // A2: complex products and energies
  // ===========================================================================
  reg                      a2_valid;
  reg                      a2_clear;
  reg                      a2_sub;
  reg                      a2_end;
  reg                      a2_full;
  reg        [ TIME_W-1:0] a2_time;
  reg signed [DELTA_W-1:0] a2_new_re;

  function signed [DELTA_W-1:0] wide;
    input [PROD_W-1:0] value;
    begin
      wide = {{(DELTA_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  reg signed [DELTA_W-1:0] a2_new_im;
  reg signed [DELTA_W-1:0] a2_old_re;
  reg signed [DELTA_W-1:0] a2_old_im;
  reg signed [DELTA_W-1:0] a2_cur_e;
  reg signed [DELTA_W-1:0] a2_half_e;
  reg signed [DELTA_W-1:0] a2_full_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
      a2_end   <= 1'b0;
    end else begin
      a2_valid <= a1_valid;
      a2_end   <= a1_end;
    end
  end

  always @(posedge clk) begin
    a2_clear  <= a1_clear;
    a2_sub    <= a1_sub;
    a2_full   <= a1_full;
    a2_time   <= a1_time;
    a2_new_re <= wide(a1_ci_hi) + wide(a1_cq_hq);
    a2_new_im <= wide(a1_cq_hi) - wide(a1_ci_hq);
    a2_old_re <= wide(a1_hi_fi) + wide(a1_hq_fq);
    a2_old_im <= wide(a1_hq_fi) - wide(a1_hi_fq);
    a2_cur_e  <= wide(a1_ci_ci) + wide(a1_cq_cq);
    a2_half_e <= wide(a1_hi_hi) + wide(a1_hq_hq);
    a2_full_e <= wide(a1_fi_fi) + wide(a1_fq_fq);
  end

  // ===========================================================================
  // A3: entering minus leaving
  // ===========================================================================
  reg                      a3_valid;
  reg                      a3_clear;
  reg                      a3_end;
  reg                      a3_full;
  reg        [ TIME_W-1:0] a3_time;
  reg signed [DELTA_W-1:0] a3_d_re;
  reg signed [DELTA_W-1:0] a3_d_im;
  reg signed [DELTA_W-1:0] a3_d_cur;
  reg signed [DELTA_W-1:0] a3_d_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a3_valid <= 1'b0;
      a3_end   <= 1'b0;
    end else begin
      a3_valid <= a2_valid;
      a3_end   <= a2_end;
    end
  end

  always @(posedge clk) begin
    a3_clear  <= a2_clear;
    a3_full   <= a2_full;
    a3_time   <= a2_time;
    a3_d_re   <= a2_new_re - (a2_sub ? a2_old_re : {DELTA_W{1'b0}});
    a3_d_im   <= a2_new_im - (a2_sub ? a2_old_im : {DELTA_W{1'b0}});
    a3_d_cur  <= a2_cur_e - (a2_sub ? a2_half_e : {DELTA_W{1'b0}});
    a3_d_half <= a2_half_e - (a2_sub ? a2_full_e : {DELTA_W{1'b0}});
  end

  // ===========================================================================
  // A4: running sums
  // ===========================================================================
  reg signed [SUM_W-1:0] sum_re_q;
  reg signed [SUM_W-1:0] sum_im_q;
  reg signed [SUM_W-1:0] sum_cur_q;
  reg signed [SUM_W-1:0] sum_half_q;
  reg                    a4_group;

  function signed [SUM_W-1:0] to_sum;
    input [DELTA_W-1:0] value;
    begin
      to_sum = {{(SUM_W - DELTA_W) {value[DELTA_W-1]}}, value};
    end
  endfunction
  reg              a4_full;
  reg [TIME_W-1:0] a4_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q   <= {SUM_W{1'b0}};
      sum_im_q   <= {SUM_W{1'b0}};
      sum_cur_q  <= {SUM_W{1'b0}};
      sum_half_q <= {SUM_W{1'b0}};
      a4_group   <= 1'b0;
    end else begin
      if (a3_valid) begin
        sum_re_q   <= (a3_clear ? {SUM_W{1'b0}} : sum_re_q) + to_sum(a3_d_re);
        sum_im_q   <= (a3_clear ? {SUM_W{1'b0}} : sum_im_q) + to_sum(a3_d_im);
        sum_cur_q  <= (a3_clear ? {SUM_W{1'b0}} : sum_cur_q) + to_sum(a3_d_cur);
        sum_half_q <= (a3_clear ? {SUM_W{1'b0}} : sum_half_q) + to_sum(a3_d_half);
      end
      a4_group <= a3_valid & a3_end;
    end
  end

  always @(posedge clk) begin
    a4_full <= a3_full;
    a4_time <= a3_time;
  end

  // ===========================================================================
  // M1 to M8: normalized threshold test
  // ===========================================================================
  wire                     m8_valid;
  wire                     m8_above;
  wire        [TIME_W-1:0] m8_time;
  wire signed [  PM_W-1:0] m8_re;
  wire signed [  PM_W-1:0] m8_im;

  vz_acq_metric u_metric (
      .clk         (clk),
      .rst_n       (rst_n),
      .sum_valid   (a4_group),
      .sum_full    (a4_full),
      .sum_time    (a4_time),
      .sum_re      (sum_re_q),
      .sum_im      (sum_im_q),
      .sum_cur     (sum_cur_q),
      .sum_half    (sum_half_q),
      .thresh      (reg_acq_thresh),
      .result_valid(m8_valid),
      .result_above(m8_above),
      .result_time (m8_time),
      .result_re   (m8_re),
      .result_im   (m8_im)
  );

  // ===========================================================================
  // Plateau runs
  // ===========================================================================
  reg        [ RUN_W-1:0] run_q;
  reg        [TIME_W-1:0] run_start_q;
  reg        [TIME_W-1:0] run_end_q;
  reg signed [CSUM_W-1:0] run_re_q;
  reg signed [CSUM_W-1:0] run_im_q;
  reg                     fire_q;
  wire       [ RUN_W-1:0] run_max;
  wire       [ RUN_W-1:0] hold;
  wire       [ RUN_W-1:0] run_next;
  wire                    run_ok;

  assign run_max = {{(RUN_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + 1 + ncode_q);
  assign hold     = (reg_acq_plateau == 12'd0) ? {{(RUN_W - 1) {1'b0}}, 1'b1} :
                    {{(RUN_W - 12) {1'b0}}, reg_acq_plateau};
  assign run_next = (run_q > run_max) ? run_q : run_q + 1'b1;
  assign run_ok = (run_q >= hold) & (run_q <= run_max);

  // A run longer than 2N groups is no preamble and is never reported.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= {RUN_W{1'b0}};
      run_start_q <= {TIME_W{1'b0}};
      run_end_q   <= {TIME_W{1'b0}};
      run_re_q    <= {CSUM_W{1'b0}};
      run_im_q    <= {CSUM_W{1'b0}};
      fire_q      <= 1'b0;
    end else begin
      fire_q <= 1'b0;
      if (m8_valid) begin
        if (m8_above) begin
          if (run_q == {RUN_W{1'b0}}) begin
            run_start_q <= m8_time;
            run_re_q    <= {{(CSUM_W - PM_W) {m8_re[PM_W-1]}}, m8_re};
            run_im_q    <= {{(CSUM_W - PM_W) {m8_im[PM_W-1]}}, m8_im};
          end else if (run_q <= run_max) begin
            run_re_q <= run_re_q + {{(CSUM_W - PM_W) {m8_re[PM_W-1]}}, m8_re};
            run_im_q <= run_im_q + {{(CSUM_W - PM_W) {m8_im[PM_W-1]}}, m8_im};
          end
          run_q     <= run_next;
          run_end_q <= m8_time;
        end else begin
          fire_q <= run_ok & seq_search & ~seq_search_start;
          run_q  <= {RUN_W{1'b0}};
        end
      end
      if (seq_search_start) run_q <= {RUN_W{1'b0}};
    end
  end

  // ===========================================================================
  // Preamble check while tracking
  // ===========================================================================
  reg               chk_pend_q;
  reg               chk_ok_q;
  reg  [TIME_W-1:0] chk_lo_q;
  reg  [TIME_W-1:0] chk_hi_q;
  reg               chk_valid_q;
  reg               chk_result_q;
  reg               chk_load_q;
  reg  [TIME_W-1:0] chk_sched_q;
  reg  [TIME_W-1:0] chk_early_q;
  reg  [TIME_W-1:0] chk_late_q;
  wire [TIME_W-1:0] desc_n;
  wire [TIME_W-1:0] lo_diff;
  wire [TIME_W-1:0] hi_diff;
  wire              in_window;
  wire              past_window;

  assign desc_n      = n_of(desc_ncode);
  assign lo_diff     = m8_time - chk_lo_q;
  assign hi_diff     = chk_hi_q - m8_time;
  assign in_window   = ~lo_diff[TIME_W-1] & ~hi_diff[TIME_W-1];
  assign past_window = hi_diff[TIME_W-1];

  // the window bounds are formed over two cycles after the descriptor
  always @(posedge clk) begin
    if (pre_rgn) begin
      chk_sched_q <= win_rgn_sched;
      chk_early_q <= desc_n - 1'b1 - (desc_n >> CHK_SHIFT);
      chk_late_q  <= desc_n - 1'b1 + {{(TIME_W - LCODE_W - 3) {1'b0}}, desc_lcode, 3'b000} +
                     (desc_n >> CHK_SHIFT);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_load_q   <= 1'b0;
      chk_pend_q   <= 1'b0;
      chk_ok_q     <= 1'b0;
      chk_lo_q     <= {TIME_W{1'b0}};
      chk_hi_q     <= {TIME_W{1'b0}};
      chk_valid_q  <= 1'b0;
      chk_result_q <= 1'b0;
    end else begin
      chk_load_q  <= pre_rgn & ~seq_search;
      chk_valid_q <= 1'b0;
      if (seq_search_start | seq_search) begin
        chk_pend_q <= 1'b0;
      end else if (chk_load_q) begin
        chk_pend_q <= 1'b1;
        chk_ok_q   <= 1'b0;
        chk_lo_q   <= chk_sched_q + chk_early_q;
        chk_hi_q   <= chk_sched_q + chk_late_q;
      end else if (chk_pend_q && m8_valid) begin
        if (in_window && m8_above && run_next >= hold) chk_ok_q <= 1'b1;
        if (past_window) begin
          chk_pend_q   <= 1'b0;
          chk_valid_q  <= 1'b1;
          chk_result_q <= chk_ok_q;
        end
      end
    end
  end

  // ===========================================================================
  // Midpoint and CFO of a finished run
  // ===========================================================================
  reg                      e1_valid;
  reg        [ TIME_W-1:0] e1_start;
  reg        [ TIME_W-1:0] e1_span;
  reg        [ TIME_W-1:0] e1_offset;
  reg        [NCODE_W-1:0] e1_ncode;
  reg signed [ CSUM_W-1:0] e1_re;
  reg signed [ CSUM_W-1:0] e1_im;
  reg        [ CSUM_W-1:0] e1_mag;
  wire       [ CSUM_W-1:0] abs_re;
  wire       [ CSUM_W-1:0] abs_im;
  wire       [ TIME_W-1:0] n_force;

  assign abs_re  = run_re_q[CSUM_W-1] ? -run_re_q : run_re_q;
  assign abs_im  = run_im_q[CSUM_W-1] ? -run_im_q : run_im_q;
  assign n_force = n_of(ncode_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e1_valid <= 1'b0;
    else e1_valid <= fire_q;
  end

  // offset (N - 1) + L/2 from the midpoint back to the prefix start
  always @(posedge clk) begin
    e1_start  <= run_start_q;
    e1_span   <= run_end_q - run_start_q;
    e1_offset <= n_force - 1'b1 + {{(TIME_W - LCODE_W - 2) {1'b0}}, act_lcode, 2'b00};
    e1_ncode  <= ncode_q;
    e1_re     <= run_re_q;
    e1_im     <= run_im_q;
    e1_mag    <= abs_re | abs_im;
  end

  function [SHIFT_W-1:0] sum_shift;
    input [CSUM_W-1:0] value;
    integer b;
    begin
      sum_shift = {SHIFT_W{1'b0}};
      for (b = CIN_W - 2; b < CSUM_W; b = b + 1)
      if (value[b]) sum_shift = b[SHIFT_W-1:0] - (CIN_W[SHIFT_W-1:0] - 5'd2) + 1'b1;
    end
  endfunction

  reg                      e2_valid;
  reg        [ TIME_W-1:0] e2_mid;
  reg        [ TIME_W-1:0] e2_offset;
  reg        [NCODE_W-1:0] e2_ncode;
  reg signed [ CSUM_W-1:0] e2_re;
  reg signed [ CSUM_W-1:0] e2_im;
  reg        [SHIFT_W-1:0] e2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e2_valid <= 1'b0;
    else e2_valid <= e1_valid;
  end

  always @(posedge clk) begin
    e2_mid    <= e1_start + (e1_span >> 1);
    e2_offset <= e1_offset;
    e2_ncode  <= e1_ncode;
    e2_re     <= e1_re;
    e2_im     <= e1_im;
    e2_shift  <= sum_shift(e1_mag);
  end

  reg                       e3_valid;
  reg         [ TIME_W-1:0] e3_pre;
  reg         [NCODE_W-1:0] e3_ncode;
  reg         [  CIN_W-1:0] e3_x;
  reg         [  CIN_W-1:0] e3_y;
  // the shift leaves the value inside the CORDIC input width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ CSUM_W-1:0] e2_re_norm;
  wire signed [ CSUM_W-1:0] e2_im_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign e2_re_norm = e2_re >>> e2_shift;
  assign e2_im_norm = e2_im >>> e2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e3_valid <= 1'b0;
    else e3_valid <= e2_valid;
  end

  always @(posedge clk) begin
    e3_pre   <= e2_mid - e2_offset;
    e3_ncode <= e2_ncode;
    e3_x     <= e2_re_norm[CIN_W-1:0];
    e3_y     <= e2_im_norm[CIN_W-1:0];
  end

  // The result registers hold one run in flight; a run that ends while the
  // CORDIC is busy is dropped, which needs runs shorter than five groups.
  reg  [        4:0] busy_q;
  reg  [ TIME_W-1:0] hold_pre_q;
  reg  [NCODE_W-1:0] hold_ncode_q;
  wire               cfo_valid;
  // only the angle of the vectoring result is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  CIN_W-1:0] cfo_x;
  wire [  CIN_W-1:0] cfo_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] cfo_angle;
  wire               launch;

  assign launch = e3_valid & (busy_q == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 5'd0;
      hold_pre_q   <= {TIME_W{1'b0}};
      hold_ncode_q <= {NCODE_W{1'b0}};
    end else begin
      if (launch) begin
        busy_q       <= 5'd20;
        hold_pre_q   <= e3_pre;
        hold_ncode_q <= e3_ncode;
      end else if (busy_q != 5'd0) begin
        busy_q <= busy_q - 1'b1;
      end
    end
  end

  vz_cordic #(
      .IN_W   (CIN_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (16)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_rotate(1'b0),
      .in_x     (e3_x),
      .in_y     (e3_y),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_valid(cfo_valid),
      .out_x    (cfo_x),
      .out_y    (cfo_y),
      .out_angle(cfo_angle)
  );

  // angle pi*eps to eps * 2^32 / N
  reg               found_q;
  reg  [TIME_W-1:0] pre_time_q;
  reg  [ NCO_W-1:0] cfo_inc_q;
  wire [ NCO_W-1:0] angle_ext;

  assign angle_ext = {{(NCO_W - ANGLE_W) {cfo_angle[ANGLE_W-1]}}, cfo_angle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q    <= 1'b0;
      pre_time_q <= {TIME_W{1'b0}};
      cfo_inc_q  <= {NCO_W{1'b0}};
    end else begin
      found_q <= cfo_valid & seq_search;
      if (cfo_valid) begin
        pre_time_q <= hold_pre_q;
        cfo_inc_q  <= angle_ext << (5'd9 - {2'b00, hold_ncode_q});
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign acq_found     = found_q;
  assign acq_pre_time  = pre_time_q;
  assign acq_cfo_inc   = cfo_inc_q;
  assign acq_chk_valid = chk_valid_q;
  assign acq_chk_ok    = chk_result_q;

endmodule
