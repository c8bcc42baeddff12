// =============================================================================
// vz_chest_track.v : phase and slope trackers, alignment set
// =============================================================================

`include "vz_ports.vh"

module vz_chest_track #(
  parameter NUM_ANT   = 4,
  // kept for a uniform parameter list, the tracker has no N-sized storage
  /* verilator lint_off UNUSEDPARAM */
  parameter LOG2_NMAX = 12
  /* verilator lint_on UNUSEDPARAM */
) (
  input  wire                        clk,
  input  wire                        rst_n,
  input  wire [NUM_ANT-1:0]          in_ant_en,
  input  wire [2:0]                  reg_ce_tf_shift,
  input  wire [15:0]                 reg_ce_noise_floor,

  // symbol start
  input  wire                        est_sos_p0,
  input  wire [`VZ_DESC_W-1:0]       est_desc_p0,

  // alignment set
  output reg                         trk_est,
  output reg                         trk_upd,
  output reg  [95:0]                 trk_dr,
  output reg  [95:0]                 trk_dp,
  output reg  [14:0]                 trk_db,
  output reg  [95:0]                 trk_xinit,
  output reg                         trk_xload,
  output reg  [31:0]                 trk_slope,
  output wire                        trk_seed,
  output wire [1:0]                  trk_seed_stagger,
  output wire [1:0]                  trk_seed_dist_shift,

  // per-symbol combiner weights
  output wire                        trk_wload,
  output wire [NUM_ANT*16-1:0]       trk_w_man,
  output wire [NUM_ANT*6-1:0]        trk_w_exp,
  output wire [5:0]                  trk_g_exp,
  output wire [NUM_ANT*4-1:0]        trk_w_shift,

  // symbol statistics
  input  wire                        sts_done,
  input  wire [NUM_ANT*48-1:0]       sts_e,
  input  wire [NUM_ANT*48-1:0]       sts_a,
  input  wire [47:0]                 sts_sp_re,
  input  wire [47:0]                 sts_sp_im,
  input  wire [47:0]                 sts_sd_re,
  input  wire [47:0]                 sts_sd_im,
  input  wire [47:0]                 sts_z0_re,
  input  wire [47:0]                 sts_z0_im,
  input  wire [39:0]                 sts_z1_re,
  input  wire [39:0]                 sts_z1_im,
  input  wire [11:0]                 sts_n,
  input  wire [11:0]                 sts_pairs,
  input  wire [11:0]                 sts_points,
  input  wire [1:0]                  sts_lag_extra,
  input  wire [47:0]                 sts_pair_power,

  // SNR report
  output wire                        ce_snr_valid,
  output wire [`VZ_SEQ_W-1:0]        ce_snr_seq,
  output wire [`VZ_SNR_W-1:0]        ce_snr
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam        KP        = 2;
  localparam        KI        = 4;
  localparam [6:0]  FIN_LAST  = 7'd70;

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
  wire [NCODE_W-1:0]     d_ncode = est_desc_p0[DESC_N_LSB+:NCODE_W];
  wire [LCODE_W-1:0]     d_lcode = est_desc_p0[DESC_L_LSB+:LCODE_W];
  wire [DCODE_W-1:0]     d_dcode = est_desc_p0[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0]    d_sym   = est_desc_p0[DESC_SYM_LSB+:SYMIDX_W];
  wire [DESC_MOVE_W-1:0] d_move  = est_desc_p0[DESC_MOVE_LSB+:DESC_MOVE_W];
  wire [DESC_BEXP_W-1:0] d_bexp  = est_desc_p0[DESC_BEXP_LSB+:DESC_BEXP_W];
  wire                   d_abort = est_desc_p0[DESC_FLAG_LSB+FLAG_ABORT];
  wire                   d_train = est_desc_p0[DESC_FLAG_LSB+FLAG_TRAIN];
  wire                   d_first = est_desc_p0[DESC_FLAG_LSB+FLAG_LOCK_FIRST];
  wire [SEQ_W-1:0]       d_seq   = est_desc_p0[DESC_SEQ_LSB+:SEQ_W];

  function [1:0] stagger;
    input [SYMIDX_W-1:0] sym;
    reg   [SYMIDX_W-1:0] v;
    reg   [3:0]          s1;
    reg   [2:0]          s2;
    begin
      v  = sym - 1'b1;
      s1 = {2'b00, v[1:0]} + {2'b00, v[3:2]} + {2'b00, v[5:4]} + {2'b00, v[7:6]};
      s2 = {1'b0, s1[1:0]} + {1'b0, s1[3:2]};
      case (s2)
        3'd0, 3'd3, 3'd6: stagger = 2'd0;
        3'd1, 3'd4:       stagger = 2'd1;
        default:          stagger = 2'd2;
      endcase
    end
  endfunction

  // ===========================================================================
  // Tracker state
  // ===========================================================================
  reg                    have_pre;
  reg  [NCODE_W-1:0]     n_pre;
  reg  [LCODE_W-1:0]     l_pre;
  reg  [DCODE_W-1:0]     d_pre;
  reg  [31:0]            r_post;
  reg  [31:0]            p_post;
  reg  [31:0]            r_rate;
  reg  [31:0]            p_rate;
  reg                    seq_break;
  reg  [SEQ_W-1:0]       seq_next;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg                    rate_restart;
  /* verilator lint_on UNUSEDSIGNAL */
  // rate conversion at a change of N or L
  localparam [6:0]       CONV_F      = 7'd1;
  localparam [6:0]       CONV_R_DONE = 7'd6;
  localparam [6:0]       CONV_P_DONE = 7'd11;
  reg                    conv_on;
  reg  [7:0]             conv_old;
  reg  [7:0]             conv_new;
  reg  [4:0]             conv_sh;
  reg  [31:0]            lab_r     [0:2];
  reg  [31:0]            lab_p     [0:2];
  reg  [5:0]             lab_b     [0:2];

  // symbol registers
  reg                    s_pre;
  reg  [1:0]             s_s;
  reg  [NCODE_W-1:0]     s_n;
  reg  [5:0]             s_bexp;
  reg  [SEQ_W-1:0]       s_seq;
  reg  [31:0]            r_pred;
  reg  [31:0]            p_pred;

  // A gap in the sequence numbers or a new lock ends the run of consecutive
  // symbols that the rates were learned on.
  wire                   sym_break = (d_seq != seq_next) | d_first;
  wire                   restart   = ~have_pre | seq_break | sym_break;

  // ===========================================================================
  // Symbol setup
  // ===========================================================================
  reg  [3:0]         su_step;
  reg  signed [31:0] x13      [0:2];
  wire [31:0]        move_sh  = {{(32-DESC_MOVE_W){d_move[DESC_MOVE_W-1]}}, d_move} << (5'd24 - {2'b00, d_ncode});
  reg  [31:0]        r_tmp;
  reg  [31:0]        mv_sh;
  integer            i;

  function signed [4:0] clamp15;
    input signed [6:0] x;
    begin
      if (x > 7'sd15) clamp15 = 5'sd15;
      else if (x < -7'sd15) clamp15 = -5'sd15;
      else clamp15 = x[4:0];
    end
  endfunction

  // The seed takes only angles, so its stored pilots are never scaled up,
  // which would saturate them in 16 bits and clip their phase.
  function signed [4:0] clamp_seed;
    input signed [6:0] x;
    begin
      if (x > 7'sd0) clamp_seed = 5'sd0;
      else if (x < -7'sd15) clamp_seed = -5'sd15;
      else clamp_seed = x[4:0];
    end
  endfunction

  // ===========================================================================
  // Rate seeds
  // ===========================================================================
  wire        s_train;
  wire [31:0] seed_moves;
  wire [5:0]  seed_bexp;
  wire [31:0] seed_rate;
  wire        seed_kept;
  wire        phase_kept;
  wire [31:0] phase_rate;
  wire        seed_load;
  wire [23:0] seed_x;
  wire [23:0] seed_y;
  wire [23:0] ang_seed;
  wire [47:0] snr_sum_a;
  wire [47:0] snr_sum_e;
  wire [2:0]  snr_ant_count;
  wire signed [23:0] ang_sd;
  wire [23:0]        mag_sd;
  wire [5:0]         sh_sd;
  reg  signed [31:0] e_r;
  reg  [6:0]         fin_step;
  reg                fin_busy;

  // The angle and noise steps all lie below 64, so their modules see only
  // the low bits, with the later steps masked off.
  wire               fin_head = fin_busy & ~fin_step[6];

  vz_chest_seed u_seed (
    .clk          (clk),
    .rst_n        (rst_n),
    .est_sos_p0   (est_sos_p0),
    .est_desc_p0  (est_desc_p0),
    .sos_stagger  (stagger(d_sym)),
    .sos_move     (move_sh),
    .sym_train    (s_train),
    .seed         (trk_seed),
    .seed_stagger (trk_seed_stagger),
    .seed_moves   (seed_moves),
    .seed_bexp    (seed_bexp),
    .seed_dist_shift (trk_seed_dist_shift),
    .sts_lag_extra (sts_lag_extra),
    .sts_pair_power (sts_pair_power),
    .mag_sd        (mag_sd),
    .sh_sd         (sh_sd),
    .fin_busy     (fin_busy),
    .fin_step     (fin_step),
    .sts_pairs     (sts_pairs),
    .sts_points    (sts_points),
    .ang_sd        (ang_sd),
    .snr_sum_a     (snr_sum_a),
    .snr_sum_e     (snr_sum_e),
    .snr_ant_count (snr_ant_count),
    .e_r          (e_r),
    .sts_z0_re    (sts_z0_re),
    .sts_z0_im    (sts_z0_im),
    .sts_z1_re    (sts_z1_re),
    .sts_z1_im    (sts_z1_im),
    .seed_load    (seed_load),
    .seed_x       (seed_x),
    .seed_y       (seed_y),
    .ang_seed     (ang_seed),
    .seed_rate    (seed_rate),
    .seed_kept    (seed_kept),
    .phase_kept   (phase_kept),
    .phase_rate   (phase_rate)
  );

  // ===========================================================================
  // Finisher state
  // ===========================================================================
  wire [5:0]         sh_sp;
  wire               zero_sp;
  wire [23:0]        mag_sp;
  wire signed [23:0] ang_sp;
  reg  signed [31:0] e_p;
  reg  signed [38:0] er_hi;
  reg  signed [38:0] er_lo;
  wire [3:0]         lg_n = {1'b0, s_n} + 4'd8;
  // the scaled slope angle fits 32 bits for every N
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [38:0] er_sum = ((er_hi <<< 12) + er_lo) >>> (lg_n + 4'd3);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [31:0] e_r_kp = e_r >>> KP;
  wire signed [31:0] e_p_kp = e_p >>> KP;
  wire signed [31:0] e_r_ki = e_r >>> KI;
  wire signed [31:0] e_p_ki = e_p >>> KI;
  wire               trk_use;

  vz_chest_angle u_angle (
    .clk       (clk),
    .rst_n     (rst_n),
    .sts_done  (sts_done),
    .fin_busy  (fin_head),
    .fin_step  (fin_step[5:0]),
    .sts_sp_re (sts_sp_re),
    .sts_sp_im (sts_sp_im),
    .sts_sd_re (sts_sd_re),
    .sts_sd_im (sts_sd_im),
    .seed_load (seed_load),
    .seed_x    (seed_x),
    .seed_y    (seed_y),
    .sh_sp     (sh_sp),
    .zero_sp   (zero_sp),
    .mag_sp    (mag_sp),
    .ang_sp    (ang_sp),
    .sh_sd     (sh_sd),
    .mag_sd    (mag_sd),
    .ang_sd    (ang_sd),
    .ang_seed  (ang_seed)
  );

  // ===========================================================================
  // Noise, weights and SNR
  // ===========================================================================
  vz_chest_noise #(
    .NUM_ANT            (NUM_ANT)
  ) u_noise (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_ant_en          (in_ant_en),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .est_sos_p0         (est_sos_p0),
    .est_desc_p0        (est_desc_p0),
    .su_step            (su_step),
    .fin_busy           (fin_head),
    .fin_step           (fin_step[5:0]),
    .trk_est            (trk_est),
    .trk_upd            (trk_upd),
    .s_pre              (s_pre),
    .s_s                (s_s),
    .s_train            (s_train),
    .s_seq              (s_seq),
    .sts_done           (sts_done),
    .sts_e              (sts_e),
    .sts_a              (sts_a),
    .sts_n              (sts_n),
    .sh_sp              (sh_sp),
    .zero_sp            (zero_sp),
    .mag_sp             (mag_sp),
    .snr_sum_a          (snr_sum_a),
    .snr_sum_e          (snr_sum_e),
    .snr_ant_count      (snr_ant_count),
    .trk_wload          (trk_wload),
    .trk_w_man          (trk_w_man),
    .trk_w_exp          (trk_w_exp),
    .trk_g_exp          (trk_g_exp),
    .trk_w_shift        (trk_w_shift),
    .trk_use            (trk_use),
    .ce_snr_valid       (ce_snr_valid),
    .ce_snr_seq         (ce_snr_seq),
    .ce_snr             (ce_snr)
  );

  // ===========================================================================
  // Rate conversion at a change of N or L, finisher steps 1 to 11
  // ===========================================================================
  // rate·F >> t with F = RT(i0)·(512 + i1), ρR on steps 2 to 6 with t = 25 and
  // ρP on steps 7 to 11 with t = 25 + log2 N0 - log2 N1
  reg  [26:0]        conv_f;
  reg  signed [30:0] conv_hh;
  reg  signed [29:0] conv_hl;
  reg  [29:0]        conv_lh;
  reg  [28:0]        conv_ll;
  reg  signed [43:0] conv_hi;
  reg  [43:0]        conv_lo;
  reg  signed [59:0] conv_prod;
  reg  signed [59:0] conv_rnd;
  wire [16:0]        conv_rt;
  wire               conv_step = fin_busy & s_pre & conv_on;
  wire               conv_pass = (fin_step > CONV_R_DONE);
  wire [6:0]         conv_phase = conv_pass ? (fin_step - 7'd5) : fin_step;
  wire [31:0]        conv_in    = conv_pass ? p_rate : r_rate;
  wire [4:0]         conv_t     = conv_pass ? conv_sh : 5'd25;
  // the shifted product keeps 32 bits, the rates wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [59:0] conv_out   = conv_rnd >>> conv_t;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0]        conv_rate  = conv_out[31:0];

  function [7:0] length_index;
    input [NCODE_W-1:0] ncode;
    input [LCODE_W-1:0] lcode;
    begin
      length_index = lcode << (3'd4 - ncode);
    end
  endfunction

  vz_chest_rcprom u_rcp (
    .addr (conv_old),
    .data (conv_rt)
  );

  always @(posedge clk) begin
    if (conv_step & (fin_step == CONV_F))
      conv_f <= {10'd0, conv_rt} * {17'd0, 2'b10, conv_new};
    if (conv_step & (conv_phase == 7'd2)) begin
      conv_hh <= $signed(conv_in[31:16]) * $signed({1'b0, conv_f[26:13]});
      conv_hl <= $signed(conv_in[31:16]) * $signed({1'b0, conv_f[12:0]});
      conv_lh <= conv_in[15:0] * conv_f[26:13];
      conv_ll <= conv_in[15:0] * conv_f[12:0];
    end
    if (conv_step & (conv_phase == 7'd3)) begin
      conv_hi <= $signed({conv_hh, 13'd0}) + $signed({{14{conv_hl[29]}}, conv_hl});
      conv_lo <= {conv_lh, 13'd0} + {15'd0, conv_ll};
    end
    if (conv_step & (conv_phase == 7'd4))
      conv_prod <= $signed({conv_hi, 16'd0}) + $signed({16'd0, conv_lo});
    if (conv_step & (conv_phase == 7'd5))
      conv_rnd <= conv_prod + (60'sd1 <<< (conv_t - 5'd1));
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_step      <= 4'd0;
      fin_step     <= 7'd0;
      fin_busy     <= 1'b0;
      trk_est      <= 1'b0;
      trk_upd      <= 1'b0;
      trk_xload    <= 1'b0;
      have_pre     <= 1'b0;
      seq_break    <= 1'b1;
      seq_next     <= {SEQ_W{1'b0}};
      rate_restart <= 1'b0;
      n_pre        <= {NCODE_W{1'b0}};
      l_pre        <= {LCODE_W{1'b0}};
      conv_on      <= 1'b0;
      d_pre        <= {DCODE_W{1'b0}};
      r_post       <= 32'd0;
      p_post       <= 32'd0;
      r_rate       <= 32'd0;
      p_rate       <= 32'd0;
      for (i = 0; i < 3; i = i + 1) begin
        lab_r[i] <= 32'd0;
        lab_p[i] <= 32'd0;
        lab_b[i] <= 6'd0;
      end
    end else begin
      trk_xload <= 1'b0;

      // -----------------------------------------------------------------------
      // symbol setup
      // -----------------------------------------------------------------------
      if (est_sos_p0) begin
        su_step  <= 4'd1;
        s_pre    <= (d_sym == {SYMIDX_W{1'b0}});
        s_s      <= stagger(d_sym);
        s_n      <= d_ncode;
        s_bexp   <= d_bexp;
        s_seq    <= d_seq;
        seq_next <= d_seq + {{(SEQ_W-1){1'b0}}, 1'b1};
        seq_break <= seq_break | sym_break;
        if (d_sym == {SYMIDX_W{1'b0}}) begin
          trk_est <= ~d_abort;
          trk_upd <= ~d_abort;
          if (d_abort) begin
            have_pre <= 1'b0;
          end else begin
            rate_restart <= restart;
            if (restart) begin
              r_rate <= 32'd0;
              p_rate <= 32'd0;
            end
            conv_on   <= ~restart & ((d_ncode != n_pre) | (d_lcode != l_pre));
            conv_old  <= length_index(n_pre, l_pre);
            conv_new  <= length_index(d_ncode, d_lcode);
            conv_sh   <= 5'd25 + {2'b00, n_pre} - {2'b00, d_ncode};
            seq_break <= 1'b0;
            have_pre <= 1'b1;
            n_pre    <= d_ncode;
            l_pre    <= d_lcode;
            d_pre    <= d_dcode;
          end
        end else if (d_train) begin
          trk_est <= 1'b0;
          trk_upd <= 1'b0;
        end else begin
          trk_est <= have_pre & (d_ncode == n_pre) & (d_dcode == d_pre);
          trk_upd <= have_pre & (d_ncode == n_pre) & (d_dcode == d_pre) & ~d_abort;
        end
        r_tmp  <= r_post + r_rate;
        mv_sh  <= move_sh;
        p_pred <= p_post + p_rate;
      end else if (su_step != 4'd0) begin
        su_step <= (su_step == 4'd6) ? 4'd0 : su_step + 4'd1;
        case (su_step)
          4'd1: r_pred <= r_tmp + mv_sh;
          4'd2: begin
            for (i = 0; i < 3; i = i + 1) begin
              trk_dr[i*32+:32]  <= r_pred - lab_r[i];
              trk_dp[i*32+:32]  <= p_pred - lab_p[i];
              trk_db[i*5+:5]    <= clamp15($signed({lab_b[i][5], lab_b[i]}) - $signed({s_bexp[5], s_bexp}));
              // stored pilots seen from a preamble carry only the window moves
              if (s_pre & trk_seed) begin
                trk_dr[i*32+:32] <= seed_moves;
                trk_dp[i*32+:32] <= 32'd0;
                trk_db[i*5+:5]   <= clamp_seed($signed({seed_bexp[5], seed_bexp}) - $signed({s_bexp[5], s_bexp}));
              end
            end
            if (trk_est & ~trk_upd & ~s_pre) begin
              r_post <= r_pred;
              p_post <= p_pred;
            end
          end
          4'd3: begin
            trk_slope <= (trk_est & ~s_pre) ? r_pred : 32'd0;
          end
          4'd5: begin
            for (i = 0; i < 3; i = i + 1)
              trk_xinit[i*32+:32] <= -(x13[i] << (s_n + 3'd3));
            trk_xload <= 1'b1;
          end
          default: ;
        endcase
      end

      // -----------------------------------------------------------------------
      // end-of-symbol results
      // -----------------------------------------------------------------------
      if (sts_done) begin
        if (trk_upd) begin
          fin_busy <= 1'b1;
          fin_step <= 7'd0;
        end
      end else if (fin_busy) begin
        fin_step <= fin_step + 7'd1;
        if (fin_step == FIN_LAST) fin_busy <= 1'b0;
      end

      if (fin_busy) begin
        case (fin_step)
          7'd29: begin
            er_hi   <= $signed({{3{ang_sd[23]}}, ang_sd[23:12]}) * 39'sd21846;
            er_lo   <= $signed({3'd0, ang_sd[11:0]}) * 39'sd21846;
          end
          7'd30: begin
            e_r   <= er_sum[31:0];
          end
          7'd34: begin
            e_p <= {{8{ang_sp[23]}}, ang_sp} << 8;
          end
          7'd38: begin
            if (s_pre) begin
              // the preamble slope is half the angle of the two-apart pairs
              r_post <= e_p >>> 1;
              p_post <= 32'd0;
              // a seed that fails the gate or the bound leaves the rate rule
              if (trk_seed & seed_kept) r_rate <= seed_rate;
              for (i = 0; i < 3; i = i + 1) begin
                lab_r[i] <= e_p >>> 1;
                lab_p[i] <= 32'd0;
                lab_b[i] <= s_bexp;
              end
            end
          end
          // a symbol whose pilots carry no usable signal advances by prediction
          7'd42: begin
            if (!s_pre) begin
              r_post     <= trk_use ? (r_pred + e_r_kp) : r_pred;
              p_post     <= trk_use ? (p_pred + e_p_kp) : p_pred;
              if (trk_use) begin
                r_rate   <= r_rate + e_r_ki;
                p_rate   <= p_rate + e_p_ki;
              end
              lab_b[s_s] <= s_bexp;
            end
          end
          7'd43: begin
            if (!s_pre) begin
              lab_r[s_s] <= r_post;
              lab_p[s_s] <= p_post;
            end
          end
          7'd70: begin
            if (s_pre & trk_seed & phase_kept) p_rate <= phase_rate;
          end
          CONV_R_DONE: begin
            if (s_pre & conv_on) r_rate <= conv_rate;
          end
          CONV_P_DONE: begin
            if (s_pre & conv_on) p_rate <= conv_rate;
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Working sums written at several steps
  // ===========================================================================
  // Each takes one enable and a select of its steps, because a priority chain
  // of assignments leaves an undefined default in the synthesis reference.
  wire x13_en   = ~est_sos_p0 & ((su_step == 4'd3) | (su_step == 4'd4));
  integer xi;

  always @(posedge clk) begin
    if (x13_en) begin
      for (xi = 0; xi < 3; xi = xi + 1)
        x13[xi] <= (su_step == 4'd3)
                   ? $signed(trk_dr[xi*32+:32] << 3) + $signed(trk_dr[xi*32+:32] << 2)
                   : x13[xi] + $signed(trk_dr[xi*32+:32]);
    end
  end

endmodule
