// =============================================================================
// vz_acq_ref.v : plateau reference of the largest coefficient
// =============================================================================

`include "vz_ports.vh"

module vz_acq_ref (
    input wire clk,
    input wire rst_n,

    input wire               metric_valid,
    input wire               metric_above,
    input wire signed [17:0] metric_re,
    input wire signed [17:0] metric_im,
    input wire        [15:0] metric_num,
    input wire signed [ 7:0] metric_num_exp,
    input wire        [15:0] metric_den,
    input wire signed [ 7:0] metric_den_exp,

    input wire run_first,
    input wire chk_arm,
    input wire chk_take,

    output wire signed [17:0] run_ref_re,
    output wire signed [17:0] run_ref_im,
    output wire               run_ref_high,
    output wire        [47:0] run_pair,
    output wire        [47:0] chk_pair
);

  localparam PM_W = 18;
  localparam MAN_W = 16;
  localparam EXP_W = 8;
  localparam PAIR_W = 2 * (MAN_W + EXP_W);
  localparam PROD_W = 2 * MAN_W;
  localparam DIFF_W = EXP_W + 2;

  // ===========================================================================
  // Pair fields
  // ===========================================================================
  // a pair packs {num, num_exp, den, den_exp}
  localparam NUM_LSB = 2 * EXP_W + MAN_W;
  localparam NUM_EXP_LSB = EXP_W + MAN_W;
  localparam DEN_LSB = EXP_W;

  // exponent of num(a)*den(b) over num(b)*den(a)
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

  // Both products hold a leading one in bit 30 or 31 when neither numerator
  // is zero, so an exponent difference past one decides alone.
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

  // Coefficient at or above 3/4, where the coarse CFO takes the group's own P.
  // The coefficient never exceeds one, so a numerator exponent two or more
  // below the denominator's always lies under the level.
  localparam LEVEL_NUM = 3;
  localparam LEVEL_SHIFT = 2;

  function high_level;
    input [MAN_W-1:0] num;
    input [EXP_W-1:0] num_exp;
    input [MAN_W-1:0] den;
    input [EXP_W-1:0] den_exp;
    reg [DIFF_W-1:0] diff;
    reg [MAN_W+LEVEL_SHIFT-1:0] scaled;
    reg [MAN_W+LEVEL_SHIFT-1:0] bar;
    begin
      diff   = {{(DIFF_W - EXP_W) {num_exp[EXP_W-1]}}, num_exp} -
               {{(DIFF_W - EXP_W) {den_exp[EXP_W-1]}}, den_exp};
      scaled = (diff == {DIFF_W{1'b1}}) ? {1'b0, num, 1'b0} : {num, 2'b00};
      bar = LEVEL_NUM * {{LEVEL_SHIFT{1'b0}}, den};
      if (num == {MAN_W{1'b0}}) high_level = 1'b0;
      else if (!diff[DIFF_W-1] && diff != {DIFF_W{1'b0}}) high_level = 1'b1;
      else if (diff == {DIFF_W{1'b0}} || diff == {DIFF_W{1'b1}}) high_level = scaled >= bar;
      else high_level = 1'b0;
    end
  endfunction

  // best pair of the run and of the check window
  reg  [PAIR_W-1:0] run_best_q;
  reg  [PAIR_W-1:0] chk_best_q;
  reg               chk_empty_q;
  wire [PAIR_W-1:0] metric_pair;
  wire [ MAN_W-1:0] run_num;
  wire [ EXP_W-1:0] run_num_exp;
  wire [ MAN_W-1:0] run_den;
  wire [ EXP_W-1:0] run_den_exp;
  wire [ MAN_W-1:0] chk_num;
  wire [ EXP_W-1:0] chk_num_exp;
  wire [ MAN_W-1:0] chk_den;
  wire [ EXP_W-1:0] chk_den_exp;

  assign run_num     = run_best_q[NUM_LSB+:MAN_W];
  assign run_num_exp = run_best_q[NUM_EXP_LSB+:EXP_W];
  assign run_den     = run_best_q[DEN_LSB+:MAN_W];
  assign run_den_exp = run_best_q[0+:EXP_W];
  assign chk_num     = chk_best_q[NUM_LSB+:MAN_W];
  assign chk_num_exp = chk_best_q[NUM_EXP_LSB+:EXP_W];
  assign chk_den     = chk_best_q[DEN_LSB+:MAN_W];
  assign chk_den_exp = chk_best_q[0+:EXP_W];

  assign metric_pair = {metric_num, metric_num_exp, metric_den, metric_den_exp};

  // ===========================================================================
  // R1: cross products against both windows
  // ===========================================================================
  reg                     r1_run_cand;
  reg                     r1_run_first;
  reg signed [  PM_W-1:0] r1_re;
  reg signed [  PM_W-1:0] r1_im;
  reg                     r1_high;
  reg                     r1_chk_arm;
  reg                     r1_chk_take;
  reg        [PAIR_W-1:0] r1_pair;
  reg                     r1_cand_zero;
  reg        [PROD_W-1:0] r1_run_cand_prod;
  reg        [PROD_W-1:0] r1_run_best_prod;
  reg        [DIFF_W-1:0] r1_run_diff;
  reg                     r1_run_zero;
  reg        [PROD_W-1:0] r1_chk_cand_prod;
  reg        [PROD_W-1:0] r1_chk_best_prod;
  reg        [DIFF_W-1:0] r1_chk_diff;
  reg                     r1_chk_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_run_cand <= 1'b0;
      r1_chk_arm  <= 1'b0;
      r1_chk_take <= 1'b0;
    end else begin
      r1_run_cand <= metric_valid & metric_above;
      r1_chk_arm  <= chk_arm;
      r1_chk_take <= chk_take;
    end
  end

  always @(posedge clk) begin
    r1_run_first     <= run_first;
    r1_re            <= metric_re;
    r1_im            <= metric_im;
    r1_high          <= high_level(metric_num, metric_num_exp, metric_den, metric_den_exp);
    r1_pair          <= metric_pair;
    r1_cand_zero     <= (metric_num == {MAN_W{1'b0}});
    r1_run_cand_prod <= metric_num * run_den;
    r1_run_best_prod <= run_num * metric_den;
    r1_run_diff      <= exp_diff(metric_num_exp, metric_den_exp, run_num_exp, run_den_exp);
    r1_run_zero      <= (run_num == {MAN_W{1'b0}});
    r1_chk_cand_prod <= metric_num * chk_den;
    r1_chk_best_prod <= chk_num * metric_den;
    r1_chk_diff      <= exp_diff(metric_num_exp, metric_den_exp, chk_num_exp, chk_den_exp);
    r1_chk_zero      <= (chk_num == {MAN_W{1'b0}});
  end

  // ===========================================================================
  // R2: largest coefficient of each window
  // ===========================================================================
  // The products read the window's best pair one cycle before it may change,
  // so two groups must be at least two cycles apart. A group takes four.
  wire run_greater;
  wire chk_greater;

  assign run_greater = greater(
      r1_run_cand_prod, r1_run_best_prod, r1_run_diff, r1_cand_zero, r1_run_zero
  );
  assign chk_greater = greater(
      r1_chk_cand_prod, r1_chk_best_prod, r1_chk_diff, r1_cand_zero, r1_chk_zero
  );

  // the earliest group of a window keeps a tie
  reg signed [PM_W-1:0] run_best_re_q;
  reg signed [PM_W-1:0] run_best_im_q;
  reg                   run_best_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_best_q      <= {PAIR_W{1'b0}};
      run_best_re_q   <= {PM_W{1'b0}};
      run_best_im_q   <= {PM_W{1'b0}};
      run_best_high_q <= 1'b0;
      chk_best_q      <= {PAIR_W{1'b0}};
      chk_empty_q     <= 1'b1;
    end else begin
      if (r1_run_cand && (r1_run_first || run_greater)) begin
        run_best_q      <= r1_pair;
        run_best_re_q   <= r1_re;
        run_best_im_q   <= r1_im;
        run_best_high_q <= r1_high;
      end
      if (r1_chk_arm) begin
        chk_empty_q <= 1'b1;
      end else if (r1_chk_take && (chk_empty_q || chk_greater)) begin
        chk_best_q  <= r1_pair;
        chk_empty_q <= 1'b0;
      end
    end
  end

  assign run_ref_re   = run_best_re_q;
  assign run_ref_im   = run_best_im_q;
  assign run_ref_high = run_best_high_q;

  assign run_pair     = run_best_q;
  assign chk_pair     = chk_best_q;

endmodule
