// =============================================================================
// vz_acq_ant.v : runs and best groups of each antenna
// =============================================================================

`include "vz_ports.vh"

module vz_acq_ant #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire       seq_search,
    input wire       seq_search_start,
    input wire [2:0] ncode,

    input wire                         res_valid,
    input wire        [           1:0] res_ant,
    input wire                         res_above,
    input wire                         res_full,
    input wire        [`VZ_TIME_W-1:0] res_time,
    input wire signed [          17:0] res_re,
    input wire signed [          17:0] res_im,
    input wire        [          15:0] res_num,
    input wire signed [           7:0] res_num_exp,
    input wire        [          15:0] res_den,
    input wire signed [           7:0] res_den_exp,
    input wire        [          16:0] res_rm,
    input wire        [           4:0] res_shift,
    input wire        [          15:0] res_g,
    input wire signed [           7:0] res_g_exp,
    input wire        [          11:0] res_dc_man,
    input wire signed [           6:0] res_dc_exp,
    input wire signed [           7:0] res_p_exp,

    input wire rel_valid,
    input wire rel_take,
    input wire rel_first,

    input wire                  chk_arm,
    input wire                  chk_open,
    input wire [`VZ_TIME_W-1:0] chk_low,
    input wire [`VZ_TIME_W-1:0] chk_high,

    input  wire [                 1:0] rd_ant,
    output wire                        rd_energy,
    output wire                        rd_has,
    output wire                        rd_own_has,
    output wire [                47:0] rd_own_pair,
    output wire signed [         17:0] rd_own_re,
    output wire signed [         17:0] rd_own_im,
    output wire                        rd_active,
    output wire [     LOG2_NMAX+1:0] rd_len,
    output wire [      `VZ_TIME_W-1:0] rd_start,
    output wire [      `VZ_TIME_W-1:0] rd_end,
    output wire signed [         31:0] rd_sum_re,
    output wire signed [         31:0] rd_sum_im,
    output wire [                47:0] rd_pair,
    output wire signed [         17:0] rd_re,
    output wire signed [         17:0] rd_im,
    output wire [                16:0] rd_rm,
    output wire [                 4:0] rd_shift,
    output wire [                23:0] rd_g,
    output wire [                42:0] rd_dc,
    output wire                        rd_chk_has,
    output wire [                47:0] rd_chk_pair,
    output wire signed [         17:0] rd_chk_re,
    output wire signed [         17:0] rd_chk_im,
    output wire [                16:0] rd_chk_rm,
    output wire [                 4:0] rd_chk_shift,
    output wire [                23:0] rd_chk_g,
    output wire [                42:0] rd_chk_dc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ANT_AW = (NUM_ANT > 2) ? 2 : 1;
  localparam PM_W = 18;
  localparam RM_W = 17;
  localparam SH_W = 5;
  localparam MAN_W = 16;
  localparam EXP_W = 8;
  localparam PAIR_W = 2 * (MAN_W + EXP_W);
  localparam PROD_W = 2 * MAN_W;
  localparam DIFF_W = EXP_W + 2;
  localparam RUN_W = LOG2_NMAX + 2;
  localparam CSUM_W = 32;
  localparam FILL_W = 4;
  localparam [FILL_W-1:0] FILL_SEEN = 8;
  localparam NUM_LSB = 2 * EXP_W + MAN_W;
  localparam NUM_EXP_LSB = EXP_W + MAN_W;
  localparam DEN_LSB = EXP_W;
  localparam G_W = MAN_W + EXP_W;
  localparam DC_W = 12 + 7 + 16 + 8;  // {xm, ex, ym, ey} of the DC run test

  // ===========================================================================
  // Pair comparison, as for the plateau reference
  // ===========================================================================
  function [DIFF_W-1:0] exp_diff;
    input [EXP_W-1:0] a_num_exp;
    input [EXP_W-1:0] a_den_exp;
    input [EXP_W-1:0] b_num_exp;
    input [EXP_W-1:0] b_den_exp;
    begin
      exp_diff = {{(DIFF_W - EXP_W) {a_num_exp[EXP_W-1]}}, a_num_exp} +
                 {{(DIFF_W - EXP_W) {b_den_exp[EXP_W-1]}}, b_den_exp} -
                 {{(DIFF_W - EXP_W) {b_num_exp[EXP_W-1]}}, b_num_exp} -
                 {{(DIFF_W - EXP_W) {a_den_exp[EXP_W-1]}}, a_den_exp};
    end
  endfunction

  function greater;
    input [PROD_W-1:0] cand_prod;
    input [PROD_W-1:0] best_prod;
    input [DIFF_W-1:0] diff;
    input cand_zero;
    input best_zero;
    reg diff_neg;
    begin
      diff_neg = diff[DIFF_W-1];
      if (cand_zero) greater = 1'b0;
      else if (best_zero) greater = 1'b1;
      else if (!diff_neg && diff >= 2) greater = 1'b1;
      else if (diff == 1) greater = {cand_prod, 1'b0} > {1'b0, best_prod};
      else if (diff == 0) greater = cand_prod > best_prod;
      else if (diff == {DIFF_W{1'b1}}) greater = {1'b0, cand_prod} > {best_prod, 1'b0};
      else greater = 1'b0;
    end
  endfunction

  // larger of two values with leading ones, a zero mantissa the smallest
  function value_greater;
    input [MAN_W-1:0] new_man;
    input [EXP_W-1:0] new_exp;
    input [MAN_W-1:0] held_man;
    input [EXP_W-1:0] held_exp;
    begin
      if (new_man == {MAN_W{1'b0}}) value_greater = 1'b0;
      else if (held_man == {MAN_W{1'b0}}) value_greater = 1'b1;
      else if (new_exp != held_exp) value_greater = ($signed(new_exp) > $signed(held_exp));
      else value_greater = (new_man > held_man);
    end
  endfunction

  // DC maxima {xm, ex, ym, ey} after a group's X and Y
  function [DC_W-1:0] dc_max;
    input [DC_W-1:0] held;
    input [11:0] xm;
    input [6:0] ex;
    input [15:0] ym;
    input [7:0] ey;
    input first;
    reg [18:0] x_part;
    reg [23:0] y_part;
    begin
      x_part = (first || value_greater({xm, 4'b0000}, {ex[6], ex}, {held[42:31], 4'b0000},
                                       {held[30], held[30:24]})) ? {xm, ex} : held[42:24];
      y_part = (first || value_greater(ym, ey, held[23:8], held[7:0])) ? {ym, ey} : held[23:0];
      dc_max = {x_part, y_part};
    end
  endfunction

  // ===========================================================================
  // State of each antenna
  // ===========================================================================
  reg                      armed_q   [0:NUM_ANT-1];
  reg         [FILL_W-1:0] fill_q    [0:NUM_ANT-1];
  reg                      active_q  [0:NUM_ANT-1];
  reg                      has_q     [0:NUM_ANT-1];
  reg                      whas_q    [0:NUM_ANT-1];
  reg                      energy_q  [0:NUM_ANT-1];
  reg         [ RUN_W-1:0] len_q     [0:NUM_ANT-1];
  reg         [TIME_W-1:0] start_q   [0:NUM_ANT-1];
  reg         [TIME_W-1:0] end_q     [0:NUM_ANT-1];
  reg  signed [CSUM_W-1:0] sum_re_q  [0:NUM_ANT-1];
  reg  signed [CSUM_W-1:0] sum_im_q  [0:NUM_ANT-1];
  reg         [PAIR_W-1:0] pair_q    [0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] re_q      [0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] im_q      [0:NUM_ANT-1];
  reg         [  RM_W-1:0] rm_q      [0:NUM_ANT-1];
  reg         [  SH_W-1:0] shift_q   [0:NUM_ANT-1];
  reg         [   G_W-1:0] g_q       [0:NUM_ANT-1];
  reg         [PAIR_W-1:0] own_pair_q[0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] own_re_q  [0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] own_im_q  [0:NUM_ANT-1];
  reg         [  DC_W-1:0] dc_q      [0:NUM_ANT-1];
  reg         [   G_W-1:0] chk_g_q   [0:NUM_ANT-1];
  reg         [  DC_W-1:0] chk_dc_q  [0:NUM_ANT-1];
  reg                      chk_has_q [0:NUM_ANT-1];
  reg         [PAIR_W-1:0] chk_pair_q[0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] chk_re_q  [0:NUM_ANT-1];
  reg  signed [  PM_W-1:0] chk_im_q  [0:NUM_ANT-1];
  reg         [  RM_W-1:0] chk_rm_q  [0:NUM_ANT-1];
  reg         [  SH_W-1:0] chk_sh_q  [0:NUM_ANT-1];

  // ===========================================================================
  // Window of the reported run
  // ===========================================================================
  // An antenna's best group and DC maxima are taken over the groups of each
  // run of the sums over all antennas, one group late: the result of a group
  // of the sums comes up to three cycles after those of its antennas.
  reg win_q;
  reg wfirst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q    <= 1'b0;
      wfirst_q <= 1'b0;
    end else if (seq_search_start) begin
      win_q    <= 1'b0;
      wfirst_q <= 1'b0;
    end else if (rel_valid) begin
      win_q    <= rel_take & seq_search;
      wfirst_q <= rel_first & seq_search;
    end
  end

  // ===========================================================================
  // R1: products against the antenna's best pair
  // ===========================================================================
  wire [ANT_AW-1:0] res_idx;
  wire [PAIR_W-1:0] res_pair;
  wire [PAIR_W-1:0] best_pair;
  wire [TIME_W-1:0] low_diff;
  wire [TIME_W-1:0] high_diff;
  wire              res_ok;

  assign res_idx   = res_ant[ANT_AW-1:0];
  assign res_ok    = res_valid & ({1'b0, res_ant} < NUM_ANT[2:0]);
  assign res_pair  = {res_num, res_num_exp, res_den, res_den_exp};
  assign best_pair = seq_search ? pair_q[res_idx] : chk_pair_q[res_idx];
  assign low_diff  = res_time - chk_low;
  assign high_diff = chk_high - res_time;

  reg                     r1_valid;
  reg        [ANT_AW-1:0] r1_idx;
  reg                     r1_above;
  reg                     r1_full;
  reg                     r1_energy;
  reg                     r1_chk;
  reg                     r1_win;
  reg                     r1_wfirst;
  reg        [TIME_W-1:0] r1_time;
  reg signed [  PM_W-1:0] r1_re;
  reg signed [  PM_W-1:0] r1_im;
  reg        [PAIR_W-1:0] r1_pair;
  reg        [  RM_W-1:0] r1_rm;
  reg        [  SH_W-1:0] r1_shift;
  reg        [   G_W-1:0] r1_g;
  reg        [      11:0] r1_dc_man;
  reg        [       6:0] r1_dc_exp;
  reg        [       7:0] r1_p_exp;
  reg        [PROD_W-1:0] r1_cand_prod;
  reg        [PROD_W-1:0] r1_best_prod;
  reg        [DIFF_W-1:0] r1_diff;
  reg                     r1_cand_zero;
  reg                     r1_best_zero;
  reg        [PROD_W-1:0] r1_own_cand;
  reg        [PROD_W-1:0] r1_own_best;
  reg        [DIFF_W-1:0] r1_own_diff;
  reg                     r1_own_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= res_ok;
  end

  always @(posedge clk) begin
    r1_idx       <= res_idx;
    r1_above     <= res_above;
    r1_full      <= res_full;
    r1_energy    <= (res_rm != {RM_W{1'b0}});
    r1_chk       <= chk_open & res_above & ~low_diff[TIME_W-1] & ~high_diff[TIME_W-1];
    r1_win       <= win_q;
    r1_wfirst    <= wfirst_q;
    r1_time      <= res_time;
    r1_re        <= res_re;
    r1_im        <= res_im;
    r1_pair      <= res_pair;
    r1_rm        <= res_rm;
    r1_shift     <= res_shift;
    r1_g         <= {res_g, res_g_exp};
    r1_dc_man    <= res_dc_man;
    r1_dc_exp    <= res_dc_exp;
    r1_p_exp     <= res_p_exp;
    r1_cand_prod <= res_num * best_pair[DEN_LSB+:MAN_W];
    r1_best_prod <= best_pair[NUM_LSB+:MAN_W] * res_den;
    r1_diff      <= exp_diff(res_num_exp, res_den_exp, best_pair[NUM_EXP_LSB+:EXP_W],
                             best_pair[0+:EXP_W]);
    r1_cand_zero <= (res_num == {MAN_W{1'b0}});
    r1_best_zero <= (best_pair[NUM_LSB+:MAN_W] == {MAN_W{1'b0}});
    r1_own_cand  <= res_num * own_pair_q[res_idx][DEN_LSB+:MAN_W];
    r1_own_best  <= own_pair_q[res_idx][NUM_LSB+:MAN_W] * res_den;
    r1_own_diff  <= exp_diff(res_num_exp, res_den_exp, own_pair_q[res_idx][NUM_EXP_LSB+:EXP_W],
                             own_pair_q[res_idx][0+:EXP_W]);
    r1_own_zero  <= (own_pair_q[res_idx][NUM_LSB+:MAN_W] == {MAN_W{1'b0}});
  end

  // ===========================================================================
  // R2: runs and best groups
  // ===========================================================================
  // The run rules are those of the plateau runs, antenna by antenna, so an
  // antenna alone gives the run of the sums of a single enabled antenna.
  wire              r2_greater;
  wire [ RUN_W-1:0] run_max;
  wire              r2_take;
  wire              r2_first;
  wire [ RUN_W-1:0] r2_len;
  wire [ RUN_W-1:0] r2_next;

  // one comparison against the best group of the window or of the check,
  // one against that of the antenna's own run
  wire r2_own_greater;

  assign r2_greater = greater(r1_cand_prod, r1_best_prod, r1_diff, r1_cand_zero, r1_best_zero);
  assign r2_own_greater = greater(r1_own_cand, r1_own_best, r1_own_diff, r1_cand_zero, r1_own_zero);
  assign run_max    = {{(RUN_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + 1 + ncode);
  assign r2_take    = r1_above & armed_q[r1_idx];
  assign r2_first   = ~active_q[r1_idx];
  assign r2_len     = r2_first ? {RUN_W{1'b0}} : len_q[r1_idx];
  assign r2_next    = (r2_len > run_max) ? r2_len : r2_len + 1'b1;

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_ANT; k = k + 1) begin
        armed_q[k]   <= 1'b0;
        fill_q[k]    <= {FILL_W{1'b0}};
        active_q[k]  <= 1'b0;
        has_q[k]     <= 1'b0;
        whas_q[k]    <= 1'b0;
        energy_q[k]  <= 1'b0;
        len_q[k]     <= {RUN_W{1'b0}};
        chk_has_q[k] <= 1'b0;
      end
    end else begin
      if (r1_valid) begin
        energy_q[r1_idx] <= r1_energy;
        if (r2_take) begin
          active_q[r1_idx] <= 1'b1;
          has_q[r1_idx]    <= 1'b1;
          len_q[r1_idx]    <= r2_next;
        end else begin
          active_q[r1_idx] <= 1'b0;
          if (!r1_full && fill_q[r1_idx] != FILL_SEEN) fill_q[r1_idx] <= fill_q[r1_idx] + 1'b1;
          if (r1_full && !r1_above && fill_q[r1_idx] == FILL_SEEN) armed_q[r1_idx] <= 1'b1;
        end
        if (r1_chk) chk_has_q[r1_idx] <= 1'b1;
        if (r1_win && (r1_wfirst || r1_above)) whas_q[r1_idx] <= r1_above;
      end
      if (chk_arm) begin
        for (k = 0; k < NUM_ANT; k = k + 1) chk_has_q[k] <= 1'b0;
      end
      if (seq_search_start) begin
        for (k = 0; k < NUM_ANT; k = k + 1) begin
          armed_q[k]  <= 1'b0;
          fill_q[k]   <= {FILL_W{1'b0}};
          active_q[k] <= 1'b0;
          has_q[k]    <= 1'b0;
          whas_q[k]   <= 1'b0;
        end
      end
    end
  end

  wire signed [CSUM_W-1:0] r1_re_wide;
  wire signed [CSUM_W-1:0] r1_im_wide;

  assign r1_re_wide = {{(CSUM_W - PM_W) {r1_re[PM_W-1]}}, r1_re};
  assign r1_im_wide = {{(CSUM_W - PM_W) {r1_im[PM_W-1]}}, r1_im};

  always @(posedge clk) begin
    if (r1_valid && r2_take) begin
      if (r2_first) begin
        start_q[r1_idx]  <= r1_time;
        sum_re_q[r1_idx] <= r1_re_wide;
        sum_im_q[r1_idx] <= r1_im_wide;
      end else if (r2_len <= run_max) begin
        sum_re_q[r1_idx] <= sum_re_q[r1_idx] + r1_re_wide;
        sum_im_q[r1_idx] <= sum_im_q[r1_idx] + r1_im_wide;
      end
      end_q[r1_idx] <= r1_time;
      if (r2_first || (seq_search && r2_own_greater)) begin
        own_pair_q[r1_idx] <= r1_pair;
        own_re_q[r1_idx]   <= r1_re;
        own_im_q[r1_idx]   <= r1_im;
      end
    end
    if (r1_valid && r1_win && r1_above) begin
      dc_q[r1_idx] <= dc_max(dc_q[r1_idx], r1_dc_man, r1_dc_exp, r1_pair[NUM_LSB+:MAN_W], r1_p_exp,
                             r1_wfirst | ~whas_q[r1_idx]);
      if (r1_wfirst || !whas_q[r1_idx] || r2_greater) begin
        g_q[r1_idx]     <= r1_g;
        pair_q[r1_idx]  <= r1_pair;
        re_q[r1_idx]    <= r1_re;
        im_q[r1_idx]    <= r1_im;
        rm_q[r1_idx]    <= r1_rm;
        shift_q[r1_idx] <= r1_shift;
      end
    end
    if (r1_valid && r1_chk && (!chk_has_q[r1_idx] || (!seq_search && r2_greater))) begin
      chk_pair_q[r1_idx] <= r1_pair;
      chk_re_q[r1_idx]   <= r1_re;
      chk_im_q[r1_idx]   <= r1_im;
      chk_rm_q[r1_idx]   <= r1_rm;
      chk_sh_q[r1_idx]   <= r1_shift;
      chk_g_q[r1_idx]    <= r1_g;
    end
    if (r1_valid && r1_chk) begin
      chk_dc_q[r1_idx] <= dc_max(chk_dc_q[r1_idx], r1_dc_man, r1_dc_exp, r1_pair[NUM_LSB+:MAN_W],
                                 r1_p_exp, !chk_has_q[r1_idx]);
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  // the upper index bit is not used with two antennas
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] rd_full_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANT_AW-1:0] rd_idx;

  assign rd_full_idx  = rd_ant;
  assign rd_idx       = rd_full_idx[ANT_AW-1:0];
  assign rd_energy    = energy_q[rd_idx];
  assign rd_has       = whas_q[rd_idx];
  assign rd_own_has   = has_q[rd_idx];
  assign rd_own_pair  = own_pair_q[rd_idx];
  assign rd_own_re    = own_re_q[rd_idx];
  assign rd_own_im    = own_im_q[rd_idx];
  assign rd_active    = active_q[rd_idx];
  assign rd_len       = len_q[rd_idx];
  assign rd_start     = start_q[rd_idx];
  assign rd_end       = end_q[rd_idx];
  assign rd_sum_re    = sum_re_q[rd_idx];
  assign rd_sum_im    = sum_im_q[rd_idx];
  assign rd_pair      = pair_q[rd_idx];
  assign rd_re        = re_q[rd_idx];
  assign rd_im        = im_q[rd_idx];
  assign rd_rm        = rm_q[rd_idx];
  assign rd_shift     = shift_q[rd_idx];
  assign rd_chk_has   = chk_has_q[rd_idx];
  assign rd_chk_pair  = chk_pair_q[rd_idx];
  assign rd_chk_re    = chk_re_q[rd_idx];
  assign rd_chk_im    = chk_im_q[rd_idx];
  assign rd_chk_rm    = chk_rm_q[rd_idx];
  assign rd_chk_shift = chk_sh_q[rd_idx];
  assign rd_g         = g_q[rd_idx];
  assign rd_dc        = dc_q[rd_idx];
  assign rd_chk_g     = chk_g_q[rd_idx];
  assign rd_chk_dc    = chk_dc_q[rd_idx];

endmodule
