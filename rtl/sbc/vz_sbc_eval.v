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

    input wire [         15:0] ctx_thresh,
    input wire [          4:0] ctx_avg,
    input wire [          2:0] ctx_ncode,
    input wire [          7:0] ctx_lcode,
    input wire [          1:0] ctx_bcode,
    input wire [`VZ_SEQ_W-1:0] ctx_seq,
    input wire [`VZ_TAG_W-1:0] ctx_tag,

    output reg                    sbc_est_valid,
    output reg [   `VZ_SEQ_W-1:0] sbc_est_seq,
    output reg [   `VZ_TAG_W-1:0] sbc_est_tag,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_max,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_isi,
    output reg [`VZ_OFFSET_W-1:0] sbc_est_end,
    output reg                    sbc_est_noisi,
    output reg                    sbc_est_cfo_ok,
    output reg [   `VZ_NCO_W-1:0] sbc_est_cfo_inc,

    output wire eval_busy
);
  /* verilator lint_on UNUSEDPARAM */

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = 44;
  localparam MAN_W = 16;
  localparam NUM_W = 32;
  localparam DEN_W = 30;
  localparam BLEN_W = 6;
  localparam DX_W = 8;
  localparam CFO_W = 50;
  localparam HALF_W = 25;
  localparam CIN_W = 18;
  localparam CEXP_W = 6;
  localparam ANGLE_W = 16;
  localparam SIDE_W = 2 + OFFSET_W + 7 * SUM_W;

  // ---------------------------------------------------------------------------
  // Stages 1 to 4: threshold test of the averaged triple
  // ---------------------------------------------------------------------------
  wire [ NUM_W-1:0] t2_num;
  wire [ DEN_W-1:0] t2_den;
  wire [ NUM_W-1:0] t3_num;
  wire [ DEN_W-1:0] t3_den;
  wire              e4_valid;
  wire [SIDE_W-1:0] e4_side;
  wire [ NUM_W-1:0] e4_num;
  wire              e4_den_zero;
  wire              e4_above;
  wire [SIDE_W-1:0] side_in;

  assign side_in = {
    sum_first, sum_last, sum_off, sum_p1, sum_ci, sum_cr, sum_p2, cur_p2, cur_ci, cur_cr
  };

  vz_sbc_thresh #(
      .IN_W  (SUM_W),
      .SIDE_W(SIDE_W)
  ) u_thresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (sum_valid),
      .in_cr      (sum_cr),
      .in_ci      (sum_ci),
      .in_p1      (sum_p1),
      .in_p2      (sum_p2),
      .in_side    (side_in),
      .ctx_thresh (ctx_thresh),
      .t2_num     (t2_num),
      .t2_den     (t2_den),
      .t3_num     (t3_num),
      .t3_den     (t3_den),
      .t4_valid   (e4_valid),
      .t4_side    (e4_side),
      .t4_num     (e4_num),
      .t4_den_zero(e4_den_zero),
      .t4_above   (e4_above)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: guard products and bit lengths
  // ---------------------------------------------------------------------------
  function [BLEN_W-1:0] bit_length;
    input [NUM_W-1:0] value;
    integer b;
    begin
      bit_length = {BLEN_W{1'b0}};
      for (b = 0; b < NUM_W; b = b + 1) if (value[b]) bit_length = b[BLEN_W-1:0] + 1'b1;
    end
  endfunction

  reg  [  DEN_W-1:0] e3_guard_hi;
  reg  [2*MAN_W-1:0] e3_guard_lo;
  reg  [ BLEN_W-1:0] e3_num_len;
  reg  [ BLEN_W-1:0] e3_den_len;

  // The guard level 2·T2 - 2^16 is negative below T2 = 2^15, where every
  // position with den > 0 meets it, so it is clamped to zero there.
  wire [  MAN_W-1:0] guard_thresh;

  assign guard_thresh = ctx_thresh[MAN_W-1] ? {ctx_thresh[MAN_W-2:0], 1'b0} : {MAN_W{1'b0}};

  always @(posedge clk) begin
    e3_guard_hi <= guard_thresh * t2_den[DEN_W-1:MAN_W];
    e3_guard_lo <= guard_thresh * t2_den[MAN_W-1:0];
    e3_num_len  <= bit_length(t2_num);
    e3_den_len  <= bit_length({{(NUM_W - DEN_W) {1'b0}}, t2_den});
  end

  // ---------------------------------------------------------------------------
  // Stage 4: guard sum and leading-one mantissas
  // ---------------------------------------------------------------------------
  // The guard sum is formed as the threshold sum is, low product bits rounded up.
  reg  [ NUM_W-1:0] e4_guard;
  reg               e4_zero;
  reg  [ MAN_W-1:0] e4_num_man;
  reg  [ MAN_W-1:0] e4_den_man;
  reg  [BLEN_W-1:0] e4_num_len;
  reg  [BLEN_W-1:0] e4_den_len;

  // only the top sixteen bits form the mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NUM_W-1:0] num_shift;
  wire [ NUM_W-1:0] den_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign num_shift = t3_num << (NUM_W[BLEN_W-1:0] - e3_num_len);
  assign den_shift = {{(NUM_W - DEN_W) {1'b0}}, t3_den} << (NUM_W[BLEN_W-1:0] - e3_den_len);

  always @(posedge clk) begin
    e4_guard    <= {{(NUM_W-DEN_W){1'b0}}, e3_guard_hi} +
                   {{(NUM_W-MAN_W){1'b0}}, e3_guard_lo[2*MAN_W-1:MAN_W]} +
                   {{(NUM_W-1){1'b0}}, (e3_guard_lo[MAN_W-1:0] != {MAN_W{1'b0}})};
    e4_zero <= (t3_den == {DEN_W{1'b0}}) || (t3_num == {NUM_W{1'b0}});
    e4_num_man <= num_shift[NUM_W-1-:MAN_W];
    e4_den_man <= den_shift[NUM_W-1-:MAN_W];
    e4_num_len <= e3_num_len;
    e4_den_len <= e3_den_len;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: threshold test and cross products
  // ---------------------------------------------------------------------------
  reg        [   MAN_W-1:0] best_num_man;
  reg        [   MAN_W-1:0] best_den_man;
  reg        [  BLEN_W-1:0] best_num_len;
  reg        [  BLEN_W-1:0] best_den_len;
  reg                       best_zero;
  reg        [OFFSET_W-1:0] best_off;

  reg                       e5_valid;
  reg        [  SIDE_W-1:0] e5_side;
  reg                       e5_above;
  reg                       e5_near;
  reg                       e5_zero;
  reg        [ 2*MAN_W-1:0] e5_cross_cur;
  reg        [ 2*MAN_W-1:0] e5_cross_best;
  reg signed [    DX_W-1:0] e5_dx;
  reg        [   MAN_W-1:0] e5_num_man;
  reg        [   MAN_W-1:0] e5_den_man;
  reg        [  BLEN_W-1:0] e5_num_len;
  reg        [  BLEN_W-1:0] e5_den_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e5_valid <= 1'b0;
    else e5_valid <= e4_valid;
  end

  always @(posedge clk) begin
    e5_side <= e4_side;
    e5_above <= e4_above;
    e5_near <= !e4_den_zero && (e4_num >= e4_guard);
    e5_zero <= e4_zero;
    e5_cross_cur <= e4_num_man * best_den_man;
    e5_cross_best <= best_num_man * e4_den_man;
    e5_dx <= ($signed(
        {2'b00, e4_num_len}
    ) + $signed(
        {2'b00, best_den_len}
    )) - ($signed(
        {2'b00, best_num_len}
    ) + $signed(
        {2'b00, e4_den_len}
    ));
    e5_num_man <= e4_num_man;
    e5_den_man <= e4_den_man;
    e5_num_len <= e4_num_len;
    e5_den_len <= e4_den_len;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: maximum, threshold crossings, CFO sum low half
  // ---------------------------------------------------------------------------
  wire                e5_first;
  wire                e5_last;
  wire [OFFSET_W-1:0] e5_off;
  wire [   CFO_W-1:0] e5_cfo_cr;
  wire [   CFO_W-1:0] e5_cfo_ci;
  wire [   SUM_W-1:0] e5_cur_p2;
  wire [   SUM_W-1:0] e5_avg_p2;
  wire [   SUM_W-1:0] e5_avg_cr;
  wire [   SUM_W-1:0] e5_avg_ci;
  wire [   SUM_W-1:0] e5_avg_p1;
  reg                 greater;

  assign {e5_first, e5_last, e5_off} = e5_side[SIDE_W-1-:2+OFFSET_W];
  assign e5_cfo_cr = {{(CFO_W - SUM_W) {e5_side[SUM_W-1]}}, e5_side[0+:SUM_W]};
  assign e5_cfo_ci = {{(CFO_W - SUM_W) {e5_side[2*SUM_W-1]}}, e5_side[SUM_W+:SUM_W]};
  assign e5_cur_p2 = e5_side[2*SUM_W+:SUM_W];
  assign e5_avg_p2 = e5_side[3*SUM_W+:SUM_W];
  assign e5_avg_cr = e5_side[4*SUM_W+:SUM_W];
  assign e5_avg_ci = e5_side[5*SUM_W+:SUM_W];
  assign e5_avg_p1 = e5_side[6*SUM_W+:SUM_W];

  always @(*) begin
    case (e5_dx)
      8'sd1:   greater = {e5_cross_cur, 1'b0} > {1'b0, e5_cross_best};
      8'sd0:   greater = e5_cross_cur > e5_cross_best;
      -8'sd1:  greater = {1'b0, e5_cross_cur} > {e5_cross_best, 1'b0};
      default: greater = (e5_dx > 8'sd1);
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

  assign take_best = e5_first || (!e5_zero && (best_zero || greater));
  assign take_cfo  = e5_above || (any_above && !e5_first);
  assign base_lo_r = e5_first ? {HALF_W{1'b0}} : cfo_lo_r;
  assign base_lo_i = e5_first ? {HALF_W{1'b0}} : cfo_lo_i;
  assign add_lo_r  = {1'b0, base_lo_r} + {1'b0, e5_cfo_cr[HALF_W-1:0]};
  assign add_lo_i  = {1'b0, base_lo_i} + {1'b0, e5_cfo_ci[HALF_W-1:0]};

  reg              e6_valid;
  reg              e6_first;
  reg              e6_last;
  reg              e6_take;
  reg              e6_above;
  reg              e6_carry_r;
  reg              e6_carry_i;
  reg [HALF_W-1:0] e6_hi_r;
  reg [HALF_W-1:0] e6_hi_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e6_valid  <= 1'b0;
      any_above <= 1'b0;
    end else begin
      e6_valid <= e5_valid;
      if (e5_valid) any_above <= e5_above || (any_above && !e5_first);
    end
  end

  always @(posedge clk) begin
    if (e5_valid) begin
      if (take_best) begin
        best_num_man <= e5_num_man;
        best_den_man <= e5_den_man;
        best_num_len <= e5_num_len;
        best_den_len <= e5_den_len;
        best_zero    <= e5_zero;
        best_off     <= e5_off;
      end
      if (e5_above) last_off <= e5_off;
      cfo_lo_r <= take_cfo ? add_lo_r[HALF_W-1:0] : base_lo_r;
      cfo_lo_i <= take_cfo ? add_lo_i[HALF_W-1:0] : base_lo_i;
    end
    e6_first   <= e5_first;
    e6_last    <= e5_last;
    e6_take    <= take_cfo;
    e6_above   <= e5_above;
    e6_carry_r <= take_cfo && add_lo_r[HALF_W];
    e6_carry_i <= take_cfo && add_lo_i[HALF_W];
    e6_hi_r    <= e5_cfo_cr[CFO_W-1:HALF_W];
    e6_hi_i    <= e5_cfo_ci[CFO_W-1:HALF_W];
  end

  // ---------------------------------------------------------------------------
  // Stage 7: CFO sum high half and snapshot
  // ---------------------------------------------------------------------------
  reg  [ CFO_W-1:0] snap_r;
  reg  [ CFO_W-1:0] snap_i;
  reg               e7_done;

  wire [HALF_W-1:0] base_hi_r;
  wire [HALF_W-1:0] base_hi_i;
  wire [HALF_W-1:0] next_hi_r;
  wire [HALF_W-1:0] next_hi_i;

  assign base_hi_r = e6_first ? {HALF_W{1'b0}} : cfo_hi_r;
  assign base_hi_i = e6_first ? {HALF_W{1'b0}} : cfo_hi_i;
  assign next_hi_r = e6_take ? base_hi_r + e6_hi_r + {{(HALF_W-1){1'b0}}, e6_carry_r} : base_hi_r;
  assign next_hi_i = e6_take ? base_hi_i + e6_hi_i + {{(HALF_W-1){1'b0}}, e6_carry_i} : base_hi_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e7_done <= 1'b0;
    else e7_done <= e6_valid && e6_last;
  end

  always @(posedge clk) begin
    if (e6_valid) begin
      cfo_hi_r <= next_hi_r;
      cfo_hi_i <= next_hi_i;
      if (e6_above) begin
        snap_r <= {next_hi_r, cfo_lo_r};
        snap_i <= {next_hi_i, cfo_lo_i};
      end else if (e6_first) begin
        snap_r <= {CFO_W{1'b0}};
        snap_i <= {CFO_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Confirmed position
  // ---------------------------------------------------------------------------
  // The guarded test of the last position lands six cycles after the region
  // result, still well ahead of the CORDIC angle, so the ISI end is written
  // then and the estimate strobe does not move.
  wire                confirm_valid;
  wire                confirm_first;
  wire                confirm_last;
  wire                confirm_pass;
  wire [OFFSET_W-1:0] confirm_off;
  reg                 confirm_found;
  reg  [OFFSET_W-1:0] confirm_found_off;
  wire                confirm_now;
  wire [OFFSET_W-1:0] confirm_now_off;

  vz_sbc_confirm u_confirm (
      .clk          (clk),
      .rst_n        (rst_n),
      .pos_valid    (e5_valid),
      .pos_first    (e5_first),
      .pos_last     (e5_last),
      .pos_off      (e5_off),
      .pos_cr       (e5_avg_cr),
      .pos_ci       (e5_avg_ci),
      .pos_p1       (e5_avg_p1),
      .pos_p2       (e5_avg_p2),
      .pos_above    (e5_above),
      .pos_near     (e5_near),
      .ctx_thresh   (ctx_thresh),
      .confirm_valid(confirm_valid),
      .confirm_first(confirm_first),
      .confirm_last (confirm_last),
      .confirm_pass (confirm_pass),
      .confirm_off  (confirm_off)
  );

  assign confirm_now     = !confirm_first && (confirm_found || confirm_pass);
  assign confirm_now_off = confirm_found ? confirm_found_off : confirm_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_found <= 1'b0;
    else if (confirm_valid) confirm_found <= confirm_now && !confirm_last;
  end

  always @(posedge clk) begin
    if (confirm_valid && !confirm_found) confirm_found_off <= confirm_off;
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
  reg  [ NCODE_W-1:0] res_ncode;
  reg                 res_pending;

  wire [OFFSET_W-1:0] prefix_off;
  wire [OFFSET_W-1:0] block_off;
  wire [OFFSET_W-1:0] confirm_lead;
  wire [OFFSET_W-1:0] isi_off;

  assign prefix_off   = {{(OFFSET_W - LCODE_W - 3) {1'b0}}, ctx_lcode, 3'b000};
  assign block_off    = {{(OFFSET_W - 6) {1'b0}}, 6'd8 << ctx_bcode};
  assign confirm_lead = last_off - confirm_now_off;
  assign isi_off      = (confirm_now && !confirm_lead[OFFSET_W-1]) ? confirm_now_off : last_off;

  always @(posedge clk) begin
    if (e7_done) begin
      res_noisi  <= !any_above;
      res_cfo_ok <= any_above && ((snap_r != {CFO_W{1'b0}}) || (snap_i != {CFO_W{1'b0}}));
      res_max    <= best_off;
      res_end    <= any_above ? last_off + block_off : prefix_off;
      res_seq    <= ctx_seq;
      res_tag    <= ctx_tag;
      res_ncode  <= ctx_ncode;
    end
    if (confirm_valid && confirm_last) res_isi <= any_above ? isi_off : prefix_off;
  end

  // ---------------------------------------------------------------------------
  // Energy floor
  // ---------------------------------------------------------------------------
  wire res_floor_ok;

  vz_sbc_floor u_floor (
      .clk      (clk),
      .rst_n    (rst_n),
      .pos_valid(e5_valid),
      .pos_first(e5_first),
      .pos_above(e5_above),
      .pos_take (take_cfo),
      .cur_p2   (e5_cur_p2),
      .avg_p2   (e5_avg_p2),
      .rgn_done (e7_done),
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
      .in_valid (e7_done),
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
      res_pending     <= 1'b0;
    end else begin
      sbc_est_valid <= cordic_valid && res_pending;
      if (e7_done) res_pending <= 1'b1;
      else if (cordic_valid) res_pending <= 1'b0;
      if (cordic_valid && res_pending) begin
        sbc_est_seq <= res_seq;
        sbc_est_tag <= res_tag;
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
