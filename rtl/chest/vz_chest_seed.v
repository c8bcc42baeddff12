// =============================================================================
// vz_chest_seed.v : rate seeds from tracking-only symbols
// =============================================================================

`include "vz_ports.vh"

module vz_chest_seed (
  input  wire                     clk,
  input  wire                     rst_n,

  // symbol start
  input  wire                     est_sos_p0,
  // only the sequence, symbol, size, prefix, flag and exponent fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_DESC_W-1:0]    est_desc_p0,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [1:0]               sos_stagger,
  input  wire [31:0]              sos_move,

  // symbol kind and seed of the current preamble
  output reg                      sym_train,
  output reg                      seed,
  output reg  [1:0]               seed_stagger,
  output reg  [31:0]              seed_moves,
  output reg  [5:0]               seed_bexp,

  // seed lag: log2 d of the record, and the lag exponent over the trackers'
  output wire [1:0]               seed_dist_shift,
  input  wire [1:0]               sts_lag_extra,

  // finisher steps
  input  wire                     fin_busy,
  input  wire [6:0]               fin_step,

  // seed noise: pairs of Sd, points of Z0, the angle of Sd and the preamble sums
  input  wire [11:0]              sts_pairs,
  input  wire [11:0]              sts_points,
  input  wire signed [23:0]       ang_sd,
  input  wire [47:0]              snr_sum_a,
  input  wire [47:0]              snr_sum_e,
  input  wire [2:0]               snr_ant_count,
  input  wire [47:0]              sts_pair_power,
  input  wire [23:0]              mag_sd,
  input  wire [5:0]               sh_sd,

  // slope error and seed sums of the preamble
  input  wire [31:0]              e_r,
  input  wire [47:0]              sts_z0_re,
  input  wire [47:0]              sts_z0_im,
  input  wire [39:0]              sts_z1_re,
  input  wire [39:0]              sts_z1_im,

  // slope-free seed vector through the shared CORDIC
  output wire                     seed_load,
  output wire [23:0]              seed_x,
  output wire [23:0]              seed_y,
  input  wire [23:0]              ang_seed,

  // rate seeds
  output reg  [31:0]              seed_rate,
  output reg                      seed_kept,
  output reg                      phase_kept,
  output wire [31:0]              phase_rate
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
  wire [SEQ_W-1:0]       d_seq   = est_desc_p0[DESC_SEQ_LSB+:SEQ_W];
  wire [NCODE_W-1:0]     d_ncode = est_desc_p0[DESC_N_LSB+:NCODE_W];
  wire [LCODE_W-1:0]     d_lcode = est_desc_p0[DESC_L_LSB+:LCODE_W];
  wire [DCODE_W-1:0]     d_dcode = est_desc_p0[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0]    d_sym   = est_desc_p0[DESC_SYM_LSB+:SYMIDX_W];
  wire [KDATA_W-1:0]     d_kdata = est_desc_p0[DESC_K_LSB+:KDATA_W];
  wire [DESC_BEXP_W-1:0] d_bexp  = est_desc_p0[DESC_BEXP_LSB+:DESC_BEXP_W];
  wire                   d_abort = est_desc_p0[DESC_FLAG_LSB+FLAG_ABORT];
  wire                   d_train = est_desc_p0[DESC_FLAG_LSB+FLAG_TRAIN];
  wire                   d_pre   = (d_sym == {SYMIDX_W{1'b0}});

  // Symbols to the next preamble, K + 1 - j. Only 1, 2 and 4 divide by a
  // shift, so another distance records nothing.
  wire [SYMIDX_W-1:0]    distance       = d_kdata + 8'd1 - d_sym;
  wire                   distance_ok    = (distance == 8'd1) | (distance == 8'd2)
                                          | (distance == 8'd4);
  wire [1:0]             distance_shift = distance[2] ? 2'd2 : (distance[1] ? 2'd1 : 2'd0);
  wire [SEQ_W-1:0]       seq_target     = d_seq + {{(SEQ_W-3){1'b0}}, distance[2:0]};

  // ===========================================================================
  // Record of the last tracking-only symbol
  // ===========================================================================
  reg                    train_valid;
  reg  [1:0]             train_stagger;
  reg  [NCODE_W-1:0]     train_ncode;
  reg  [LCODE_W-1:0]     train_lcode;
  reg  [DCODE_W-1:0]     train_dcode;
  reg  [5:0]             train_bexp;
  reg  [1:0]             train_shift;
  reg  [31:0]            train_moves;
  reg  [SEQ_W-1:0]       train_target;
  reg  [SEQ_W-1:0]       train_expect;
  reg  [1:0]             seed_shift;
  reg  [1:0]             seed_extra;

  wire                   seq_next = (d_seq == train_expect);

  assign seed_dist_shift = train_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_train     <= 1'b0;
      seed          <= 1'b0;
      seed_stagger  <= 2'd0;
      seed_moves    <= 32'd0;
      seed_bexp     <= 6'd0;
      seed_shift    <= 2'd0;
      seed_extra    <= 2'd0;
      train_valid   <= 1'b0;
      train_stagger <= 2'd0;
      train_ncode   <= {NCODE_W{1'b0}};
      train_lcode   <= {LCODE_W{1'b0}};
      train_dcode   <= {DCODE_W{1'b0}};
      train_bexp    <= 6'd0;
      train_shift   <= 2'd0;
      train_moves   <= 32'd0;
      train_target  <= {SEQ_W{1'b0}};
      train_expect  <= {SEQ_W{1'b0}};
    end else if (est_sos_p0) begin
      sym_train <= d_train & ~d_pre;
      seed      <= 1'b0;
      // A symbol issued without a window leaves a gap in the sequence
      // numbers, and its move is missing from the move sum. The record is
      // therefore voided at the first symbol that does not carry the next
      // number, whatever the missing move, and only the preamble exactly d
      // numbers on may seed. Another prefix length would scale the drift.
      if (d_pre) begin
        seed         <= ~d_abort & train_valid & seq_next & (d_seq == train_target)
                        & (d_ncode == train_ncode) & (d_lcode == train_lcode)
                        & (d_dcode == train_dcode);
        seed_stagger <= train_stagger;
        seed_moves   <= train_moves + sos_move;
        seed_bexp    <= train_bexp;
        seed_shift   <= train_shift;
        seed_extra   <= sts_lag_extra;
        train_valid  <= 1'b0;
      end else if (d_train & ~d_abort) begin
        train_valid   <= distance_ok;
        train_stagger <= sos_stagger;
        train_ncode   <= d_ncode;
        train_lcode   <= d_lcode;
        train_dcode   <= d_dcode;
        train_bexp    <= d_bexp;
        train_shift   <= distance_shift;
        train_moves   <= 32'd0;
        train_target  <= seq_target;
        train_expect  <= d_seq + {{(SEQ_W-1){1'b0}}, 1'b1};
      end else begin
        train_valid  <= train_valid & seq_next;
        train_moves  <= train_moves + sos_move;
        train_expect <= train_expect + {{(SEQ_W-1){1'b0}}, 1'b1};
      end
    end
  end

  // ===========================================================================
  // Calibrated constants
  // ===========================================================================
  // SNR floor and gate thresholds, Q.10 log2 units
  localparam signed [17:0] GATE_S_FLOOR  = 18'sd0;
  localparam signed [19:0] GATE_Q_SIG    = 20'sd49049;
  localparam signed [19:0] GATE_Q_ABS    = 20'sd20502;
  localparam signed [17:0] PHASE_S_FLOOR = 18'sd850;
  localparam signed [17:0] PHASE_Q_SIG   = 18'sd49613;
  localparam signed [17:0] PHASE_Q_ABS   = 18'sd14959;
  // s of a preamble whose odd subcarriers are exactly zero
  localparam signed [16:0] SNR_SAT       = 17'sd32767;
  // 2048 - 2·737, the CORDIC gain of |Sd| taken out twice
  localparam signed [19:0] PAIR_OFFSET   = 20'sd574;
  // largest slope change E(N) of a common-phase seed, N = 256 to 4,096
  localparam [22:0] PHASE_E256 = 23'd2629097;
  localparam [22:0] PHASE_E512 = 23'd1314548;
  localparam [22:0] PHASE_E1K  = 23'd657274;
  localparam [22:0] PHASE_E2K  = 23'd328637;
  localparam [22:0] PHASE_E4K  = 23'd164318;

  // ===========================================================================
  // Finisher steps
  // ===========================================================================
  localparam [6:0] STEP_DIFF   = 7'd5;
  localparam [6:0] STEP_L2D    = 7'd6;
  localparam [6:0] STEP_L2E    = 7'd7;
  localparam [6:0] STEP_L2N    = 7'd8;
  localparam [6:0] STEP_L2A    = 7'd9;
  localparam [6:0] STEP_L2M    = 7'd10;
  localparam [6:0] STEP_L2P    = 7'd11;
  localparam [6:0] STEP_SNR    = 7'd13;
  localparam [6:0] STEP_BASE   = 7'd14;
  localparam [6:0] STEP_PREC   = 7'd15;
  localparam [6:0] STEP_PCMP   = 7'd16;
  localparam [6:0] STEP_ABS    = 7'd29;
  localparam [6:0] STEP_L2ANG  = 7'd30;
  localparam [6:0] STEP_L2MAG  = 7'd31;
  localparam [6:0] STEP_PAIR   = 7'd35;
  localparam [6:0] STEP_SIG    = 7'd36;
  localparam [6:0] STEP_RATE   = 7'd31;
  localparam [6:0] STEP_PROD   = 7'd32;
  localparam [6:0] STEP_PART   = 7'd33;
  localparam [6:0] STEP_SUM    = 7'd34;
  localparam [6:0] STEP_VEC    = 7'd35;
  localparam [6:0] STEP_NORM   = 7'd36;
  localparam [6:0] STEP_RANGE  = 7'd36;
  localparam [6:0] STEP_KEEP   = 7'd37;
  localparam [6:0] STEP_LOAD   = 7'd37;
  localparam [6:0] STEP_BETA   = 7'd63;
  localparam [6:0] STEP_L2BETA = 7'd64;
  localparam [6:0] STEP_SIGP   = 7'd68;
  localparam [6:0] STEP_PKEEP  = 7'd69;
  localparam       L2_DELAY   = 3;
  localparam [16:0] TWO_PI_Q13 = 17'd51472;

  wire step_diff  = fin_busy & (fin_step == STEP_DIFF);
  wire step_snr   = fin_busy & (fin_step == STEP_SNR);
  wire step_base  = fin_busy & (fin_step == STEP_BASE);
  wire step_prec  = fin_busy & (fin_step == STEP_PREC);
  wire step_pcmp  = fin_busy & (fin_step == STEP_PCMP);
  wire step_abs   = fin_busy & (fin_step == STEP_ABS);
  wire step_pair  = fin_busy & (fin_step == STEP_PAIR);
  wire step_sig   = fin_busy & (fin_step == STEP_SIG);
  wire step_range = fin_busy & (fin_step == STEP_RANGE);
  wire step_rate  = fin_busy & (fin_step == STEP_RATE);
  wire step_prod  = fin_busy & (fin_step == STEP_PROD);
  wire step_keep  = fin_busy & (fin_step == STEP_KEEP);
  wire step_part  = fin_busy & (fin_step == STEP_PART);
  wire step_sum   = fin_busy & (fin_step == STEP_SUM);
  wire step_vec   = fin_busy & (fin_step == STEP_VEC);
  wire step_norm  = fin_busy & (fin_step == STEP_NORM);
  wire step_beta  = fin_busy & (fin_step == STEP_BETA);
  wire step_sigp  = fin_busy & (fin_step == STEP_SIGP);
  wire step_pkeep = fin_busy & (fin_step == STEP_PKEEP);

  // ===========================================================================
  // Seed gate, steps 5 to 15 and 29 to 37
  // ===========================================================================
  reg  [48:0]        snr_diff;
  reg                noise_zero;
  reg                signal_pos;
  reg  [23:0]        alpha_abs;
  reg  [47:0]        l2_in;
  wire [19:0]        l2_out;
  reg  [15:0]        l2_diff;
  reg  [15:0]        l2_noise;
  reg  [15:0]        l2_pairs;
  reg  [15:0]        l2_ants;
  reg  [15:0]        l2_alpha;
  reg  [15:0]        l2_power;
  reg  [15:0]        l2_mag;
  reg  signed [16:0] snr_s;
  reg  signed [19:0] gate_base;
  reg  signed [19:0] gate_pair;
  reg  signed [19:0] gate_prec;
  reg  signed [19:0] gate_sig;
  reg                floor_pass;
  reg                floor_p_pass;
  wire               prec_pass;
  wire               sig_pass;
  reg  [15:0]        l2_points;
  reg  [23:0]        beta_abs;
  reg  [15:0]        l2_beta;
  reg  signed [17:0] phase_base;
  reg  signed [17:0] phase_prec;
  reg  signed [17:0] phase_sig;
  reg                phase_prec_pass;

  // the seed's e is eR taken at the seed lag
  wire [2:0]         prec_shift = {1'b0, seed_shift} + {1'b0, seed_extra};
  wire signed [31:0] seed_e     = $signed(e_r) >>> seed_extra;

  // Every result stays below 49,152, so the upper bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0]        l2_result = l2_out;
  /* verilator lint_on UNUSEDSIGNAL */

  vz_chest_log2 u_log2 (
    .clk    (clk),
    .in_x   (l2_in),
    .out_l2 (l2_out)
  );

  always @(*) begin
    l2_in = 48'd0;
    if (fin_busy) begin
      case (fin_step)
        STEP_L2D:    l2_in = snr_diff[47:0];
        STEP_L2E:    l2_in = snr_sum_e;
        STEP_L2N:    l2_in = {36'd0, sts_pairs};
        STEP_L2A:    l2_in = {45'd0, snr_ant_count};
        STEP_L2M:    l2_in = {36'd0, sts_points};
        STEP_L2P:    l2_in = sts_pair_power;
        STEP_L2ANG:  l2_in = {24'd0, alpha_abs};
        STEP_L2MAG:  l2_in = {24'd0, mag_sd};
        STEP_L2BETA: l2_in = {24'd0, beta_abs};
        default:     l2_in = 48'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    // preamble S/N
    if (step_diff) begin
      snr_diff   <= {1'b0, snr_sum_a} - {1'b0, snr_sum_e};
      noise_zero <= (snr_sum_e == 48'd0);
    end
    if (fin_busy & (fin_step == STEP_L2D)) signal_pos <= ~snr_diff[48] & (snr_diff != 49'd0);
    if (fin_busy & (fin_step == STEP_L2D + L2_DELAY)) l2_diff <= l2_result[15:0];
    if (fin_busy & (fin_step == STEP_L2E + L2_DELAY)) l2_noise <= l2_result[15:0];
    if (fin_busy & (fin_step == STEP_L2N + L2_DELAY)) l2_pairs <= l2_result[15:0];
    if (fin_busy & (fin_step == STEP_L2A + L2_DELAY)) l2_ants <= l2_result[15:0];
    if (step_snr) snr_s <= noise_zero ? SNR_SAT : ($signed({1'b0, l2_diff}) - $signed({1'b0, l2_noise}));

    // SNR floor and the S/N part of the gate
    if (step_base) gate_base <= $signed({4'b0000, l2_pairs}) + $signed({4'b0000, l2_ants})
                                + $signed({{3{snr_s[16]}}, snr_s});
    if (step_prec) begin
      floor_pass   <= signal_pos & ($signed({snr_s[16], snr_s}) >= GATE_S_FLOOR);
      floor_p_pass <= signal_pos & ($signed({snr_s[16], snr_s}) >= PHASE_S_FLOOR);
    end

    // pair power against the magnitude of Sd, 2 L2|Sd| - 2 L2(P) + 2048
    if (fin_busy & (fin_step == STEP_L2P + L2_DELAY)) l2_power <= l2_result[15:0];
    if (fin_busy & (fin_step == STEP_L2MAG + L2_DELAY)) l2_mag <= l2_result[15:0];
    if (step_pair) gate_pair <= $signed({3'b000, l2_mag, 1'b0}) + $signed({3'b000, sh_sd, 11'd0})
                                - $signed({3'b000, l2_power, 1'b0}) + PAIR_OFFSET;

    // significance and precision of the angle of Sd
    if (step_abs) alpha_abs <= ang_sd[23] ? (~ang_sd + 24'd1) : ang_sd;
    if (fin_busy & (fin_step == STEP_L2ANG + L2_DELAY)) l2_alpha <= l2_result[15:0];
    if (step_sig) begin
      gate_sig  <= $signed({3'b000, l2_alpha, 1'b0}) + gate_base + gate_pair;
      gate_prec <= gate_base + $signed({6'd0, prec_shift, 11'd0}) + gate_pair;
    end
  end

  assign sig_pass  = (gate_sig >= GATE_Q_SIG);
  assign prec_pass = (gate_prec >= GATE_Q_ABS);

  // ===========================================================================
  // Slope-rate seed and its bounds, steps 31 and 37
  // ===========================================================================
  reg  [NCODE_W-1:0] seed_ncode;
  reg                rate_in_bound;
  reg                phase_in_range;
  reg                phase_range;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_ncode <= {NCODE_W{1'b0}};
    else if (est_sos_p0 & d_pre) seed_ncode <= d_ncode;
  end

  always @(posedge clk) begin
    if (step_rate) seed_rate <= seed_e >>> seed_shift;
  end

  // one sample per symbol, 2^22 at most
  always @(*) begin
    case (seed_ncode)
      NCODE_2K: rate_in_bound = (seed_rate[31:21] == 11'h000)
                                | ((seed_rate[31:21] == 11'h7FF) & (seed_rate[20:0] != 21'd0));
      NCODE_4K: rate_in_bound = (seed_rate[31:20] == 12'h000)
                                | ((seed_rate[31:20] == 12'hFFF) & (seed_rate[19:0] != 20'd0));
      default:  rate_in_bound = (seed_rate[31:22] == 10'h000)
                                | ((seed_rate[31:22] == 10'h3FF) & (seed_rate[21:0] != 22'd0));
    endcase
  end

  reg  [22:0] phase_e;

  always @(*) begin
    case (seed_ncode)
      NCODE_256: phase_e = PHASE_E256;
      NCODE_512: phase_e = PHASE_E512;
      NCODE_1K:  phase_e = PHASE_E1K;
      NCODE_2K:  phase_e = PHASE_E2K;
      default:   phase_e = PHASE_E4K;
    endcase
    phase_in_range = (seed_e <= $signed({9'd0, phase_e}))
                     & (seed_e >= -$signed({9'd0, phase_e}));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_kept   <= 1'b0;
      phase_range <= 1'b0;
      phase_kept  <= 1'b0;
    end else begin
      // a zero Sd has no angle to seed from
      if (step_keep) seed_kept <= floor_pass & (mag_sd != 24'd0) & (sig_pass | prec_pass)
                                  & rate_in_bound;
      if (step_range) phase_range <= floor_p_pass & rate_in_bound & phase_in_range;
      // the significance decision is folded into the keep step
      if (step_pkeep) phase_kept <= phase_range & (phase_prec_pass | (phase_sig >= PHASE_Q_SIG));
    end
  end

  // ===========================================================================
  // Slope removal, steps 31 to 35
  // ===========================================================================
  // A taken common-phase seed has |e| <= E(256) < 2^22, so the low 23 bits
  // are the whole value and c fits 22 bits. Other values are never taken.
  // c and Z1 are split in halves to keep each product within 18 by 18 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [40:0] c_full = $signed(seed_e[22:0]) * $signed({1'b0, TWO_PI_Q13});
  /* verilator lint_on UNUSEDSIGNAL */
  reg  signed [21:0] slope_c;
  reg  signed [30:0] pr_hh;
  reg  signed [31:0] pr_hl;
  reg  signed [31:0] pr_lh;
  reg  signed [31:0] pr_ll;
  reg  signed [30:0] pi_hh;
  reg  signed [31:0] pi_hl;
  reg  signed [31:0] pi_lh;
  reg  signed [31:0] pi_ll;
  reg  signed [42:0] part_re_hi;
  reg  signed [43:0] part_re_lo;
  reg  signed [42:0] part_im_hi;
  reg  signed [43:0] part_im_lo;
  reg  signed [63:0] corr_re;
  reg  signed [63:0] corr_im;
  reg  signed [63:0] vec_re;
  reg  signed [63:0] vec_im;

  wire signed [10:0] c_hi = slope_c[21:11];
  wire signed [11:0] c_lo = {1'b0, slope_c[10:0]};

  always @(posedge clk) begin
    if (step_rate) slope_c <= c_full[37:16];
    if (step_prod) begin
      pr_hh <= c_hi * $signed(sts_z1_im[39:20]);
      pr_hl <= c_hi * $signed({1'b0, sts_z1_im[19:0]});
      pr_lh <= c_lo * $signed(sts_z1_im[39:20]);
      pr_ll <= c_lo * $signed({1'b0, sts_z1_im[19:0]});
      pi_hh <= c_hi * $signed(sts_z1_re[39:20]);
      pi_hl <= c_hi * $signed({1'b0, sts_z1_re[19:0]});
      pi_lh <= c_lo * $signed(sts_z1_re[39:20]);
      pi_ll <= c_lo * $signed({1'b0, sts_z1_re[19:0]});
    end
    // c times the upper and the lower half of Z1
    if (step_part) begin
      part_re_hi <= $signed({pr_hh, 11'd0}) + $signed({{11{pr_lh[31]}}, pr_lh});
      part_re_lo <= $signed({pr_hl[31], pr_hl, 11'd0}) + $signed({{12{pr_ll[31]}}, pr_ll});
      part_im_hi <= $signed({pi_hh, 11'd0}) + $signed({{11{pi_lh[31]}}, pi_lh});
      part_im_lo <= $signed({pi_hl[31], pi_hl, 11'd0}) + $signed({{12{pi_ll[31]}}, pi_ll});
    end
    if (step_sum) begin
      corr_re <= $signed({{1{part_re_hi[42]}}, part_re_hi, 20'd0})
                 + $signed({{20{part_re_lo[43]}}, part_re_lo});
      corr_im <= $signed({{1{part_im_hi[42]}}, part_im_hi, 20'd0})
                 + $signed({{20{part_im_lo[43]}}, part_im_lo});
    end
    if (step_vec) begin
      vec_re <= $signed({{3{sts_z0_re[47]}}, sts_z0_re, 13'd0}) + corr_re;
      vec_im <= $signed({{3{sts_z0_im[47]}}, sts_z0_im, 13'd0}) - corr_im;
    end
  end

  // ===========================================================================
  // Normalization, steps 36 and 37
  // ===========================================================================
  function [5:0] norm_shift;
    input [63:0] re;
    input [63:0] im;
    reg   [63:0] ones;
    reg   [6:0]  bl;
    // the bit length stays below 64, so the top bit of the excess is 0
    /* verilator lint_off UNUSEDSIGNAL */
    reg   [6:0]  over;
    /* verilator lint_on UNUSEDSIGNAL */
    integer      b;
    begin
      ones = (re ^ {64{re[63]}}) | (im ^ {64{im[63]}});
      bl   = 7'd0;
      for (b = 0; b < 64; b = b + 1)
        if (ones[b]) bl = b[6:0] + 7'd1;
      over       = bl - 7'd21;
      norm_shift = (bl > 7'd21) ? over[5:0] : 6'd0;
    end
  endfunction

  reg  [5:0]  vec_shift;
  reg         vec_zero;

  always @(posedge clk) begin
    if (step_norm) begin
      vec_shift <= norm_shift(vec_re, vec_im);
      vec_zero  <= (vec_re == 64'sd0) & (vec_im == 64'sd0);
    end
  end

  // the shifted parts lie below 2^21
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [63:0] norm_re = vec_re >>> vec_shift;
  wire signed [63:0] norm_im = vec_im >>> vec_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seed_load = fin_busy & (fin_step == STEP_LOAD);
  assign seed_x    = norm_re[23:0];
  assign seed_y    = norm_im[23:0];

  // ===========================================================================
  // Common-phase gate, steps 13 to 16 and 63 to 68
  // ===========================================================================
  always @(posedge clk) begin
    if (fin_busy & (fin_step == STEP_L2M + L2_DELAY)) l2_points <= l2_result[15:0];
    if (step_base) phase_base <= $signed({2'b00, l2_points}) + $signed({2'b00, l2_ants})
                                 + $signed({snr_s[16], snr_s});
    if (step_prec) phase_prec <= phase_base + $signed({5'd0, seed_shift, 11'd0});
    if (step_pcmp) phase_prec_pass <= (phase_prec >= PHASE_Q_ABS);

    // a zero U counts as angle 0, whatever the CORDIC returns for it
    if (step_beta) beta_abs <= vec_zero ? 24'd0 : (ang_seed[23] ? (~ang_seed + 24'd1) : ang_seed);
    if (fin_busy & (fin_step == STEP_L2BETA + L2_DELAY)) l2_beta <= l2_result[15:0];
    if (step_sigp) phase_sig <= $signed({1'b0, l2_beta, 1'b0}) + phase_base;
  end

  // ===========================================================================
  // Common-phase rate seed
  // ===========================================================================
  wire signed [31:0] phase_err   = {ang_seed, 8'd0};
  wire signed [31:0] phase_shift = phase_err >>> seed_shift;

  assign phase_rate = vec_zero ? 32'd0 : phase_shift;

endmodule
