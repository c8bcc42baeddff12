// =============================================================================
// vz_input_sva.sv : bound checks for the input stage
// =============================================================================

module vz_input_sva #(
  parameter NUM_ANT = 4
) (
  input wire               clk,
  input wire               rst_n,
  input wire [1:0]         slot_q,
  input wire               release_grp,
  input wire [NUM_ANT-1:0] adc_valid,
  input wire               seq_lock,
  input wire               seq_search_start,
  input wire [NUM_ANT-1:0] reg_ant_en,
  input wire [NUM_ANT-1:0] in_ant_en,
  input wire [3:0]         reg_dc_shift,
  input wire [2:0]         reg_act_ncode,
  input wire               in_dc_hold,
  input wire               win_sym_bound,
  input wire               in_td_valid,
  input wire [1:0]         in_td_slot,
  input wire [31:0]        in_td_time,
  input wire [31:0]        in_nco_inc,
  input wire               in_pwr_valid,
  input wire [NUM_ANT-1:0] in_ovf,
  input wire               in_lop
);

  reg        seen_group;
  reg [31:0] last_time;
  reg [13:0] dc_released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_group <= 1'b0;
      last_time  <= 32'd0;
    end else if (in_td_valid && in_td_slot == 2'd0) begin
      seen_group <= 1'b1;
      last_time  <= in_td_time;
    end
  end

  wire [13:0] dc_two_n;
  wire [13:0] dc_short;

  assign dc_two_n = 14'd512 << reg_act_ncode;
  assign dc_short = (14'd384 << reg_act_ncode) - 14'd8;

  // groups of the hold: 2N after an event, at most N/2 + 8 after a loss of lock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dc_released <= 14'd0;
    else if (reg_dc_shift != $past(reg_dc_shift) || reg_act_ncode != $past(reg_act_ncode) ||
             (seq_search_start && reg_ant_en != in_ant_en))
      dc_released <= 14'd0;
    else if ($past(seq_lock) && !seq_lock) begin
      if (dc_released > dc_short) dc_released <= dc_short;
    end else if (release_grp && dc_released < dc_two_n) dc_released <= dc_released + 14'd1;
  end

  a_dc_hold_len: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_dc_hold == (dc_released < dc_two_n));
  a_dc_hold_event: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && (reg_dc_shift != $past(reg_dc_shift) ||
                      reg_act_ncode != $past(reg_act_ncode))) |=> in_dc_hold);

  // release and FIFO discipline
  a_release_slot: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    release_grp |-> slot_q == 2'd3);
  a_ovf_cause: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (in_ovf & ~$past(adc_valid)) == {NUM_ANT{1'b0}});

  // TD bus framing
  a_slot_runs: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    $past(rst_n) |-> in_td_slot == $past(in_td_slot) + 2'd1);
  a_valid_slots: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_td_valid |-> in_td_slot < NUM_ANT);
  a_frame_whole: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (in_td_slot != 2'd0 && in_td_slot < NUM_ANT) |-> in_td_valid == $past(in_td_valid));
  a_time_frame: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (in_td_valid && in_td_slot != 2'd0) |-> in_td_time == $past(in_td_time));
  a_time_step: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (in_td_valid && in_td_slot == 2'd0 && seen_group) |-> in_td_time == last_time + 32'd1);

  // increment changes only at a symbol boundary while locked
  a_inc_bound: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && in_nco_inc != $past(in_nco_inc)) |-> $past(win_sym_bound && seq_lock));

  // power report and loss of power
  a_pwr_pulse: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_pwr_valid |=> !in_pwr_valid);
  a_lop_after_pwr: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_lop |-> $past(in_pwr_valid));

endmodule

