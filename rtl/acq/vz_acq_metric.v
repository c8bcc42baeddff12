// =============================================================================
// vz_acq_metric.v : normalized plateau threshold test for acquisition
// =============================================================================

`include "vz_ports.vh"

module vz_acq_metric (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         sum_valid,
    input  wire                         sum_full,
    input  wire        [           1:0] sum_tag,
    input  wire        [`VZ_TIME_W-1:0] sum_time,
    input  wire signed [          45:0] sum_re,
    input  wire signed [          45:0] sum_im,
    input  wire signed [          45:0] sum_cur,
    input  wire signed [          45:0] sum_half,
    input  wire        [          15:0] thresh,
    input  wire        [           2:0] ncode,
    input  wire                         dc_on,
    input  wire signed [          29:0] sum_dc_cur_i,
    input  wire signed [          29:0] sum_dc_cur_q,
    input  wire signed [          29:0] sum_dc_half_i,
    input  wire signed [          29:0] sum_dc_half_q,
    output wire                         result_valid,
    output wire                         result_above,
    output wire                         result_full,
    output wire        [`VZ_TIME_W-1:0] result_time,
    output wire signed [          17:0] result_re,
    output wire signed [          17:0] result_im,
    output wire        [          15:0] result_num,
    output wire signed [           7:0] result_num_exp,
    output wire        [          15:0] result_den,
    output wire signed [           7:0] result_den_exp,
    output wire        [          11:0] result_dc_man,
    output wire signed [           6:0] result_dc_exp,
    output wire signed [           7:0] result_p_exp,
    output wire        [           1:0] result_tag,
    output wire        [          16:0] result_rm,
    output wire        [           4:0] result_shift,
    output wire        [          15:0] result_g,
    output wire signed [           7:0] result_g_exp
);

  localparam TIME_W = `VZ_TIME_W;
  localparam SUM_W = 46;
  localparam SHIFT_W = 5;
  localparam MAN_W = 17;  // normalized R mantissa
  localparam PM_W = MAN_W + 1;  // normalized P mantissa, signed
  localparam SQ_W = 2 * PM_W;
  localparam LHS_W = SQ_W + 1;
  localparam DEN_W = 2 * MAN_W;  // Rm squared
  localparam RED_W = 16;  // reduced mantissa of the reference pair
  localparam REXP_W = 8;
  localparam LZ_W = 6;
  localparam DC_SUM_W = 30;
  localparam DC_MAN_W = 12;  // normalized sample sum, signed
  localparam DC_SQ_W = 2 * DC_MAN_W;
  localparam DC_T_W = 6;
  localparam DC_LZ_W = 5;
  localparam DC_EXP_W = 7;

  // ===========================================================================
  // M1: R as the larger half energy
  // ===========================================================================
  reg                     m1_valid;
  reg                     m1_metric;
  reg        [TIME_W-1:0] m1_time;
  reg signed [ SUM_W-1:0] m1_re;
  reg signed [ SUM_W-1:0] m1_im;
  reg        [ SUM_W-1:0] m1_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m1_valid <= 1'b0;
    else m1_valid <= sum_valid;
  end

  always @(posedge clk) begin
    m1_metric <= sum_full;
    m1_time   <= sum_time;
    m1_re     <= sum_re;
    m1_im     <= sum_im;
    m1_r      <= (sum_cur > sum_half) ? sum_cur : sum_half;
  end

  // ===========================================================================
  // M2: normalization shift
  // ===========================================================================
  function [SHIFT_W-1:0] norm_shift;
    input [SUM_W-1:0] value;
    integer b;
    begin
      norm_shift = {SHIFT_W{1'b0}};
      for (b = MAN_W; b < SUM_W; b = b + 1)
      if (value[b]) norm_shift = b[SHIFT_W-1:0] - MAN_W[SHIFT_W-1:0] + 1'b1;
    end
  endfunction

  reg                      m2_valid;
  reg                      m2_metric;
  reg        [ TIME_W-1:0] m2_time;
  reg signed [  SUM_W-1:0] m2_re;
  reg signed [  SUM_W-1:0] m2_im;
  reg        [  SUM_W-1:0] m2_r;
  reg        [SHIFT_W-1:0] m2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m2_valid <= 1'b0;
    else m2_valid <= m1_valid;
  end

  always @(posedge clk) begin
    m2_metric <= m1_metric;
    m2_time   <= m1_time;
    m2_re     <= m1_re;
    m2_im     <= m1_im;
    m2_r      <= m1_r;
    m2_shift  <= norm_shift(m1_r);
  end

  // ===========================================================================
  // M3: mantissas
  // ===========================================================================
  reg                      m3_valid;
  reg                      m3_metric;
  reg         [TIME_W-1:0] m3_time;
  reg signed  [  PM_W-1:0] m3_re;
  reg signed  [  PM_W-1:0] m3_im;
  reg         [ MAN_W-1:0] m3_r;
  // after the shift only the mantissa bits can be nonzero
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ SUM_W-1:0] m2_re_norm;
  wire signed [ SUM_W-1:0] m2_im_norm;
  wire        [ SUM_W-1:0] m2_r_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m2_re_norm = m2_re >>> m2_shift;
  assign m2_im_norm = m2_im >>> m2_shift;
  assign m2_r_norm  = m2_r >> m2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m3_valid <= 1'b0;
    else m3_valid <= m2_valid;
  end

  always @(posedge clk) begin
    m3_metric <= m2_metric;
    m3_time   <= m2_time;
    m3_re     <= m2_re_norm[PM_W-1:0];
    m3_im     <= m2_im_norm[PM_W-1:0];
    m3_r      <= m2_r_norm[MAN_W-1:0];
  end

  // ===========================================================================
  // M4 to M7: threshold test without a divider, reference pair alongside
  // ===========================================================================
  reg                     m4_valid;
  reg                     m4_metric;
  reg        [TIME_W-1:0] m4_time;
  reg signed [  PM_W-1:0] m4_re;
  reg signed [  PM_W-1:0] m4_im;
  reg        [  SQ_W-1:0] m4_re_sq;
  reg        [  SQ_W-1:0] m4_im_sq;
  reg        [ DEN_W-1:0] m4_den;
  // The threshold product is rounded up, so that a group of tiny R needs a
  // nonzero P. Rounded down, a lone one-LSB sample in silence passed 0 >= 0.
  reg        [MAN_W+15:0] m4_tr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m4_valid <= 1'b0;
    else m4_valid <= m3_valid;
  end

  // Without energy in either half the test would read 0 >= 0, so a silent
  // input is held below the threshold rather than forming a plateau.
  always @(posedge clk) begin
    m4_metric <= m3_metric & (|m3_r);
    m4_time   <= m3_time;
    m4_re     <= m3_re;
    m4_im     <= m3_im;
    m4_re_sq  <= m3_re * m3_re;
    m4_im_sq  <= m3_im * m3_im;
    m4_den    <= m3_r * m3_r;
    m4_tr     <= thresh * m3_r;
  end

  reg                     m5_valid;
  reg                     m5_metric;
  reg        [TIME_W-1:0] m5_time;
  reg signed [  PM_W-1:0] m5_re;
  reg signed [  PM_W-1:0] m5_im;
  reg        [ LHS_W-1:0] m5_lhs;
  reg        [ DEN_W-1:0] m5_den;
  reg        [ MAN_W-1:0] m5_x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m5_valid <= 1'b0;
    else m5_valid <= m4_valid;
  end

  always @(posedge clk) begin
    m5_metric <= m4_metric;
    m5_time   <= m4_time;
    m5_re     <= m4_re;
    m5_im     <= m4_im;
    m5_lhs    <= {1'b0, m4_re_sq} + {1'b0, m4_im_sq};
    m5_den    <= m4_den;
    m5_x      <= m4_tr[MAN_W+15:16] + {{(MAN_W - 1) {1'b0}}, |m4_tr[15:0]};
  end

  reg                      m6_valid;
  reg                      m6_metric;
  reg        [ TIME_W-1:0] m6_time;
  reg signed [   PM_W-1:0] m6_re;
  reg signed [   PM_W-1:0] m6_im;
  reg        [  LHS_W-1:0] m6_lhs;
  reg        [2*MAN_W-1:0] m6_rhs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m6_valid <= 1'b0;
    else m6_valid <= m5_valid;
  end

  always @(posedge clk) begin
    m6_metric <= m5_metric;
    m6_time   <= m5_time;
    m6_re     <= m5_re;
    m6_im     <= m5_im;
    m6_lhs    <= m5_lhs;
    m6_rhs    <= m5_x * m5_x;
  end

  // reference pair: leading zeros at M6, mantissa and exponent at M7
  function [LZ_W-1:0] leading_zeros;
    input [LHS_W-1:0] value;
    integer b;
    begin
      leading_zeros = LHS_W[LZ_W-1:0];
      for (b = 0; b < LHS_W; b = b + 1)
      if (value[b]) leading_zeros = LHS_W[LZ_W-1:0] - 1'b1 - b[LZ_W-1:0];
    end
  endfunction

  reg [LHS_W-1:0] m6_den;
  reg [ LZ_W-1:0] m6_num_lz;
  reg [ LZ_W-1:0] m6_den_lz;

  always @(posedge clk) begin
    m6_den    <= {{(LHS_W - DEN_W) {1'b0}}, m5_den};
    m6_num_lz <= leading_zeros(m5_lhs);
    m6_den_lz <= leading_zeros({{(LHS_W - DEN_W) {1'b0}}, m5_den});
  end

  reg                     m7_valid;
  reg                     m7_above;
  reg                     m7_full;
  reg        [TIME_W-1:0] m7_time;
  reg signed [  PM_W-1:0] m7_re;
  reg signed [  PM_W-1:0] m7_im;
  reg        [ RED_W-1:0] m7_num;
  reg        [REXP_W-1:0] m7_num_exp;
  reg        [ RED_W-1:0] m7_den;
  reg        [REXP_W-1:0] m7_den_exp;
  // the bits below the reduced mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ LHS_W-1:0] m6_num_norm;
  wire       [ LHS_W-1:0] m6_den_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [REXP_W-1:0] m6_num_top;
  wire       [REXP_W-1:0] m6_den_top;
  wire       [REXP_W-1:0] m6_num_exp;

  // A value of k significant bits leaves k - 16 as its exponent, and a zero
  // value keeps exponent 0.
  assign m6_num_norm = m6_lhs << m6_num_lz;
  assign m6_den_norm = m6_den << m6_den_lz;
  assign m6_num_top = LHS_W[REXP_W-1:0] - RED_W[REXP_W-1:0] - {{(REXP_W - LZ_W) {1'b0}}, m6_num_lz};
  assign m6_den_top = LHS_W[REXP_W-1:0] - RED_W[REXP_W-1:0] - {{(REXP_W - LZ_W) {1'b0}}, m6_den_lz};
  assign m6_num_exp = (m6_num_lz == LHS_W[LZ_W-1:0]) ? {REXP_W{1'b0}} : m6_num_top;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m7_valid <= 1'b0;
      m7_above <= 1'b0;
      m7_full  <= 1'b0;
    end else begin
      m7_valid <= m6_valid;
      m7_full  <= m6_valid & m6_metric;
      m7_above <= m6_valid & m6_metric & (m6_lhs >= {{(LHS_W - 2 * MAN_W) {1'b0}}, m6_rhs});
    end
  end

  always @(posedge clk) begin
    m7_time    <= m6_time;
    m7_re      <= m6_re;
    m7_im      <= m6_im;
    m7_num     <= m6_num_norm[LHS_W-1-:RED_W];
    m7_num_exp <= m6_num_exp;
    m7_den     <= m6_den_norm[LHS_W-1-:RED_W];
    m7_den_exp <= (m6_den_lz == LHS_W[LZ_W-1:0]) ? {REXP_W{1'b0}} : m6_den_top;
  end

  // ===========================================================================
  // DC terms of the group, M1 to M7 beside the threshold test
  // ===========================================================================
  // X = xm·2^ex stands for max(|D_cur|^2, |D_half|^2)/(N/2). With
  // t = ceil((s + u)/2) and u = log2 N - 1, dq = |D >> t|^2 gives X = dq·2^(2t - u).
  reg signed [   DC_SUM_W-1:0] m1_dc_cur_i;
  reg signed [   DC_SUM_W-1:0] m1_dc_cur_q;
  reg signed [   DC_SUM_W-1:0] m1_dc_half_i;
  reg signed [   DC_SUM_W-1:0] m1_dc_half_q;
  reg        [            2:0] m1_ncode;
  reg                          m1_dc_on;
  reg signed [   DC_SUM_W-1:0] m2_dc_cur_i;
  reg signed [   DC_SUM_W-1:0] m2_dc_cur_q;
  reg signed [   DC_SUM_W-1:0] m2_dc_half_i;
  reg signed [   DC_SUM_W-1:0] m2_dc_half_q;
  reg        [            2:0] m2_ncode;
  reg                          m2_dc_on;
  reg signed [   DC_MAN_W-1:0] m3_dc_cur_i;
  reg signed [   DC_MAN_W-1:0] m3_dc_cur_q;
  reg signed [   DC_MAN_W-1:0] m3_dc_half_i;
  reg signed [   DC_MAN_W-1:0] m3_dc_half_q;
  reg        [     DC_T_W-1:0] m3_dc_base;
  reg        [    SHIFT_W-1:0] m3_shift;
  reg                          m3_dc_on;
  reg        [    DC_SQ_W-1:0] m4_dc_cur_i_sq;
  reg        [    DC_SQ_W-1:0] m4_dc_cur_q_sq;
  reg        [    DC_SQ_W-1:0] m4_dc_half_i_sq;
  reg        [    DC_SQ_W-1:0] m4_dc_half_q_sq;
  reg        [     DC_T_W-1:0] m4_dc_base;
  reg        [    SHIFT_W-1:0] m4_shift;
  reg                          m4_dc_on;
  reg        [    DC_SQ_W-1:0] m5_dc_cur;
  reg        [    DC_SQ_W-1:0] m5_dc_half;
  reg        [     DC_T_W-1:0] m5_dc_base;
  reg        [    SHIFT_W-1:0] m5_shift;
  reg                          m5_dc_on;
  reg        [    DC_SQ_W-1:0] m6_dc_sq;
  reg        [    DC_LZ_W-1:0] m6_dc_lz;
  reg        [     DC_T_W-1:0] m6_dc_base;
  reg        [    SHIFT_W-1:0] m6_shift;
  reg        [   DC_MAN_W-1:0] m7_dc_man;
  reg        [   DC_EXP_W-1:0] m7_dc_exp;
  reg        [     REXP_W-1:0] m7_p_exp;
  wire       [     DC_T_W-1:0] m2_dc_sum;
  wire       [     DC_T_W-1:0] m2_dc_t;
  wire       [    DC_SQ_W-1:0] m5_dc_max;
  wire       [    DC_SQ_W-1:0] m5_dc_term;
  // the shift leaves the sum inside the mantissa width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  DC_SUM_W-1:0] m2_dc_cur_i_norm;
  wire signed [  DC_SUM_W-1:0] m2_dc_cur_q_norm;
  wire signed [  DC_SUM_W-1:0] m2_dc_half_i_norm;
  wire signed [  DC_SUM_W-1:0] m2_dc_half_q_norm;
  wire        [   DC_SQ_W-1:0] m6_dc_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  function [DC_LZ_W-1:0] dc_leading_zeros;
    input [DC_SQ_W-1:0] value;
    integer b;
    begin
      dc_leading_zeros = DC_SQ_W[DC_LZ_W-1:0];
      for (b = 0; b < DC_SQ_W; b = b + 1)
      if (value[b]) dc_leading_zeros = DC_SQ_W[DC_LZ_W-1:0] - 1'b1 - b[DC_LZ_W-1:0];
    end
  endfunction

  assign m2_dc_sum         = {1'b0, m2_shift} + {3'b000, m2_ncode} + 6'd7;
  assign m2_dc_t           = (m2_dc_sum + 1'b1) >> 1;
  assign m2_dc_cur_i_norm  = m2_dc_cur_i >>> m2_dc_t;
  assign m2_dc_cur_q_norm  = m2_dc_cur_q >>> m2_dc_t;
  assign m2_dc_half_i_norm = m2_dc_half_i >>> m2_dc_t;
  assign m2_dc_half_q_norm = m2_dc_half_q >>> m2_dc_t;
  assign m5_dc_max         = (m5_dc_cur > m5_dc_half) ? m5_dc_cur : m5_dc_half;
  assign m5_dc_term        = m5_dc_on ? m5_dc_max : {DC_SQ_W{1'b0}};
  assign m6_dc_norm        = m6_dc_sq << m6_dc_lz;

  // sample sums normalized at M2, squared at M4
  always @(posedge clk) begin
    m1_dc_cur_i     <= sum_dc_cur_i;
    m1_dc_cur_q     <= sum_dc_cur_q;
    m1_dc_half_i    <= sum_dc_half_i;
    m1_dc_half_q    <= sum_dc_half_q;
    m1_ncode        <= ncode;
    m1_dc_on        <= dc_on;
    m2_dc_cur_i     <= m1_dc_cur_i;
    m2_dc_cur_q     <= m1_dc_cur_q;
    m2_dc_half_i    <= m1_dc_half_i;
    m2_dc_half_q    <= m1_dc_half_q;
    m2_ncode        <= m1_ncode;
    m2_dc_on        <= m1_dc_on;
    m3_dc_cur_i     <= m2_dc_cur_i_norm[DC_MAN_W-1:0];
    m3_dc_cur_q     <= m2_dc_cur_q_norm[DC_MAN_W-1:0];
    m3_dc_half_i    <= m2_dc_half_i_norm[DC_MAN_W-1:0];
    m3_dc_half_q    <= m2_dc_half_q_norm[DC_MAN_W-1:0];
    m3_dc_base      <= {m2_dc_t[DC_T_W-2:0], 1'b0} - {3'b000, m2_ncode} - 6'd7;
    m3_shift        <= m2_shift;
    m3_dc_on        <= m2_dc_on;
    m4_dc_cur_i_sq  <= m3_dc_cur_i * m3_dc_cur_i;
    m4_dc_cur_q_sq  <= m3_dc_cur_q * m3_dc_cur_q;
    m4_dc_half_i_sq <= m3_dc_half_i * m3_dc_half_i;
    m4_dc_half_q_sq <= m3_dc_half_q * m3_dc_half_q;
    m4_dc_base      <= m3_dc_base;
    m4_shift        <= m3_shift;
    m4_dc_on        <= m3_dc_on;
  end

  // Each square is at most 2^22, so the sum of two fits the square width.
  always @(posedge clk) begin
    m5_dc_cur  <= m4_dc_cur_i_sq + m4_dc_cur_q_sq;
    m5_dc_half <= m4_dc_half_i_sq + m4_dc_half_q_sq;
    m5_dc_base <= m4_dc_base;
    m5_shift   <= m4_shift;
    m5_dc_on   <= m4_dc_on;
    m6_dc_sq   <= m5_dc_term;
    m6_dc_lz   <= dc_leading_zeros(m5_dc_term);
    m6_dc_base <= m5_dc_base;
    m6_shift   <= m5_shift;
  end

  // mantissa with its leading one at bit 11, exponent 2t - u + k - 12
  always @(posedge clk) begin
    m7_dc_man <= m6_dc_norm[DC_SQ_W-1-:DC_MAN_W];
    m7_dc_exp <= (m6_dc_lz == DC_SQ_W[DC_LZ_W-1:0]) ? {DC_EXP_W{1'b0}} :
        {1'b0, m6_dc_base} + 7'd12 - {2'b00, m6_dc_lz};
    m7_p_exp  <= m6_num_exp + {2'b00, m6_shift, 1'b0};
  end

  // ===========================================================================
  // Side values of the group: tag, R mantissa and shift
  // ===========================================================================
  reg [        1:0] m1_tag;
  reg [        1:0] m2_tag;
  reg [        1:0] m3_tag;
  reg [        1:0] m4_tag;
  reg [        1:0] m5_tag;
  reg [        1:0] m6_tag;
  reg [        1:0] m7_tag;
  reg [  MAN_W-1:0] m4_rm;
  reg [  MAN_W-1:0] m5_rm;
  reg [  MAN_W-1:0] m6_rm;
  reg [  MAN_W-1:0] m7_rm;
  reg [SHIFT_W-1:0] m7_shift;

  always @(posedge clk) begin
    m1_tag   <= sum_tag;
    m2_tag   <= m1_tag;
    m3_tag   <= m2_tag;
    m4_tag   <= m3_tag;
    m5_tag   <= m4_tag;
    m6_tag   <= m5_tag;
    m7_tag   <= m6_tag;
    m4_rm    <= m3_r;
    m5_rm    <= m4_rm;
    m6_rm    <= m5_rm;
    m7_rm    <= m6_rm;
    m7_shift <= m6_shift;
  end

  // E_cur·E_half on the mantissas of R's shift, reduced as the pair
  reg  [  SUM_W-1:0] m2_cur;
  reg  [  SUM_W-1:0] m2_half;
  reg  [  MAN_W-1:0] m3_cur;
  reg  [  MAN_W-1:0] m3_half;
  reg  [  DEN_W-1:0] m4_g;
  reg  [  DEN_W-1:0] m5_g;
  reg  [  LHS_W-1:0] m6_g;
  reg  [   LZ_W-1:0] m6_g_lz;
  reg  [  RED_W-1:0] m7_g;
  reg  [ REXP_W-1:0] m7_g_exp;
  reg  [  SUM_W-1:0] m1_cur;
  reg  [  SUM_W-1:0] m1_half;
  // only the mantissa bits are left after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SUM_W-1:0] m2_cur_norm;
  wire [  SUM_W-1:0] m2_half_norm;
  wire [  LHS_W-1:0] m6_g_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m2_cur_norm  = m2_cur >> m2_shift;
  assign m2_half_norm = m2_half >> m2_shift;
  assign m6_g_norm    = m6_g << m6_g_lz;

  always @(posedge clk) begin
    m1_cur   <= sum_cur;
    m1_half  <= sum_half;
    m2_cur   <= m1_cur;
    m2_half  <= m1_half;
    m3_cur   <= m2_cur_norm[MAN_W-1:0];
    m3_half  <= m2_half_norm[MAN_W-1:0];
    m4_g     <= m3_cur * m3_half;
    m5_g     <= m4_g;
    m6_g     <= {{(LHS_W - DEN_W) {1'b0}}, m5_g};
    m6_g_lz  <= leading_zeros({{(LHS_W - DEN_W) {1'b0}}, m5_g});
    m7_g     <= m6_g_norm[LHS_W-1-:RED_W];
    m7_g_exp <= (m6_g_lz == LHS_W[LZ_W-1:0]) ? {REXP_W{1'b0}} :
                LHS_W[REXP_W-1:0] - RED_W[REXP_W-1:0] - {{(REXP_W - LZ_W) {1'b0}}, m6_g_lz};
  end

  assign result_g     = m7_g;
  assign result_g_exp = m7_g_exp;
  assign result_tag   = m7_tag;
  assign result_rm    = m7_rm;
  assign result_shift = m7_shift;

  assign result_valid   = m7_valid;
  assign result_above   = m7_above;
  assign result_full    = m7_full;
  assign result_time    = m7_time;
  assign result_re      = m7_re;
  assign result_im      = m7_im;
  assign result_num     = m7_num;
  assign result_num_exp = m7_num_exp;
  assign result_den     = m7_den;
  assign result_den_exp = m7_den_exp;
  assign result_dc_man  = m7_dc_man;
  assign result_dc_exp  = m7_dc_exp;
  assign result_p_exp   = m7_p_exp;

endmodule
