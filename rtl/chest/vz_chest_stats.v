// =============================================================================
// vz_chest_stats.v : pilot statistics of one symbol
// =============================================================================

`include "vz_ports.vh"

module vz_chest_stats #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                     clk,
  input  wire                     rst_n,

  // symbol start
  input  wire                     est_sos_p0,
  // only the N, D and symbol fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_DESC_W-1:0]    est_desc_p0,
  /* verilator lint_on UNUSEDSIGNAL */

  // log2 d of the seed record, and the seed lag over the trackers' lag
  input  wire [1:0]               seed_dist_shift,
  output wire [1:0]               sts_lag_extra,

  // antenna weight shifts of the symbol
  input  wire [NUM_ANT*4-1:0]     trk_w_shift,

  // tap from the update stage
  input  wire                     est_valid_p7,
  input  wire                     est_sos_p7,
  input  wire                     est_end_p7,
  input  wire                     est_pre_p7,
  input  wire                     est_stat_p7,
  input  wire                     est_odd_p7,
  input  wire                     est_dcmark_p7,
  input  wire                     est_seed_p7,
  input  wire                     est_lagmark_p7,
  input  wire [1:0]               est_ant_p7,
  input  wire [`VZ_SC_W-1:0]      est_k_p7,
  input  wire [15:0]              est_li_p7,
  input  wire [15:0]              est_lq_p7,
  input  wire [15:0]              est_hi_p7,
  input  wire [15:0]              est_hq_p7,

  // sums at the end of the symbol
  output reg                      sts_done,
  output reg  [NUM_ANT*48-1:0]    sts_e,
  output reg  [NUM_ANT*48-1:0]    sts_a,
  output reg  [47:0]              sts_sp_re,
  output reg  [47:0]              sts_sp_im,
  output reg  [47:0]              sts_sd_re,
  output reg  [47:0]              sts_sd_im,
  output reg  [47:0]              sts_z0_re,
  output reg  [47:0]              sts_z0_im,
  output reg  [39:0]              sts_z1_re,
  output reg  [39:0]              sts_z1_im,
  output reg  [11:0]              sts_n,
  output reg  [11:0]              sts_pairs,
  output reg  [11:0]              sts_points,
  output reg  [47:0]              sts_pair_power
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam       LAG_AW   = LOG2_NMAX - 5;
  localparam [4:0] LAG_TOP  = LAG_AW - 1;
  localparam       ANT_LAST = NUM_ANT - 1;
  localparam       ANT_AW   = (NUM_ANT > 2) ? 2 : 1;

  // ===========================================================================
  // Lag of the slope correlation
  // ===========================================================================
  wire [NCODE_W-1:0] in_ncode = est_desc_p0[DESC_N_LSB+:NCODE_W];
  wire [DCODE_W-1:0] in_dcode = est_desc_p0[DESC_D_LSB+:DCODE_W];
  wire signed [4:0]  lag_exp  = $signed({2'b00, in_ncode}) + 5'sd8 - $signed({3'b000, in_dcode})
                                - 5'sd1 - 5'sd5;
  wire               in_pre   = (est_desc_p0[DESC_SYM_LSB+:SYMIDX_W] == {SYMIDX_W{1'b0}});

  // A seeding preamble pairs points 4/d lags apart, as far as half the lag
  // buffer reaches. The extra exponent is valid with est_sos_p0.
  wire [3:0]         lag_base = lag_exp[4] ? 4'd0 : lag_exp[3:0];
  wire [1:0]         lag_want = in_pre ? (2'd2 - seed_dist_shift) : 2'd0;
  wire [4:0]         lag_sum  = {1'b0, lag_base} + {3'b000, lag_want};
  wire [3:0]         lag_use  = (lag_sum > LAG_TOP) ? LAG_TOP[3:0] : lag_sum[3:0];
  reg  [LAG_AW-1:0]  lag_pilots;

  assign sts_lag_extra = lag_use[1:0] - lag_base[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lag_pilots <= {{(LAG_AW-1){1'b0}}, 1'b1};
    else if (est_sos_p0) lag_pilots <= {{(LAG_AW-1){1'b0}}, 1'b1} << lag_use;
  end

  // ===========================================================================
  // Preamble neighbours
  // ===========================================================================
  // A preamble pairs each even subcarrier with the one two below on the same
  // antenna. The value is cleared at the symbol start and at subcarrier 0, so
  // the first subcarrier of each half pairs with zero.
  reg  [15:0]       nb_i [0:NUM_ANT-1];
  reg  [15:0]       nb_q [0:NUM_ANT-1];
  wire              nb_clr = est_valid_p7 & (est_sos_p7 | (est_pre_p7 & est_dcmark_p7));
  wire              nb_set = est_valid_p7 & est_pre_p7 & est_stat_p7;
  integer           ni;

  always @(posedge clk) begin
    for (ni = 0; ni < NUM_ANT; ni = ni + 1) begin
      if (nb_clr) begin
        nb_i[ni] <= 16'd0;
        nb_q[ni] <= 16'd0;
      end else if (nb_set & (est_ant_p7 == ni[1:0])) begin
        nb_i[ni] <= est_li_p7;
        nb_q[ni] <= est_lq_p7;
      end
    end
  end

  // ===========================================================================
  // T0 to T2 : products
  // ===========================================================================
  reg               v_t0;
  reg               sos_t0;
  reg               end_t0;
  reg               pre_t0;
  reg               stat_t0;
  reg               odd_t0;
  reg               seed_t0;
  reg               mark_t0;
  reg  [1:0]        a_t0;
  reg  [SC_W-1:0]   k_t0;
  reg  signed [15:0] li_t0;
  reg  signed [15:0] lq_t0;
  reg  signed [15:0] hi_t0;
  reg  signed [15:0] hq_t0;
  reg  signed [16:0] ei_t0;
  reg  signed [16:0] eq_t0;
  reg  signed [15:0] si_t0;
  reg  signed [15:0] sq_t0;
  reg  [3:0]         u_t0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_t0 <= 1'b0;
    else v_t0 <= est_valid_p7;
  end

  always @(posedge clk) begin
    sos_t0  <= est_sos_p7;
    end_t0  <= est_end_p7;
    pre_t0  <= est_pre_p7;
    stat_t0 <= est_stat_p7;
    odd_t0  <= est_odd_p7;
    seed_t0 <= est_seed_p7;
    mark_t0 <= est_lagmark_p7;
    a_t0    <= est_ant_p7;
    k_t0    <= est_k_p7;
    li_t0   <= est_li_p7;
    lq_t0   <= est_lq_p7;
    hi_t0   <= est_pre_p7 ? nb_i[est_ant_p7[ANT_AW-1:0]] : est_hi_p7;
    hq_t0   <= est_pre_p7 ? nb_q[est_ant_p7[ANT_AW-1:0]] : est_hq_p7;
    ei_t0   <= $signed({est_li_p7[15], est_li_p7}) - $signed({est_hi_p7[15], est_hi_p7});
    eq_t0   <= $signed({est_lq_p7[15], est_lq_p7}) - $signed({est_hq_p7[15], est_hq_p7});
    si_t0   <= est_hi_p7;
    sq_t0   <= est_hq_p7;
    u_t0    <= trk_w_shift[{est_ant_p7[ANT_AW-1:0], 2'b00}+:4];
  end

  reg                v_t1;
  reg                sos_t1;
  reg                end_t1;
  reg                pre_t1;
  reg                stat_t1;
  reg                odd_t1;
  reg                seed_t1;
  reg                mark_t1;
  reg  [1:0]         a_t1;
  reg  [SC_W-1:0]    k_t1;
  reg  signed [31:0] m_ih_t1;
  reg  signed [31:0] m_qh_t1;
  reg  signed [31:0] m_qi_t1;
  reg  signed [31:0] m_iq_t1;
  reg  signed [33:0] m_ei_t1;
  reg  signed [33:0] m_eq_t1;
  reg  signed [31:0] m_li_t1;
  reg  signed [31:0] m_lq_t1;
  reg  signed [31:0] s_ih_t1;
  reg  signed [31:0] s_qh_t1;
  reg  signed [31:0] s_qi_t1;
  reg  signed [31:0] s_iq_t1;
  reg  [3:0]         u_t1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_t1 <= 1'b0;
    else v_t1 <= v_t0;
  end

  always @(posedge clk) begin
    sos_t1  <= sos_t0;
    end_t1  <= end_t0;
    pre_t1  <= pre_t0;
    stat_t1 <= stat_t0;
    odd_t1  <= odd_t0;
    seed_t1 <= seed_t0;
    mark_t1 <= mark_t0;
    a_t1    <= a_t0;
    k_t1    <= k_t0;
    m_ih_t1 <= li_t0 * hi_t0;
    m_qh_t1 <= lq_t0 * hq_t0;
    m_qi_t1 <= lq_t0 * hi_t0;
    m_iq_t1 <= li_t0 * hq_t0;
    m_ei_t1 <= ei_t0 * ei_t0;
    m_eq_t1 <= eq_t0 * eq_t0;
    m_li_t1 <= li_t0 * li_t0;
    m_lq_t1 <= lq_t0 * lq_t0;
    s_ih_t1 <= li_t0 * si_t0;
    s_qh_t1 <= lq_t0 * sq_t0;
    s_qi_t1 <= lq_t0 * si_t0;
    s_iq_t1 <= li_t0 * sq_t0;
    u_t1    <= u_t0;
  end

  reg                v_t2;
  reg                sos_t2;
  reg                end_t2;
  reg                pre_t2;
  reg                stat_t2;
  reg                odd_t2;
  reg                seed_t2;
  reg                mark_t2;
  reg  [1:0]         a_t2;
  reg  [SC_W-1:0]    k_t2;
  reg  signed [32:0] zi_t2;
  reg  signed [32:0] zq_t2;
  reg  [34:0]        e2_t2;
  reg  [32:0]        l2_t2;
  reg  signed [32:0] si_t2;
  reg  signed [32:0] sq_t2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_t2 <= 1'b0;
    else v_t2 <= v_t1;
  end

  always @(posedge clk) begin
    sos_t2  <= sos_t1;
    end_t2  <= end_t1;
    pre_t2  <= pre_t1;
    stat_t2 <= stat_t1;
    odd_t2  <= odd_t1;
    seed_t2 <= seed_t1;
    mark_t2 <= mark_t1;
    a_t2    <= a_t1;
    k_t2    <= k_t1;
    // weighted per antenna before the antenna sum
    zi_t2   <= $signed({m_ih_t1[31], m_ih_t1} + {m_qh_t1[31], m_qh_t1}) >>> u_t1;
    zq_t2   <= $signed({m_qi_t1[31], m_qi_t1} - {m_iq_t1[31], m_iq_t1}) >>> u_t1;
    e2_t2   <= {1'b0, m_ei_t1[33:0]} + {1'b0, m_eq_t1[33:0]};
    l2_t2   <= {1'b0, m_li_t1[31:0]} + {1'b0, m_lq_t1[31:0]};
    si_t2   <= $signed({s_ih_t1[31], s_ih_t1} + {s_qh_t1[31], s_qh_t1}) >>> u_t1;
    sq_t2   <= $signed({s_qi_t1[31], s_qi_t1} - {s_iq_t1[31], s_iq_t1}) >>> u_t1;
  end

  // ===========================================================================
  // T3 : per-antenna sums and the pilot correlation over antennas
  // ===========================================================================
  reg  [47:0]        e_acc [0:NUM_ANT-1];
  reg  [47:0]        a_acc [0:NUM_ANT-1];
  reg  signed [34:0] zc_re;
  reg  signed [34:0] zc_im;
  reg                z_done_t3;
  reg                zp_done_t3;
  reg                seed_done_t3;
  reg  signed [34:0] zs_re;
  reg  signed [34:0] zs_im;
  reg  [SC_W-1:0]    k_t3;
  reg                mark_t3;
  reg                eos_t3;
  reg  [11:0]        n_acc;

  wire [47:0] e_add = pre_t2 ? {15'd0, l2_t2} : {13'd0, e2_t2};
  wire        e_on  = pre_t2 ? odd_t2 : stat_t2;
  integer     ai;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_done_t3 <= 1'b0;
      zp_done_t3 <= 1'b0;
      seed_done_t3 <= 1'b0;
      mark_t3    <= 1'b0;
      eos_t3    <= 1'b0;
      n_acc     <= 12'd0;
    end else begin
      z_done_t3 <= v_t2 & stat_t2 & ~pre_t2 & (a_t2 == ANT_LAST[1:0]);
      zp_done_t3 <= v_t2 & stat_t2 & pre_t2 & (a_t2 == ANT_LAST[1:0]);
      seed_done_t3 <= v_t2 & seed_t2 & (a_t2 == ANT_LAST[1:0]);
      mark_t3    <= v_t2 & mark_t2;
      eos_t3    <= v_t2 & end_t2;
      if (v_t2 & sos_t2) n_acc <= 12'd0;
      if (v_t2 & stat_t2 & (a_t2 == 2'd0)) n_acc <= (sos_t2 ? 12'd0 : n_acc) + 12'd1;
    end
  end

  always @(posedge clk) begin
    for (ai = 0; ai < NUM_ANT; ai = ai + 1) begin
      if (v_t2 & sos_t2) begin
        e_acc[ai] <= 48'd0;
        a_acc[ai] <= 48'd0;
      end
      if (v_t2 & (a_t2 == ai[1:0])) begin
        if (e_on) e_acc[ai] <= (sos_t2 ? 48'd0 : e_acc[ai]) + e_add;
        if (stat_t2) a_acc[ai] <= (sos_t2 ? 48'd0 : a_acc[ai]) + {15'd0, l2_t2};
      end
    end
    if (v_t2 & stat_t2) begin
      if (a_t2 == 2'd0) begin
        zc_re <= {{2{zi_t2[32]}}, zi_t2};
        zc_im <= {{2{zq_t2[32]}}, zq_t2};
      end else begin
        zc_re <= zc_re + {{2{zi_t2[32]}}, zi_t2};
        zc_im <= zc_im + {{2{zq_t2[32]}}, zq_t2};
      end
    end
    if (v_t2 & seed_t2) begin
      k_t3 <= k_t2;
      if (a_t2 == 2'd0) begin
        zs_re <= {{2{si_t2[32]}}, si_t2};
        zs_im <= {{2{sq_t2[32]}}, sq_t2};
      end else begin
        zs_re <= zs_re + {{2{si_t2[32]}}, si_t2};
        zs_im <= zs_im + {{2{sq_t2[32]}}, sq_t2};
      end
    end
  end

  // ===========================================================================
  // T4 : common-phase sum, truncated correlation into the lag buffer
  // ===========================================================================
  // Rounded rather than truncated, because the bias of a floor turns the
  // slope correlation wherever the pilot power changes across the band.
  function [17:0] sat18;
    input signed [34:0] x;
    reg   signed [35:0] t;
    begin
      t = ($signed({x[34], x}) + 36'sd32768) >>> 16;
      if (t > 36'sd131071) sat18 = 18'h1FFFF;
      else if (t < -36'sd131072) sat18 = 18'h20000;
      else sat18 = t[17:0];
    end
  endfunction

  reg  [47:0]        sp_re;
  reg  [47:0]        sp_im;
  reg  [LAG_AW-1:0]  pc;
  reg  [LAG_AW:0]    pc_count;
  reg                push_t4;
  reg                pair_t4;
  reg  [36:0]        entry_t4;
  reg                sos_t3;

  wire               pair_t3 = z_done_t3 | seed_done_t3;
  wire               push_t3 = pair_t3 | mark_t3;
  wire [LAG_AW-1:0]  rd_idx  = pc - lag_pilots;
  wire [36:0]        lag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_t4  <= 1'b0;
      pair_t4  <= 1'b0;
      pc       <= {LAG_AW{1'b0}};
      pc_count <= {(LAG_AW+1){1'b0}};
      sos_t3   <= 1'b0;
    end else begin
      sos_t3  <= v_t2 & sos_t2;
      push_t4 <= push_t3;
      pair_t4 <= pair_t3 & (pc_count >= {1'b0, lag_pilots});
      if (sos_t3) begin
        pc       <= {LAG_AW{1'b0}};
        pc_count <= {(LAG_AW+1){1'b0}};
      end else if (push_t3) begin
        pc <= pc + 1'b1;
        if (~pc_count[LAG_AW]) pc_count <= pc_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sos_t3) begin
      sp_re <= 48'd0;
      sp_im <= 48'd0;
    end else if (z_done_t3 | zp_done_t3) begin
      sp_re <= sp_re + {{13{zc_re[34]}}, zc_re};
      sp_im <= sp_im + {{13{zc_im[34]}}, zc_im};
    end
    if (push_t3) begin
      if (seed_done_t3) entry_t4 <= {1'b1, sat18(zs_re), sat18(zs_im)};
      else entry_t4 <= {z_done_t3, sat18(zc_re), sat18(zc_im)};
    end
  end

  vz_ram_dp #(
    .DEPTH   (1 << LAG_AW),
    .WIDTH   (37)
  ) u_lag (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (push_t4),
    .wr_addr (pc - 1'b1),
    .wr_data (entry_t4),
    .rd_en   (push_t3),
    .rd_addr (rd_idx),
    .rd_data (lag_q)
  );

  // ===========================================================================
  // T4 to T6 : seed sums of z and g·Zt
  // ===========================================================================
  reg                  seed_t4;
  reg  signed [17:0]   zt_re_t4;
  reg  signed [17:0]   zt_im_t4;
  reg  signed [34:0]   zf_re_t4;
  reg  signed [34:0]   zf_im_t4;
  reg  signed [SC_W-1:0] k_t4;
  reg                  seed_t5;
  reg  signed [30:0]   gz_re_t5;
  reg  signed [30:0]   gz_im_t5;
  reg  [11:0]          z0_count;
  reg  [39:0]          z1_re;
  reg  [39:0]          z1_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_t4  <= 1'b0;
      seed_t5  <= 1'b0;
      z0_count <= 12'd0;
    end else begin
      seed_t4 <= seed_done_t3;
      seed_t5 <= seed_t4;
      if (sos_t3) z0_count <= 12'd0;
      else if (seed_t4) z0_count <= z0_count + 12'd1;
    end
  end

  always @(posedge clk) begin
    if (seed_done_t3) begin
      zt_re_t4 <= sat18(zs_re);
      zt_im_t4 <= sat18(zs_im);
      zf_re_t4 <= zs_re;
      zf_im_t4 <= zs_im;
      k_t4     <= k_t3;
    end
    gz_re_t5 <= k_t4 * zt_re_t4;
    gz_im_t5 <= k_t4 * zt_im_t4;
    if (sos_t3) begin
      z1_re <= 40'd0;
      z1_im <= 40'd0;
    end else if (seed_t5) begin
      z1_re <= z1_re + {{9{gz_re_t5[30]}}, gz_re_t5};
      z1_im <= z1_im + {{9{gz_im_t5[30]}}, gz_im_t5};
    end
  end

  // ===========================================================================
  // T4 and T5 : Z0 in halves
  // ===========================================================================
  // The high half adds the carry of the low half one cycle later, so Z0 is
  // whole two cycles after the last seed_t4. That is still well ahead of the
  // capture at the end of the symbol, because the end marker trails the last
  // grid point by at least four subcarriers.
  localparam Z0_W    = 48;
  localparam Z0_HALF = 24;
  localparam ZF_W    = 35;
  localparam ZF_HIGH = ZF_W - Z0_HALF;

  reg                  z0_hi_on_t5;
  reg                  z0_re_carry_t5;
  reg                  z0_im_carry_t5;
  reg  [ZF_HIGH-1:0]   zf_re_high_t5;
  reg  [ZF_HIGH-1:0]   zf_im_high_t5;
  reg  [Z0_HALF-1:0]   z0_re_lo;
  reg  [Z0_HALF-1:0]   z0_im_lo;
  reg  [Z0_HALF-1:0]   z0_re_hi;
  reg  [Z0_HALF-1:0]   z0_im_hi;

  wire [Z0_HALF:0]     z0_re_lo_sum = {1'b0, z0_re_lo} + {1'b0, zf_re_t4[Z0_HALF-1:0]};
  wire [Z0_HALF:0]     z0_im_lo_sum = {1'b0, z0_im_lo} + {1'b0, zf_im_t4[Z0_HALF-1:0]};
  wire [Z0_HALF-1:0]   zf_re_hi_add = {{(Z0_W-ZF_W){zf_re_high_t5[ZF_HIGH-1]}}, zf_re_high_t5};
  wire [Z0_HALF-1:0]   zf_im_hi_add = {{(Z0_W-ZF_W){zf_im_high_t5[ZF_HIGH-1]}}, zf_im_high_t5};
  wire [Z0_W-1:0]      z0_re = {z0_re_hi, z0_re_lo};
  wire [Z0_W-1:0]      z0_im = {z0_im_hi, z0_im_lo};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) z0_hi_on_t5 <= 1'b0;
    else z0_hi_on_t5 <= seed_t4 & ~sos_t3;
  end

  always @(posedge clk) begin
    if (seed_t4) begin
      z0_re_carry_t5 <= z0_re_lo_sum[Z0_HALF];
      z0_im_carry_t5 <= z0_im_lo_sum[Z0_HALF];
      zf_re_high_t5  <= zf_re_t4[ZF_W-1:Z0_HALF];
      zf_im_high_t5  <= zf_im_t4[ZF_W-1:Z0_HALF];
    end
    if (sos_t3) begin
      z0_re_lo <= {Z0_HALF{1'b0}};
      z0_im_lo <= {Z0_HALF{1'b0}};
    end else if (seed_t4) begin
      z0_re_lo <= z0_re_lo_sum[Z0_HALF-1:0];
      z0_im_lo <= z0_im_lo_sum[Z0_HALF-1:0];
    end
    if (sos_t3) begin
      z0_re_hi <= {Z0_HALF{1'b0}};
      z0_im_hi <= {Z0_HALF{1'b0}};
    end else if (z0_hi_on_t5) begin
      z0_re_hi <= z0_re_hi + zf_re_hi_add + {{(Z0_HALF-1){1'b0}}, z0_re_carry_t5};
      z0_im_hi <= z0_im_hi + zf_im_hi_add + {{(Z0_HALF-1){1'b0}}, z0_im_carry_t5};
    end
  end

  // ===========================================================================
  // T5 to T7 : slope correlation
  // ===========================================================================
  reg                pair_t5;
  reg  signed [17:0] ti_t5;
  reg  signed [17:0] tq_t5;
  reg  signed [17:0] pi_t5;
  reg  signed [17:0] pq_t5;
  reg                pair_t6;
  reg  signed [35:0] m_a_t6;
  reg  signed [35:0] m_b_t6;
  reg  signed [35:0] m_c_t6;
  reg  signed [35:0] m_d_t6;
  reg                pair_t7;
  reg  signed [36:0] sd_re_t7;
  reg  signed [36:0] sd_im_t7;
  reg  [47:0]        sd_re;
  reg  [47:0]        sd_im;
  reg  [11:0]        pair_count;
  reg                sq_t7;
  reg                sq_t8;
  reg  [35:0]        sq_ab_t8;
  reg  [35:0]        sq_cd_t8;
  reg  [47:0]        pair_power;

  // The cycle after a pair's product, the same multipliers square its four
  // parts. Points of one grid phase lie at least 24 cycles apart, so the
  // operands still hold the pair.
  wire               sq_t6 = pair_t6;
  wire signed [17:0] op_a   = sq_t6 ? ti_t5 : pi_t5;
  wire signed [17:0] op_b   = sq_t6 ? tq_t5 : pq_t5;
  wire signed [17:0] op_c   = sq_t6 ? pi_t5 : tq_t5;
  wire signed [17:0] op_d   = sq_t6 ? pq_t5 : ti_t5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_t5  <= 1'b0;
      pair_t6  <= 1'b0;
      pair_t7    <= 1'b0;
      pair_count <= 12'd0;
      sq_t7      <= 1'b0;
      sq_t8      <= 1'b0;
    end else begin
      pair_t5 <= pair_t4 & lag_q[36] & entry_t4[36];
      pair_t6 <= pair_t5;
      pair_t7 <= pair_t6;
      sq_t7   <= sq_t6;
      sq_t8   <= sq_t7;
      if (sos_t3) pair_count <= 12'd0;
      else if (pair_t7) pair_count <= pair_count + 12'd1;
    end
  end

  always @(posedge clk) begin
    ti_t5    <= entry_t4[35:18];
    tq_t5    <= entry_t4[17:0];
    pi_t5    <= lag_q[35:18];
    pq_t5    <= lag_q[17:0];
    m_a_t6   <= ti_t5 * op_a;
    m_b_t6   <= tq_t5 * op_b;
    m_c_t6   <= op_c * pi_t5;
    m_d_t6   <= op_d * pq_t5;
    sd_re_t7 <= {m_a_t6[35], m_a_t6} + {m_b_t6[35], m_b_t6};
    sd_im_t7 <= {m_c_t6[35], m_c_t6} - {m_d_t6[35], m_d_t6};
    if (sos_t3) begin
      sd_re <= 48'd0;
      sd_im <= 48'd0;
    end else if (pair_t7) begin
      sd_re <= sd_re + {{11{sd_re_t7[36]}}, sd_re_t7};
      sd_im <= sd_im + {{11{sd_im_t7[36]}}, sd_im_t7};
    end

    // pair power, squares of at most 2^34
    sq_ab_t8 <= m_a_t6[35:0] + m_b_t6[35:0];
    sq_cd_t8 <= m_c_t6[35:0] + m_d_t6[35:0];
    if (sos_t3) pair_power <= 48'd0;
    else if (sq_t8) pair_power <= pair_power + {12'd0, sq_ab_t8} + {12'd0, sq_cd_t8};
  end

  // ===========================================================================
  // End of symbol
  // ===========================================================================
  reg [4:0] eos_dly;
  integer   oi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eos_dly  <= 5'd0;
      sts_done <= 1'b0;
    end else begin
      eos_dly  <= {eos_dly[3:0], eos_t3};
      sts_done <= eos_dly[4];
    end
  end

  always @(posedge clk) begin
    if (eos_dly[4]) begin
      for (oi = 0; oi < NUM_ANT; oi = oi + 1) begin
        sts_e[oi*48+:48] <= e_acc[oi];
        sts_a[oi*48+:48] <= a_acc[oi];
      end
      sts_sp_re <= sp_re;
      sts_sp_im <= sp_im;
      sts_sd_re <= sd_re;
      sts_sd_im <= sd_im;
      sts_z0_re <= z0_re;
      sts_z0_im <= z0_im;
      sts_z1_re <= z1_re;
      sts_z1_im <= z1_im;
      sts_n     <= n_acc;
      sts_pairs <= pair_count;
      sts_points <= z0_count;
      sts_pair_power <= pair_power;
    end
  end

endmodule