module vz_input_align_sva #(
  parameter NUM_ANT = 4
) (
  input wire               clk,
  input wire               rst_n,
  input wire [NUM_ANT-1:0] fifo_push,
  input wire [NUM_ANT-1:0] fifo_full
);

  // no push into a full FIFO
  a_no_push_full: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (fifo_push & fifo_full) == {NUM_ANT{1'b0}});

endmodule

module vz_input_dc_sva (
  input wire        clk,
  input wire        rst_n,
  input wire [3:0]  reg_dc_shift,
  input wire [2:0]  reg_act_ncode,
  input wire        seq_lock,
  input wire [4:0]  s1_shift,
  input wire        s2_step_valid,
  input wire [1:0]  s2_slot,
  input wire [38:0] s2_step_i,
  input wire [36:0] acc0_i,
  input wire [3:0]  gear_q,
  input wire [1:0]  in_slot,
  input wire        in_valid,
  input wire [17:0] dc_est_i,
  input wire [17:0] dc_est_q
);

  // A zero shift leaves every integrator at zero for the next read
  a_dc_cleared: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && $past(reg_dc_shift) == 4'd0) |-> (dc_est_i == 18'd0 && dc_est_q == 18'd0));

  reg [19:0] gear_reads;
  reg        gear_n_moved;
  wire [3:0] gear_low;
  wire [3:0] gear_used;

  assign gear_low  = (reg_dc_shift < 4'd6) ? reg_dc_shift : 4'd6;
  assign gear_used = !seq_lock ? gear_low : (gear_q > reg_dc_shift) ? reg_dc_shift :
                     (gear_q < gear_low) ? gear_low : gear_q;

  // slot-0 reads at the present schedule gear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_reads   <= 20'd0;
      gear_n_moved <= 1'b0;
    end else if (!seq_lock) begin
      gear_reads   <= 20'd0;
      gear_n_moved <= 1'b0;
    end else if (gear_q != $past(gear_q)) begin
      gear_reads   <= (in_valid && in_slot == 2'd0 && gear_q < reg_dc_shift) ? 20'd1 : 20'd0;
      gear_n_moved <= 1'b0;
    end else begin
      if (in_valid && in_slot == 2'd0 && gear_q < reg_dc_shift) gear_reads <= gear_reads + 20'd1;
      if (reg_act_ncode != $past(reg_act_ncode)) gear_n_moved <= 1'b1;
    end
  end

  // search gear min(k, 6) unless tracking, schedule gear within min(k, 6) to k
  a_dc_gear: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    $past(rst_n) |-> s1_shift == {1'b0, $past(gear_used)} + {2'b00, $past(reg_act_ncode)});

  // a gear rises by one, after 2^(g+n) groups read at it
  a_dc_gear_step: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && $past(seq_lock) && gear_q != $past(gear_q) &&
     $past(gear_q) >= $past(gear_low) && $past(gear_q) <= $past(reg_dc_shift))
      |-> (gear_q == $past(gear_q) + 4'd1 && $past(in_valid && in_slot == 2'd0)));
  a_dc_dwell: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && $past(seq_lock) && gear_q == $past(gear_q) + 4'd1 &&
     $past(gear_q) >= $past(gear_low) && $past(gear_q) <= $past(reg_dc_shift) &&
     !$past(gear_n_moved) &&
     $past(reg_act_ncode) == $past(reg_act_ncode, 2))
      |-> $past(gear_reads) + 20'd1 == (20'd1 << ({1'b0, $past(gear_q)} + {2'b00, $past(reg_act_ncode)})));

  // The integrator moves only by a step (a sample's or a window update),
  // limited to +-2^35, or by a clear, never at a gear change
  reg  signed [38:0] acc0_last;
  reg  signed [38:0] step_last;
  wire signed [38:0] acc0_sum = acc0_last + step_last;
  wire signed [38:0] acc0_lim = (acc0_sum > 39'sd34359738367) ? 39'sd34359738367 :
                                (acc0_sum < -39'sd34359738368) ? -39'sd34359738368 : acc0_sum;

  always @(posedge clk) begin
    acc0_last <= $signed({{2{acc0_i[36]}}, acc0_i});
    step_last <= $signed(s2_step_i);
  end

  a_dc_no_step: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ($past(rst_n) && acc0_i != $past(acc0_i)) |->
      ($past(reg_dc_shift) == 4'd0 ||
       ($past(s2_step_valid) && $past(s2_slot) == 2'd0 && $signed(acc0_i) == acc0_lim)));

  // The limit keeps the estimate within +-2^16, so y = x - d never overflows
  a_dc_range: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    in_valid |-> ($signed(dc_est_i) >= -18'sd65536 && $signed(dc_est_i) <= 18'sd65536 &&
                  $signed(dc_est_q) >= -18'sd65536 && $signed(dc_est_q) <= 18'sd65536));

endmodule

module vz_input_dcwin_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        mode,
  input wire        ev_take,
  input wire [31:0] ev_start,
  input wire [31:0] td_time,
  input wire        advance,
  input wire        cur_valid,
  input wire [31:0] cur_start,
  input wire [12:0] cur_len,
  input wire        nxt_valid,
  input wire [31:0] nxt_start,
  input wire        td_valid,
  input wire [1:0]  td_slot,
  input wire        stale,
  input wire        hit_c1,
  input wire        hit_c3,
  input wire        rule_q,
  input wire        gain_req,
  input wire        mu_req,
  input wire        half_req,
  input wire        meas_q,
  input wire        w1_half,
  input wire        w1_end,
  input wire        hld_valid,
  input wire [1:0]  hld_idx,
  input wire        upd_wait,
  input wire [1:0]  upd_idx,
  input wire        rel_valid,
  input wire [31:0] rel_time,
  input wire        apply_now,
  input wire [1:0]  ap_state_hld,
  input wire [31:0] ap_at_hld,
  input wire [31:0] ap_at_upd
);

  wire [31:0] lead      = ev_start - td_time;
  wire [31:0] cur_apply = rel_time - cur_start;
  wire [31:0] nxt_apply = rel_time - nxt_start;

  // an event leads its window start, and a window reaches the current
  // record before its first sample
  a_dcw_lead: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ev_take |-> (!lead[31] && lead >= 32'd64));
  a_dcw_queue: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    ev_take |-> (!cur_valid || !nxt_valid || advance));
  a_dcw_next_late: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (mode && td_valid && td_slot == 2'd0 && nxt_valid) |-> td_time != nxt_start);
  a_dcw_stale: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !stale);

  // The sums reach the hold bank, and the hold bank is read before the
  // next window's sums or first half overwrite it.
  a_dcw_hold_free: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (w1_half || (w1_end && meas_q)) |-> !hld_valid);
  a_dcw_half_done: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (w1_end && meas_q) |-> (!half_req && !mu_req));

  // gain and weight are ready at the release that uses them, and no capture
  // overwrites what a pending update still reads
  a_dcw_gain_ready: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (hit_c3 && rule_q) |-> !gain_req);
  a_dcw_capture_free: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    hit_c1 |-> !hld_valid);

  // every update is formed before its apply point and is added exactly there
  a_dcw_formed: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    (mode && rel_valid && hld_valid && ap_state_hld == 2'd1) |-> rel_time != ap_at_hld);
  a_dcw_apply_exact: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    apply_now |-> rel_time == ap_at_upd);

  // no integrator changes inside a window: the first group with the update
  // is the window start or lies past the window end
  a_dcw_apply_gap: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    apply_now |-> ((!cur_valid || cur_apply[31] || cur_apply >= {19'd0, cur_len} - 32'd1) &&
                   (!nxt_valid || nxt_apply[31])));

