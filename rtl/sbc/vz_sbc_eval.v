// =============================================================================
// vz_sbc_eval.v : threshold, maximum and CFO of correlator positions
// =============================================================================

`include "vz_ports.vh"

// The build parameters are unused here and kept for a uniform parameter list
/* verilator lint_off UNUSEDPARAM */
module vz_sbc_eval #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire                    sum_valid,
    input wire [            43:0] sum_cr,
    input wire [            43:0] sum_ci,
    input wire [            43:0] sum_p1,
    input wire [            43:0] sum_p2,
    input wire [            43:0] cur_cr,
    input wire [            43:0] cur_ci,
    input wire [            43:0] cur_p2,
    input wire                    sum_first,
    input wire                    sum_last,
    input wire [`VZ_OFFSET_W-1:0] sum_off,

    input wire        seq_lock,
    input wire        ctx_start,
    input wire [15:0] ctx_thresh,
    input wire        ctx_mode,

    input wire                 acq_ref_valid,
    input wire [         15:0] acq_ref_num,
    input wire [          7:0] acq_ref_num_exp,
    input wire [         15:0] acq_ref_den,
    input wire [          7:0] acq_ref_den_exp,
    input wire [          4:0] ctx_avg,
    input wire [          2:0] ctx_ncode,
    input wire [          7:0] ctx_lcode,
    input wire [          1:0] ctx_bcode,
    input wire [`VZ_SEQ_W-1:0] ctx_seq,
    input wire [`VZ_TAG_W-1:0] ctx_tag,

    input wire [`VZ_TIME_W-1:0] ctx_rgn_start,

    output reg                    sbc_est_valid,
    output reg [   `VZ_SEQ_W-1:0] sbc_est_seq,
    output reg [   `VZ_TAG_W-1:0] sbc_est_tag,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_max,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_isi,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_end,
    output reg                    sbc_est_noisi,
    output reg                    sbc_est_cfo_ok,
    output reg [   `VZ_NCO_W-1:0] sbc_est_cfo_inc,
    output reg [  `VZ_TIME_W-1:0] sbc_est_start,

    output wire eval_busy,
    output wire ref_valid
);
  /* verilator lint_on UNUSEDPARAM */

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = 44;
  localparam MAN_W = 16;
  localparam NUM_W = 32;
  localparam BLEN_W = 6;
  localparam DX_W = 8;
  localparam FX_W = 12;
  localparam CFO_W = 50;
  localparam HALF_W = 25;
  localparam CIN_W = 18;
  localparam CEXP_W = 6;
  localparam ANGLE_W = 16;
  localparam SIDE_W = 2 + OFFSET_W + 7 * SUM_W;

  // ---------------------------------------------------------------------------
  // Region reference and threshold constants
  // ---------------------------------------------------------------------------
  wire [MAN_W-1:0] rgn_guard;
  wire             rgn_rel;
  wire             rgn_floor;
  wire [MAN_W-1:0] rgn_ref_den;
  wire             rgn_ref_den_zero;
  wire [NUM_W-1:0] rgn_thr_k;
  wire [ FX_W-1:0] rgn_thr_c;
  wire             rgn_thr_zero;
  wire [NUM_W-1:0] rgn_guard_k;
  wire [ FX_W-1:0] rgn_guard_c;
  wire             rgn_guard_zero;

  vz_sbc_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_lock        (seq_lock),
      .acq_ref_valid   (acq_ref_valid),
      .acq_ref_num     (acq_ref_num),
      .acq_ref_num_exp (acq_ref_num_exp),
      .acq_ref_den     (acq_ref_den),
      .acq_ref_den_exp (acq_ref_den_exp),
      .ctx_start       (ctx_start),
      .ctx_mode        (ctx_mode),
      .ctx_thresh      (ctx_thresh),
      .rgn_guard       (rgn_guard),
      .rgn_rel         (rgn_rel),
      .rgn_floor       (rgn_floor),
      .rgn_ref_den     (rgn_ref_den),
      .rgn_ref_den_zero(rgn_ref_den_zero),
      .rgn_thr_k       (rgn_thr_k),
      .rgn_thr_c       (rgn_thr_c),
      .rgn_thr_zero    (rgn_thr_zero),
      .rgn_guard_k     (rgn_guard_k),
      .rgn_guard_c     (rgn_guard_c),
      .rgn_guard_zero  (rgn_guard_zero),
      .ref_valid       (ref_valid)
  );

  // ---------------------------------------------------------------------------
  // Stages 1 to 6: threshold and guard tests of the averaged triple
  // ---------------------------------------------------------------------------
  wire              e6_valid;
  wire [SIDE_W-1:0] e6_side;
  wire              e6_zero;
  wire [ MAN_W-1:0] e6_num_man;
  wire [ MAN_W-1:0] e6_den_man;
  wire [BLEN_W-1:0] e6_num_len;
  wire [BLEN_W-1:0] e6_den_len;
  wire              e6_above;
  wire              e6_near;
  wire [SIDE_W-1:0] side_in;

  assign side_in = {
    sum_first, sum_last, sum_off, sum_p1, sum_ci, sum_cr, sum_p2, cur_p2, cur_ci, cur_cr
  };

  vz_sbc_thresh #(
      .IN_W  (SUM_W),
      .SIDE_W(SIDE_W)
  ) u_thresh (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (sum_valid),
      .in_cr           (sum_cr),
      .in_ci           (sum_ci),
      .in_p1           (sum_p1),
      .in_p2           (sum_p2),
      .in_side         (side_in),
      .ctx_thresh      (ctx_thresh),
      .ctx_guard       (rgn_guard),
      .ctx_rel         (rgn_rel),
      .ctx_ref_den     (rgn_ref_den),
      .ctx_ref_den_zero(rgn_ref_den_zero),
      .ctx_thr_k       (rgn_thr_k),
      .ctx_thr_c       (rgn_thr_c),
      .ctx_thr_zero    (rgn_thr_zero),
      .ctx_guard_k     (rgn_guard_k),
      .ctx_guard_c     (rgn_guard_c),
      .ctx_guard_zero  (rgn_guard_zero),
      .t6_valid        (e6_valid),
      .t6_side         (e6_side),
      .t6_zero         (e6_zero),
      .t6_num_man      (e6_num_man),
      .t6_den_man      (e6_den_man),
      .t6_num_len      (e6_num_len),
      .t6_den_len      (e6_den_len),
      .t6_above        (e6_above),
      .t6_near         (e6_near)
  );

  // ---------------------------------------------------------------------------
  // Stage 7: threshold tests and cross products
  // ---------------------------------------------------------------------------
  reg        [   MAN_W-1:0] best_num_man;
  reg        [   MAN_W-1:0] best_den_man;
  reg        [  BLEN_W-1:0] best_num_len;
  reg        [  BLEN_W-1:0] best_den_len;
  reg                       best_zero;
  reg        [OFFSET_W-1:0] best_off;

  reg                       e7_valid;
  reg        [  SIDE_W-1:0] e7_side;
  reg                       e7_above;
  reg                       e7_near;
  reg                       e7_zero;
  reg        [ 2*MAN_W-1:0] e7_cross_cur;
  reg        [ 2*MAN_W-1:0] e7_cross_best;
  reg signed [    DX_W-1:0] e7_dx;
  reg        [   MAN_W-1:0] e7_num_man;
  reg        [   MAN_W-1:0] e7_den_man;
  reg        [  BLEN_W-1:0] e7_num_len;
  reg        [  BLEN_W-1:0] e7_den_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e7_valid <= 1'b0;
    else e7_valid <= e6_valid;
  end

  always @(posedge clk) begin
    e7_side <= e6_side;
    e7_above <= e6_above && !rgn_floor;
    e7_near <= e6_near;
    e7_zero <= e6_zero;
    e7_cross_cur <= e6_num_man * best_den_man;
    e7_cross_best <= best_num_man * e6_den_man;
    e7_dx <= ($signed(
        {2'b00, e6_num_len}
    ) + $signed(
        {2'b00, best_den_len}
    )) - ($signed(
        {2'b00, best_num_len}
    ) + $signed(
        {2'b00, e6_den_len}
    ));
    e7_num_man <= e6_num_man;
    e7_den_man <= e6_den_man;
    e7_num_len <= e6_num_len;
    e7_den_len <= e6_den_len;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: maximum, threshold crossings, CFO sum low half
  // ---------------------------------------------------------------------------
  wire                e7_first;
  wire                e7_last;
  wire [OFFSET_W-1:0] e7_off;
  wire [   CFO_W-1:0] e7_cfo_cr;
  wire [   CFO_W-1:0] e7_cfo_ci;
  wire [   SUM_W-1:0] e7_cur_p2;
  wire [   SUM_W-1:0] e7_avg_p2;
  wire [   SUM_W-1:0] e7_avg_cr;
  wire [   SUM_W-1:0] e7_avg_ci;
  wire [   SUM_W-1:0] e7_avg_p1;
  reg                 greater;

  assign {e7_first, e7_last, e7_off} = e7_side[SIDE_W-1-:2+OFFSET_W];
  assign e7_cfo_cr = {{(CFO_W - SUM_W) {e7_side[SUM_W-1]}}, e7_side[0+:SUM_W]};
  assign e7_cfo_ci = {{(CFO_W - SUM_W) {e7_side[2*SUM_W-1]}}, e7_side[SUM_W+:SUM_W]};
  assign e7_cur_p2 = e7_side[2*SUM_W+:SUM_W];
  assign e7_avg_p2 = e7_side[3*SUM_W+:SUM_W];
  assign e7_avg_cr = e7_side[4*SUM_W+:SUM_W];
  assign e7_avg_ci = e7_side[5*SUM_W+:SUM_W];
  assign e7_avg_p1 = e7_side[6*SUM_W+:SUM_W];

  always @(*) begin
    case (e7_dx)
      8'sd1:   greater = {e7_cross_cur, 1'b0} > {1'b0, e7_cross_best};
      8'sd0:   greater = e7_cross_cur > e7_cross_best;
      -8'sd1:  greater = {1'b0, e7_cross_cur} > {e7_cross_best, 1'b0};
      default: greater = (e7_dx > 8'sd1);
    endcase
  end

  reg                 any_above;
  reg  [OFFSET_W-1:0] last_off;
  reg  [  HALF_W-1:0] cfo_lo_r;
  reg  [  HALF_W-1:0] cfo_lo_i;
  reg  [  HALF_W-1:0] cfo_hi_r;
  reg  [  HALF_W-1:0] cfo_hi_i;

  wire                take_best;
  wire                take_cfo;
  wire [  HALF_W-1:0] base_lo_r;
  wire [  HALF_W-1:0] base_lo_i;
  wire [    HALF_W:0] add_lo_r;
  wire [    HALF_W:0] add_lo_i;

  // Mode 1 ends the run at most L - B/2 after the first confirmed position.
  // The result of k can arrive in the cycle of position k + 2, so it is also
  // taken straight from the confirmation output.
  wire                confirm_valid;
  wire                confirm_first;
  wire                confirm_pass;
  wire [OFFSET_W-1:0] confirm_off;
  reg                 confirm_found;
  reg  [OFFSET_W-1:0] confirm_found_off;
  wire                run_found;
  wire [OFFSET_W-1:0] run_origin;
  wire [OFFSET_W-1:0] run_span;
  wire [OFFSET_W-1:0] run_limit;
  wire [OFFSET_W-1:0] run_excess;
  wire                run_beyond;
  wire                take_last;

  assign run_found  = confirm_found || (confirm_valid && confirm_pass && !confirm_first);
  assign run_origin = confirm_found ? confirm_found_off : confirm_off;
  assign run_span   = {{(OFFSET_W - LCODE_W - 3) {1'b0}}, ctx_lcode, 3'b000} -
                      {{(OFFSET_W - 6) {1'b0}}, 6'd4 << ctx_bcode};
  assign run_limit  = run_origin + run_span;
  assign run_excess = run_limit - e7_off;
  assign run_beyond = ctx_mode && run_found && run_excess[OFFSET_W-1];
  assign take_last  = e7_above && !run_beyond;

  assign take_best = e7_first || (!e7_zero && (best_zero || greater));
  assign take_cfo  = e7_above || (any_above && !e7_first);
  assign base_lo_r = e7_first ? {HALF_W{1'b0}} : cfo_lo_r;
  assign base_lo_i = e7_first ? {HALF_W{1'b0}} : cfo_lo_i;
  assign add_lo_r  = {1'b0, base_lo_r} + {1'b0, e7_cfo_cr[HALF_W-1:0]};
  assign add_lo_i  = {1'b0, base_lo_i} + {1'b0, e7_cfo_ci[HALF_W-1:0]};

  reg              e8_valid;
  reg              e8_first;
  reg              e8_last;
  reg              e8_take;
  reg              e8_above;
  reg              e8_carry_r;
  reg              e8_carry_i;
  reg [HALF_W-1:0] e8_hi_r;
  reg [HALF_W-1:0] e8_hi_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e8_valid  <= 1'b0;
      any_above <= 1'b0;
    end else begin
      e8_valid <= e7_valid;
      if (e7_valid) any_above <= e7_above || (any_above && !e7_first);
    end
  end

  always @(posedge clk) begin
    if (e7_valid) begin
      if (take_best) begin
        best_num_man <= e7_num_man;
        best_den_man <= e7_den_man;
        best_num_len <= e7_num_len;
        best_den_len <= e7_den_len;
        best_zero    <= e7_zero;
        best_off     <= e7_off;
      end
      if (take_last) last_off <= e7_off;
      cfo_lo_r <= take_cfo ? add_lo_r[HALF_W-1:0] : base_lo_r;
      cfo_lo_i <= take_cfo ? add_lo_i[HALF_W-1:0] : base_lo_i;
    end
    e8_first   <= e7_first;
    e8_last    <= e7_last;
    e8_take    <= take_cfo;
    e8_above   <= e7_above;
    e8_carry_r <= take_cfo && add_lo_r[HALF_W];
    e8_carry_i <= take_cfo && add_lo_i[HALF_W];
    e8_hi_r    <= e7_cfo_cr[CFO_W-1:HALF_W];
    e8_hi_i    <= e7_cfo_ci[CFO_W-1:HALF_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 9: CFO sum high half and snapshot
  // ---------------------------------------------------------------------------
  reg  [ CFO_W-1:0] snap_r;
  reg  [ CFO_W-1:0] snap_i;
  reg               e9_done;

  wire [HALF_W-1:0] base_hi_r;
  wire [HALF_W-1:0] base_hi_i;
  wire [HALF_W-1:0] next_hi_r;
  wire [HALF_W-1:0] next_hi_i;

  assign base_hi_r = e8_first ? {HALF_W{1'b0}} : cfo_hi_r;
  assign base_hi_i = e8_first ? {HALF_W{1'b0}} : cfo_hi_i;
  assign next_hi_r = e8_take ? base_hi_r + e8_hi_r + {{(HALF_W-1){1'b0}}, e8_carry_r} : base_hi_r;
  assign next_hi_i = e8_take ? base_hi_i + e8_hi_i + {{(HALF_W-1){1'b0}}, e8_carry_i} : base_hi_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e9_done <= 1'b0;
    else e9_done <= e8_valid && e8_last;
  end

  always @(posedge clk) begin
    if (e8_valid) begin
      cfo_hi_r <= next_hi_r;
      cfo_hi_i <= next_hi_i;
      if (e8_above) begin
        snap_r <= {next_hi_r, cfo_lo_r};
        snap_i <= {next_hi_i, cfo_lo_i};
      end else if (e8_first) begin
        snap_r <= {CFO_W{1'b0}};
        snap_i <= {CFO_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Confirmed position
  // ---------------------------------------------------------------------------
  // The guarded test and the blends of the last position land fourteen cycles
  // after the region result, still well ahead of the CORDIC angle, so the ISI
  // end is written then and the estimate strobe does not move.
  wire                confirm_last;
  wire [         2:0] confirm_step;
  reg  [         2:0] confirm_found_step;
  wire                confirm_now;
  wire [OFFSET_W-1:0] confirm_now_off;
  wire [         2:0] confirm_now_step;

  vz_sbc_confirm u_confirm (
      .clk             (clk),
      .rst_n           (rst_n),
      .pos_valid       (e7_valid),
      .pos_first       (e7_first),
      .pos_last        (e7_last),
      .pos_off         (e7_off),
      .pos_cr          (e7_avg_cr),
      .pos_ci          (e7_avg_ci),
      .pos_p1          (e7_avg_p1),
      .pos_p2          (e7_avg_p2),
      .pos_above       (e7_above),
      .pos_near        (e7_near),
      .ctx_thresh      (ctx_thresh),
      .ctx_rel         (rgn_rel),
      .ctx_ref_den     (rgn_ref_den),
      .ctx_ref_den_zero(rgn_ref_den_zero),
      .ctx_thr_k       (rgn_thr_k),
      .ctx_thr_c       (rgn_thr_c),
      .ctx_thr_zero    (rgn_thr_zero),
      .confirm_valid   (confirm_valid),
      .confirm_first   (confirm_first),
      .confirm_last    (confirm_last),
      .confirm_pass    (confirm_pass),
      .confirm_step    (confirm_step),
      .confirm_off     (confirm_off)
  );

  assign confirm_now      = !confirm_first && (confirm_found || confirm_pass);
  assign confirm_now_off  = confirm_found ? confirm_found_off : confirm_off;
  assign confirm_now_step = confirm_found ? confirm_found_step : confirm_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_found <= 1'b0;
    else if (confirm_valid) confirm_found <= confirm_now && !confirm_last;
  end

  always @(posedge clk) begin
    if (confirm_valid && !confirm_found) begin
      confirm_found_off  <= confirm_off;
      confirm_found_step <= confirm_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Region result
  // ---------------------------------------------------------------------------
  reg                 res_noisi;
  reg                 res_cfo_ok;
  reg  [OFFSET_W-1:0] res_max;
  reg  [OFFSET_W-1:0] res_isi;
  reg  [OFFSET_W-1:0] res_end;
  reg  [   SEQ_W-1:0] res_seq;
  reg  [   TAG_W-1:0] res_tag;
  reg  [  TIME_W-1:0] res_start;
  reg  [ NCODE_W-1:0] res_ncode;
  reg                 res_pending;

  wire [OFFSET_W-1:0] prefix_off;
  wire [OFFSET_W-1:0] block_off;
  wire [OFFSET_W-1:0] confirm_lead;
  wire [OFFSET_W-1:0] isi_off;
  wire [OFFSET_W-1:0] cross_step;
  wire [OFFSET_W-1:0] cross_off;

  assign prefix_off = {{(OFFSET_W - LCODE_W - 3) {1'b0}}, ctx_lcode, 3'b000};
  assign block_off = {{(OFFSET_W - 6) {1'b0}}, 6'd8 << ctx_bcode};
  assign confirm_lead = last_off - confirm_now_off;
  assign isi_off = (confirm_now && !confirm_lead[OFFSET_W-1]) ? confirm_now_off : last_off;

  // Mode 1 places the crossing q·B/8 after the first confirmed position,
  // when that one lies before the last position above the threshold.
  assign cross_step = {{(OFFSET_W - 3) {1'b0}}, confirm_now_step} << ctx_bcode;
  assign cross_off    = (confirm_now && !confirm_lead[OFFSET_W-1] &&
                         (confirm_lead != {OFFSET_W{1'b0}})) ? confirm_now_off + cross_step : last_off;

  always @(posedge clk) begin
    if (e9_done) begin
      res_noisi  <= !any_above;
      res_cfo_ok <= any_above && ((snap_r != {CFO_W{1'b0}}) || (snap_i != {CFO_W{1'b0}}));
      res_max    <= best_off;
      res_end    <= any_above ? last_off + block_off : prefix_off;
      res_seq    <= ctx_seq;
      res_tag    <= ctx_tag;
      res_start  <= ctx_rgn_start;
      res_ncode  <= ctx_ncode;
    end
    if (confirm_valid && confirm_last)
      res_isi <= !any_above ? prefix_off : ctx_mode ? cross_off : isi_off;
  end

  // ---------------------------------------------------------------------------
  // Energy floor
  // ---------------------------------------------------------------------------
  wire res_floor_ok;

  vz_sbc_floor u_floor (
      .clk      (clk),
      .rst_n    (rst_n),
      .pos_valid(e7_valid),
      .pos_first(e7_first),
      .pos_above(e7_above),
      .pos_take (take_cfo),
      .cur_p2   (e7_cur_p2),
      .avg_p2   (e7_avg_p2),
      .rgn_done (e9_done),
      .ctx_avg  (ctx_avg),
      .floor_ok (res_floor_ok)
  );

  // ---------------------------------------------------------------------------
  // Fractional CFO
  // ---------------------------------------------------------------------------
  wire               cfo_norm_valid;
  wire [  CIN_W-1:0] cfo_norm_r;
  wire [  CIN_W-1:0] cfo_norm_i;
  wire               cordic_valid;
  wire [ANGLE_W-1:0] cordic_angle;

  vz_sbc_norm #(
      .IN_W (CFO_W),
      .OUT_W(CIN_W),
      .EXP_W(CEXP_W)
  ) u_cfo_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (e9_done),
      .in_a     (snap_r),
      .in_b     (snap_i),
      .in_c     ({CFO_W{1'b0}}),
      .in_d     ({CFO_W{1'b0}}),
      .out_valid(cfo_norm_valid),
      .out_a    (cfo_norm_r),
      .out_b    (cfo_norm_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_c    (),
      .out_d    (),
      .out_exp  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vz_cordic #(
      .IN_W   (CIN_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (16)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cfo_norm_valid),
      .in_rotate(1'b0),
      .in_x     (cfo_norm_r),
      .in_y     (cfo_norm_i),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_valid(cordic_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_x    (),
      .out_y    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_angle(cordic_angle)
  );

  wire [NCO_W-1:0] angle_neg;

  assign angle_neg = {NCO_W{1'b0}} - {{(NCO_W - ANGLE_W) {cordic_angle[ANGLE_W-1]}}, cordic_angle};

  // ---------------------------------------------------------------------------
  // Estimate outputs
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbc_est_valid   <= 1'b0;
      sbc_est_seq     <= {SEQ_W{1'b0}};
      sbc_est_tag     <= {TAG_W{1'b0}};
      sbc_est_max     <= {OFFSET_W{1'b0}};
      sbc_est_isi     <= {OFFSET_W{1'b0}};
      sbc_est_end     <= {OFFSET_W{1'b0}};
      sbc_est_noisi   <= 1'b0;
      sbc_est_cfo_ok  <= 1'b0;
      sbc_est_cfo_inc <= {NCO_W{1'b0}};
      sbc_est_start   <= {TIME_W{1'b0}};
      res_pending     <= 1'b0;
    end else begin
      sbc_est_valid <= cordic_valid && res_pending;
      if (e9_done) res_pending <= 1'b1;
      else if (cordic_valid) res_pending <= 1'b0;
      if (cordic_valid && res_pending) begin
        sbc_est_seq <= res_seq;
        sbc_est_tag <= res_tag;
        sbc_est_start <= res_start;
        sbc_est_max <= res_max;
        sbc_est_isi <= res_isi;
        sbc_est_end <= res_end;
        sbc_est_noisi <= res_noisi;
        sbc_est_cfo_ok <= res_cfo_ok && res_floor_ok;
        sbc_est_cfo_inc <= (res_cfo_ok && res_floor_ok) ? (angle_neg << (4'd8 - {1'b0, res_ncode})) :
                                                          {NCO_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checker view
  // ---------------------------------------------------------------------------
  assign eval_busy = res_pending;

endmodule
