// =============================================================================
// vz_sbc_sva.sv : bound checks for the subblock correlator
// =============================================================================

module vz_sbc_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        in_td_valid,
  input wire [1:0]  in_td_slot,
  input wire [31:0] in_td_time,
  input wire [15:0] in_td_i,
  input wire [15:0] in_td_q,
  input wire        sbc_tap_valid,
  input wire [1:0]  sbc_tap_slot,
  input wire [31:0] sbc_tap_time,
  input wire [15:0] sbc_tap_cur_i,
  input wire [15:0] sbc_tap_cur_q,
  input wire        sbc_est_valid,
  input wire [15:0] sbc_est_isi,
  input wire [15:0] sbc_est_end,
  input wire        sbc_est_noisi,
  input wire        sbc_est_cfo_ok,
  input wire [2:0]  rgn_count,
  input wire        rgn_drop,
  input wire        rgn_pop_unstarted,
  input wire        tri_valid,
  input wire        sum_valid,
  input wire        sum_p1_sign,
  input wire        sum_p2_sign,
  input wire        ctx_start,
  input wire [4:0]  ctx_avg,
  input wire        eval_busy,
  input wire [4:0]  hist_count,
  input wire        seq_lock,
  input wire        acq_ref_valid,
  input wire        ref_valid
);

  // The tap pipeline is cleared by any reset inside the last eight cycles,
  // so the comparison waits for eight edges with rst_n high.
  reg [7:0] rst_hist;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      rst_hist <= 8'd0;
    else
      rst_hist <= {rst_hist[6:0], 1'b1};
  end

  // taps repeat the TD bus eight cycles later
  a_tap_delay: assert property (@(posedge clk) disable iff (!rst_n)
    (&rst_hist) |-> (sbc_tap_valid == $past(in_td_valid, 8)) &&
                    (sbc_tap_slot == $past(in_td_slot, 8)));
  a_tap_data: assert property (@(posedge clk) disable iff (!rst_n)
    ((&rst_hist) && sbc_tap_valid) |->
      (sbc_tap_time == $past(in_td_time, 8)) && (sbc_tap_cur_i == $past(in_td_i, 8)) &&
      (sbc_tap_cur_q == $past(in_td_q, 8)));

  // region queue bounds and ordering
  a_queue_bound: assert property (@(posedge clk) disable iff (!rst_n)
    rgn_count <= 3'd4);
  a_no_late_region: assert property (@(posedge clk) disable iff (!rst_n)
    !rgn_drop);
  a_pop_started: assert property (@(posedge clk) disable iff (!rst_n)
    !rgn_pop_unstarted);

  // one triple at most every sixteen cycles (B/2 groups of four cycles)
  a_triple_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    tri_valid |=> !tri_valid [*15]);

  // running energies never go negative
  a_energy_sign: assert property (@(posedge clk) disable iff (!rst_n)
    sum_valid |-> !sum_p1_sign && !sum_p2_sign);

  // a region never starts while the previous estimate is pending
  a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
    ctx_start |-> !eval_busy);

  // M taken at the strobe is already limited to 1 to 16
  a_avg_range: assert property (@(posedge clk) disable iff (!rst_n)
    ctx_start |-> (ctx_avg >= 5'd1) && (ctx_avg <= 5'd16));

  // region constants of the threshold test settle within four cycles of the
  // region start, before any position of the region
  a_const_settled: assert property (@(posedge clk) disable iff (!rst_n)
    ctx_start |=> !sum_valid [*4]);

  // the plateau reference is emptied by a fall of seq_lock without a strobe
  // in the same cycle, and taken only from an acquisition strobe
  a_ref_empty_on_unlock: assert property (@(posedge clk) disable iff (!rst_n)
    ($fell(seq_lock) && !acq_ref_valid) |=> !ref_valid);
  a_ref_source: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(ref_valid) |-> $past(acq_ref_valid));

  // history depth
  a_hist_count: assert property (@(posedge clk) disable iff (!rst_n)
    hist_count <= 5'd16);

  // estimate strobe and no-ISI-free coding
  a_est_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    sbc_est_valid |=> !sbc_est_valid);
  a_noisi_fields: assert property (@(posedge clk) disable iff (!rst_n)
    (sbc_est_valid && sbc_est_noisi) |-> (sbc_est_isi == sbc_est_end) && !sbc_est_cfo_ok);

  // the ISI end never passes the start of the last subblock above the threshold
  a_isi_before_end: assert property (@(posedge clk) disable iff (!rst_n)
    (sbc_est_valid && !sbc_est_noisi) |-> ($signed(sbc_est_isi) <= $signed(sbc_est_end) - 8));

endmodule

bind vz_sbc vz_sbc_sva u_vz_sbc_sva (
  .clk               (clk),
  .rst_n             (rst_n),
  .in_td_valid       (in_td_valid),
  .in_td_slot        (in_td_slot),
  .in_td_time        (in_td_time),
  .in_td_i           (in_td_i),
  .in_td_q           (in_td_q),
  .sbc_tap_valid     (sbc_tap_valid),
  .sbc_tap_slot      (sbc_tap_slot),
  .sbc_tap_time      (sbc_tap_time),
  .sbc_tap_cur_i     (sbc_tap_cur_i),
  .sbc_tap_cur_q     (sbc_tap_cur_q),
  .sbc_est_valid     (sbc_est_valid),
  .sbc_est_isi       (sbc_est_isi),
  .sbc_est_end       (sbc_est_end),
  .sbc_est_noisi     (sbc_est_noisi),
  .sbc_est_cfo_ok    (sbc_est_cfo_ok),
  .rgn_count         (rgn_count),
  .rgn_drop          (rgn_drop),
  .rgn_pop_unstarted (rgn_pop_unstarted),
  .tri_valid         (tri_valid),
  .sum_valid         (sum_valid),
  .sum_p1_sign       (sum_p1[43]),
  .sum_p2_sign       (sum_p2[43]),
  .ctx_start         (ctx_start),
  .ctx_avg           (ctx_avg),
  .eval_busy         (eval_busy),
  .hist_count        (hist_count),
  .seq_lock          (seq_lock),
  .acq_ref_valid     (acq_ref_valid),
  .ref_valid         (ref_valid)
);