endmodule

bind vz_input vz_input_sva #(
  .NUM_ANT       (NUM_ANT)
) u_vz_input_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .slot_q        (slot_q),
  .release_grp   (release_grp),
  .adc_valid     (adc_valid),
  .seq_lock      (seq_lock),
  .seq_search_start(seq_search_start),
  .reg_ant_en    (reg_ant_en),
  .in_ant_en     (in_ant_en),
  .reg_dc_shift  (reg_dc_shift),
  .reg_act_ncode (reg_act_ncode),
  .in_dc_hold    (in_dc_hold),
  .win_sym_bound (win_sym_bound),
  .in_td_valid   (in_td_valid),
  .in_td_slot    (in_td_slot),
  .in_td_time    (in_td_time),
  .in_nco_inc    (in_nco_inc),
  .in_pwr_valid  (in_pwr_valid),
  .in_ovf        (in_ovf),
  .in_lop        (in_lop)
);

bind vz_input_align vz_input_align_sva #(
  .NUM_ANT       (NUM_ANT)
) u_vz_input_align_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .fifo_push     (fifo_push),
  .fifo_full     (fifo_full)
);

bind vz_input_dc vz_input_dc_sva u_vz_input_dc_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .reg_dc_shift  (reg_dc_shift),
  .reg_act_ncode (reg_act_ncode),
  .seq_lock      (seq_lock),
  .s1_shift      (s1_shift),
  .s2_step_valid (s2_step_valid),
  .s2_slot       (s2_slot),
  .s2_step_i     (s2_step_i),
  .acc0_i        (dc_acc_i[0]),
  .gear_q        (gear_q),
  .in_slot       (in_slot),
  .in_valid      (in_valid),
  .dc_est_i      (dc_est_i),
  .dc_est_q      (dc_est_q)
);

bind vz_input_dcwin vz_input_dcwin_sva u_vz_input_dcwin_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .mode          (mode),
  .ev_take       (ev_take),
  .ev_start      (ev_start),
  .td_time       (td_time),
  .advance       (advance),
  .cur_valid     (cur_valid),
  .cur_start     (cur_start),
  .cur_len       (cur_len),
  .nxt_valid     (nxt_valid),
  .nxt_start     (nxt_start),
  .td_valid      (td_valid),
  .td_slot       (td_slot),
  .stale         (stale),
  .hit_c1        (hit_c1),
  .hit_c3        (hit_c3),
  .rule_q        (rule_q),
  .gain_req      (gain_req),
  .mu_req        (mu_req),
  .half_req      (half_req),
  .meas_q        (meas_q),
  .w1_half       (w1_half),
  .w1_end        (w1_end),
  .hld_valid     (hld_valid),
  .hld_idx       (hld_idx),
  .upd_wait      (upd_wait),
  .upd_idx       (upd_idx),
  .rel_valid     (rel_valid),
  .rel_time      (rel_time),
  .apply_now     (apply_now),
  .ap_state_hld  (ap_state[hld_idx]),
  .ap_at_hld     (ap_at[hld_idx]),
  .ap_at_upd     (ap_at[upd_idx])
);
