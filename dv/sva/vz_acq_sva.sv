// =============================================================================
// vz_acq_sva.sv : bound checks for the acquisition
// =============================================================================

module vz_acq_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        seq_search,
  input wire        in_dc_hold,
  input wire        restart_pending_q,
  input wire        acq_found,
  input wire        acq_chk_valid,
  input wire        acq_chk_ok,
  input wire        acq_ref_valid,
  input wire [15:0] acq_ref_num,
  input wire [7:0]  acq_ref_num_exp,
  input wire [15:0] acq_ref_den,
  input wire [7:0]  acq_ref_den_exp,
  input wire [15:0] acq_ref_shift,
  input wire [11:0] fill_q,
  input wire [11:0] half_n,
  input wire        chk_arm,
  input wire        chk_confirm,
  input wire        chk_empty_q
);

  // check events are exclusive, and a confirmed window holds a pair
  a_chk_confirm_arm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !(chk_arm && chk_confirm));
  a_chk_pair: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    chk_confirm |-> !chk_empty_q);

  // found only in search, never two results back to back
  a_found_search: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_found |-> $past(seq_search));
  a_found_pulse: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_found |=> !acq_found);
  a_chk_track: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_chk_valid |-> !$past(seq_search));

  // DC hold: no preamble, sums held in restart while searching
  a_hold_no_found: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_dc_hold |=> !acq_found);
  a_hold_restart: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (in_dc_hold && seq_search) |=> (restart_pending_q && fill_q == 12'd0));

  // fill never passes N/2
  a_fill_bound: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fill_q <= half_n);

  // reference with every found preamble, and 21 cycles after a confirmed
  // check unless the lock ends in between
  a_ref_found: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_found |-> acq_ref_valid);
  a_ref_event: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid |-> (acq_found | $past(acq_chk_valid & acq_chk_ok, 21)));
  a_ref_check: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (acq_chk_valid && acq_chk_ok) ##1 !seq_search [*20] |=> acq_ref_valid);
  a_ref_hold: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !acq_ref_valid |-> $stable({acq_ref_num, acq_ref_num_exp, acq_ref_den, acq_ref_den_exp,
                               acq_ref_shift}));

  // normalized mantissas: the numerator may be zero, the denominator never
  a_ref_num_norm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid |-> (acq_ref_num[15] || (acq_ref_num == 16'd0 && acq_ref_num_exp == 8'd0)));
  a_ref_den_norm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid |-> acq_ref_den[15]);
  a_ref_num_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid |-> ($signed(acq_ref_num_exp) >= -15 && $signed(acq_ref_num_exp) <= 21));
  a_ref_den_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid |-> ($signed(acq_ref_den_exp) >= -15 && $signed(acq_ref_den_exp) <= 18));

endmodule

module vz_acq_metric_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        m7_valid,
  input wire        m7_above,
  input wire [15:0] m7_num,
  input wire [7:0]  m7_num_exp,
  input wire [15:0] m7_den,
  input wire [11:0] m7_dc_man,
  input wire [6:0]  m7_dc_exp,
  input wire [7:0]  m7_p_exp
);

  // an above group carries a normalized pair
  a_pair_num: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    m7_valid && m7_above |-> (m7_num[15] || (m7_num == 16'd0 && m7_num_exp == 8'd0)));
  a_pair_den: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    m7_valid && m7_above |-> m7_den[15]);

  // DC terms: normalized X, exponents in range
  a_dc_norm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    m7_valid && m7_above |-> (m7_dc_man[11] || (m7_dc_man == 12'd0 && m7_dc_exp == 7'd0)));
  a_dc_exp_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    m7_valid && m7_above |-> ($signed(m7_dc_exp) >= -11 && $signed(m7_dc_exp) <= 42));
  a_p_exp_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    m7_valid && m7_above && m7_num != 16'd0 |-> ($signed(m7_p_exp) >= -15 && $signed(m7_p_exp) <= 79));

endmodule

