// =============================================================================
// vz_acq_sums.v : half-lag autocorrelation and energy window sums
// =============================================================================

`include "vz_ports.vh"

module vz_acq_sums #(
    parameter NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                    tap_valid,
    input wire [             1:0] tap_slot,
    input wire [  `VZ_TIME_W-1:0] tap_time,
    input wire [`VZ_SAMPLE_W-1:0] tap_cur_i,
    input wire [`VZ_SAMPLE_W-1:0] tap_cur_q,
    input wire [`VZ_SAMPLE_W-1:0] tap_half_i,
    input wire [`VZ_SAMPLE_W-1:0] tap_half_q,
    input wire [`VZ_SAMPLE_W-1:0] tap_full_i,
    input wire [`VZ_SAMPLE_W-1:0] tap_full_q,
    input wire                    tap_clear,
    input wire                    tap_sub,
    input wire                    tap_full,

    output wire                         sum_valid,
    output wire                         sum_full,
    output wire        [`VZ_TIME_W-1:0] sum_time,
    output wire signed [          45:0] sum_re,
    output wire signed [          45:0] sum_im,
    output wire signed [          45:0] sum_cur,
    output wire signed [          45:0] sum_half,
    output wire signed [          29:0] sum_dc_cur_i,
    output wire signed [          29:0] sum_dc_cur_q,
    output wire signed [          29:0] sum_dc_half_i,
    output wire signed [          29:0] sum_dc_half_q,

    output wire                         ant_valid,
    output wire        [           1:0] ant_slot,
    output wire                         ant_full,
    output wire        [  `VZ_TIME_W-1:0] ant_time,
    output wire signed [          45:0] ant_re,
    output wire signed [          45:0] ant_im,
    output wire signed [          45:0] ant_cur,
    output wire signed [          45:0] ant_half,
    output wire signed [          29:0] ant_dc_cur_i,
    output wire signed [          29:0] ant_dc_cur_q,
    output wire signed [          29:0] ant_dc_half_i,
    output wire signed [          29:0] ant_dc_half_q
);

  localparam SAMPLE_W = `VZ_SAMPLE_W;
  localparam TIME_W = `VZ_TIME_W;
  localparam PROD_W = 2 * SAMPLE_W;  // one 16x16 product
  localparam PAIR_W = PROD_W + 1;  // sum of two products
  localparam DELTA_W = PAIR_W + 1;  // entering minus leaving
  localparam SUM_W = 46;  // exact window sums
  localparam LOW_W = 23;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam DC_DELTA_W = SAMPLE_W + 1;  // entering minus leaving sample
  localparam DC_SUM_W = 30;  // sample sums over N/2 groups of every slot
  localparam ANT_AW = (NUM_ANT > 2) ? 2 : 1;

  // ===========================================================================
  // A0: tap register
  // ===========================================================================
  reg                       a0_valid;
  reg                       a0_clear;
  reg                       a0_sub;
  reg                       a0_end;
  reg                       a0_full;
  reg        [         1:0] a0_slot;
  reg        [  TIME_W-1:0] a0_time;
  reg signed [SAMPLE_W-1:0] a0_ci;
  reg signed [SAMPLE_W-1:0] a0_cq;
  reg signed [SAMPLE_W-1:0] a0_hi;
  reg signed [SAMPLE_W-1:0] a0_hq;
  reg signed [SAMPLE_W-1:0] a0_fi;
  reg signed [SAMPLE_W-1:0] a0_fq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid <= 1'b0;
      a0_end   <= 1'b0;
    end else begin
      a0_valid <= tap_valid;
      a0_end   <= tap_valid & ({1'b0, tap_slot} == NUM_ANT[2:0] - 1'b1);
    end
  end

  always @(posedge clk) begin
    a0_clear <= tap_clear;
    a0_sub   <= tap_sub;
    a0_full  <= tap_full;
    a0_slot  <= tap_slot;
    a0_time  <= tap_time;
    a0_ci    <= tap_cur_i;
    a0_cq    <= tap_cur_q;
    a0_hi    <= tap_half_i;
    a0_hq    <= tap_half_q;
    a0_fi    <= tap_full_i;
    a0_fq    <= tap_full_q;
  end

  // ===========================================================================
  // A1: products
  // ===========================================================================
  reg                     a1_valid;
  reg                     a1_clear;
  reg                     a1_sub;
  reg                     a1_end;
  reg                     a1_full;
  reg        [       1:0] a1_slot;
  reg        [TIME_W-1:0] a1_time;
  reg signed [PROD_W-1:0] a1_ci_hi;
  reg signed [PROD_W-1:0] a1_cq_hq;
  reg signed [PROD_W-1:0] a1_cq_hi;
  reg signed [PROD_W-1:0] a1_ci_hq;
  reg signed [PROD_W-1:0] a1_hi_fi;
  reg signed [PROD_W-1:0] a1_hq_fq;
  reg signed [PROD_W-1:0] a1_hq_fi;
  reg signed [PROD_W-1:0] a1_hi_fq;
  reg signed [PROD_W-1:0] a1_ci_ci;
  reg signed [PROD_W-1:0] a1_cq_cq;
  reg signed [PROD_W-1:0] a1_hi_hi;
  reg signed [PROD_W-1:0] a1_hq_hq;
  reg signed [PROD_W-1:0] a1_fi_fi;
  reg signed [PROD_W-1:0] a1_fq_fq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
      a1_end   <= 1'b0;
    end else begin
      a1_valid <= a0_valid;
      a1_end   <= a0_end;
    end
  end

  always @(posedge clk) begin
    a1_clear <= a0_clear;
    a1_sub   <= a0_sub;
    a1_full  <= a0_full;
    a1_slot  <= a0_slot;
    a1_time  <= a0_time;
    a1_ci_hi <= a0_ci * a0_hi;
    a1_cq_hq <= a0_cq * a0_hq;
    a1_cq_hi <= a0_cq * a0_hi;
    a1_ci_hq <= a0_ci * a0_hq;
    a1_hi_fi <= a0_hi * a0_fi;
    a1_hq_fq <= a0_hq * a0_fq;
    a1_hq_fi <= a0_hq * a0_fi;
    a1_hi_fq <= a0_hi * a0_fq;
    a1_ci_ci <= a0_ci * a0_ci;
    a1_cq_cq <= a0_cq * a0_cq;
    a1_hi_hi <= a0_hi * a0_hi;
    a1_hq_hq <= a0_hq * a0_hq;
    a1_fi_fi <= a0_fi * a0_fi;
    a1_fq_fq <= a0_fq * a0_fq;
  end

  // sample sums of the two half windows, entering minus leaving
  reg signed [DC_DELTA_W-1:0] a1_dc_cur_i;
  reg signed [DC_DELTA_W-1:0] a1_dc_cur_q;
  reg signed [DC_DELTA_W-1:0] a1_dc_half_i;
  reg signed [DC_DELTA_W-1:0] a1_dc_half_q;

  always @(posedge clk) begin
    a1_dc_cur_i  <= $signed({a0_ci[SAMPLE_W-1], a0_ci}) - (a0_sub ? $signed({a0_hi[SAMPLE_W-1], a0_hi}) : 0);
    a1_dc_cur_q  <= $signed({a0_cq[SAMPLE_W-1], a0_cq}) - (a0_sub ? $signed({a0_hq[SAMPLE_W-1], a0_hq}) : 0);
    a1_dc_half_i <= $signed({a0_hi[SAMPLE_W-1], a0_hi}) - (a0_sub ? $signed({a0_fi[SAMPLE_W-1], a0_fi}) : 0);
    a1_dc_half_q <= $signed({a0_hq[SAMPLE_W-1], a0_hq}) - (a0_sub ? $signed({a0_fq[SAMPLE_W-1], a0_fq}) : 0);
  end

  // ===========================================================================
  // A2: complex products and energies
  // ===========================================================================
  function signed [DELTA_W-1:0] wide;
    input [PROD_W-1:0] value;
    begin
      wide = {{(DELTA_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  reg                      a2_valid;
  reg                      a2_clear;
  reg                      a2_sub;
  reg                      a2_end;
  reg                      a2_full;
  reg        [        1:0] a2_slot;
  reg        [ TIME_W-1:0] a2_time;
  reg signed [DELTA_W-1:0] a2_new_re;
  reg signed [DELTA_W-1:0] a2_new_im;
  reg signed [DELTA_W-1:0] a2_old_re;
  reg signed [DELTA_W-1:0] a2_old_im;
  reg signed [DELTA_W-1:0] a2_cur_e;
  reg signed [DELTA_W-1:0] a2_half_e;
  reg signed [DELTA_W-1:0] a2_full_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
      a2_end   <= 1'b0;
    end else begin
      a2_valid <= a1_valid;
      a2_end   <= a1_end;
    end
  end

  always @(posedge clk) begin
    a2_clear  <= a1_clear;
    a2_sub    <= a1_sub;
    a2_full   <= a1_full;
    a2_slot   <= a1_slot;
    a2_time   <= a1_time;
    a2_new_re <= wide(a1_ci_hi) + wide(a1_cq_hq);
    a2_new_im <= wide(a1_cq_hi) - wide(a1_ci_hq);
    a2_old_re <= wide(a1_hi_fi) + wide(a1_hq_fq);
    a2_old_im <= wide(a1_hq_fi) - wide(a1_hi_fq);
    a2_cur_e  <= wide(a1_ci_ci) + wide(a1_cq_cq);
    a2_half_e <= wide(a1_hi_hi) + wide(a1_hq_hq);
    a2_full_e <= wide(a1_fi_fi) + wide(a1_fq_fq);
  end

  reg signed [DC_DELTA_W-1:0] a2_dc_cur_i;
  reg signed [DC_DELTA_W-1:0] a2_dc_cur_q;
  reg signed [DC_DELTA_W-1:0] a2_dc_half_i;
  reg signed [DC_DELTA_W-1:0] a2_dc_half_q;
  reg signed [DC_DELTA_W-1:0] a3_dc_cur_i;
  reg signed [DC_DELTA_W-1:0] a3_dc_cur_q;
  reg signed [DC_DELTA_W-1:0] a3_dc_half_i;
  reg signed [DC_DELTA_W-1:0] a3_dc_half_q;

  always @(posedge clk) begin
    a2_dc_cur_i  <= a1_dc_cur_i;
    a2_dc_cur_q  <= a1_dc_cur_q;
    a2_dc_half_i <= a1_dc_half_i;
    a2_dc_half_q <= a1_dc_half_q;
    a3_dc_cur_i  <= a2_dc_cur_i;
    a3_dc_cur_q  <= a2_dc_cur_q;
    a3_dc_half_i <= a2_dc_half_i;
    a3_dc_half_q <= a2_dc_half_q;
  end

  // ===========================================================================
  // A3: entering minus leaving
  // ===========================================================================
  reg                      a3_valid;
  reg                      a3_clear;
  reg                      a3_end;
  reg                      a3_full;
  reg        [        1:0] a3_slot;
  reg        [ TIME_W-1:0] a3_time;
  reg signed [DELTA_W-1:0] a3_d_re;
  reg signed [DELTA_W-1:0] a3_d_im;
  reg signed [DELTA_W-1:0] a3_d_cur;
  reg signed [DELTA_W-1:0] a3_d_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a3_valid <= 1'b0;
      a3_end   <= 1'b0;
    end else begin
      a3_valid <= a2_valid;
      a3_end   <= a2_end;
    end
  end

  always @(posedge clk) begin
    a3_clear  <= a2_clear;
    a3_full   <= a2_full;
    a3_slot   <= a2_slot;
    a3_time   <= a2_time;
    a3_d_re   <= a2_new_re - (a2_sub ? a2_old_re : {DELTA_W{1'b0}});
    a3_d_im   <= a2_new_im - (a2_sub ? a2_old_im : {DELTA_W{1'b0}});
    a3_d_cur  <= a2_cur_e - (a2_sub ? a2_half_e : {DELTA_W{1'b0}});
    a3_d_half <= a2_half_e - (a2_sub ? a2_full_e : {DELTA_W{1'b0}});
  end

  function [HIGH_W-1:0] high_part;
    input [DELTA_W-1:0] value;
    begin
      high_part = {{(SUM_W - DELTA_W) {value[DELTA_W-1]}}, value[DELTA_W-1:LOW_W]};
    end
  endfunction

  // ===========================================================================
  // A4: low halves of the running sums
  // ===========================================================================
  // The carry of each low half enters its high half one cycle later, so the
  // loop carries through 23 bits instead of 46. The sums leave after A5.
  reg  [ LOW_W-1:0] low_re_q;
  reg  [ LOW_W-1:0] low_im_q;
  reg  [ LOW_W-1:0] low_cur_q;
  reg  [ LOW_W-1:0] low_half_q;
  reg               carry_re_q;
  reg               carry_im_q;
  reg               carry_cur_q;
  reg               carry_half_q;
  reg               a4_valid;
  reg               a4_group;
  reg               a4_clear;
  reg               a4_full;
  reg  [TIME_W-1:0] a4_time;
  reg  [HIGH_W-1:0] a4_d_re;
  reg  [HIGH_W-1:0] a4_d_im;
  reg  [HIGH_W-1:0] a4_d_cur;
  reg  [HIGH_W-1:0] a4_d_half;

  wire [   LOW_W:0] a3_low_re;
  wire [   LOW_W:0] a3_low_im;
  wire [   LOW_W:0] a3_low_cur;
  wire [   LOW_W:0] a3_low_half;

  assign a3_low_re   = {1'b0, low_re_q} + {1'b0, a3_d_re[LOW_W-1:0]};
  assign a3_low_im   = {1'b0, low_im_q} + {1'b0, a3_d_im[LOW_W-1:0]};
  assign a3_low_cur  = {1'b0, low_cur_q} + {1'b0, a3_d_cur[LOW_W-1:0]};
  assign a3_low_half = {1'b0, low_half_q} + {1'b0, a3_d_half[LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_re_q     <= {LOW_W{1'b0}};
      low_im_q     <= {LOW_W{1'b0}};
      low_cur_q    <= {LOW_W{1'b0}};
      low_half_q   <= {LOW_W{1'b0}};
      carry_re_q   <= 1'b0;
      carry_im_q   <= 1'b0;
      carry_cur_q  <= 1'b0;
      carry_half_q <= 1'b0;
      a4_valid     <= 1'b0;
      a4_group     <= 1'b0;
    end else begin
      // The restart selects after the adders, so that the wide fan-out of
      // a3_clear runs beside the carry chains instead of in front of them.
      if (a3_valid) begin
        {carry_re_q, low_re_q}     <= a3_clear ? {1'b0, a3_d_re[LOW_W-1:0]} : a3_low_re;
        {carry_im_q, low_im_q}     <= a3_clear ? {1'b0, a3_d_im[LOW_W-1:0]} : a3_low_im;
        {carry_cur_q, low_cur_q}   <= a3_clear ? {1'b0, a3_d_cur[LOW_W-1:0]} : a3_low_cur;
        {carry_half_q, low_half_q} <= a3_clear ? {1'b0, a3_d_half[LOW_W-1:0]} : a3_low_half;
      end
      a4_valid <= a3_valid;
      a4_group <= a3_valid & a3_end;
    end
  end

  always @(posedge clk) begin
    a4_clear  <= a3_clear;
    a4_full   <= a3_full;
    a4_time   <= a3_time;
    a4_d_re   <= high_part(a3_d_re);
    a4_d_im   <= high_part(a3_d_im);
    a4_d_cur  <= high_part(a3_d_cur);
    a4_d_half <= high_part(a3_d_half);
  end

  // sample sums, one 30-bit add per slot
  reg signed [DC_SUM_W-1:0] dc_cur_i_q;
  reg signed [DC_SUM_W-1:0] dc_cur_q_q;
  reg signed [DC_SUM_W-1:0] dc_half_i_q;
  reg signed [DC_SUM_W-1:0] dc_half_q_q;

  function signed [DC_SUM_W-1:0] dc_wide;
    input [DC_DELTA_W-1:0] value;
    begin
      dc_wide = {{(DC_SUM_W - DC_DELTA_W) {value[DC_DELTA_W-1]}}, value};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_cur_i_q  <= {DC_SUM_W{1'b0}};
      dc_cur_q_q  <= {DC_SUM_W{1'b0}};
      dc_half_i_q <= {DC_SUM_W{1'b0}};
      dc_half_q_q <= {DC_SUM_W{1'b0}};
    end else if (a3_valid) begin
      dc_cur_i_q  <= (a3_clear ? {DC_SUM_W{1'b0}} : dc_cur_i_q) + dc_wide(a3_dc_cur_i);
      dc_cur_q_q  <= (a3_clear ? {DC_SUM_W{1'b0}} : dc_cur_q_q) + dc_wide(a3_dc_cur_q);
      dc_half_i_q <= (a3_clear ? {DC_SUM_W{1'b0}} : dc_half_i_q) + dc_wide(a3_dc_half_i);
      dc_half_q_q <= (a3_clear ? {DC_SUM_W{1'b0}} : dc_half_q_q) + dc_wide(a3_dc_half_q);
    end
  end

  // ===========================================================================
  // A5: high halves, sums complete
  // ===========================================================================
  reg [HIGH_W-1:0] high_re_q;
  reg [HIGH_W-1:0] high_im_q;
  reg [HIGH_W-1:0] high_cur_q;
  reg [HIGH_W-1:0] high_half_q;
  reg [ LOW_W-1:0] a5_low_re;
  reg [ LOW_W-1:0] a5_low_im;
  reg [ LOW_W-1:0] a5_low_cur;
  reg [ LOW_W-1:0] a5_low_half;
  reg              a5_group;
  reg              a5_full;
  reg [TIME_W-1:0] a5_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_re_q   <= {HIGH_W{1'b0}};
      high_im_q   <= {HIGH_W{1'b0}};
      high_cur_q  <= {HIGH_W{1'b0}};
      high_half_q <= {HIGH_W{1'b0}};
      a5_group    <= 1'b0;
    end else begin
      if (a4_valid) begin
        high_re_q <= a4_clear ? a4_d_re : high_re_q + a4_d_re + {{(HIGH_W - 1) {1'b0}}, carry_re_q};
        high_im_q <= a4_clear ? a4_d_im : high_im_q + a4_d_im + {{(HIGH_W - 1) {1'b0}}, carry_im_q};
        high_cur_q  <= a4_clear ? a4_d_cur : high_cur_q + a4_d_cur + {{(HIGH_W - 1) {1'b0}}, carry_cur_q};
        high_half_q <= a4_clear ? a4_d_half : high_half_q + a4_d_half + {{(HIGH_W - 1) {1'b0}}, carry_half_q};
      end
      a5_group <= a4_group;
    end
  end

  reg signed [DC_SUM_W-1:0] a5_dc_cur_i;
  reg signed [DC_SUM_W-1:0] a5_dc_cur_q;
  reg signed [DC_SUM_W-1:0] a5_dc_half_i;
  reg signed [DC_SUM_W-1:0] a5_dc_half_q;

  always @(posedge clk) begin
    a5_dc_cur_i  <= dc_cur_i_q;
    a5_dc_cur_q  <= dc_cur_q_q;
    a5_dc_half_i <= dc_half_i_q;
    a5_dc_half_q <= dc_half_q_q;
  end

  always @(posedge clk) begin
    a5_low_re   <= low_re_q;
    a5_low_im   <= low_im_q;
    a5_low_cur  <= low_cur_q;
    a5_low_half <= low_half_q;
    a5_full     <= a4_full;
    a5_time     <= a4_time;
  end

  assign sum_valid = a5_group;
  assign sum_full  = a5_full;
  assign sum_time  = a5_time;
  assign sum_re    = {high_re_q, a5_low_re};
  assign sum_im    = {high_im_q, a5_low_im};
  assign sum_cur   = {high_cur_q, a5_low_cur};
  assign sum_half  = {high_half_q, a5_low_half};

  // ===========================================================================
  // Sums of each antenna
  // ===========================================================================
  // Each slot adds its own terms to its antenna's sums in the split form of
  // the sums above. The restart clears at slot 0 only, so the later slots of
  // that group are told by a flag held over the group.
  reg               a3_clear_hold_q;
  wire              a3_ant_clear;
  reg  [ LOW_W-1:0] ant_low_re_q  [0:NUM_ANT-1];
  reg  [ LOW_W-1:0] ant_low_im_q  [0:NUM_ANT-1];
  reg  [ LOW_W-1:0] ant_low_cur_q [0:NUM_ANT-1];
  reg  [ LOW_W-1:0] ant_low_half_q[0:NUM_ANT-1];
  reg  [HIGH_W-1:0] ant_high_re_q  [0:NUM_ANT-1];
  reg  [HIGH_W-1:0] ant_high_im_q  [0:NUM_ANT-1];
  reg  [HIGH_W-1:0] ant_high_cur_q [0:NUM_ANT-1];
  reg  [HIGH_W-1:0] ant_high_half_q[0:NUM_ANT-1];
  reg               b4_valid;
  reg               b4_clear;
  reg               b4_full;
  reg  [       1:0] b4_slot;
  reg  [TIME_W-1:0] b4_time;
  reg  [HIGH_W-1:0] b4_d_re;
  reg  [HIGH_W-1:0] b4_d_im;
  reg  [HIGH_W-1:0] b4_d_cur;
  reg  [HIGH_W-1:0] b4_d_half;
  reg  [       3:0] b4_carry;
  reg               b5_valid;
  reg               b5_full;
  reg  [       1:0] b5_slot;
  reg  [TIME_W-1:0] b5_time;
  reg  [ LOW_W-1:0] b5_low_re;
  reg  [ LOW_W-1:0] b5_low_im;
  reg  [ LOW_W-1:0] b5_low_cur;
  reg  [ LOW_W-1:0] b5_low_half;
  wire [   LOW_W:0] b3_low_re;
  wire [   LOW_W:0] b3_low_im;
  wire [   LOW_W:0] b3_low_cur;
  wire [   LOW_W:0] b3_low_half;
  wire              a3_ant_ok;

  assign a3_ant_clear = a3_clear | ((a3_slot != 2'd0) & a3_clear_hold_q);
  assign a3_ant_ok    = a3_valid & ({1'b0, a3_slot} < NUM_ANT[2:0]);
  assign b3_low_re    = {1'b0, ant_low_re_q[a3_slot[ANT_AW-1:0]]} + {1'b0, a3_d_re[LOW_W-1:0]};
  assign b3_low_im    = {1'b0, ant_low_im_q[a3_slot[ANT_AW-1:0]]} + {1'b0, a3_d_im[LOW_W-1:0]};
  assign b3_low_cur   = {1'b0, ant_low_cur_q[a3_slot[ANT_AW-1:0]]} + {1'b0, a3_d_cur[LOW_W-1:0]};
  assign b3_low_half  = {1'b0, ant_low_half_q[a3_slot[ANT_AW-1:0]]} + {1'b0, a3_d_half[LOW_W-1:0]};

  integer ka;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a3_clear_hold_q <= 1'b0;
      b4_valid        <= 1'b0;
      b5_valid        <= 1'b0;
      for (ka = 0; ka < NUM_ANT; ka = ka + 1) begin
        ant_low_re_q[ka]    <= {LOW_W{1'b0}};
        ant_low_im_q[ka]    <= {LOW_W{1'b0}};
        ant_low_cur_q[ka]   <= {LOW_W{1'b0}};
        ant_low_half_q[ka]  <= {LOW_W{1'b0}};
        ant_high_re_q[ka]   <= {HIGH_W{1'b0}};
        ant_high_im_q[ka]   <= {HIGH_W{1'b0}};
        ant_high_cur_q[ka]  <= {HIGH_W{1'b0}};
        ant_high_half_q[ka] <= {HIGH_W{1'b0}};
      end
    end else begin
      if (a3_valid && a3_slot == 2'd0) a3_clear_hold_q <= a3_clear;
      b4_valid <= a3_ant_ok;
      b5_valid <= b4_valid;
      if (a3_ant_ok) begin
        ant_low_re_q[a3_slot[ANT_AW-1:0]]   <= a3_ant_clear ? a3_d_re[LOW_W-1:0] : b3_low_re[LOW_W-1:0];
        ant_low_im_q[a3_slot[ANT_AW-1:0]]   <= a3_ant_clear ? a3_d_im[LOW_W-1:0] : b3_low_im[LOW_W-1:0];
        ant_low_cur_q[a3_slot[ANT_AW-1:0]]  <= a3_ant_clear ? a3_d_cur[LOW_W-1:0] : b3_low_cur[LOW_W-1:0];
        ant_low_half_q[a3_slot[ANT_AW-1:0]] <= a3_ant_clear ? a3_d_half[LOW_W-1:0] : b3_low_half[LOW_W-1:0];
      end
      if (b4_valid) begin
        ant_high_re_q[b4_slot[ANT_AW-1:0]]   <= (b4_clear ? {HIGH_W{1'b0}} : ant_high_re_q[b4_slot[ANT_AW-1:0]]) + b4_d_re +
                                    {{(HIGH_W - 1) {1'b0}}, b4_carry[0]};
        ant_high_im_q[b4_slot[ANT_AW-1:0]]   <= (b4_clear ? {HIGH_W{1'b0}} : ant_high_im_q[b4_slot[ANT_AW-1:0]]) + b4_d_im +
                                    {{(HIGH_W - 1) {1'b0}}, b4_carry[1]};
        ant_high_cur_q[b4_slot[ANT_AW-1:0]]  <= (b4_clear ? {HIGH_W{1'b0}} : ant_high_cur_q[b4_slot[ANT_AW-1:0]]) + b4_d_cur +
                                    {{(HIGH_W - 1) {1'b0}}, b4_carry[2]};
        ant_high_half_q[b4_slot[ANT_AW-1:0]] <= (b4_clear ? {HIGH_W{1'b0}} : ant_high_half_q[b4_slot[ANT_AW-1:0]]) + b4_d_half +
                                    {{(HIGH_W - 1) {1'b0}}, b4_carry[3]};
      end
    end
  end

  always @(posedge clk) begin
    b4_clear  <= a3_ant_clear;
    b4_full   <= a3_full;
    b4_slot   <= a3_slot;
    b4_time   <= a3_time;
    b4_d_re   <= high_part(a3_d_re);
    b4_d_im   <= high_part(a3_d_im);
    b4_d_cur  <= high_part(a3_d_cur);
    b4_d_half <= high_part(a3_d_half);
    b4_carry  <= a3_ant_clear ? 4'd0 :
                 {b3_low_half[LOW_W], b3_low_cur[LOW_W], b3_low_im[LOW_W], b3_low_re[LOW_W]};
    b5_full   <= b4_full;
    b5_slot   <= b4_slot;
    b5_time   <= b4_time;
    b5_low_re   <= ant_low_re_q[b4_slot[ANT_AW-1:0]];
    b5_low_im   <= ant_low_im_q[b4_slot[ANT_AW-1:0]];
    b5_low_cur  <= ant_low_cur_q[b4_slot[ANT_AW-1:0]];
    b5_low_half <= ant_low_half_q[b4_slot[ANT_AW-1:0]];
  end

  // sample sums of each antenna
  reg signed [DC_SUM_W-1:0] ant_dc_ci_q[0:NUM_ANT-1];
  reg signed [DC_SUM_W-1:0] ant_dc_cq_q[0:NUM_ANT-1];
  reg signed [DC_SUM_W-1:0] ant_dc_hi_q[0:NUM_ANT-1];
  reg signed [DC_SUM_W-1:0] ant_dc_hq_q[0:NUM_ANT-1];
  reg signed [DC_SUM_W-1:0] b5_dc_ci;
  reg signed [DC_SUM_W-1:0] b5_dc_cq;
  reg signed [DC_SUM_W-1:0] b5_dc_hi;
  reg signed [DC_SUM_W-1:0] b5_dc_hq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ka = 0; ka < NUM_ANT; ka = ka + 1) begin
        ant_dc_ci_q[ka] <= {DC_SUM_W{1'b0}};
        ant_dc_cq_q[ka] <= {DC_SUM_W{1'b0}};
        ant_dc_hi_q[ka] <= {DC_SUM_W{1'b0}};
        ant_dc_hq_q[ka] <= {DC_SUM_W{1'b0}};
      end
    end else if (a3_ant_ok) begin
      ant_dc_ci_q[a3_slot[ANT_AW-1:0]] <= (a3_ant_clear ? {DC_SUM_W{1'b0}} : ant_dc_ci_q[a3_slot[ANT_AW-1:0]]) +
                                          dc_wide(a3_dc_cur_i);
      ant_dc_cq_q[a3_slot[ANT_AW-1:0]] <= (a3_ant_clear ? {DC_SUM_W{1'b0}} : ant_dc_cq_q[a3_slot[ANT_AW-1:0]]) +
                                          dc_wide(a3_dc_cur_q);
      ant_dc_hi_q[a3_slot[ANT_AW-1:0]] <= (a3_ant_clear ? {DC_SUM_W{1'b0}} : ant_dc_hi_q[a3_slot[ANT_AW-1:0]]) +
                                          dc_wide(a3_dc_half_i);
      ant_dc_hq_q[a3_slot[ANT_AW-1:0]] <= (a3_ant_clear ? {DC_SUM_W{1'b0}} : ant_dc_hq_q[a3_slot[ANT_AW-1:0]]) +
                                          dc_wide(a3_dc_half_q);
    end
  end

  always @(posedge clk) begin
    b5_dc_ci <= ant_dc_ci_q[b4_slot[ANT_AW-1:0]];
    b5_dc_cq <= ant_dc_cq_q[b4_slot[ANT_AW-1:0]];
    b5_dc_hi <= ant_dc_hi_q[b4_slot[ANT_AW-1:0]];
    b5_dc_hq <= ant_dc_hq_q[b4_slot[ANT_AW-1:0]];
  end

  assign ant_dc_cur_i  = b5_dc_ci;
  assign ant_dc_cur_q  = b5_dc_cq;
  assign ant_dc_half_i = b5_dc_hi;
  assign ant_dc_half_q = b5_dc_hq;

  assign ant_valid = b5_valid;
  assign ant_slot  = b5_slot;
  assign ant_full  = b5_full;
  assign ant_time  = b5_time;
  assign ant_re    = {ant_high_re_q[b5_slot[ANT_AW-1:0]], b5_low_re};
  assign ant_im    = {ant_high_im_q[b5_slot[ANT_AW-1:0]], b5_low_im};
  assign ant_cur   = {ant_high_cur_q[b5_slot[ANT_AW-1:0]], b5_low_cur};
  assign ant_half  = {ant_high_half_q[b5_slot[ANT_AW-1:0]], b5_low_half};

  assign sum_dc_cur_i  = a5_dc_cur_i;
  assign sum_dc_cur_q  = a5_dc_cur_q;
  assign sum_dc_half_i = a5_dc_half_i;
  assign sum_dc_half_q = a5_dc_half_q;

endmodule