module vz_sbc_eval_sva (
  input wire clk,
  input wire rst_n,
  input wire e7_valid,
  input wire e9_done,
  input wire confirm_valid,
  input wire confirm_last,
  input wire cordic_valid,
  input wire res_pending,
  input wire rgn_rel,
  input wire rgn_floor,
  input wire sbc_est_valid,
  input wire sbc_est_noisi
);

  // the run end of mode 1 needs the result of k by position k + 2
  reg confirm_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_open <= 1'b0;
    else if (e7_valid) confirm_open <= 1'b1;
    else if (confirm_valid) confirm_open <= 1'b0;
  end

  a_confirm_in_time: assert property (@(posedge clk) disable iff (!rst_n)
    e7_valid |-> (!confirm_open || confirm_valid));

  // the ISI end of the last position is written while its estimate is pending
  a_confirm_pending: assert property (@(posedge clk) disable iff (!rst_n)
    (confirm_valid && confirm_last) |-> res_pending);

  // the energy floor (three cycles after the region result) precedes the angle
  a_floor_ready: assert property (@(posedge clk) disable iff (!rst_n)
    e9_done |=> !cordic_valid [*4]);

  // a region below the reference floor has no position above the threshold
  a_ref_floor: assert property (@(posedge clk) disable iff (!rst_n)
    (sbc_est_valid && rgn_floor) |-> sbc_est_noisi);
  a_floor_relative: assert property (@(posedge clk) disable iff (!rst_n)
    rgn_floor |-> rgn_rel);

endmodule

bind vz_sbc_eval vz_sbc_eval_sva u_vz_sbc_eval_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .e7_valid      (e7_valid),
  .e9_done       (e9_done),
  .confirm_valid (confirm_valid),
  .confirm_last  (confirm_last),
  .cordic_valid  (cordic_valid),
  .res_pending   (res_pending),
  .rgn_rel       (rgn_rel),
  .rgn_floor     (rgn_floor),
  .sbc_est_valid (sbc_est_valid),
  .sbc_est_noisi (sbc_est_noisi)
);

module vz_sbc_thresh_sva (
  input wire clk,
  input wire rst_n,
  input wire in_valid,
  input wire t6_valid
);

  // both users rely on the eight-cycle latency of the threshold test
  a_thresh_latency: assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##8 t6_valid);

  a_thresh_source: assert property (@(posedge clk) disable iff (!rst_n)
    t6_valid |-> $past(in_valid, 8));

endmodule

bind vz_sbc_thresh vz_sbc_thresh_sva u_vz_sbc_thresh_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .t6_valid (t6_valid)
);

module vz_sbc_confirm_sva (
  input wire       clk,
  input wire       rst_n,
  input wire       g1_valid,
  input wire       feed_now,
  input wire       confirm_valid,
  input wire [2:0] confirm_step
);

  // the blends share the threshold test with the guarded sums and never
  // meet one in the same cycle
  a_feed_clear: assert property (@(posedge clk) disable iff (!rst_n)
    !(g1_valid && feed_now));

  // the crossing step lies in 1 to 4 eighths of B
  a_step_range: assert property (@(posedge clk) disable iff (!rst_n)
    confirm_valid |-> (confirm_step >= 3'd1) && (confirm_step <= 3'd4));

endmodule

bind vz_sbc_confirm vz_sbc_confirm_sva u_vz_sbc_confirm_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .g1_valid      (g1_valid),
  .feed_now      (feed_now),
  .confirm_valid (confirm_valid),
  .confirm_step  (confirm_step)
);

module vz_sbc_bank_sva #(
  parameter NUM_ANT = 4
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire                 b1_valid,
  input wire [1:0]           b1_slot,
  input wire [4*NUM_ANT-1:0] ctx_shift,
  input wire                 b2_use,
  input wire [3:0]           b2_shift,
  input wire [32:0]          b3_e1,
  input wire [32:0]          b3_e2
);

  // an antenna at shift 15 adds no term, and every term takes its slot's shift
  wire [3:0] slot_shift = ({1'b0, b1_slot} < NUM_ANT[2:0]) ? (ctx_shift >> {b1_slot, 2'b00}) : 4'd0;

  a_left_out: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    b1_valid && {1'b0, b1_slot} < NUM_ANT[2:0] && slot_shift == 4'd15 |=> !b2_use);
  a_shift_slot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    b1_valid && {1'b0, b1_slot} < NUM_ANT[2:0] |=> b2_shift == $past(slot_shift));
  // with shift 0 the energies of a used term stay non-negative
  a_energy_sign: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    b2_use && b2_shift == 4'd0 |=> !b3_e1[32] && !b3_e2[32]);

endmodule

bind vz_sbc_bank vz_sbc_bank_sva #(.NUM_ANT(NUM_ANT)) u_vz_sbc_bank_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .b1_valid  (b1_valid),
  .b1_slot   (b1_slot),
  .ctx_shift (ctx_shift),
  .b2_use    (b2_use),
  .b2_shift  (b2_shift),
  .b3_e1     (b3_e1),
  .b3_e2     (b3_e2)
);
