// =============================================================================
// vz_chest_noise.v : noise tracker, combiner weights and SNR
// =============================================================================

`include "vz_ports.vh"

module vz_chest_noise #(
  parameter NUM_ANT = 4
) (
  input  wire                        clk,
  input  wire                        rst_n,
  input  wire [NUM_ANT-1:0]          in_ant_en,
  input  wire [2:0]                  reg_ce_tf_shift,
  input  wire [15:0]                 reg_ce_noise_floor,

  // symbol start
  input  wire                        est_sos_p0,
  // only the symbol, flag and exponent fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_DESC_W-1:0]       est_desc_p0,
  /* verilator lint_on UNUSEDSIGNAL */

  // tracker sequence and symbol registers
  input  wire [3:0]                  su_step,
  input  wire                        fin_busy,
  input  wire [5:0]                  fin_step,
  input  wire                        trk_est,
  input  wire                        trk_upd,
  input  wire                        s_pre,
  input  wire [1:0]                  s_s,
  input  wire                        s_train,
  input  wire [`VZ_SEQ_W-1:0]        s_seq,

  // symbol statistics and common-phase magnitude
  input  wire                        sts_done,
  input  wire [NUM_ANT*48-1:0]       sts_e,
  input  wire [NUM_ANT*48-1:0]       sts_a,
  input  wire [11:0]                 sts_n,
  input  wire [5:0]                  sh_sp,
  input  wire                        zero_sp,
  input  wire [23:0]                 mag_sp,

  // per-symbol combiner weights
  output reg                         trk_wload,
  output reg  [NUM_ANT*16-1:0]       trk_w_man,
  output reg  [NUM_ANT*6-1:0]        trk_w_exp,
  output reg  [5:0]                  trk_g_exp,

  // antenna weight shifts of the symbol and the usable-symbol decision
  output reg  [NUM_ANT*4-1:0]        trk_w_shift,
  output reg                         trk_use,

  // preamble sums over the enabled antennas, for the seed gate
  output wire [47:0]                 snr_sum_a,
  output wire [47:0]                 snr_sum_e,
  output wire [2:0]                  snr_ant_count,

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

  localparam        KS        = 2;
  localparam signed G_TARGET  = 11;
  localparam signed [31:0] LOG2_K    = 32'sd737;
  localparam signed [41:0] DB_PER_L2 = 42'sd771;
  localparam        NL        = 2 * NUM_ANT + 4;
  localparam [5:0]  NA6       = NUM_ANT[5:0];
  localparam [5:0]  NL6       = NL[5:0];
  // usable-symbol threshold on 2s + L2(n) + L2(a), Q.10 log2 units
  localparam signed [33:0] Q_USE = 34'sd9024;
  localparam signed [21:0] T_MIN = 22'sd1024;  // S/N per pilot of 0 dB, log2(1 + S/N) = 1

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
  wire [SYMIDX_W-1:0]    d_sym   = est_desc_p0[DESC_SYM_LSB+:SYMIDX_W];
  wire [DESC_BEXP_W-1:0] d_bexp  = est_desc_p0[DESC_BEXP_LSB+:DESC_BEXP_W];
  wire                   d_abort = est_desc_p0[DESC_FLAG_LSB+FLAG_ABORT];

  // ===========================================================================
  // Noise state
  // ===========================================================================
  reg  [16:0]            lab_v     [0:2];
  reg  [5:0]             bexp_ref;
  reg  signed [19:0]     lam       [0:NUM_ANT-1];
  reg                    w_ok;
  reg  signed [5:0]      g_exp;
  reg  signed [19:0]     lam_floor;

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
  // Weight setup
  // ===========================================================================
  reg  signed [19:0] lam_c    [0:NUM_ANT-1];
  wire [5:0]         w_idx    [0:NUM_ANT-1];
  wire [15:0]        w_rom    [0:NUM_ANT-1];
  reg  signed [19:0] w_x      [0:NUM_ANT-1];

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

  // ===========================================================================
  // Antenna weight shifts
  // ===========================================================================
  // An antenna enters the sums over antennas with the weight 2^-u, u the
  // whole steps of log2 by which its noise exceeds the least noise of the
  // enabled antennas. The shifts stay 0 from a reset or a change of the
  // enables until a preamble has measured every antenna.
  // An antenna whose last preamble showed S/N per pilot below 0 dB adds
  // noise to the sums without signal, so it takes the largest shift and
  // sets no reference, as long as some enabled antenna carries signal.
  reg  signed [19:0] lam_min;
  reg                lam_all;
  reg  [NUM_ANT-1:0] en_q;
  reg  signed [19:0] lam_low;
  reg  [3:0]         w_shift  [0:NUM_ANT-1];
  reg  [NUM_ANT-1:0] sig_q;
  wire               sig_any;
  integer            lm;

  assign sig_any = |(sig_q & in_ant_en);

  always @(*) begin
    lam_low = 20'sd524287;
    for (lm = 0; lm < NUM_ANT; lm = lm + 1)
      if (in_ant_en[lm] && (sig_q[lm] || !sig_any) && (lam_c[lm] < lam_low)) lam_low = lam_c[lm];
  end

  genvar gw;
  generate
    for (gw = 0; gw < NUM_ANT; gw = gw + 1) begin : g_shift
      // the fraction below one step is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [21:0] excess = $signed({{2{lam_c[gw][19]}}, lam_c[gw]})
                                  - $signed({{2{lam_min[19]}}, lam_min});
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [11:0] steps  = excess[21:10];
      always @(*) begin
        if (!lam_all) w_shift[gw] = 4'd0;
        else if (sig_any && !sig_q[gw]) w_shift[gw] = 4'd15;
        else if (steps < 12'sd0) w_shift[gw] = 4'd0;
        else if (steps > 12'sd15) w_shift[gw] = 4'd15;
        else w_shift[gw] = steps[3:0];
      end
    end
  endgenerate

  // ===========================================================================
  // Finisher state
  // ===========================================================================
  reg  [19:0]        l2v      [0:NL];
  reg  [47:0]        sum_e;
  reg  [47:0]        sum_a;
  reg  signed [21:0] l_diff   [0:NUM_ANT-1];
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
  reg  [47:0]        term_e;
  reg  [47:0]        term_a;
  reg  [47:0]        e_max;
  reg  [15:0]        l2_emax;
  reg  signed [16:0] ant_term;
  reg  signed [33:0] use_t;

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

  function [3:0] ant_shift;
    input [NUM_ANT*4-1:0] shifts;
    input [5:0]           ant;
    integer               k;
    begin
      ant_shift = 4'd0;
      for (k = 0; k < NUM_ANT; k = k + 1)
        if (ant == k[5:0]) ant_shift = shifts[k*4+:4];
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
    else if (fin_busy && (fin_step == 6'd3 + NL6)) l2_in = e_max;
    else l2_in = {24'd0, mag_sp};
  end

  // ===========================================================================
  // Enabled antennas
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

  // ===========================================================================
  // Noise, weights and SNR per symbol
  // ===========================================================================
  integer            i;
  integer            a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_wload    <= 1'b0;
      ce_snr_valid <= 1'b0;
      bexp_ref     <= 6'd0;
      w_ok         <= 1'b0;
      trk_use      <= 1'b0;
      trk_w_shift  <= {(NUM_ANT*4){1'b0}};
      lam_all      <= 1'b0;
      sig_q        <= {NUM_ANT{1'b0}};
      en_q         <= {NUM_ANT{1'b0}};
      g_exp        <= 6'sd0;
      for (i = 0; i < 3; i = i + 1) lab_v[i] <= 17'd65536;
      for (i = 0; i < NUM_ANT; i = i + 1) lam[i] <= 20'sd0;
    end else begin
      trk_wload    <= 1'b0;
      ce_snr_valid <= 1'b0;
      en_q         <= en;
      if (en != en_q) lam_all <= 1'b0;
      else if (fin_busy && (fin_step == 6'd38) && s_pre) lam_all <= 1'b1;

      // symbol setup
      if (est_sos_p0) begin
        bexp_ref <= d_bexp;
        for (a = 0; a < NUM_ANT; a = a + 1)
          lam[a] <= lam[a] + ({{14{bexp_ref[5]}}, bexp_ref} - {{14{d_bexp[5]}}, d_bexp}) * 20'sd2048;
        if ((d_sym == {SYMIDX_W{1'b0}}) && d_abort) w_ok <= 1'b0;
      end else begin
        case (su_step)
          4'd4: begin
            lam_floor <= $signed(l2_out);
            for (a = 0; a < NUM_ANT; a = a + 1)
              lam_c[a] <= (lam[a] > $signed(l2_out)) ? lam[a] : $signed(l2_out);
          end
          4'd5: begin
            for (a = 0; a < NUM_ANT; a = a + 1)
              w_x[a] <= $signed({{4{g_exp[5]}}, g_exp, 10'd0}) - lam_c[a];
            lam_min <= lam_low;
          end
          4'd6: begin
            for (a = 0; a < NUM_ANT; a = a + 1)
              trk_w_shift[a*4+:4] <= w_shift[a];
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
          default: ;
        endcase
      end

      // symbols without a valid estimate
      if (sts_done && !trk_upd && !s_train) begin
        ce_snr_valid <= 1'b1;
        ce_snr_seq   <= s_seq;
        ce_snr       <= 16'h8000;
      end

      if (fin_busy) begin
        if (fin_step == 6'd0) begin
          sum_e <= 48'd0;
          sum_a <= 48'd0;
          v_old <= (s_s == 2'd1) ? lab_v[1] : ((s_s == 2'd2) ? lab_v[2] : lab_v[0]);
          n_en  <= en_count;
        end

        // weighted enabled sums, each term added one step after its shift
        if (fin_step < NA6) begin
          term_e <= ant_enabled(en, fin_step) ? (ant_sum(sts_e, fin_step) >> ant_shift(trk_w_shift, fin_step))
                                              : 48'd0;
          term_a <= ant_enabled(en, fin_step) ? (ant_sum(sts_a, fin_step) >> ant_shift(trk_w_shift, fin_step))
                                              : 48'd0;
        end
        if ((fin_step != 6'd0) && (fin_step <= NA6)) begin
          sum_e <= sum_e + term_e;
          sum_a <= sum_a + term_a;
          e_max <= ((fin_step == 6'd1) || (term_e > e_max)) ? term_e : e_max;
        end
        if (fin_step == 6'd6 + NL6) l2_emax <= l2_out[15:0];

        // logarithm results three cycles after each feed
        if ((fin_step >= 6'd6) && (fin_step < 6'd6 + NL6)) l2v[res_idx[3:0]] <= l2_out;
        if (fin_step == 6'd33) l2v[NL] <= l2_out;

        case (fin_step)
          6'd34: begin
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
              for (i = 0; i < 3; i = i + 1) lab_v[i] <= 17'd65536;
            end
            v_keep <= v_old - (v_old >> (reg_ce_tf_shift - 3'd1));
            v_add  <= (v_old >> {reg_ce_tf_shift, 1'b0}) + (17'd65536 >> {reg_ce_tf_shift, 1'b0});
          end
          6'd39: begin
            // the antenna count of the gate never exceeds ΣE over the largest term
            ant_term <= ($signed({1'b0, l2v[2*NUM_ANT+2][15:0]}) - $signed({1'b0, l2_emax})
                         < $signed({5'd0, l2_ants(n_en)}))
                        ? ($signed({1'b0, l2v[2*NUM_ANT+2][15:0]}) - $signed({1'b0, l2_emax}))
                        : $signed({5'd0, l2_ants(n_en)});
            if (!s_pre) begin
              if (reg_ce_tf_shift == 3'd0) lab_v[s_s] <= 17'd65536;
              else lab_v[s_s] <= v_keep + v_add;
            end
            for (a = 0; a < NUM_ANT; a = a + 1)
              t_val[a] <= t_part[a]
                          - ((lam[a] > lam_floor) ? $signed({{2{lam[a][19]}}, lam[a]})
                                                  : $signed({{2{lam_floor[19]}}, lam_floor}));
          end
          6'd40: begin
            if (s_pre) begin
              for (a = 0; a < NUM_ANT; a = a + 1) sig_q[a] <= (t_val[a] >= T_MIN);
            end
            snr_prod <= s_acc * DB_PER_L2;
            t_max    <= t_best;
            use_t    <= $signed({s_acc[31], s_acc, 1'b0}) + $signed({14'd0, l2v[2*NUM_ANT]})
                        + $signed({{17{ant_term[16]}}, ant_term});
          end
          6'd41: begin
            snr_rnd <= snr_prod + 42'sd512;
            g_tmp   <= (G_TARGET - clog2_en(n_en)) - (t_max >>> 10);
            trk_use <= (use_t >= Q_USE);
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
  wire c_acc_en = fin_busy & ((fin_step == 6'd34) | (fin_step == 6'd35));
  wire s_acc_en = fin_busy & (((fin_step >= 6'd34) & (fin_step <= 6'd38))
                              | ((fin_step == 6'd39) & ~s_pre & zero_sp));

  always @(posedge clk) begin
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

  assign snr_sum_a     = sum_a;
  assign snr_sum_e     = sum_e;
  assign snr_ant_count = n_en;

  function signed [5:0] gexp_clamp;
    input signed [21:0] x;
    begin
      if (x > 22'sd24) gexp_clamp = 6'sd24;
      else if (x < -22'sd24) gexp_clamp = -6'sd24;
      else gexp_clamp = x[5:0];
    end
  endfunction

  // L2 of the number of enabled antennas
  function [11:0] l2_ants;
    input [2:0] n;
    begin
      case (n)
        3'd2:    l2_ants = 12'd1024;
        3'd3:    l2_ants = 12'd1631;
        3'd4:    l2_ants = 12'd2048;
        default: l2_ants = 12'd0;
      endcase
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