module vz_acq_dcrun_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        restart,
  input wire        take,
  input wire        run_first,
  input wire [11:0] metric_dc_man,
  input wire [15:0] metric_num,
  input wire [11:0] x_man_q,
  input wire [15:0] y_man_q,
  input wire        run_dc_q
);

  // maxima cleared by a restart, loaded by a run's first group
  a_restart_clear: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    restart |=> (x_man_q == 12'd0 && y_man_q == 16'd0));
  a_first_load: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !restart && take && run_first |=> (x_man_q == $past(metric_dc_man) && y_man_q == $past(metric_num)));

  // held maxima stay normalized
  a_x_norm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    x_man_q[11] || x_man_q == 12'd0);
  a_y_norm: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    y_man_q[15] || y_man_q == 16'd0);

  // a zero maximum never marks the run
  a_zero_clean: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (x_man_q == 12'd0 || y_man_q == 16'd0) |=> ##1 !run_dc_q);

endmodule

module vz_acq_ref_sva (
  input wire clk,
  input wire rst_n,
  input wire metric_valid,
  input wire chk_arm,
  input wire chk_take
);

  // the best pair settles within the two cycles between groups
  a_group_gap: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    metric_valid |=> !metric_valid);

  // check events are exclusive
  a_chk_exclusive: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !(chk_arm && chk_take));

endmodule

module vz_acq_sums_sva #(
  parameter NUM_ANT = 4
) (
  input wire        clk,
  input wire        rst_n,
  input wire        a3_valid,
  input wire        a3_clear,
  input wire        sum_valid,
  input wire [45:0] sum_re,
  input wire [45:0] sum_im,
  input wire [45:0] sum_cur,
  input wire [45:0] sum_half,
  input wire        ant_valid,
  input wire [1:0]  ant_slot,
  input wire [45:0] ant_re,
  input wire [45:0] ant_im,
  input wire [45:0] ant_cur,
  input wire [45:0] ant_half
);

  // a clear only starts a group
  a_clear_valid: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    a3_clear |-> a3_valid);

  // the sums of the antennas add up to the sums of the group
  reg  [45:0] last_re  [0:3];
  reg  [45:0] last_im  [0:3];
  reg  [45:0] last_cur [0:3];
  reg  [45:0] last_half[0:3];
  reg  [45:0] rest_re;
  reg  [45:0] rest_im;
  reg  [45:0] rest_cur;
  reg  [45:0] rest_half;
  integer     k;

  always @(*) begin
    rest_re   = 46'd0;
    rest_im   = 46'd0;
    rest_cur  = 46'd0;
    rest_half = 46'd0;
    for (k = 0; k < NUM_ANT - 1; k = k + 1) begin
      rest_re   = rest_re + last_re[k];
      rest_im   = rest_im + last_im[k];
      rest_cur  = rest_cur + last_cur[k];
      rest_half = rest_half + last_half[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < 4; k = k + 1) begin
        last_re[k]   <= 46'd0;
        last_im[k]   <= 46'd0;
        last_cur[k]  <= 46'd0;
        last_half[k] <= 46'd0;
      end
    end else if (ant_valid) begin
      last_re[ant_slot]   <= ant_re;
      last_im[ant_slot]   <= ant_im;
      last_cur[ant_slot]  <= ant_cur;
      last_half[ant_slot] <= ant_half;
    end
  end

  a_ant_total: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ant_valid && {1'b0, ant_slot} == NUM_ANT[2:0] - 3'd1 |->
      sum_valid && rest_re + ant_re == sum_re && rest_im + ant_im == sum_im &&
      rest_cur + ant_cur == sum_cur && rest_half + ant_half == sum_half);

endmodule

module vz_acq_cfo_sva (
  input wire       clk,
  input wire       rst_n,
  input wire [4:0] busy_q,
  input wire       launch
);

  // one run in flight through the CORDIC
  a_launch_idle: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    launch |-> busy_q == 5'd0);

endmodule

module vz_acq_wvec_sva #(
  parameter NUM_ANT = 4
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire                 busy_q,
  input wire                 run_done,
  input wire                 run_dc,
  input wire                 take_run,
  input wire                 take_chk,
  input wire                 final_step,
  input wire                 mode_zero_q,
  input wire                 mode_lead_q,
  input wire                 any_q,
  input wire [1:0]           lead_q,
  input wire [4*NUM_ANT-1:0] final_vec,
  input wire [47:0]          final_pair,
  input wire [47:0]          t_pair_q,
  input wire                 sel_done,
  input wire                 cfo_launch
);

  // a run that carries DC starts no result
  a_dc_dropped: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    run_done && run_dc |-> !take_run);

  // one result at a time, each ending in one final step
  a_one_trigger: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !(take_run && take_chk));
  a_final_busy: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    final_step |-> busy_q);

  // every shift is 0, 2, 3 or far (10), the lead keeps 0, and the zero
  // vector gives the pair of the sums over all antennas
  genvar ga;
  generate
    for (ga = 0; ga < NUM_ANT; ga = ga + 1) begin : g_shift
      a_shift_values: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        final_step |-> final_vec[4*ga+:4] inside {4'd0, 4'd2, 4'd3, 4'd10});
      a_lead_zero: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        final_step && any_q && lead_q == ga |-> final_vec[4*ga+:4] == 4'd0);
    end
  endgenerate
  a_zero_release: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    final_step && mode_zero_q |-> final_vec == '0 && final_pair == t_pair_q);
  a_modes: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    final_step |-> !(mode_zero_q && mode_lead_q));

  // a launch takes the values selected three cycles before
  a_launch_done: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cfo_launch |-> $past(sel_done, 3));

