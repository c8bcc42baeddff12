// =============================================================================
// vz_chest_track.v : phase, slope and noise trackers, weights and SNR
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

  // per-symbol combiner weights
  output reg                         trk_wload,
  output reg  [NUM_ANT*16-1:0]       trk_w_man,
  output reg  [NUM_ANT*6-1:0]        trk_w_exp,
  output reg  [5:0]                  trk_g_exp,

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

  // SNR report
  output reg                         ce_snr_valid,
  output reg  [`VZ_SEQ_W-1:0]        ce_snr_seq,
  output reg  [`VZ_SNR_W-1:0]        ce_snr
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam        KP        = 2;
  localparam        KI        = 4;
  localparam        KS        = 2;
  localparam signed G_TARGET  = 11;
  localparam signed [31:0] LOG2_K    = 32'sd737;
  localparam signed [41:0] DB_PER_L2 = 42'sd771;
  localparam        NL        = 2 * NUM_ANT + 4;
  localparam [5:0]  NA6       = NUM_ANT[5:0];
  localparam [5:0]  NL6       = NL[5:0];
  localparam [5:0]  FIN_LAST  = 6'd62;

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
  wire [NCODE_W-1:0]     d_ncode = est_desc_p0[DESC_N_LSB+:NCODE_W];
  wire [DCODE_W-1:0]     d_dcode = est_desc_p0[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0]    d_sym   = est_desc_p0[DESC_SYM_LSB+:SYMIDX_W];
  wire [DESC_MOVE_W-1:0] d_move  = est_desc_p0[DESC_MOVE_LSB+:DESC_MOVE_W];
  wire [DESC_BEXP_W-1:0] d_bexp  = est_desc_p0[DESC_BEXP_LSB+:DESC_BEXP_W];
  wire                   d_abort = est_desc_p0[DESC_FLAG_LSB+FLAG_ABORT];
  wire                   d_train = est_desc_p0[DESC_FLAG_LSB+FLAG_TRAIN];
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
  reg  [DCODE_W-1:0]     d_pre;
  reg  [31:0]            r_post;
  reg  [31:0]            p_post;
  reg  [31:0]            r_rate;
  reg  [31:0]            p_rate;
  reg  [31:0]            lab_r     [0:2];
  reg  [31:0]            lab_p     [0:2];
  reg  [5:0]             lab_b     [0:2];
  reg  [16:0]            lab_v     [0:2];
  reg  [5:0]             bexp_ref;
  reg  signed [19:0]     lam       [0:NUM_ANT-1];
  reg                    w_ok;
  reg  signed [5:0]      g_exp;
  reg  signed [19:0]     lam_floor;

  // symbol registers
  reg                    s_pre;
  reg  [1:0]             s_s;
  reg  [NCODE_W-1:0]     s_n;
  reg  [5:0]             s_bexp;
  reg  [SEQ_W-1:0]       s_seq;
  reg  [31:0]            r_pred;
  reg  [31:0]            p_pred;

  // ===========================================================================
  // Shared logarithm
  // ===========================================================================
  reg  [47:0] l2_in;
  wire [19:0] l2_out;

  vz_chest_log2 u_log2 (
    .clk    (clk),
    .in_x   (l2_in),
    .out_l2 (l2_out)
  );

  // ===========================================================================
  // Symbol setup
  // ===========================================================================
  reg  [3:0]         su_step;
  reg  signed [31:0] x13      [0:2];
  reg  signed [19:0] lam_c    [0:NUM_ANT-1];
  wire [31:0]        move_sh  = {{(32-DESC_MOVE_W){d_move[DESC_MOVE_W-1]}}, d_move} << (5'd24 - {2'b00, d_ncode});
  reg  [31:0]        r_tmp;
  reg  [31:0]        mv_sh;
  wire [5:0]         w_idx    [0:NUM_ANT-1];
  wire [15:0]        w_rom    [0:NUM_ANT-1];
  reg  signed [19:0] w_x      [0:NUM_ANT-1];
  integer            i;

  genvar ga;
  generate
    for (ga = 0; ga < NUM_ANT; ga = ga + 1) begin : g_exp_rom
      assign w_idx[ga] = w_x[ga][9:4];
      vz_chest_exprom u_exp (
        .addr (w_idx[ga]),
        .data (w_rom[ga])
      );
    end
  endgenerate

  function signed [4:0] clamp15;
    input signed [6:0] x;
    begin
      if (x > 7'sd15) clamp15 = 5'sd15;
      else if (x < -7'sd15) clamp15 = -5'sd15;
      else clamp15 = x[4:0];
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
  wire [31:0] phase_rate;
  wire        seed_load;
  wire [23:0] seed_x;
  wire [23:0] seed_y;
  wire [23:0] ang_seed;
  reg  signed [31:0] e_r;
  reg  [5:0]         fin_step;
  reg                fin_busy;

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
    .fin_busy     (fin_busy),
    .fin_step     (fin_step),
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
    .phase_rate   (phase_rate)
  );

  // ===========================================================================
  // Finisher state
  // ===========================================================================
  reg  [19:0]        l2v      [0:NL];
  reg  [47:0]        sum_e;
  reg  [47:0]        sum_a;
  wire [5:0]         sh_sp;
  wire               zero_sp;
  wire [23:0]        mag_sp;
  wire signed [23:0] ang_sp;
  wire signed [23:0] ang_sd;
  reg  signed [31:0] e_p;
  reg  signed [38:0] er_hi;
  reg  signed [38:0] er_lo;
  reg  signed [21:0] l_diff   [0:NUM_ANT-1];
  wire [3:0]         lg_n = {1'b0, s_n} + 4'd8;
  // the scaled slope angle fits 32 bits for every N
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [38:0] er_sum = ((er_hi <<< 12) + er_lo) >>> (lg_n + 4'd3);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [31:0] e_r_kp = e_r >>> KP;
  wire signed [31:0] e_p_kp = e_p >>> KP;
  wire signed [31:0] e_r_ki = e_r >>> KI;
  wire signed [31:0] e_p_ki = e_p >>> KI;
  reg  signed [21:0] lmeas    [0:NUM_ANT-1];
  reg  signed [21:0] t_val    [0:NUM_ANT-1];
  reg  signed [21:0] t_max;
  wire signed [19:0] lam_next [0:NUM_ANT-1];

  genvar gl;
  generate
    for (gl = 0; gl < NUM_ANT; gl = gl + 1) begin : g_lam
      // the smoothed value wraps at 20 bits like the stored one
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [21:0] sum = $signed({{2{lam[gl][19]}}, lam[gl]}) + (l_diff[gl] >>> KS);
      /* verilator lint_on UNUSEDSIGNAL */
      assign lam_next[gl] = sum[19:0];
    end
  endgenerate
  reg  [2:0]         n_en;
  reg  signed [31:0] s_acc;
  reg  signed [31:0] c_acc;
  reg                snr_sat;
  reg  signed [41:0] snr_prod;
  reg  signed [41:0] snr_rnd;
  reg  signed [21:0] g_tmp;
  reg  signed [21:0] t_part   [0:NUM_ANT-1];
  reg  [16:0]        v_keep;
  reg  [16:0]        v_add;
  reg  [16:0]        v_old;

  vz_chest_angle u_angle (
    .clk       (clk),
    .rst_n     (rst_n),
    .sts_done  (sts_done),
    .fin_busy  (fin_busy),
    .fin_step  (fin_step),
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
    .ang_sd    (ang_sd),
    .ang_seed  (ang_seed)
  );

  // An antenna index past NUM_ANT selects zero rather than past the word end
  function [47:0] ant_sum;
    input [NUM_ANT*48-1:0] sums;
    input [5:0]            ant;
    integer                k;
    begin
      ant_sum = 48'd0;
      for (k = 0; k < NUM_ANT; k = k + 1)
        if (ant == k[5:0]) ant_sum = sums[k*48+:48];
    end
  endfunction

  function ant_enabled;
    input [NUM_ANT-1:0] enables;
    input [5:0]         ant;
    integer             k;
    begin
      ant_enabled = 1'b0;
      for (k = 0; k < NUM_ANT; k = k + 1)
        if (ant == k[5:0]) ant_enabled = enables[k];
    end
  endfunction

  // log2 feed order: E per antenna, A per antenna, n, 1 + v, sum E, sum A
  reg  [47:0] l2_feed;
  wire [5:0]  feed_idx = fin_step - 6'd3;
  wire [5:0]  feed_an  = feed_idx - NA6;
  // results go to a table of NL + 1 entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0]  res_idx  = fin_step - 6'd6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    l2_feed = 48'd0;
    if (feed_idx < NA6) l2_feed = ant_sum(sts_e, feed_idx);
    else if (feed_idx < 2 * NA6) l2_feed = ant_sum(sts_a, feed_an);
    else if (feed_idx == 2 * NA6) l2_feed = {36'd0, sts_n};
    else if (feed_idx == 2 * NA6 + 6'd1) l2_feed = {31'd0, 17'd65536} + {31'd0, v_old};
    else if (feed_idx == 2 * NA6 + 6'd2) l2_feed = sum_e;
    else if (feed_idx == 2 * NA6 + 6'd3) l2_feed = sum_a;
  end

  always @(*) begin
    if (su_step == 4'd1) l2_in = {32'd0, reg_ce_noise_floor};
    else if (fin_busy && (fin_step >= 6'd3) && (fin_step < 6'd3 + NL6)) l2_in = l2_feed;
    else l2_in = {24'd0, mag_sp};
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  wire [NUM_ANT-1:0] en = in_ant_en;
  reg  [2:0]         en_count;
  reg  signed [21:0] t_best;
  integer            c;

  always @(*) begin
    en_count = 3'd0;
    t_best   = -22'sd2097152;
    for (c = 0; c < NUM_ANT; c = c + 1) begin
      if (en[c]) en_count = en_count + 3'd1;
      if (en[c] && (t_val[c] > t_best)) t_best = t_val[c];
    end
  end

  integer            a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_step      <= 4'd0;
      fin_step     <= 6'd0;
      fin_busy     <= 1'b0;
      trk_est      <= 1'b0;
      trk_upd      <= 1'b0;
      trk_xload    <= 1'b0;
      trk_wload    <= 1'b0;
      ce_snr_valid <= 1'b0;
      have_pre     <= 1'b0;
      n_pre        <= {NCODE_W{1'b0}};
      d_pre        <= {DCODE_W{1'b0}};
      r_post       <= 32'd0;
      p_post       <= 32'd0;
      r_rate       <= 32'd0;
      p_rate       <= 32'd0;
      bexp_ref     <= 6'd0;
      w_ok         <= 1'b0;
      g_exp        <= 6'sd0;
      for (i = 0; i < 3; i = i + 1) begin
        lab_r[i] <= 32'd0;
        lab_p[i] <= 32'd0;
        lab_b[i] <= 6'd0;
        lab_v[i] <= 17'd65536;
      end
      for (i = 0; i < NUM_ANT; i = i + 1) lam[i] <= 20'sd0;
    end else begin
      trk_xload     <= 1'b0;
      trk_wload     <= 1'b0;
      ce_snr_valid  <= 1'b0;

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
        bexp_ref <= d_bexp;
        for (a = 0; a < NUM_ANT; a = a + 1)
          lam[a] <= lam[a] + ({{14{bexp_ref[5]}}, bexp_ref} - {{14{d_bexp[5]}}, d_bexp}) * 20'sd2048;
        if (d_sym == {SYMIDX_W{1'b0}}) begin
          trk_est <= ~d_abort;
          trk_upd <= ~d_abort;
          if (d_abort) begin
            have_pre <= 1'b0;
            w_ok     <= 1'b0;
          end else begin
            if (!have_pre || (d_ncode != n_pre)) begin
              r_rate <= 32'd0;
              p_rate <= 32'd0;
            end
            have_pre <= 1'b1;
            n_pre    <= d_ncode;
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
                trk_db[i*5+:5]   <= clamp15($signed({seed_bexp[5], seed_bexp}) - $signed({s_bexp[5], s_bexp}));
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
          4'd4: begin
            lam_floor <= $signed(l2_out);
            for (a = 0; a < NUM_ANT; a = a + 1)
              lam_c[a] <= (lam[a] > $signed(l2_out)) ? lam[a] : $signed(l2_out);
          end
          4'd5: begin
            for (i = 0; i < 3; i = i + 1)
              trk_xinit[i*32+:32] <= -(x13[i] << (s_n + 3'd3));
            trk_xload <= 1'b1;
            for (a = 0; a < NUM_ANT; a = a + 1)
              w_x[a] <= $signed({{4{g_exp[5]}}, g_exp, 10'd0}) - lam_c[a];
          end
          default: begin
            trk_wload <= ~s_train;
            trk_g_exp <= (trk_est & w_ok & ~s_pre) ? g_exp : 6'd0;
            for (a = 0; a < NUM_ANT; a = a + 1) begin
              if (trk_est & w_ok & ~s_pre & en[a]) begin
                if ((20'sd15 - (w_x[a] >>> 10)) < 20'sd0) begin
                  trk_w_man[a*16+:16] <= 16'hFFFF;
                  trk_w_exp[a*6+:6]   <= 6'd0;
                end else if ((20'sd15 - (w_x[a] >>> 10)) > 20'sd63) begin
                  trk_w_man[a*16+:16] <= w_rom[a];
                  trk_w_exp[a*6+:6]   <= 6'd63;
                end else begin
                  trk_w_man[a*16+:16] <= w_rom[a];
                  trk_w_exp[a*6+:6]   <= 6'd15 - w_x[a][15:10];
                end
              end else begin
                trk_w_man[a*16+:16] <= 16'd0;
                trk_w_exp[a*6+:6]   <= 6'd63;
              end
            end
          end
        endcase
      end

      // -----------------------------------------------------------------------
      // end-of-symbol results
      // -----------------------------------------------------------------------
      if (sts_done) begin
        if (trk_upd) begin
          fin_busy <= 1'b1;
          fin_step <= 6'd0;
        end else if (!s_train) begin
          ce_snr_valid <= 1'b1;
          ce_snr_seq   <= s_seq;
          ce_snr       <= 16'h8000;
        end
      end else if (fin_busy) begin
        fin_step <= fin_step + 6'd1;
        if (fin_step == FIN_LAST) fin_busy <= 1'b0;
      end

      if (fin_busy) begin
        case (fin_step)
          6'd0: begin
            sum_e  <= 48'd0;
            sum_a  <= 48'd0;
            v_old  <= (s_s == 2'd1) ? lab_v[1] : ((s_s == 2'd2) ? lab_v[2] : lab_v[0]);
            n_en   <= en_count;
          end
          default: ;
        endcase

        // enabled sums, one antenna per step
        if ((fin_step < NA6) && ant_enabled(en, fin_step)) begin
          sum_e <= ((fin_step == 6'd0) ? 48'd0 : sum_e) + ant_sum(sts_e, fin_step);
          sum_a <= ((fin_step == 6'd0) ? 48'd0 : sum_a) + ant_sum(sts_a, fin_step);
        end

        // logarithm results three cycles after each feed
        if ((fin_step >= 6'd6) && (fin_step < 6'd6 + NL6)) l2v[res_idx[3:0]] <= l2_out;
        if (fin_step == 6'd33) l2v[NL] <= l2_out;

        case (fin_step)
          6'd29: begin
            er_hi   <= $signed({{3{ang_sd[23]}}, ang_sd[23:12]}) * 39'sd21846;
            er_lo   <= $signed({3'd0, ang_sd[11:0]}) * 39'sd21846;
          end
          6'd30: begin
            e_r   <= er_sum[31:0];
          end
          6'd34: begin
            e_p     <= {{8{ang_sp[23]}}, ang_sp} << 8;
            snr_sat <= (sum_e == 48'd0);
            for (a = 0; a < NUM_ANT; a = a + 1)
              t_part[a] <= $signed({2'b00, l2v[NUM_ANT+a]}) - $signed({2'b00, l2v[2*NUM_ANT]});
          end
          6'd36: begin
            for (a = 0; a < NUM_ANT; a = a + 1)
              lmeas[a] <= $signed({2'b00, l2v[a]}) - c_acc[21:0];
          end
          6'd37: begin
            for (a = 0; a < NUM_ANT; a = a + 1)
              l_diff[a] <= lmeas[a] - $signed({{2{lam[a][19]}}, lam[a]});
          end
          6'd38: begin
            for (a = 0; a < NUM_ANT; a = a + 1) begin
              if (s_pre) lam[a] <= lmeas[a][19:0];
              else lam[a] <= lam_next[a];
            end
            if (s_pre) begin
              // the preamble slope is half the angle of the two-apart pairs
              r_post <= e_p >>> 1;
              p_post <= 32'd0;
              // A seed beyond the bound is noise, so the rate rule stands
              if (trk_seed & seed_kept) r_rate <= seed_rate;
              for (i = 0; i < 3; i = i + 1) begin
                lab_r[i] <= e_p >>> 1;
                lab_p[i] <= 32'd0;
                lab_b[i] <= s_bexp;
                lab_v[i] <= 17'd65536;
              end
            end else begin
              r_post     <= r_pred + e_r_kp;
              p_post     <= p_pred + e_p_kp;
              r_rate     <= r_rate + e_r_ki;
              p_rate     <= p_rate + e_p_ki;
              lab_b[s_s] <= s_bexp;
            end
            v_keep <= v_old - (v_old >> (reg_ce_tf_shift - 3'd1));
            v_add  <= (v_old >> {reg_ce_tf_shift, 1'b0}) + (17'd65536 >> {reg_ce_tf_shift, 1'b0});
          end
          6'd39: begin
            if (!s_pre) begin
              lab_r[s_s] <= r_post;
              lab_p[s_s] <= p_post;
              if (reg_ce_tf_shift == 3'd0) lab_v[s_s] <= 17'd65536;
              else lab_v[s_s] <= v_keep + v_add;
            end
            for (a = 0; a < NUM_ANT; a = a + 1)
              t_val[a] <= t_part[a]
                          - ((lam[a] > lam_floor) ? $signed({{2{lam[a][19]}}, lam[a]})
                                                  : $signed({{2{lam_floor[19]}}, lam_floor}));
          end
          6'd40: begin
            snr_prod <= s_acc * DB_PER_L2;
            t_max    <= t_best;
          end
          6'd41: begin
            snr_rnd <= snr_prod + 42'sd512;
            g_tmp   <= (G_TARGET - clog2_en(n_en)) - (t_max >>> 10);
          end
          6'd42: begin
            ce_snr_valid <= 1'b1;
            ce_snr_seq   <= s_seq;
            if (snr_sat) ce_snr <= 16'h7FFF;
            else if ((snr_rnd >>> 10) > 42'sd32767) ce_snr <= 16'h7FFF;
            else if ((snr_rnd >>> 10) < -42'sd32768) ce_snr <= 16'h8000;
            else ce_snr <= snr_rnd[25:10];
            w_ok <= 1'b1;
            if (n_en == 3'd0) g_exp <= 6'sd0;
            else g_exp <= gexp_clamp(g_tmp);
          end
          6'd62: begin
            if (s_pre & trk_seed & seed_kept) p_rate <= phase_rate;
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
  wire c_acc_en = fin_busy & ((fin_step == 6'd34) | (fin_step == 6'd35));
  wire s_acc_en = fin_busy & (((fin_step >= 6'd34) & (fin_step <= 6'd38))
                              | ((fin_step == 6'd39) & ~s_pre & zero_sp));
  integer xi;

  always @(posedge clk) begin
    if (x13_en) begin
      for (xi = 0; xi < 3; xi = xi + 1)
        x13[xi] <= (su_step == 4'd3)
                   ? $signed(trk_dr[xi*32+:32] << 3) + $signed(trk_dr[xi*32+:32] << 2)
                   : x13[xi] + $signed(trk_dr[xi*32+:32]);
    end
    if (c_acc_en) begin
      c_acc <= (fin_step == 6'd34)
               ? $signed({12'd0, l2v[2*NUM_ANT]}) + (s_pre ? 32'sd0 : $signed({12'd0, l2v[2*NUM_ANT+1]}))
               : c_acc - (s_pre ? 32'sd0 : 32'sd16384);
    end
    if (s_acc_en) begin
      s_acc <= (fin_step == 6'd34) ? (s_pre ? $signed({12'd0, l2v[2*NUM_ANT+3]})
                                            : $signed({12'd0, l2v[NL]}) + $signed({16'd0, sh_sp, 10'd0}))
             : (fin_step == 6'd35) ? s_acc - (s_pre ? 32'sd0 : LOG2_K)
             : (fin_step == 6'd36) ? s_acc + (s_pre ? 32'sd0 : $signed({12'd0, l2v[2*NUM_ANT+1]}))
             : (fin_step == 6'd37) ? s_acc - (s_pre ? 32'sd0 : 32'sd16384)
             : (fin_step == 6'd38) ? s_acc - $signed({12'd0, l2v[2*NUM_ANT+2]})
             : -32'sd1073741824;
    end
  end

  function signed [5:0] gexp_clamp;
    input signed [21:0] x;
    begin
      if (x > 22'sd24) gexp_clamp = 6'sd24;
      else if (x < -22'sd24) gexp_clamp = -6'sd24;
      else gexp_clamp = x[5:0];
    end
  endfunction

  function signed [21:0] clog2_en;
    input [2:0] n;
    begin
      case (n)
        3'd1:    clog2_en = 22'sd0;
        3'd2:    clog2_en = 22'sd1;
        3'd3,
        3'd4:    clog2_en = 22'sd2;
        default: clog2_en = 22'sd3;
      endcase
    end
  endfunction

endmodule
