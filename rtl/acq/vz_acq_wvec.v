// =============================================================================
// vz_acq_wvec.v : antenna shift vector, lead antenna and weighted sums
// =============================================================================

`include "vz_ports.vh"

module vz_acq_wvec #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire        seq_search,
    input wire        search_restart,
    input wire [ 2:0] ncode,
    input wire [ 1:0] act_bcode,
    input wire [11:0] reg_acq_plateau,

    input wire                         run_done,
    input wire                         run_dc,
    input wire        [`VZ_TIME_W-1:0] run_start,
    input wire        [`VZ_TIME_W-1:0] run_end,
    input wire signed [          31:0] run_re,
    input wire signed [          31:0] run_im,
    input wire signed [          17:0] run_ref_re,
    input wire signed [          17:0] run_ref_im,
    input wire                         run_ref_high,
    input wire        [          47:0] run_pair,

    input wire        chk_confirm,
    input wire [47:0] chk_pair,

    input wire                  metric_valid,
    input wire [`VZ_TIME_W-1:0] metric_time,

    output wire        [             1:0] rd_ant,
    input  wire                           rd_energy,
    input  wire                           rd_has,
    input  wire                           rd_own_has,
    input  wire        [            47:0] rd_own_pair,
    input  wire signed [            17:0] rd_own_re,
    input  wire signed [            17:0] rd_own_im,
    input  wire                           rd_active,
    input  wire        [   LOG2_NMAX+1:0] rd_len,
    input  wire        [  `VZ_TIME_W-1:0] rd_start,
    input  wire        [  `VZ_TIME_W-1:0] rd_end,
    input  wire signed [            31:0] rd_sum_re,
    input  wire signed [            31:0] rd_sum_im,
    input  wire        [            47:0] rd_pair,
    input  wire signed [            17:0] rd_re,
    input  wire signed [            17:0] rd_im,
    input  wire        [            16:0] rd_rm,
    input  wire        [             4:0] rd_shift,
    input  wire        [            23:0] rd_g,
    input  wire        [            42:0] rd_dc,
    input  wire                           rd_chk_has,
    input  wire        [            47:0] rd_chk_pair,
    input  wire signed [            17:0] rd_chk_re,
    input  wire signed [            17:0] rd_chk_im,
    input  wire        [            16:0] rd_chk_rm,
    input  wire        [             4:0] rd_chk_shift,
    input  wire        [            23:0] rd_chk_g,
    input  wire        [            42:0] rd_chk_dc,

    output wire                         sel_done,
    output wire        [`VZ_TIME_W-1:0] sel_start,
    output wire        [`VZ_TIME_W-1:0] sel_end,
    output wire signed [          31:0] sel_re,
    output wire signed [          31:0] sel_im,
    output wire signed [          17:0] sel_ref_re,
    output wire signed [          17:0] sel_ref_im,
    output wire                         sel_ref_high,

    input wire cfo_launch,
    input wire cfo_found,

    output wire                     ref_valid,
    output wire        [      15:0] ref_num,
    output wire signed [       7:0] ref_num_exp,
    output wire        [      15:0] ref_den,
    output wire signed [       7:0] ref_den_exp,
    output wire [4*NUM_ANT-1:0]     ref_shift
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [3:0] U_OUT = 4'd4;  // steps from which an antenna is far
  localparam [3:0] U_DEAD = 4'd2;  // steps below which an antenna keeps u = 0
  localparam [3:0] U_FAR = 4'd10;  // shift of a far antenna
  localparam HYST = 512;  // half a step either side of a held class
  localparam FLOOR_L2 = 10 * 1024;  // R^2 - |P|^2 floor, 2^-10 of the largest R^2
  localparam DEBIAS = 3;  // a/b >= 2^(5 - log2 N), exponent test x_a - x_b + 3 + ncode

  localparam PM_W = 18;
  localparam RM_W = 17;
  localparam SH_W = 5;
  localparam MAN_W = 16;
  localparam EXP_W = 8;
  localparam PAIR_W = 2 * (MAN_W + EXP_W);
  localparam RUN_W = LOG2_NMAX + 2;
  localparam CSUM_W = 32;
  localparam LV_W = 22;  // Q.10 levels, signed
  localparam L2_W = 14;
  localparam X_W = 30;  // weighted P, eight guard bits
  localparam Y_W = 28;  // weighted R
  localparam Z_W = 42;  // weighted run sums, six guard bits
  localparam XM_W = 19;
  localparam SQ_W = 2 * XM_W + 1;
  localparam LZ_W = 6;
  localparam CNT_W = 5;
  localparam NUM_LSB = 2 * EXP_W + MAN_W;
  localparam NUM_EXP_LSB = EXP_W + MAN_W;
  localparam DEN_LSB = EXP_W;

  // ===========================================================================
  // Logarithm in Q.10 of a 16-bit value
  // ===========================================================================
  // L2(x) = 1024 m + LT(i), m the leading one and i the next six bits, with
  // LT(i) = round(1024 log2(1 + (i + 0.5)/64)) as in the channel estimator.
  function [9:0] log_table;
    input [5:0] i;
    begin
      case (i)
        6'd0:  log_table = 10'd11; 6'd1:  log_table = 10'd34; 6'd2:  log_table = 10'd57;
        6'd3:  log_table = 10'd79; 6'd4:  log_table = 10'd100; 6'd5:  log_table = 10'd122;
        6'd6:  log_table = 10'd143; 6'd7:  log_table = 10'd164; 6'd8:  log_table = 10'd184;
        6'd9:  log_table = 10'd204; 6'd10: log_table = 10'd224; 6'd11: log_table = 10'd244;
        6'd12: log_table = 10'd264; 6'd13: log_table = 10'd283; 6'd14: log_table = 10'd302;
        6'd15: log_table = 10'd320; 6'd16: log_table = 10'd339; 6'd17: log_table = 10'd357;
        6'd18: log_table = 10'd375; 6'd19: log_table = 10'd393; 6'd20: log_table = 10'd411;
        6'd21: log_table = 10'd428; 6'd22: log_table = 10'd445; 6'd23: log_table = 10'd462;
        6'd24: log_table = 10'd479; 6'd25: log_table = 10'd495; 6'd26: log_table = 10'd512;
        6'd27: log_table = 10'd528; 6'd28: log_table = 10'd544; 6'd29: log_table = 10'd560;
        6'd30: log_table = 10'd576; 6'd31: log_table = 10'd591; 6'd32: log_table = 10'd607;
        6'd33: log_table = 10'd622; 6'd34: log_table = 10'd637; 6'd35: log_table = 10'd652;
        6'd36: log_table = 10'd667; 6'd37: log_table = 10'd681; 6'd38: log_table = 10'd696;
        6'd39: log_table = 10'd710; 6'd40: log_table = 10'd724; 6'd41: log_table = 10'd738;
        6'd42: log_table = 10'd752; 6'd43: log_table = 10'd766; 6'd44: log_table = 10'd780;
        6'd45: log_table = 10'd793; 6'd46: log_table = 10'd807; 6'd47: log_table = 10'd820;
        6'd48: log_table = 10'd833; 6'd49: log_table = 10'd846; 6'd50: log_table = 10'd859;
        6'd51: log_table = 10'd872; 6'd52: log_table = 10'd885; 6'd53: log_table = 10'd898;
        6'd54: log_table = 10'd910; 6'd55: log_table = 10'd922; 6'd56: log_table = 10'd935;
        6'd57: log_table = 10'd947; 6'd58: log_table = 10'd959; 6'd59: log_table = 10'd971;
        6'd60: log_table = 10'd983; 6'd61: log_table = 10'd995; 6'd62: log_table = 10'd1007;
        default: log_table = 10'd1018;
      endcase
    end
  endfunction

  function [L2_W-1:0] log2_q10;
    input [MAN_W-1:0] x;
    integer b;
    reg [3:0] top;
    // only the six bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MAN_W+5:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [5:0] idx;
    begin
      top = 4'd0;
      for (b = 0; b < MAN_W; b = b + 1) if (x[b]) top = b[3:0];
      wide = {x, 6'd0} >> top;
      idx  = wide[5:0];
      log2_q10 = (x == {MAN_W{1'b0}}) ? {L2_W{1'b0}} : {top, log_table(idx)};
    end
  endfunction

  // Coefficient at or above 3/4, as for the release reference group
  function high_level;
    input [MAN_W-1:0] num;
    input [EXP_W-1:0] num_exp;
    input [MAN_W-1:0] den;
    input [EXP_W-1:0] den_exp;
    reg [EXP_W+1:0] diff;
    reg [MAN_W+1:0] scaled;
    reg [MAN_W+1:0] bar;
    begin
      diff   = {{2{num_exp[EXP_W-1]}}, num_exp} - {{2{den_exp[EXP_W-1]}}, den_exp};
      scaled = (diff == {(EXP_W + 2) {1'b1}}) ? {1'b0, num, 1'b0} : {num, 2'b00};
      bar    = 3 * {2'b00, den};
      if (num == {MAN_W{1'b0}}) high_level = 1'b0;
      else if (!diff[EXP_W+1] && diff != {(EXP_W + 2) {1'b0}}) high_level = 1'b1;
      else if (diff == {(EXP_W + 2) {1'b0}} || diff == {(EXP_W + 2) {1'b1}}) high_level = scaled >= bar;
      else high_level = 1'b0;
    end
  endfunction

  function [LZ_W-1:0] leading_zeros;
    input [SQ_W-1:0] value;
    integer b;
    begin
      leading_zeros = SQ_W[LZ_W-1:0];
      for (b = 0; b < SQ_W; b = b + 1)
      if (value[b]) leading_zeros = SQ_W[LZ_W-1:0] - 1'b1 - b[LZ_W-1:0];
    end
  endfunction

  function [5:0] bit_length;
    input [Z_W-1:0] value;
    integer b;
    begin
      bit_length = 6'd0;
      for (b = 0; b < Z_W; b = b + 1) if (value[b]) bit_length = b[5:0] + 1'b1;
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // A result is read antenna by antenna from its trigger, its levels are
  // known at step 6, the vector at step 9, and the values leave eleven
  // cycles after the lead's run has ended (at once outside the lead mode of
  // a search).
  reg                      busy_q;
  reg                      chk_mode_q;
  reg         [ CNT_W-1:0] step_q;
  reg                      wait_q;
  reg                      sum_q;
  reg         [ CNT_W-1:0] tail_q;
  reg                      timeout_q;
  reg         [TIME_W-1:0] t_start_q;
  reg         [TIME_W-1:0] t_end_q;
  reg signed  [CSUM_W-1:0] t_re_q;
  reg signed  [CSUM_W-1:0] t_im_q;
  reg signed  [  PM_W-1:0] t_ref_re_q;
  reg signed  [  PM_W-1:0] t_ref_im_q;
  reg                      t_ref_high_q;
  reg         [PAIR_W-1:0] t_pair_q;
  wire                     take_run;
  wire                     take_chk;
  wire                     abort;
  wire                     final_step;
  wire         [RUN_W-1:0] hold_len;
  wire         [RUN_W-1:0] run_max;

  assign hold_len = (reg_acq_plateau == 12'd0) ? {{(RUN_W - 1) {1'b0}}, 1'b1} :
                    {{(RUN_W - 12) {1'b0}}, reg_acq_plateau};
  assign run_max  = {{(RUN_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + 1 + ncode);
  wire        [TIME_W-1:0] n_quarter;
  wire        [TIME_W-1:0] late_diff;

  assign take_run  = run_done & ~run_dc & seq_search & ~search_restart;
  assign take_chk  = chk_confirm & ~seq_search;
  assign abort     = busy_q & (search_restart | (chk_mode_q ? seq_search : ~seq_search));
  // The lead's run may end up to min(N/4, N/2 - 2B - 32) groups after the
  // reported run, so that the first data symbol's widened region is still
  // correlated after the found event.
  wire [TIME_W-1:0] n_half;
  wire [TIME_W-1:0] b_twice;
  wire [TIME_W-1:0] wait_b;
  wire [TIME_W-1:0] wait_limit;

  assign n_quarter  = {{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN - 2 + ncode);
  assign n_half     = {{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN - 1 + ncode);
  assign b_twice    = {{(TIME_W - 1) {1'b0}}, 1'b1} << (4 + act_bcode);
  assign wait_b     = n_half - b_twice - 32'd32;
  assign wait_limit = (wait_b < n_quarter) ? wait_b : n_quarter;
  assign late_diff  = metric_time - t_end_q - wait_limit;

  // ===========================================================================
  // Read of each antenna, steps 1 to 4
  // ===========================================================================
  reg  [1:0] lead_q;
  wire       reading;
  wire [1:0] read_ant;

  // Antenna a is read in the a-th cycle from the trigger, after its state
  // has taken the group that ends the run and before the next group.
  wire read_chk;

  assign reading  = (~busy_q & (take_run | take_chk)) |
                    (busy_q & ~abort & ~wait_q & ~sum_q & (tail_q == {CNT_W{1'b0}}) &
                     (step_q <= 5'd2));
  assign read_ant = busy_q ? step_q[1:0] + 2'd1 : 2'd0;
  assign read_chk = busy_q ? chk_mode_q : take_chk;
  assign rd_ant   = reading ? read_ant : lead_q;

  wire              ant_ok;

  assign ant_ok      = ({1'b0, read_ant} < NUM_ANT[2:0]);

  reg                     p_valid;
  reg        [       1:0] p_idx;
  reg                     p_energy;
  reg                     p_present;
  reg        [PAIR_W-1:0] p_pair;
  reg        [  SH_W-1:0] p_shift;
  reg        [      23:0] p_g;
  reg        [      42:0] p_dc;
  reg                     p_long;

  // snapshot of every antenna for the weighted sums and the check's lead
  reg signed [  PM_W-1:0] snap_re   [0:3];
  reg signed [  PM_W-1:0] snap_im   [0:3];
  reg        [  RM_W-1:0] snap_rm   [0:3];
  reg        [  SH_W-1:0] snap_sh   [0:3];
  reg signed [CSUM_W-1:0] snap_sre  [0:3];
  reg signed [CSUM_W-1:0] snap_sim  [0:3];
  reg        [PAIR_W-1:0] snap_pair [0:3];
  reg                     snap_en   [0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= 1'b0;
    else p_valid <= reading;
  end

  always @(posedge clk) begin
    p_idx     <= read_ant;
    p_energy  <= ant_ok & rd_energy;
    p_present <= ant_ok & (read_chk ? rd_chk_has : rd_has);
    p_pair    <= read_chk ? rd_chk_pair : rd_pair;
    p_shift   <= read_chk ? rd_chk_shift : rd_shift;
    p_g       <= read_chk ? rd_chk_g : rd_g;
    p_dc      <= read_chk ? rd_chk_dc : rd_dc;
    p_long    <= ~read_chk & (rd_len > run_max);
    if (reading) begin
      snap_re[read_ant]   <= read_chk ? rd_chk_re : rd_re;
      snap_im[read_ant]   <= read_chk ? rd_chk_im : rd_im;
      snap_rm[read_ant]   <= read_chk ? rd_chk_rm : rd_rm;
      snap_sh[read_ant]   <= read_chk ? rd_chk_shift : rd_shift;
      snap_sre[read_ant]  <= read_chk ? {CSUM_W{1'b0}} : rd_sum_re;
      snap_sim[read_ant]  <= read_chk ? {CSUM_W{1'b0}} : rd_sum_im;
      snap_pair[read_ant] <= read_chk ? rd_chk_pair : rd_pair;
    end
  end

  // ===========================================================================
  // Levels, steps 2 to 7
  // ===========================================================================
  // The inverse weight (E_cur E_half - |P|^2)/|P| is taken in Q.10
  // logarithms as L2(d) + 1024 (x_g + 2s) - (1024 s + (L2(m_a) + 1024 x_a)/2),
  // with d = m_g - (m_a >> (x_g - x_a)) in units of 2^x_g. The Cauchy-Schwarz
  // gap cancels the signal terms of the two half energies, which R^2 - |P|^2
  // keeps at high S/N.
  wire [      MAN_W-1:0] p_ma;
  wire [      MAN_W-1:0] p_mb;
  wire signed [EXP_W-1:0] p_xa;
  wire signed [EXP_W-1:0] p_xb;
  wire signed [EXP_W:0] p_dx;
  wire [      MAN_W-1:0] p_ma_shift;
  wire [        MAN_W:0] p_d;
  wire signed [EXP_W+1:0] p_vis_k;
  wire                   p_debias;

  wire [      MAN_W-1:0] p_mg;
  wire signed [EXP_W-1:0] p_xg;

  assign p_ma       = p_pair[NUM_LSB+:MAN_W];
  assign p_xa       = p_pair[NUM_EXP_LSB+:EXP_W];
  assign p_mb       = p_pair[DEN_LSB+:MAN_W];
  assign p_xb       = p_pair[0+:EXP_W];
  assign p_mg       = p_g[EXP_W+:MAN_W];
  assign p_xg       = p_g[0+:EXP_W];
  assign p_dx       = {p_xg[EXP_W-1], p_xg} - {p_xa[EXP_W-1], p_xa};
  assign p_ma_shift = (p_dx > 9'sd15) ? {MAN_W{1'b0}} : (p_ma >> p_dx[3:0]);
  assign p_d        = {1'b0, p_mg} - {1'b0, p_ma_shift};
  assign p_vis_k    = {{2{p_xa[EXP_W-1]}}, p_xa} - {{2{p_xb[EXP_W-1]}}, p_xb} + DEBIAS + {7'd0, ncode};
  assign p_debias   = (p_vis_k > 10'sd0) | ((p_vis_k == 10'sd0) & (p_ma >= p_mb));

  reg                     q_valid;
  reg        [       1:0] q_idx;
  reg                     q_energy;
  reg                     q_vis;
  reg                     q_dzero;
  reg        [ MAN_W-1:0] q_d;
  reg        [ MAN_W-1:0] q_ma;
  reg        [ MAN_W-1:0] q_mb;
  reg signed [ EXP_W-1:0] q_xa;
  reg signed [ EXP_W-1:0] q_xb;
  reg signed [ EXP_W-1:0] q_xg;
  reg        [  SH_W-1:0] q_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_valid <= 1'b0;
    else q_valid <= p_valid;
  end

  // DC run test of the antenna's own capture, as for a search run
  wire [11:0] p_xm;
  wire [15:0] p_ym;
  wire [ 9:0] p_dc_d;
  wire [23:0] p_xsq;
  wire [19:0] p_nine;
  wire [24:0] p_nine_al;
  wire        p_dc_high;
  wire        p_dc_mid;
  wire        p_carries_dc;

  assign p_xm      = p_dc[42:31];
  assign p_ym      = p_dc[23:8];
  assign p_dc_d    = {{2{p_dc[30]}}, p_dc[30:24], 1'b0} + 10'd8 - {{2{p_dc[7]}}, p_dc[7:0]};
  assign p_xsq     = p_xm * p_xm;
  assign p_nine    = {1'b0, p_ym, 3'b000} + {4'b0000, p_ym};
  assign p_dc_high = ~p_dc_d[9] | (p_dc_d >= 10'h3FE);
  assign p_dc_mid  = (p_dc_d >= 10'h3FB) & (p_dc_d <= 10'h3FD);
  assign p_nine_al = (p_dc_d == 10'h3FD) ? {2'b00, p_nine, 3'b000} :
                     (p_dc_d == 10'h3FC) ? {1'b0, p_nine, 4'b0000} : {p_nine, 5'b00000};
  assign p_carries_dc = (|p_xm) & (|p_ym) & (p_dc_high | (p_dc_mid & ({1'b0, p_xsq} >= p_nine_al)));

  // a value of a above g leaves no variance, which the floor then sets; an
  // antenna whose capture carries DC or runs past 2N is not visible
  always @(posedge clk) begin
    q_idx    <= p_idx;
    q_energy <= p_energy;
    q_vis    <= p_energy & p_present & (p_ma != {MAN_W{1'b0}}) & p_debias & ~p_carries_dc & ~p_long;
    q_dzero  <= p_dx[EXP_W] | p_d[MAN_W] | (p_d[MAN_W-1:0] == {MAN_W{1'b0}});
    q_d      <= p_d[MAN_W-1:0];
    q_ma     <= p_ma;
    q_mb     <= p_mb;
    q_xa     <= p_xa;
    q_xb     <= p_xb;
    q_xg     <= p_xg;
    q_s      <= p_shift;
  end

  reg                     l_valid;
  reg        [       1:0] l_idx;
  reg                     l_energy;
  reg                     l_vis;
  reg                     l_dzero;
  reg        [  L2_W-1:0] l_d;
  reg        [  L2_W-1:0] l_ma;
  reg        [  L2_W-1:0] l_mb;
  reg signed [ EXP_W-1:0] l_xa;
  reg signed [ EXP_W-1:0] l_xb;
  reg signed [ EXP_W-1:0] l_xg;
  reg        [  SH_W-1:0] l_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l_valid <= 1'b0;
    else l_valid <= q_valid;
  end

  always @(posedge clk) begin
    l_idx    <= q_idx;
    l_energy <= q_energy;
    l_vis    <= q_vis;
    l_dzero  <= q_dzero;
    l_d      <= log2_q10(q_d);
    l_ma     <= log2_q10(q_ma);
    l_mb     <= log2_q10(q_mb);
    l_xa     <= q_xa;
    l_xb     <= q_xb;
    l_xg     <= q_xg;
    l_s      <= q_s;
  end

  wire signed [LV_W-1:0] l_base;
  wire signed [LV_W-1:0] l_dv;
  wire signed [LV_W-1:0] l_bv;
  wire signed [LV_W-1:0] l_half;
  wire signed [LV_W-1:0] l_av;

  wire signed [LV_W-1:0] l_gbase;

  assign l_base  = {{(LV_W - EXP_W) {l_xb[EXP_W-1]}}, l_xb} + {{(LV_W - SH_W - 1) {1'b0}}, l_s, 1'b0};
  assign l_gbase = {{(LV_W - EXP_W) {l_xg[EXP_W-1]}}, l_xg} + {{(LV_W - SH_W - 1) {1'b0}}, l_s, 1'b0};
  assign l_dv    = $signed({{(LV_W - L2_W) {1'b0}}, l_d}) + (l_gbase <<< 10);
  assign l_bv    = $signed({{(LV_W - L2_W) {1'b0}}, l_mb}) + (l_base <<< 10);
  assign l_half = ($signed({{(LV_W - L2_W) {1'b0}}, l_ma}) +
                   ($signed({{(LV_W - EXP_W) {l_xa[EXP_W-1]}}, l_xa}) <<< 10)) >>> 1;
  assign l_av   = ($signed({{(LV_W - SH_W) {1'b0}}, l_s}) <<< 10) + l_half;

  reg signed [LV_W-1:0] lv_d [0:3];
  reg signed [LV_W-1:0] lv_a [0:3];
  reg                   lv_vis  [0:3];
  reg                   lv_dz   [0:3];
  reg signed [LV_W-1:0] b_max_q;
  reg                   b_any_q;

  always @(posedge clk) begin
    if (l_valid) begin
      lv_d[l_idx]    <= l_dv;
      lv_a[l_idx]    <= l_av;
      lv_vis[l_idx]  <= l_vis;
      lv_dz[l_idx]   <= l_dzero;
      snap_en[l_idx] <= l_energy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_max_q <= {LV_W{1'b0}};
      b_any_q <= 1'b0;
    end else if (!busy_q && (take_run || take_chk)) begin
      b_any_q <= 1'b0;
    end else if (l_valid && l_vis && (!b_any_q || l_bv > b_max_q)) begin
      b_max_q <= l_bv;
      b_any_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Vector, steps 8 to 10
  // ===========================================================================
  wire signed [LV_W-1:0] floor_lv;
  reg  signed [LV_W-1:0] level_q [0:3];
  reg         [     1:0] lead_idx;
  reg  signed [LV_W-1:0] lead_lv;
  reg                    lead_any;
  reg  signed [LV_W-1:0] cand_lv;
  integer                ka;

  assign floor_lv = b_max_q - FLOOR_L2;

  always @(posedge clk) begin
    if (busy_q && step_q == 5'd6) begin
      for (ka = 0; ka < 4; ka = ka + 1)
        level_q[ka] <= ((lv_dz[ka] || lv_d[ka] < floor_lv) ? floor_lv : lv_d[ka]) - lv_a[ka];
    end
  end

  // lowest level, the earliest antenna on a tie
  always @(*) begin
    lead_idx = 2'd0;
    lead_lv  = {LV_W{1'b0}};
    lead_any = 1'b0;
    for (ka = 0; ka < 4; ka = ka + 1) begin
      cand_lv = level_q[ka];
      if (lv_vis[ka] && (!lead_any || cand_lv < lead_lv)) begin
        lead_idx = ka[1:0];
        lead_lv  = cand_lv;
        lead_any = 1'b1;
      end
    end
  end

  reg signed [LV_W-1:0] least_q;
  reg                   any_q;

  always @(posedge clk) begin
    if (busy_q && step_q == 5'd7) begin
      lead_q  <= lead_idx;
      least_q <= lead_lv;
      any_q   <= lead_any;
    end
  end

  reg  [3:0] u_q [0:3];
  reg        mode_zero_q;
  reg        mode_lead_q;
  reg  [3:0] u_new [0:3];
  reg        zero_new;
  reg        lead_new;
  reg signed [LV_W-1:0] excess;

  // class of a level excess: 0 below U_DEAD steps, the steps up to U_OUT,
  // U_FAR from there
  function [3:0] shift_class;
    input signed [LV_W-1:0] value;
    // the fraction below one step is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LV_W-11:0] whole;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      whole = value[LV_W-1:10];
      if (value[LV_W-1] || whole < {{(LV_W - 14) {1'b0}}, U_DEAD}) shift_class = 4'd0;
      else if (whole < {{(LV_W - 14) {1'b0}}, U_OUT}) shift_class = whole[3:0];
      else shift_class = U_FAR;
    end
  endfunction

  // The shift held from the last result is kept while the excess lies
  // within half a step of its class, so that a static channel keeps its
  // vector from check to check.
  reg  [3:0] prev_u [0:3];
  reg        prev_ok;
  reg  [3:0] class_lo;
  reg  [3:0] class_hi;

  always @(*) begin
    zero_new = 1'b1;
    lead_new = any_q;
    for (ka = 0; ka < 4; ka = ka + 1) begin
      excess   = level_q[ka] - least_q;
      class_lo = shift_class(excess - HYST);
      class_hi = shift_class(excess + HYST);
      if (!snap_en[ka] || !any_q) u_new[ka] = 4'd0;
      else if (!lv_vis[ka]) u_new[ka] = U_FAR;
      else if (prev_ok && prev_u[ka] != shift_class(excess) &&
               (prev_u[ka] == class_lo || prev_u[ka] == class_hi)) u_new[ka] = prev_u[ka];
      else u_new[ka] = shift_class(excess);
      if (u_new[ka] != 4'd0) zero_new = 1'b0;
      if (snap_en[ka] && ka[1:0] != lead_q && u_new[ka] != U_FAR) lead_new = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ok <= 1'b0;
      for (ka = 0; ka < 4; ka = ka + 1) prev_u[ka] <= 4'd0;
    end else if (search_restart) begin
      prev_ok <= 1'b0;
    end else if (final_step) begin
      prev_ok <= 1'b1;
      for (ka = 0; ka < 4; ka = ka + 1) prev_u[ka] <= u_q[ka];
    end
  end

  always @(posedge clk) begin
    if (busy_q && step_q == 5'd8) begin
      for (ka = 0; ka < 4; ka = ka + 1) u_q[ka] <= u_new[ka];
      mode_zero_q <= zero_new;
      mode_lead_q <= lead_new & ~zero_new;
    end
  end

  // ===========================================================================
  // Lead's own run and weighted sums
  // ===========================================================================
  // In the lead mode of a search the lead's own run gives position and CFO
  // once it has ended, within N/4 groups of the reported run's end.
  wire             lead_usable;

  assign lead_usable = rd_own_has & ~rd_active & (rd_len >= hold_len) & (rd_len <= run_max);

  reg                     own_q;
  reg        [TIME_W-1:0] own_start_q;
  reg        [TIME_W-1:0] own_end_q;
  reg signed [CSUM_W-1:0] own_re_q;
  reg signed [CSUM_W-1:0] own_im_q;
  reg signed [  PM_W-1:0] own_ref_re_q;
  reg signed [  PM_W-1:0] own_ref_im_q;
  reg        [PAIR_W-1:0] own_pair_q;

  // exponents of the weighted terms, e = s + 15 - u, aligned to the largest
  reg  [5:0] e_max;
  reg  [5:0] e_of;
  always @(*) begin
    e_max = 6'd0;
    for (ka = 0; ka < 4; ka = ka + 1) begin
      e_of = {1'b0, snap_sh[ka]} + {2'b00, U_FAR - u_q[ka]};
      if (snap_en[ka] && u_q[ka] != U_FAR && e_of > e_max) e_max = e_of;
    end
  end

  reg  [1:0] sum_idx;
  wire       sum_in;
  wire [5:0] sum_k;

  assign sum_in = snap_en[sum_idx] & (u_q[sum_idx] != U_FAR);
  assign sum_k  = e_max - ({1'b0, snap_sh[sum_idx]} + {2'b00, U_FAR - u_q[sum_idx]});

  reg signed [X_W-1:0] x_re_q;
  reg signed [X_W-1:0] x_im_q;
  reg        [Y_W-1:0] y_q;
  reg signed [Z_W-1:0] z_re_q;
  reg signed [Z_W-1:0] z_im_q;

  wire signed [X_W-1:0] term_re;
  wire signed [X_W-1:0] term_im;
  wire        [Y_W-1:0] term_y;
  wire signed [Z_W-1:0] term_zre;
  wire signed [Z_W-1:0] term_zim;

  assign term_re  = $signed({{(X_W - PM_W - 8) {snap_re[sum_idx][PM_W-1]}}, snap_re[sum_idx], 8'd0}) >>> sum_k;
  assign term_im  = $signed({{(X_W - PM_W - 8) {snap_im[sum_idx][PM_W-1]}}, snap_im[sum_idx], 8'd0}) >>> sum_k;
  assign term_y   = {{(Y_W - RM_W - 8) {1'b0}}, snap_rm[sum_idx], 8'd0} >> sum_k;
  assign term_zre = $signed({{(Z_W - CSUM_W - 6) {snap_sre[sum_idx][CSUM_W-1]}}, snap_sre[sum_idx], 6'd0}) >>> sum_k;
  assign term_zim = $signed({{(Z_W - CSUM_W - 6) {snap_sim[sum_idx][CSUM_W-1]}}, snap_sim[sum_idx], 6'd0}) >>> sum_k;

  // ===========================================================================
  // Pair of the weighted sums, tail steps 5 to 9
  // ===========================================================================
  function [4:0] norm_shift;
    input [Y_W-1:0] value;
    integer b;
    begin
      norm_shift = 5'd0;
      for (b = RM_W; b < Y_W; b = b + 1)
      if (value[b]) norm_shift = b[4:0] - RM_W[4:0] + 1'b1;
    end
  endfunction

  reg signed [ XM_W-1:0] xm_re_q;
  reg signed [ XM_W-1:0] xm_im_q;
  reg        [ RM_W-1:0] ym_q;
  reg        [ SQ_W-1:0] sq_re_q;
  reg        [ SQ_W-1:0] sq_im_q;
  reg        [ SQ_W-1:0] sq_y_q;
  reg        [ SQ_W-1:0] a_q;
  reg        [ SQ_W-1:0] b_q;
  reg        [ LZ_W-1:0] a_lz_q;
  reg        [ LZ_W-1:0] b_lz_q;
  reg        [PAIR_W-1:0] w_pair_q;
  // the bits below the reduced mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [X_W-1:0] x_re_norm;
  wire signed [X_W-1:0] x_im_norm;
  wire        [Y_W-1:0] y_norm;
  wire        [SQ_W-1:0] a_norm;
  wire        [SQ_W-1:0] b_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [4:0] y_shift;
  wire signed [2*XM_W-1:0] sq_re;
  wire signed [2*XM_W-1:0] sq_im;
  wire        [2*RM_W-1:0] sq_y;
  wire        [EXP_W-1:0] a_exp;
  wire        [EXP_W-1:0] b_exp;

  assign y_shift   = norm_shift(y_q);
  assign sq_re     = xm_re_q * xm_re_q;
  assign sq_im     = xm_im_q * xm_im_q;
  assign sq_y      = ym_q * ym_q;
  assign x_re_norm = x_re_q >>> y_shift;
  assign x_im_norm = x_im_q >>> y_shift;
  assign y_norm    = y_q >> y_shift;
  assign a_norm    = a_q << a_lz_q;
  assign b_norm    = b_q << b_lz_q;
  assign a_exp     = (a_lz_q == SQ_W[LZ_W-1:0]) ? {EXP_W{1'b0}} :
                     SQ_W[EXP_W-1:0] - MAN_W[EXP_W-1:0] - {{(EXP_W - LZ_W) {1'b0}}, a_lz_q};
  assign b_exp     = (b_lz_q == SQ_W[LZ_W-1:0]) ? {EXP_W{1'b0}} :
                     SQ_W[EXP_W-1:0] - MAN_W[EXP_W-1:0] - {{(EXP_W - LZ_W) {1'b0}}, b_lz_q};

  // ===========================================================================
  // Control
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      chk_mode_q <= 1'b0;
      step_q     <= {CNT_W{1'b0}};
      wait_q     <= 1'b0;
      sum_q      <= 1'b0;
      tail_q     <= {CNT_W{1'b0}};
      timeout_q  <= 1'b0;
      own_q      <= 1'b0;
      sum_idx    <= 2'd0;
    end else if (!busy_q || abort) begin
      busy_q     <= ~abort & (take_run | take_chk);
      chk_mode_q <= take_chk & ~take_run;
      step_q     <= {CNT_W{1'b0}};
      wait_q     <= 1'b0;
      sum_q      <= 1'b0;
      tail_q     <= {CNT_W{1'b0}};
      timeout_q  <= 1'b0;
      own_q      <= 1'b0;
    end else begin
      if (metric_valid && !late_diff[TIME_W-1] && late_diff != {TIME_W{1'b0}}) timeout_q <= 1'b1;
      // the lead mode of a search waits for the lead's own run to end
      wait_q <= wait_q ? ~(chk_mode_q | ~mode_lead_q | ~rd_active | timeout_q)
                       : ~sum_q & (tail_q == {CNT_W{1'b0}}) & (step_q == 5'd8);
      if (!wait_q && !sum_q && tail_q == {CNT_W{1'b0}}) begin
        if (step_q != 5'd8)
          step_q <= step_q + 1'b1;
      end else if (wait_q) begin
        if (chk_mode_q || !mode_lead_q || !rd_active || timeout_q) begin
          sum_q   <= 1'b1;
          sum_idx <= 2'd0;
          own_q   <= ~chk_mode_q & mode_lead_q & lead_usable;
        end
      end else if (sum_q) begin
        sum_idx <= sum_idx + 1'b1;
        if (sum_idx == 2'd3) begin
          sum_q  <= 1'b0;
          tail_q <= 5'd1;
        end
      end else begin
        tail_q <= tail_q + 1'b1;
        if (tail_q == 5'd6) busy_q <= 1'b0;
      end
    end
  end

  // release values of the trigger, lead values at the end of the wait
  always @(posedge clk) begin
    if (!busy_q && take_run) begin
      t_start_q    <= run_start;
      t_end_q      <= run_end;
      t_re_q       <= run_re;
      t_im_q       <= run_im;
      t_ref_re_q   <= run_ref_re;
      t_ref_im_q   <= run_ref_im;
      t_ref_high_q <= run_ref_high;
    end
    if (!busy_q && (take_run || take_chk)) begin
      t_pair_q     <= take_run ? run_pair : chk_pair;
    end
    if (busy_q && wait_q) begin
      own_start_q  <= rd_start;
      own_end_q    <= rd_end;
      own_re_q     <= rd_sum_re;
      own_im_q     <= rd_sum_im;
      own_ref_re_q <= rd_own_re;
      own_ref_im_q <= rd_own_im;
      own_pair_q   <= rd_own_pair;
    end
  end

  // weighted sums over the four sum steps
  always @(posedge clk) begin
    if (busy_q && wait_q) begin
      x_re_q  <= {X_W{1'b0}};
      x_im_q  <= {X_W{1'b0}};
      y_q     <= {Y_W{1'b0}};
      z_re_q  <= {Z_W{1'b0}};
      z_im_q  <= {Z_W{1'b0}};
    end else if (busy_q && sum_q && sum_in) begin
      x_re_q <= x_re_q + term_re;
      x_im_q <= x_im_q + term_im;
      y_q    <= y_q + term_y;
      z_re_q <= z_re_q + term_zre;
      z_im_q <= z_im_q + term_zim;
    end
  end

  // tail: normalize (1), square (2), add (3), leading zeros (4), reduce (5)
  always @(posedge clk) begin
    if (busy_q && tail_q == 5'd1) begin
      xm_re_q <= x_re_norm[XM_W-1:0];
      xm_im_q <= x_im_norm[XM_W-1:0];
      ym_q    <= y_norm[RM_W-1:0];
    end
    if (busy_q && tail_q == 5'd2) begin
      sq_re_q <= {1'b0, sq_re};
      sq_im_q <= {1'b0, sq_im};
      sq_y_q  <= {{(SQ_W - 2 * RM_W) {1'b0}}, sq_y};
    end
    if (busy_q && tail_q == 5'd3) begin
      a_q <= sq_re_q + sq_im_q;
      b_q <= sq_y_q;
    end
    if (busy_q && tail_q == 5'd4) begin
      a_lz_q <= leading_zeros(a_q);
      b_lz_q <= leading_zeros(b_q);
    end
    if (busy_q && tail_q == 5'd5) begin
      w_pair_q <= {a_norm[SQ_W-1-:MAN_W], a_exp, b_norm[SQ_W-1-:MAN_W], b_exp};
    end
  end

  // ===========================================================================
  // Selected values, tail step 6
  // ===========================================================================
  wire        w_high;
  wire        own_high;
  wire [ 5:0] z_len;
  wire [ 5:0] z_shift;
  wire [Z_W-1:0] z_abs_re;
  wire [Z_W-1:0] z_abs_im;
  // the normalized run sum keeps 32 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [Z_W-1:0] z_re_norm;
  wire signed [Z_W-1:0] z_im_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_high    = high_level(w_pair_q[NUM_LSB+:MAN_W], w_pair_q[NUM_EXP_LSB+:EXP_W],
                                w_pair_q[DEN_LSB+:MAN_W], w_pair_q[0+:EXP_W]);
  assign own_high  = high_level(own_pair_q[NUM_LSB+:MAN_W], own_pair_q[NUM_EXP_LSB+:EXP_W],
                                own_pair_q[DEN_LSB+:MAN_W], own_pair_q[0+:EXP_W]);
  assign z_abs_re  = z_re_q[Z_W-1] ? -z_re_q : z_re_q;
  assign z_abs_im  = z_im_q[Z_W-1] ? -z_im_q : z_im_q;
  assign z_len     = bit_length(z_abs_re | z_abs_im);
  assign z_shift   = (z_len > 6'd30) ? z_len - 6'd30 : 6'd0;
  assign z_re_norm = z_re_q >>> z_shift;
  assign z_im_norm = z_im_q >>> z_shift;

  reg                     sel_done_q;
  reg        [TIME_W-1:0] sel_start_q;
  reg        [TIME_W-1:0] sel_end_q;
  reg signed [CSUM_W-1:0] sel_re_q;
  reg signed [CSUM_W-1:0] sel_im_q;
  reg signed [  PM_W-1:0] sel_ref_re_q;
  reg signed [  PM_W-1:0] sel_ref_im_q;
  reg                     sel_high_q;
  reg        [PAIR_W-1:0] done_pair_q;
  reg [4*NUM_ANT-1:0]     done_vec_q;
  reg                     chk_ready_q;
  wire [PAIR_W-1:0]       final_pair;
  wire [4*NUM_ANT-1:0]    final_vec;

  assign final_step = busy_q & ~abort & (tail_q == 5'd6);

  genvar gv;
  generate
    for (gv = 0; gv < NUM_ANT; gv = gv + 1) begin : g_vec
      assign final_vec[4*gv+:4] = u_q[gv];
    end
  endgenerate

  assign final_pair = mode_zero_q ? t_pair_q :
                      (mode_lead_q && chk_mode_q) ? snap_pair[lead_q] :
                      own_q ? own_pair_q : w_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_done_q  <= 1'b0;
      chk_ready_q <= 1'b0;
      done_pair_q <= {PAIR_W{1'b0}};
      done_vec_q  <= {(4 * NUM_ANT) {1'b0}};
    end else begin
      sel_done_q  <= final_step & ~chk_mode_q;
      chk_ready_q <= final_step & chk_mode_q;
      if (final_step) begin
        done_pair_q <= final_pair;
        done_vec_q  <= final_vec;
      end
    end
  end

  always @(posedge clk) begin
    if (final_step) begin
      if (mode_zero_q) begin
        sel_start_q  <= t_start_q;
        sel_end_q    <= t_end_q;
        sel_re_q     <= t_re_q;
        sel_im_q     <= t_im_q;
        sel_ref_re_q <= t_ref_re_q;
        sel_ref_im_q <= t_ref_im_q;
        sel_high_q   <= t_ref_high_q;
      end else if (own_q) begin
        sel_start_q  <= own_start_q;
        sel_end_q    <= own_end_q;
        sel_re_q     <= own_re_q;
        sel_im_q     <= own_im_q;
        sel_ref_re_q <= own_ref_re_q;
        sel_ref_im_q <= own_ref_im_q;
        sel_high_q   <= own_high;
      end else begin
        sel_start_q  <= t_start_q;
        sel_end_q    <= t_end_q;
        sel_re_q     <= w_high ? {{(CSUM_W - X_W) {x_re_q[X_W-1]}}, x_re_q} : z_re_norm[CSUM_W-1:0];
        sel_im_q     <= w_high ? {{(CSUM_W - X_W) {x_im_q[X_W-1]}}, x_im_q} : z_im_norm[CSUM_W-1:0];
        sel_ref_re_q <= {PM_W{1'b0}};
        sel_ref_im_q <= {PM_W{1'b0}};
        sel_high_q   <= 1'b0;
      end
    end
  end

  assign sel_done     = sel_done_q;
  assign sel_start    = sel_start_q;
  assign sel_end      = sel_end_q;
  assign sel_re       = sel_re_q;
  assign sel_im       = sel_im_q;
  assign sel_ref_re   = sel_ref_re_q;
  assign sel_ref_im   = sel_ref_im_q;
  assign sel_ref_high = sel_high_q;

  // ===========================================================================
  // Reference and vector of a reported run or a confirmed check
  // ===========================================================================
  // A run's pair and vector follow it to the CORDIC and are held there, so a
  // run dropped while the CORDIC is busy leaves no trace.
  reg [PAIR_W-1:0]    launch_pair_q;
  reg [4*NUM_ANT-1:0] launch_vec_q;
  reg                 ref_valid_q;
  reg [PAIR_W-1:0]    ref_pair_q;
  reg [4*NUM_ANT-1:0] ref_vec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_pair_q <= {PAIR_W{1'b0}};
      launch_vec_q  <= {(4 * NUM_ANT) {1'b0}};
      ref_valid_q   <= 1'b0;
      ref_pair_q    <= {PAIR_W{1'b0}};
      ref_vec_q     <= {(4 * NUM_ANT) {1'b0}};
    end else begin
      if (cfo_launch) begin
        launch_pair_q <= done_pair_q;
        launch_vec_q  <= done_vec_q;
      end
      ref_valid_q <= cfo_found | chk_ready_q;
      if (cfo_found) begin
        ref_pair_q <= launch_pair_q;
        ref_vec_q  <= launch_vec_q;
      end else if (chk_ready_q) begin
        ref_pair_q <= done_pair_q;
        ref_vec_q  <= done_vec_q;
      end
    end
  end

  assign ref_valid   = ref_valid_q;
  assign ref_num     = ref_pair_q[NUM_LSB+:MAN_W];
  assign ref_num_exp = ref_pair_q[NUM_EXP_LSB+:EXP_W];
  assign ref_den     = ref_pair_q[DEN_LSB+:MAN_W];
  assign ref_den_exp = ref_pair_q[0+:EXP_W];
  assign ref_shift   = ref_vec_q;

endmodule
