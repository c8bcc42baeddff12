// =============================================================================
// vz_win_sva.sv : bound checks for window control
// =============================================================================

`include "vz_ports.vh"

module vz_win_sva #(
  parameter NUM_ANT = 4,
  parameter TIME_W  = 32,
  parameter SEQ_W   = 16,
  parameter DESC_W  = `VZ_DESC_W,
  parameter TAG_W   = 4,
  parameter TAG_LSB = 40,
  parameter N_LSB   = 44,
  parameter SYM_LSB = 32,
  parameter FRM_LSB = 16
) (
  input wire              clk,
  input wire              rst_n,
  input wire              in_td_valid,
  input wire [1:0]        in_td_slot,
  input wire [TIME_W-1:0] in_td_time,
  input wire              seq_lock,
  input wire              sbc_est_valid,
  input wire [SEQ_W-1:0]  sbc_est_seq,
  input wire [TAG_W-1:0]  sbc_est_tag,
  input wire              win_frame_valid,
  input wire [TIME_W-1:0] win_frame_pre,
  input wire              scan,
  input wire              win_rgn_valid,
  input wire [TIME_W-1:0] win_rgn_start,
  input wire [TIME_W-1:0] win_rgn_end,
  input wire [TIME_W-1:0] win_rgn_sched,
  input wire              win_rgn_first,
  input wire [DESC_W-1:0] win_rgn_desc,
  input wire              win_push,
  input wire              win_valid,
  input wire              win_sos,
  input wire [1:0]        win_slot,
  input wire              win_rpt_valid,
  input wire [DESC_W-1:0] win_rpt_desc,
  input wire              bnd_full,
  input wire              bnd_push,
  input wire              dec_wr,
  input wire [SEQ_W-1:0]  dec_seq,
  input wire [SEQ_W-1:0]  next_seq,
  input wire [3:0]        rec_valid,
  input wire              iss_valid,
  input wire [SEQ_W-1:0]  iss_seq,
  input wire              iss_demod,
  input wire              iss_window,
  input wire [TIME_W-1:0] iss_wstart,
  input wire [12:0]       iss_len,
  input wire              step_done,
  input wire [DESC_W-1:0] iss_desc,
  input wire [15:0]       move_sum,
  input wire [15:0]       iss_w,
  input wire              move_sat,
  input wire              tgt_valid,
  input wire [15:0]       tgt_raw,
  input wire [15:0]       tgt_guard,
  input wire [15:0]       tgt_spread,
  input wire              tgt_noisi,
  input wire [15:0]       tgt_err,
  input wire [15:0]       tgt_half,
  input wire [15:0]       tgt_l,
  input wire              off_valid,
  input wire [15:0]       off_target,
  input wire [15:0]       off_top,
  input wire              step_skip,
  input wire              step_wr,
  input wire [15:0]       step_err,
  input wire [15:0]       step_bound
);

  // checker state: latest time base, last region and last report
  reg [TIME_W-1:0] now_q;
  reg [TIME_W-1:0] last_end_q;
  reg [SEQ_W-1:0]  last_seq_q;
  reg [2:0]        last_ncode_q;
  reg [SEQ_W-1:0]  last_rpt_q;
  reg              have_rgn_q;
  reg              have_rpt_q;
  reg [TAG_W-1:0]  tag_q [0:3];
  reg              pre_demod_q;
  reg [15:0]       pre_frame_q;
  reg [TIME_W-1:0] last_wstart_q;
  reg [12:0]       last_len_q;
  reg              have_win_q;
  reg              skip_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q      <= 0;
      last_end_q <= 0;
      last_seq_q <= 0;
      last_rpt_q <= 0;
      last_ncode_q <= 0;
      have_rgn_q <= 0;
      pre_demod_q <= 0;
      pre_frame_q <= 0;
      have_rpt_q <= 0;
      last_wstart_q <= 0;
      last_len_q <= 0;
      have_win_q <= 0;
      skip_seen_q <= 0;
    end else begin
      if (in_td_valid && in_td_slot == 2'd0)
        now_q <= in_td_time;
      if (win_rgn_valid) begin
        tag_q[win_rgn_desc[1:0]] <= win_rgn_desc[TAG_LSB +: TAG_W];
        last_end_q <= win_rgn_end;
        last_seq_q <= win_rgn_desc[SEQ_W-1:0];
        last_ncode_q <= rgn_ncode;
        have_rgn_q <= 1'b1;
      end
      if (iss_valid && iss_desc[SYM_LSB +: 8] == 8'd0) begin
        pre_demod_q <= iss_demod;
        pre_frame_q <= iss_desc[FRM_LSB +: 16];
      end
      if (iss_valid && iss_window) begin
        last_wstart_q <= iss_wstart;
        last_len_q    <= iss_len;
        have_win_q    <= 1'b1;
      end
      if (step_skip)
        skip_seen_q <= 1'b1;
      if (!seq_lock) begin
        skip_seen_q <= 1'b0;
        have_rgn_q  <= 1'b0;
        pre_demod_q <= 1'b0;
        have_win_q  <= 1'b0;
      end
      if (win_rpt_valid) begin
        last_rpt_q <= win_rpt_desc[SEQ_W-1:0];
        have_rpt_q <= 1'b1;
      end
    end
  end

  wire [2:0]        rgn_ncode = win_rgn_desc[N_LSB +: 3];
  wire [TIME_W-1:0] rgn_n     = 32'd256 << rgn_ncode;
  wire [TIME_W-1:0] lead      = win_rgn_start - now_q;
  wire [TIME_W-1:0] lead_taps = win_rgn_start + rgn_n - now_q;
  wire [TIME_W-1:0] gap       = win_rgn_start - last_end_q;
  wire [TIME_W-1:0] last_n    = 32'd256 << last_ncode_q;
  wire [TIME_W-1:0] tap_order = win_rgn_start + rgn_n - last_end_q - last_n;
  wire [TIME_W-1:0] pre_start = win_rgn_sched - win_rgn_start;
  wire [TIME_W-1:0] post_end  = win_rgn_end - win_rgn_sched;
  wire [SEQ_W-1:0]  est_age   = next_seq - sbc_est_seq;
  wire [TIME_W-1:0] win_gap   = iss_wstart - last_wstart_q;
  wire [TIME_W-1:0] win_lead  = iss_wstart - now_q;
  wire [TIME_W-1:0] app_lead  = win_frame_pre - 32'd80 - now_q;

  // Regions are ordered and never overlap. The correlator takes a region up
  // to its start group plus N, but the tap lag switches at the start, so a
  // region with a new N must be strobed ahead of its start.
  a_rgn_order: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid |-> !pre_start[TIME_W-1] && pre_start != 0 && !post_end[TIME_W-1]);
  a_rgn_taps: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid |-> !lead_taps[TIME_W-1] && lead_taps > 8);
  a_rgn_ahead_new_n: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid && have_rgn_q && rgn_ncode != last_ncode_q |-> !lead[TIME_W-1] && lead != 0);
  a_rgn_ahead: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid && !win_rgn_first |-> !lead[TIME_W-1] && lead != 0);
  a_rgn_apart: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid && have_rgn_q |-> !gap[TIME_W-1]);
  a_rgn_tap_order: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid && have_rgn_q |-> !tap_order[TIME_W-1]);
  a_rgn_seq: assert property (@(posedge clk) disable iff (!rst_n)
    win_rgn_valid && have_rgn_q |-> win_rgn_desc[SEQ_W-1:0] == last_seq_q + 1'b1);

  // an estimate arrives before the symbol two later is issued
  a_est_in_time: assert property (@(posedge clk) disable iff (!rst_n)
    sbc_est_valid && seq_lock |-> est_age <= 2 && est_age != 0);
  a_est_tag: assert property (@(posedge clk) disable iff (!rst_n)
    sbc_est_valid && seq_lock |-> sbc_est_tag == tag_q[sbc_est_seq[1:0]]);
  a_dec_ahead: assert property (@(posedge clk) disable iff (!rst_n)
    dec_wr |-> (dec_seq - next_seq) < 2);

  // demodulation starts at a windowed preamble of the same frame
  a_demod_from_preamble: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_demod && iss_desc[SYM_LSB +: 8] != 8'd0 |->
      pre_demod_q && pre_frame_q == iss_desc[FRM_LSB +: 16]);

  // a data symbol is demodulated only after the lock step
  a_demod_after_step: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_demod && iss_desc[SYM_LSB +: 8] != 8'd0 |-> step_done);

  // windows start at least N + 7 groups apart (263 at N 256, the FFT's shortest)
  a_win_apart: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_window && have_win_q |->
      !win_gap[TIME_W-1] && win_gap >= {19'd0, last_len_q} + 32'd7);

  // the window offset lies within the symbol's own prefix
  a_offset_in_prefix: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid |-> !iss_w[15] && iss_w <= {5'd0, iss_desc[N_LSB + 3 +: 8], 3'd0});

  // a demodulated symbol is always windowed
  a_demod_windowed: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_demod |-> iss_window);

  // a window is loaded before its start
  a_win_ahead: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_window |-> !win_lead[TIME_W-1] && win_lead != 0);

  // after the first region, a preamble is reported before its application point
  a_report_ahead: assert property (@(posedge clk) disable iff (!rst_n)
    win_frame_valid && seq_lock && !scan |-> !app_lead[TIME_W-1] && app_lead != 0);

  // the move field is exact, and a demodulated data symbol takes no step part
  a_move_exact: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid |-> !move_sat);
  a_demod_data_move: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid && iss_demod && iss_desc[SYM_LSB +: 8] != 8'd0 |->
      ($signed(move_sum) >= -16'sd1) && ($signed(move_sum) <= 16'sd2));

  // no open record overwritten
  a_rec_free: assert property (@(posedge clk) disable iff (!rst_n)
    iss_valid |-> !rec_valid[iss_seq[1:0]]);

  // reports in sequence order
  a_rpt_order: assert property (@(posedge clk) disable iff (!rst_n)
    win_rpt_valid && have_rpt_q |-> win_rpt_desc[SEQ_W-1:0] == last_rpt_q + 1'b1);

  // FFT push rules
  a_sos_first: assert property (@(posedge clk) disable iff (!rst_n)
    win_sos |-> win_push && win_valid && win_slot == 2'd0);
  a_valid_push: assert property (@(posedge clk) disable iff (!rst_n)
    win_valid |-> win_push);
  a_push_slot: assert property (@(posedge clk) disable iff (!rst_n)
    win_push |-> {30'd0, win_slot} < NUM_ANT);

  // bound queue
  a_bound_room: assert property (@(posedge clk) disable iff (!rst_n)
    bnd_push |-> !bnd_full);

  // Window target never before the guard. The guard lies between the
  // measured ISI end and the prefix end, or without an ISI-free region at the
  // centre of a subblock that ends at the measured prefix end.
  wire [15:0] raw_minus_guard    = tgt_raw - tgt_guard;
  wire [15:0] guard_minus_spread = tgt_guard - tgt_spread;
  wire [15:0] l_minus_guard      = tgt_l - tgt_guard;
  a_target_guard: assert property (@(posedge clk) disable iff (!rst_n)
    tgt_valid |-> !raw_minus_guard[15]);
  a_guard_range: assert property (@(posedge clk) disable iff (!rst_n)
    tgt_valid && !tgt_noisi && !tgt_spread[15] && tgt_spread <= tgt_l |->
      !guard_minus_spread[15] && !l_minus_guard[15]);
  a_guard_noisi: assert property (@(posedge clk) disable iff (!rst_n)
    tgt_valid && tgt_noisi |-> tgt_guard == tgt_l + tgt_err - tgt_half);

  // A first estimate is set aside only beyond N/32 + 8 + L + 2B, at most once
  // per lock and before any step, so demodulation is never withheld for good.
  wire [15:0] bound_less_err = step_bound - step_err;
  wire [15:0] err_plus_bound = step_err + step_bound;
  a_skip_bound: assert property (@(posedge clk) disable iff (!rst_n)
    step_skip |-> bound_less_err[15] || err_plus_bound[15]);
  a_skip_once: assert property (@(posedge clk) disable iff (!rst_n)
    step_skip |-> !skip_seen_q && !step_done);
  a_skip_no_step: assert property (@(posedge clk) disable iff (!rst_n)
    step_skip |-> !step_wr);

  // the window target never passes its limit, L or with an ISI-free region
  // the last position end at or before L
  a_target_top: assert property (@(posedge clk) disable iff (!rst_n)
    off_valid |-> !off_target[15] && off_target <= off_top);

endmodule

bind vz_win vz_win_sva #(
  .NUM_ANT       (NUM_ANT)
) u_vz_win_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .in_td_valid   (in_td_valid),
  .in_td_slot    (in_td_slot),
  .in_td_time    (in_td_time),
  .seq_lock      (seq_lock),
  .sbc_est_valid (sbc_est_valid),
  .sbc_est_seq   (sbc_est_seq),
  .sbc_est_tag   (sbc_est_tag),
  .win_frame_valid (win_frame_valid),
  .win_frame_pre (win_frame_pre),
  .scan          (u_sched.scan_q),
  .win_rgn_valid (win_rgn_valid),
  .win_rgn_start (win_rgn_start),
  .win_rgn_end   (win_rgn_end),
  .win_rgn_sched (win_rgn_sched),
  .win_rgn_first (win_rgn_first),
  .win_rgn_desc  (win_rgn_desc),
  .win_push      (win_push),
  .win_valid     (win_valid),
  .win_sos       (win_sos),
  .win_slot      (win_slot),
  .win_rpt_valid (win_rpt_valid),
  .win_rpt_desc  (win_rpt_desc),
  .bnd_full      (u_fwd.bound_full),
  .bnd_push      (bnd_push),
  .dec_wr        (dec_wr),
  .dec_seq       (dec_seq),
  .next_seq      (u_sched.seq_q),
  .rec_valid     (u_est.rec_valid_q),
  .iss_valid     (iss_valid),
  .iss_seq       (iss_seq),
  .iss_demod     (iss_demod),
  .iss_window    (iss_window),
  .iss_wstart    (iss_wstart),
  .iss_len       (iss_len),
  .step_done     (u_sched.step_done),
  .iss_desc      (iss_desc),
  .move_sum      (u_sched.u_place.move_sum_q),
  .iss_w         (u_sched.iss_w),
  .move_sat      (u_sched.u_place.move_high || u_sched.u_place.move_low),
  .tgt_valid     (u_sched.state_q == u_sched.ST_LIMIT),
  .tgt_raw       (u_sched.u_place.target_raw_q),
  .tgt_guard     (u_sched.u_place.guard_q),
  .tgt_spread    (u_sched.spread_q),
  .tgt_noisi     (u_sched.noisi_q),
  .tgt_err       (u_sched.end_err_q),
  .tgt_half      ({11'd0, u_sched.frame_b[5:1]}),
  .tgt_l         (u_sched.frame_l_ext),
  .off_valid     (u_sched.state_q == u_sched.ST_OFFSET),
  .off_target    (u_sched.u_place.target_q),
  .off_top       (u_sched.u_place.target_top),
  .step_skip     (u_est.step_skip),
  .step_wr       (u_est.step_wr),
  .step_err      (u_est.err_q),
  .step_bound    (u_est.bound_q)
);