endmodule

bind vz_acq vz_acq_sva u_vz_acq_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .seq_search    (seq_search),
  .in_dc_hold    (in_dc_hold),
  .restart_pending_q(restart_pending_q),
  .acq_found     (acq_found),
  .acq_chk_valid (acq_chk_valid),
  .acq_chk_ok    (acq_chk_ok),
  .acq_ref_valid (acq_ref_valid),
  .acq_ref_num   (acq_ref_num),
  .acq_ref_num_exp(acq_ref_num_exp),
  .acq_ref_den   (acq_ref_den),
  .acq_ref_den_exp(acq_ref_den_exp),
  .acq_ref_shift ({{(16 - 4 * NUM_ANT) {1'b0}}, acq_ref_shift}),
  .fill_q        ({{(12 - LOG2_NMAX) {1'b0}}, fill_q}),
  .half_n        ({{(12 - LOG2_NMAX) {1'b0}}, half_n}),
  .chk_arm       (chk_arm),
  .chk_confirm   (chk_confirm),
  .chk_empty_q   (u_ref.chk_empty_q)
);

bind vz_acq_sums vz_acq_sums_sva #(.NUM_ANT(NUM_ANT)) u_vz_acq_sums_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .a3_valid      (a3_valid),
  .a3_clear      (a3_clear),
  .sum_valid     (sum_valid),
  .sum_re        (sum_re),
  .sum_im        (sum_im),
  .sum_cur       (sum_cur),
  .sum_half      (sum_half),
  .ant_valid     (ant_valid),
  .ant_slot      (ant_slot),
  .ant_re        (ant_re),
  .ant_im        (ant_im),
  .ant_cur       (ant_cur),
  .ant_half      (ant_half)
);

bind vz_acq_wvec vz_acq_wvec_sva #(.NUM_ANT(NUM_ANT)) u_vz_acq_wvec_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .busy_q        (busy_q),
  .run_done      (run_done),
  .run_dc        (run_dc),
  .take_run      (take_run),
  .take_chk      (take_chk),
  .final_step    (final_step),
  .mode_zero_q   (mode_zero_q),
  .mode_lead_q   (mode_lead_q),
  .any_q         (any_q),
  .lead_q        (lead_q),
  .final_vec     (final_vec),
  .final_pair    (final_pair),
  .t_pair_q      (t_pair_q),
  .sel_done      (sel_done),
  .cfo_launch    (cfo_launch)
);

bind vz_acq_cfo vz_acq_cfo_sva u_vz_acq_cfo_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .busy_q        (busy_q),
  .launch        (launch)
);

bind vz_acq_metric vz_acq_metric_sva u_vz_acq_metric_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .m7_valid      (m7_valid),
  .m7_above      (m7_above),
  .m7_num        (m7_num),
  .m7_num_exp    (m7_num_exp),
  .m7_den        (m7_den),
  .m7_dc_man     (m7_dc_man),
  .m7_dc_exp     (m7_dc_exp),
  .m7_p_exp      (m7_p_exp)
);

bind vz_acq_dcrun vz_acq_dcrun_sva u_vz_acq_dcrun_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .restart       (restart),
  .take          (take),
  .run_first     (run_first),
  .metric_dc_man (metric_dc_man),
  .metric_num    (metric_num),
  .x_man_q       (x_man_q),
  .y_man_q       (y_man_q),
  .run_dc_q      (run_dc_q)
);

bind vz_acq_ref vz_acq_ref_sva u_vz_acq_ref_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .metric_valid  (metric_valid),
  .chk_arm       (chk_arm),
  .chk_take      (chk_take)
);
