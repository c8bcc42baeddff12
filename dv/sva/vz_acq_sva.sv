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
  input wire [11:0] fill_q,
  input wire [11:0] half_n
);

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

  // reference exactly with a found preamble or a confirmed check
  a_ref_event: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_ref_valid == (acq_found | (acq_chk_valid & acq_chk_ok)));
  a_ref_hold: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !acq_ref_valid |-> $stable({acq_ref_num, acq_ref_num_exp, acq_ref_den, acq_ref_den_exp}));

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
  input wire run_done,
  input wire cfo_launch,
  input wire chk_arm,
  input wire chk_take,
  input wire chk_confirm,
  input wire chk_empty_q
);

  // the best pair settles within the two cycles between groups
  a_group_gap: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    metric_valid |=> !metric_valid);

  // a launch takes the pair of the run done three cycles before
  a_launch_done: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    cfo_launch |-> $past(run_done, 3));

  // check events are exclusive, and a confirmed window holds a pair
  a_chk_exclusive: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !(chk_arm && (chk_take || chk_confirm)));
  a_chk_pair: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    chk_confirm |-> !chk_empty_q);

endmodule

module vz_acq_sums_sva (
  input wire clk,
  input wire rst_n,
  input wire a3_valid,
  input wire a3_clear
);

  // a clear only starts a group
  a_clear_valid: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    a3_clear |-> a3_valid);

endmodule

module vz_acq_cfo_sva (
  input wire       clk,
  input wire       rst_n,
  input wire [4:0] busy_q,
  input wire       launch,
  input wire       run_done,
  input wire       run_ref_dc,
  input wire       e1_valid
);

  // one run in flight through the CORDIC
  a_launch_idle: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    launch |-> busy_q == 5'd0);

  // a run that carries DC never reaches the CORDIC
  a_dc_dropped: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    run_done && run_ref_dc |=> !e1_valid);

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
  .fill_q        ({{(12 - LOG2_NMAX) {1'b0}}, fill_q}),
  .half_n        ({{(12 - LOG2_NMAX) {1'b0}}, half_n})
);

bind vz_acq_sums vz_acq_sums_sva u_vz_acq_sums_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .a3_valid      (a3_valid),
  .a3_clear      (a3_clear)
);

bind vz_acq_cfo vz_acq_cfo_sva u_vz_acq_cfo_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .busy_q        (busy_q),
  .launch        (launch),
  .run_done      (run_done),
  .run_ref_dc    (run_ref_dc),
  .e1_valid      (e1_valid)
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
  .run_done      (run_done),
  .cfo_launch    (cfo_launch),
  .chk_arm       (chk_arm),
  .chk_take      (chk_take),
  .chk_confirm   (chk_confirm),
  .chk_empty_q   (chk_empty_q)
);
