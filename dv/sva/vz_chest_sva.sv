// =============================================================================
// vz_chest_sva.sv : bound checks for the channel estimator
// =============================================================================

`include "vz_ports.vh"

module vz_chest_sva #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input wire                    clk,
  input wire                    rst_n,
  input wire                    fft_valid,
  input wire                    fft_sos,
  input wire                    fft_eos,
  input wire [12:0]             fft_sc,
  input wire [1:0]              fft_ant,
  input wire                    in_symbol,
  input wire [12:0]             cnt_k,
  input wire [1:0]              cnt_a,
  input wire                    setup_busy,
  input wire                    grid_adv,
  input wire                    fin_busy,
  input wire                    est_sos_p0,
  input wire                    sym_train,
  input wire [`VZ_SEQ_W-1:0]    sym_seq,
  input wire                    sym_pre,
  input wire                    trk_pre,
  input wire                    desc_abort,
  input wire [7:0]              desc_sym,
  input wire [7:0]              desc_k,
  input wire                    ram_read,
  input wire                    trk_seed,
  input wire                    pre_rate_step,
  input wire                    rate_seed_taken,
  input wire [31:0]             trk_r_rate,
  input wire                    pre_phase_step,
  input wire                    phase_seed_taken,
  input wire [31:0]             trk_p_rate,
  input wire [2:0]              seed_ncode,
  input wire                    seed_floor_pass,
  input wire                    phase_floor_pass,
  input wire                    seed_sig_pass,
  input wire                    seed_prec_pass,
  input wire                    seed_keep_step,
  input wire [1:0]              seed_shift,
  input wire signed [16:0]      seed_snr_s,
  input wire [15:0]             seed_l2_diff,
  input wire [15:0]             seed_l2_noise,
  input wire [15:0]             seed_l2_pairs,
  input wire [15:0]             seed_l2_ants,
  input wire [15:0]             seed_l2_alpha,
  input wire signed [19:0]      seed_gate_sig,
  input wire signed [19:0]      seed_gate_prec,
  input wire                    phase_keep_step,
  input wire                    phase_beta_step,
  input wire [11:0]             seed_points,
  input wire [15:0]             seed_l2_points,
  input wire [15:0]             seed_l2_beta,
  input wire signed [17:0]      seed_phase_sig,
  input wire signed [17:0]      seed_phase_prec,
  input wire signed [31:0]      seed_e_r,
  input wire [1:0]              seed_lag_extra,
  input wire [LOG2_NMAX-6:0]    seed_lag_pilots,
  input wire [1:0]              seed_dcode,
  input wire [15:0]             seed_l2_mag,
  input wire [15:0]             seed_l2_power,
  input wire [5:0]              seed_sh_sd,
  input wire                    pair_next,
  input wire                    pair_push,
  input wire                    power_pending,
  input wire                    pair_wrap,
  input wire                    sts_capture,
  input wire                    z0_pending,
  input wire                    desc_first,
  input wire                    rate_restart,
  input wire signed [21:0]      seed_slope_c,
  input wire signed [63:0]      seed_vec_re,
  input wire signed [63:0]      seed_vec_im,
  input wire [1:0]              cord_count,
  input wire                    word_wr,
  input wire                    wr_pend,
  input wire [7:0]              itp_occ,
  input wire [4:0]              itp_gq_occ,
  input wire                    itp_pop,
  input wire                    itp_tap_valid,
  input wire [2:0]              itp_tap_need,
  input wire [4:0]              itp_gq_wp,
  input wire [4:0]              itp_gq_rp,
  input wire                    ce_valid,
  input wire                    ce_sos,
  input wire                    ce_eos,
  input wire [1:0]              ce_ant,
  input wire                    ce_snr_valid,
  input wire [`VZ_SEQ_W-1:0]    ce_snr_seq,
  // only the sequence number is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`VZ_DESC_W-1:0]   ce_desc
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam [7:0] FIFO_DEPTH = 32 * NUM_ANT;
  localparam [4:0] GQ_DEPTH   = (NUM_ANT == 4) ? 5'd16 : 5'd8;

  // markers only on valid items
  a_in_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (fft_sos || fft_eos) |-> fft_valid);
  a_out_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_sos || ce_eos) |-> ce_valid);
  a_out_first: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_valid && ce_sos) |-> (ce_ant == 2'd0));

  // the bus index and antenna agree with the internal count
  a_in_order: assert property (@(posedge clk) disable iff (!rst_n)
    (fft_valid && !fft_sos && in_symbol) |-> ((fft_sc == cnt_k) && (fft_ant == cnt_a)));

  // a symbol start keeps its distance from the previous end
  a_in_gap: assert property (@(posedge clk) disable iff (!rst_n)
    (fft_valid && fft_eos) |=> !(fft_valid && fft_sos) [*16]);

  // alignment set complete before the first grid point, trackers before the next symbol
  a_setup_first: assert property (@(posedge clk) disable iff (!rst_n)
    setup_busy |-> !grid_adv);
  a_fin_done: assert property (@(posedge clk) disable iff (!rst_n)
    est_sos_p0 |-> !fin_busy);

  // one estimate write waits at most one read
  a_wr_single: assert property (@(posedge clk) disable iff (!rst_n)
    word_wr |-> !wr_pend);

  // grid-span delay and grid queue inside their depths, queue drained per symbol
  a_occ: assert property (@(posedge clk) disable iff (!rst_n)
    itp_occ <= FIFO_DEPTH);
  a_gq_occ: assert property (@(posedge clk) disable iff (!rst_n)
    itp_gq_occ <= GQ_DEPTH);
  a_gq_drained: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_valid && ce_eos) |-> (itp_gq_occ == 5'd0));

  // every released item leaves the interpolator 13 cycles later, and no other
  a_itp_pop_nonempty: assert property (@(posedge clk) disable iff (!rst_n)
    itp_pop |-> (itp_occ != 8'd0));
  a_itp_latency: assert property (@(posedge clk) disable iff (!rst_n)
    itp_pop |-> ##13 ce_valid);
  a_itp_no_extra: assert property (@(posedge clk) disable iff (!rst_n)
    ce_valid |-> $past(itp_pop, 13));

  // the grid words of all four taps were in the queue when the item read them
  reg  [4:0] gq_wp_q;

  always @(posedge clk) gq_wp_q <= itp_gq_wp;

  wire [4:0] gq_ahead = gq_wp_q - itp_gq_rp;

  a_itp_taps_written: assert property (@(posedge clk) disable iff (!rst_n)
    itp_tap_valid |-> (gq_ahead >= {2'b00, itp_tap_need}));

  // no SNR report while the next one is being formed
  a_snr_single: assert property (@(posedge clk) disable iff (!rst_n)
    ce_snr_valid |=> !ce_snr_valid);

  // a preamble reads the estimate RAM only to seed the slope rate
  a_seed_read: assert property (@(posedge clk) disable iff (!rst_n)
    (ram_read && sym_pre) |-> trk_seed);

  // a preamble keeps the slope rate or takes a seed within one sample per
  // symbol, 2^22 at most
  wire [31:0] rate_abs = trk_r_rate[31] ? (~trk_r_rate + 32'd1) : trk_r_rate;
  wire [31:0] rate_lim = (seed_ncode == 3'd4) ? 32'h0010_0000
                         : (seed_ncode == 3'd3) ? 32'h0020_0000 : 32'h0040_0000;

  a_seed_bound: assert property (@(posedge clk) disable iff (!rst_n)
    pre_rate_step |=> ((trk_r_rate == $past(trk_r_rate)) || (rate_abs < rate_lim)));

  // a taken seed passed the SNR floor and one of the two gate rules
  a_seed_gate: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_rate_step && trk_seed && rate_seed_taken)
      |-> (seed_floor_pass && (seed_sig_pass || seed_prec_pass)));

  // the gate terms stay within their ranges, so the 20-bit statistics never wrap
  wire signed [21:0] pair_exact = $signed({6'd0, seed_l2_mag}) * 22'sd2
                                  + $signed({5'd0, seed_sh_sd, 11'd0})
                                  - $signed({6'd0, seed_l2_power}) * 22'sd2 + 22'sd574;
  wire signed [21:0] sig_exact  = $signed({6'd0, seed_l2_alpha}) * 22'sd2
                                  + $signed({6'd0, seed_l2_pairs}) + $signed({6'd0, seed_l2_ants})
                                  + $signed({{5{seed_snr_s[16]}}, seed_snr_s}) + pair_exact;
  wire signed [21:0] prec_exact = $signed({6'd0, seed_l2_pairs}) + $signed({6'd0, seed_l2_ants})
                                  + $signed({{5{seed_snr_s[16]}}, seed_snr_s})
                                  + $signed({9'd0, seed_shift, 11'd0})
                                  + $signed({9'd0, seed_lag_extra, 11'd0}) + pair_exact;

  a_gate_log_range: assert property (@(posedge clk) disable iff (!rst_n)
    seed_keep_step |-> ((seed_l2_diff < 16'd49152) && (seed_l2_noise < 16'd49152)
                        && (seed_l2_pairs <= 16'd12282) && (seed_l2_ants <= 16'd2059)
                        && (seed_l2_alpha <= 16'd23563) && (seed_l2_mag <= 16'd24575)
                        && (seed_l2_power < 16'd49152)));
  a_gate_sums: assert property (@(posedge clk) disable iff (!rst_n)
    seed_keep_step |-> ((sig_exact == $signed({{2{seed_gate_sig[19]}}, seed_gate_sig}))
                        && (prec_exact == $signed({{2{seed_gate_prec[19]}}, seed_gate_prec}))));

  // the pair-power pass reuses the product's operands, so no point follows a
  // pair's product within a cycle
  a_pair_square: assert property (@(posedge clk) disable iff (!rst_n)
    pair_next |-> !pair_push);

  // the pair power is summed when the statistics are captured
  a_power_whole: assert property (@(posedge clk) disable iff (!rst_n)
    sts_capture |-> !power_pending);
  a_gate_pairs: assert property (@(posedge clk) disable iff (!rst_n) !pair_wrap);

  // A seeding preamble pairs points 3N/(8d) apart, in pilots of spacing
  // D = 3·2^(dcode + 1), and never more than half the lag buffer.
  wire [5:0]  lag_want_exp = {3'd0, seed_ncode} + 6'd4 - {4'd0, seed_dcode} - {4'd0, seed_shift};
  wire [5:0]  lag_top_exp  = LOG2_NMAX - 6;
  wire [5:0]  lag_exp_use  = (lag_want_exp > lag_top_exp) ? lag_top_exp : lag_want_exp;
  wire [5:0]  lag_tracker  = ({3'd0, seed_ncode} + 6'd2 > {4'd0, seed_dcode})
                             ? ({3'd0, seed_ncode} + 6'd2 - {4'd0, seed_dcode}) : 6'd0;

  a_seed_lag: assert property (@(posedge clk) disable iff (!rst_n)
    (seed_keep_step && trk_seed)
      |-> ((seed_lag_pilots == ({{(LOG2_NMAX-6){1'b0}}, 1'b1} << lag_exp_use))
           && (lag_exp_use == lag_tracker + {4'd0, seed_lag_extra})));

  // both halves of Z0 are summed when the statistics are captured
  a_z0_whole: assert property (@(posedge clk) disable iff (!rst_n)
    sts_capture |-> !z0_pending);

  // a preamble keeps the common-phase rate unless it takes the seed
  a_phase_seed_only: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_phase_step && !phase_seed_taken) |=> (trk_p_rate == $past(trk_p_rate)));

  // a taken common-phase seed has its scaled slope within 22 bits without
  // wrap and its vector within 57 bits
  a_phase_seed_slope: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_phase_step && phase_seed_taken)
      |-> ((seed_slope_c >= -22'sd2064893) && (seed_slope_c <= 22'sd2064893)));
  a_phase_seed_vector: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_phase_step && phase_seed_taken)
      |-> (((seed_vec_re[63:56] == 8'h00) || (seed_vec_re[63:56] == 8'hFF))
           && ((seed_vec_im[63:56] == 8'h00) || (seed_vec_im[63:56] == 8'hFF))));

  // A taken common-phase seed passed the floor, the slope range and one of
  // its own two rules, recomputed here from the logarithms.
  localparam signed [19:0] PHASE_Q_SIG = 20'sd49613;
  localparam signed [19:0] PHASE_Q_ABS = 20'sd14959;

  wire signed [19:0] phase_prec_exact = $signed({4'd0, seed_l2_points}) + $signed({4'd0, seed_l2_ants})
                                        + $signed({{3{seed_snr_s[16]}}, seed_snr_s})
                                        + $signed({7'd0, seed_shift, 11'd0});
  wire signed [19:0] phase_sig_exact  = $signed({4'd0, seed_l2_beta}) * 20'sd2
                                        + $signed({4'd0, seed_l2_points}) + $signed({4'd0, seed_l2_ants})
                                        + $signed({{3{seed_snr_s[16]}}, seed_snr_s});
  wire [31:0] e_abs   = seed_e_r[31] ? (~seed_e_r + 32'd1) : seed_e_r;
  wire [31:0] e_limit = (seed_ncode == 3'd0) ? 32'd2629097 : (seed_ncode == 3'd1) ? 32'd1314548
                        : (seed_ncode == 3'd2) ? 32'd657274 : (seed_ncode == 3'd3) ? 32'd328637
                        : 32'd164318;

  a_phase_gate: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_phase_step && phase_seed_taken)
      |-> (phase_floor_pass && (e_abs <= e_limit)
           && ((phase_sig_exact >= PHASE_Q_SIG) || (phase_prec_exact >= PHASE_Q_ABS))));
  a_phase_gate_terms: assert property (@(posedge clk) disable iff (!rst_n)
    phase_keep_step |-> ((seed_points <= 12'd555) && (seed_l2_points <= 16'd9338)
                         && (seed_l2_beta <= 16'd23563)
                         && (phase_sig_exact == $signed({{2{seed_phase_sig[17]}}, seed_phase_sig}))
                         && (phase_prec_exact == $signed({{2{seed_phase_prec[17]}}, seed_phase_prec}))));

  // all three CORDIC results are back when the gate takes the angle of U
  a_phase_seed_angle: assert property (@(posedge clk) disable iff (!rst_n)
    phase_beta_step |-> (cord_count == 2'd3));

  // ---------------------------------------------------------------------------
  // Tracking-only symbols leave no item and no report
  // ---------------------------------------------------------------------------
  // The symbol registers of the tracker hold the descriptor one cycle after
  // the symbol start.
  reg                  setup_q;
  reg                  have_train;
  reg  [`VZ_SEQ_W-1:0] train_seq;
  reg  [15:0]          kept_in;
  reg  [15:0]          sos_out;
  reg  [15:0]          snr_out;
  wire [`VZ_SEQ_W-1:0] ce_seq = ce_desc[`VZ_SEQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q    <= 1'b0;
      have_train <= 1'b0;
      kept_in    <= 16'd0;
      sos_out    <= 16'd0;
      snr_out    <= 16'd0;
    end else begin
      setup_q <= est_sos_p0;
      if (setup_q && sym_train) begin
        have_train <= 1'b1;
        train_seq  <= sym_seq;
      end
      if (setup_q && !sym_train) kept_in <= kept_in + 16'd1;
      if (ce_valid && ce_sos) sos_out <= sos_out + 16'd1;
      if (ce_snr_valid) snr_out <= snr_out + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // A seed comes from the record of the preamble's own sequence number
  // ---------------------------------------------------------------------------
  reg                  rec_open;
  reg                  rec_gap;
  reg  [`VZ_SEQ_W-1:0] rec_target;
  reg  [`VZ_SEQ_W-1:0] last_seq;
  reg                  sos_abort;
  reg  [7:0]           sos_distance;

  wire                 rec_new  = setup_q && sym_train && !sos_abort;
  wire                 seq_step = (sym_seq == last_seq + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_open <= 1'b0;
      rec_gap  <= 1'b0;
    end else begin
      if (est_sos_p0) begin
        sos_abort    <= desc_abort;
        sos_distance <= desc_k + 8'd1 - desc_sym;
      end
      if (setup_q) last_seq <= sym_seq;
      if (setup_q && rec_open && !seq_step) rec_gap <= 1'b1;
      if (setup_q && trk_pre) rec_open <= 1'b0;
      if (rec_new) begin
        rec_open   <= 1'b1;
        rec_gap    <= 1'b0;
        rec_target <= sym_seq + {{(`VZ_SEQ_W-8){1'b0}}, sos_distance};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rates restart at a preamble after a break in the sequence
  // ---------------------------------------------------------------------------
  reg seen_seq;
  reg seq_broken;
  reg sos_first;

  wire sym_break = !seen_seq || !seq_step || sos_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_seq   <= 1'b0;
      seq_broken <= 1'b0;
      sos_first  <= 1'b0;
    end else begin
      if (est_sos_p0) sos_first <= desc_first;
      if (setup_q) begin
        seen_seq <= 1'b1;
        if (trk_pre && !sos_abort) seq_broken <= 1'b0;
        else if (sym_break) seq_broken <= 1'b1;
      end
    end
  end

  a_rate_restart: assert property (@(posedge clk) disable iff (!rst_n)
    (setup_q && trk_pre && !sos_abort && (seq_broken || sym_break)) |-> rate_restart);
  a_rate_zero: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_rate_step && rate_restart && !(trk_seed && rate_seed_taken)) |=> (trk_r_rate == 32'd0));
  a_phase_rate_zero: assert property (@(posedge clk) disable iff (!rst_n)
    (pre_phase_step && rate_restart && !phase_seed_taken) |=> (trk_p_rate == 32'd0));

  a_seed_seq: assert property (@(posedge clk) disable iff (!rst_n)
    (setup_q && trk_pre && trk_seed) |-> (rec_open && (sym_seq == rec_target)));

  // every symbol from the record to the seeding preamble steps the number by one
  a_seed_no_gap: assert property (@(posedge clk) disable iff (!rst_n)
    (setup_q && trk_pre && trk_seed) |-> (!rec_gap && seq_step));

  a_train_no_item: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_valid && ce_sos && have_train) |-> (ce_seq != train_seq));
  a_train_no_snr: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_snr_valid && have_train) |-> (ce_snr_seq != train_seq));
  a_out_count: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_valid && ce_sos) |-> (sos_out < kept_in));
  a_snr_count: assert property (@(posedge clk) disable iff (!rst_n)
    ce_snr_valid |-> (snr_out < kept_in));

endmodule

bind vz_chest vz_chest_sva #(
  .NUM_ANT      (NUM_ANT),
  .LOG2_NMAX    (LOG2_NMAX)
) u_vz_chest_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .fft_valid    (fft_valid),
  .fft_sos      (fft_sos),
  .fft_eos      (fft_eos),
  .fft_sc       (fft_sc),
  .fft_ant      (fft_ant),
  .in_symbol    (u_est.u_frame.in_symbol),
  .cnt_k        (u_est.u_frame.count_k),
  .cnt_a        (u_est.u_frame.count_ant),
  .setup_busy   (u_track.su_step != 4'd0),
  .grid_adv     (u_est.u_align.grid_adv),
  .fin_busy     (u_track.fin_busy),
  .est_sos_p0   (est_sos_p0),
  .sym_train    (u_track.s_train),
  .sym_seq      (u_track.s_seq),
  .sym_pre      (u_est.sym_pre),
  .trk_pre      (u_track.s_pre),
  .desc_abort   (u_track.u_seed.d_abort),
  .desc_sym     (u_track.u_seed.d_sym),
  .desc_k       (u_track.u_seed.d_kdata),
  .ram_read     (u_est.u_align.rd_req),
  .trk_seed     (trk_seed),
  .pre_rate_step (u_track.fin_busy && (u_track.fin_step == 7'd38) && u_track.s_pre),
  .rate_seed_taken (u_track.seed_kept),
  .trk_r_rate   (u_track.r_rate),
  .pre_phase_step (u_track.fin_busy && (u_track.fin_step == 7'd70) && u_track.s_pre),
  .phase_seed_taken (u_track.trk_seed && u_track.phase_kept),
  .trk_p_rate   (u_track.p_rate),
  .seed_ncode   (u_track.u_seed.seed_ncode),
  .seed_floor_pass (u_track.u_seed.floor_pass),
  .phase_floor_pass (u_track.u_seed.floor_p_pass),
  .seed_sig_pass (u_track.u_seed.sig_pass),
  .seed_prec_pass (u_track.u_seed.prec_pass),
  .seed_keep_step (u_track.fin_busy && (u_track.fin_step == 7'd37) && u_track.s_pre),
  .seed_shift   (u_track.u_seed.seed_shift),
  .seed_snr_s   (u_track.u_seed.snr_s),
  .seed_l2_diff (u_track.u_seed.l2_diff),
  .seed_l2_noise (u_track.u_seed.l2_noise),
  .seed_l2_pairs (u_track.u_seed.l2_pairs),
  .seed_l2_ants (u_track.u_seed.l2_ants),
  .seed_l2_alpha (u_track.u_seed.l2_alpha),
  .seed_gate_sig (u_track.u_seed.gate_sig),
  .seed_gate_prec (u_track.u_seed.gate_prec),
  .phase_keep_step (u_track.fin_busy && (u_track.fin_step == 7'd69) && u_track.s_pre
                    && u_track.trk_seed),
  .phase_beta_step (u_track.fin_busy && (u_track.fin_step == 7'd63) && u_track.s_pre),
  .seed_points  (u_track.u_seed.sts_points),
  .seed_l2_points (u_track.u_seed.l2_points),
  .seed_l2_beta (u_track.u_seed.l2_beta),
  .seed_phase_sig (u_track.u_seed.phase_sig),
  .seed_phase_prec (u_track.u_seed.phase_prec),
  .seed_e_r     (u_track.u_seed.seed_e),
  .seed_lag_extra (u_track.u_seed.seed_extra),
  .seed_lag_pilots (u_stats.lag_pilots),
  .seed_dcode   (u_track.u_seed.train_dcode),
  .seed_l2_mag  (u_track.u_seed.l2_mag),
  .seed_l2_power (u_track.u_seed.l2_power),
  .seed_sh_sd   (u_track.u_seed.sh_sd),
  .pair_next    (u_stats.pair_t4),
  .pair_push    (u_stats.push_t3),
  .power_pending (u_stats.sq_t7 || u_stats.sq_t8),
  .pair_wrap    (u_stats.pair_t7 && (u_stats.pair_count == 12'hFFF)),
  .sts_capture  (u_stats.eos_dly[4]),
  .z0_pending   (u_stats.seed_t4 || u_stats.z0_hi_on_t5),
  .desc_first   (u_track.d_first),
  .rate_restart (u_track.rate_restart),
  .seed_slope_c (u_track.u_seed.slope_c),
  .seed_vec_re  (u_track.u_seed.vec_re),
  .seed_vec_im  (u_track.u_seed.vec_im),
  .cord_count   (u_track.u_angle.cord_cnt),
  .word_wr      (u_est.word_wr),
  .wr_pend      (u_est.u_align.wr_pend),
  .itp_occ      (itp_occ),
  .itp_gq_occ   (itp_gq_occ),
  .itp_pop      (u_interp.pop),
  .itp_tap_valid (u_interp.v_q1 && (u_interp.kind_q1 != 2'd0)),
  .itp_tap_need (((u_interp.stencil_q1 == 3'd2) && (u_interp.f_q1 == 3'd0))
                 ? 3'd1 : (u_interp.words_q1[2:0] - 3'd1)),
  .itp_gq_wp    (u_interp.gq_wp),
  .itp_gq_rp    (u_interp.gq_rp),
  .ce_valid     (ce_valid),
  .ce_sos       (ce_sos),
  .ce_eos       (ce_eos),
  .ce_ant       (ce_ant),
  .ce_snr_valid (ce_snr_valid),
  .ce_snr_seq   (ce_snr_seq),
  .ce_desc      (ce_desc)
);
