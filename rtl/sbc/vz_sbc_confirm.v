// =============================================================================
// vz_sbc_confirm.v : guarded three-position test of each position
// =============================================================================

`include "vz_ports.vh"

module vz_sbc_confirm (
    input wire clk,
    input wire rst_n,

    input wire                    pos_valid,
    input wire                    pos_first,
    input wire                    pos_last,
    input wire [`VZ_OFFSET_W-1:0] pos_off,
    input wire [            43:0] pos_cr,
    input wire [            43:0] pos_ci,
    input wire [            43:0] pos_p1,
    input wire [            43:0] pos_p2,
    input wire                    pos_above,
    input wire                    pos_near,

    // region constants
    input wire [15:0] ctx_thresh,
    input wire        ctx_rel,
    input wire [15:0] ctx_ref_den,
    input wire        ctx_ref_den_zero,
    input wire [31:0] ctx_thr_k,
    input wire [11:0] ctx_thr_c,
    input wire        ctx_thr_zero,

    output reg                    confirm_valid,
    output reg                    confirm_first,
    output reg                    confirm_last,
    output reg                    confirm_pass,
    output reg [`VZ_OFFSET_W-1:0] confirm_off
);

  localparam OFFSET_W = `VZ_OFFSET_W;
  localparam SUM_W = 44;
  localparam GUARD_W = SUM_W + 2;
  localparam SIDE_W = 3 + OFFSET_W;
  localparam LO_W = 22;
  localparam HI_W = SUM_W - LO_W;

  // ===========================================================================
  // Previous positions
  // ===========================================================================
  // pair holds S'(j-1) + S(j) for j = p - 1, formed when p - 1 arrived, so
  // the guarded sum of p - 1 needs one add when p arrives. Both adds are taken
  // in a low half of LO_W bits and a high half one cycle later, because a
  // whole 46-bit add behind the neighbour select does not meet the clock.
  // Positions are at least sixteen cycles apart, so the pair is complete long
  // before the next position reads it.
  reg  [   SUM_W-1:0] prev_cr;
  reg  [   SUM_W-1:0] prev_ci;
  reg  [   SUM_W-1:0] prev_p1;
  reg  [   SUM_W-1:0] prev_p2;
  reg                 prev_near;
  reg                 prev_above;
  reg  [OFFSET_W-1:0] prev_off;
  reg  [      LO_W:0] pair_lo_cr;
  reg  [      LO_W:0] pair_lo_ci;
  reg  [      LO_W:0] pair_lo_p1;
  reg  [      LO_W:0] pair_lo_p2;
  reg  [    HI_W-1:0] pair_left_cr;
  reg  [    HI_W-1:0] pair_left_ci;
  reg  [    HI_W-1:0] pair_left_p1;
  reg  [    HI_W-1:0] pair_left_p2;
  reg  [    HI_W-1:0] pair_right_cr;
  reg  [    HI_W-1:0] pair_right_ci;
  reg  [    HI_W-1:0] pair_right_p1;
  reg  [    HI_W-1:0] pair_right_p2;
  reg  [      HI_W:0] pair_hi_cr;
  reg  [      HI_W:0] pair_hi_ci;
  reg  [      HI_W:0] pair_hi_p1;
  reg  [      HI_W:0] pair_hi_p2;
  reg                 pair_step;
  reg  [         1:0] seen;
  wire                check;
  wire [   SUM_W-1:0] left_cr;
  wire [   SUM_W-1:0] left_ci;
  wire [   SUM_W-1:0] left_p1;
  wire [   SUM_W-1:0] left_p2;
  wire [   SUM_W-1:0] right_cr;
  wire [   SUM_W-1:0] right_ci;
  wire [   SUM_W-1:0] right_p1;
  wire [   SUM_W-1:0] right_p2;

  function [LO_W:0] add_lo;
    input [LO_W-1:0] a;
    input [LO_W-1:0] b;
    begin
      add_lo = {1'b0, a} + {1'b0, b};
    end
  endfunction

  // high halves of two sums of 44-bit values, carry of the low half
  function [HI_W:0] add_pair_hi;
    input [HI_W-1:0] a;
    input [HI_W-1:0] b;
    input carry;
    begin
      add_pair_hi = {a[HI_W-1], a} + {b[HI_W-1], b} + {{HI_W{1'b0}}, carry};
    end
  endfunction

  // high half of the guarded sum, pair high half and right high half
  function [HI_W+1:0] add_guard_hi;
    input [HI_W:0] a;
    input [HI_W-1:0] b;
    input carry;
    begin
      add_guard_hi = {a[HI_W], a} + {{2{b[HI_W-1]}}, b} + {{(HI_W + 1) {1'b0}}, carry};
    end
  endfunction

  // a neighbour below the guard level is replaced by the centre position
  assign left_cr  = prev_near ? prev_cr : pos_cr;
  assign left_ci  = prev_near ? prev_ci : pos_ci;
  assign left_p1  = prev_near ? prev_p1 : pos_p1;
  assign left_p2  = prev_near ? prev_p2 : pos_p2;
  assign right_cr = pos_near ? pos_cr : prev_cr;
  assign right_ci = pos_near ? pos_ci : prev_ci;
  assign right_p1 = pos_near ? pos_p1 : prev_p1;
  assign right_p2 = pos_near ? pos_p2 : prev_p2;
  assign check    = !pos_first && (seen == 2'd2) && prev_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen      <= 2'd0;
      pair_step <= 1'b0;
    end else begin
      pair_step <= pos_valid;
      if (pos_valid) seen <= pos_first ? 2'd1 : (seen == 2'd2) ? 2'd2 : seen + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pos_valid) begin
      prev_cr       <= pos_cr;
      prev_ci       <= pos_ci;
      prev_p1       <= pos_p1;
      prev_p2       <= pos_p2;
      prev_near     <= pos_near;
      prev_above    <= pos_above;
      prev_off      <= pos_off;
      pair_lo_cr    <= add_lo(left_cr[LO_W-1:0], pos_cr[LO_W-1:0]);
      pair_lo_ci    <= add_lo(left_ci[LO_W-1:0], pos_ci[LO_W-1:0]);
      pair_lo_p1    <= add_lo(left_p1[LO_W-1:0], pos_p1[LO_W-1:0]);
      pair_lo_p2    <= add_lo(left_p2[LO_W-1:0], pos_p2[LO_W-1:0]);
      pair_left_cr  <= left_cr[SUM_W-1:LO_W];
      pair_left_ci  <= left_ci[SUM_W-1:LO_W];
      pair_left_p1  <= left_p1[SUM_W-1:LO_W];
      pair_left_p2  <= left_p2[SUM_W-1:LO_W];
      pair_right_cr <= pos_cr[SUM_W-1:LO_W];
      pair_right_ci <= pos_ci[SUM_W-1:LO_W];
      pair_right_p1 <= pos_p1[SUM_W-1:LO_W];
      pair_right_p2 <= pos_p2[SUM_W-1:LO_W];
    end
    if (pair_step) begin
      pair_hi_cr <= add_pair_hi(pair_left_cr, pair_right_cr, pair_lo_cr[LO_W]);
      pair_hi_ci <= add_pair_hi(pair_left_ci, pair_right_ci, pair_lo_ci[LO_W]);
      pair_hi_p1 <= add_pair_hi(pair_left_p1, pair_right_p1, pair_lo_p1[LO_W]);
      pair_hi_p2 <= add_pair_hi(pair_left_p2, pair_right_p2, pair_lo_p2[LO_W]);
    end
  end

  // ===========================================================================
  // G0, G1: guarded sum of the previous position
  // ===========================================================================
  reg              g0_valid;
  reg [SIDE_W-1:0] g0_side;
  reg [    LO_W:0] g0_lo_cr;
  reg [    LO_W:0] g0_lo_ci;
  reg [    LO_W:0] g0_lo_p1;
  reg [    LO_W:0] g0_lo_p2;
  reg [    HI_W:0] g0_pair_cr;
  reg [    HI_W:0] g0_pair_ci;
  reg [    HI_W:0] g0_pair_p1;
  reg [    HI_W:0] g0_pair_p2;
  reg [  HI_W-1:0] g0_right_cr;
  reg [  HI_W-1:0] g0_right_ci;
  reg [  HI_W-1:0] g0_right_p1;
  reg [  HI_W-1:0] g0_right_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g0_valid <= 1'b0;
    else g0_valid <= pos_valid;
  end

  always @(posedge clk) begin
    g0_side     <= {pos_first, pos_last, check, prev_off};
    g0_lo_cr    <= add_lo(pair_lo_cr[LO_W-1:0], right_cr[LO_W-1:0]);
    g0_lo_ci    <= add_lo(pair_lo_ci[LO_W-1:0], right_ci[LO_W-1:0]);
    g0_lo_p1    <= add_lo(pair_lo_p1[LO_W-1:0], right_p1[LO_W-1:0]);
    g0_lo_p2    <= add_lo(pair_lo_p2[LO_W-1:0], right_p2[LO_W-1:0]);
    g0_pair_cr  <= pair_hi_cr;
    g0_pair_ci  <= pair_hi_ci;
    g0_pair_p1  <= pair_hi_p1;
    g0_pair_p2  <= pair_hi_p2;
    g0_right_cr <= right_cr[SUM_W-1:LO_W];
    g0_right_ci <= right_ci[SUM_W-1:LO_W];
    g0_right_p1 <= right_p1[SUM_W-1:LO_W];
    g0_right_p2 <= right_p2[SUM_W-1:LO_W];
  end

  reg               g1_valid;
  reg [ SIDE_W-1:0] g1_side;
  reg [GUARD_W-1:0] g1_cr;
  reg [GUARD_W-1:0] g1_ci;
  reg [GUARD_W-1:0] g1_p1;
  reg [GUARD_W-1:0] g1_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g1_valid <= 1'b0;
    else g1_valid <= g0_valid;
  end

  always @(posedge clk) begin
    g1_side <= g0_side;
    g1_cr   <= {add_guard_hi(g0_pair_cr, g0_right_cr, g0_lo_cr[LO_W]), g0_lo_cr[LO_W-1:0]};
    g1_ci   <= {add_guard_hi(g0_pair_ci, g0_right_ci, g0_lo_ci[LO_W]), g0_lo_ci[LO_W-1:0]};
    g1_p1   <= {add_guard_hi(g0_pair_p1, g0_right_p1, g0_lo_p1[LO_W]), g0_lo_p1[LO_W-1:0]};
    g1_p2   <= {add_guard_hi(g0_pair_p2, g0_right_p2, g0_lo_p2[LO_W]), g0_lo_p2[LO_W-1:0]};
  end

  // ===========================================================================
  // G2 to G7: threshold test of the guarded sum
  // ===========================================================================
  wire              t6_valid;
  wire [SIDE_W-1:0] t6_side;
  wire              t6_above;

  vz_sbc_thresh #(
      .IN_W  (GUARD_W),
      .SIDE_W(SIDE_W)
  ) u_thresh (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (g1_valid),
      .in_cr           (g1_cr),
      .in_ci           (g1_ci),
      .in_p1           (g1_p1),
      .in_p2           (g1_p2),
      .in_side         (g1_side),
      .ctx_thresh      (ctx_thresh),
      .ctx_guard       (16'd0),
      .ctx_rel         (ctx_rel),
      .ctx_ref_den     (ctx_ref_den),
      .ctx_ref_den_zero(ctx_ref_den_zero),
      .ctx_thr_k       (ctx_thr_k),
      .ctx_thr_c       (ctx_thr_c),
      .ctx_thr_zero    (ctx_thr_zero),
      .ctx_guard_k     (32'd0),
      .ctx_guard_c     (12'd0),
      .ctx_guard_zero  (1'b1),
      .t6_valid        (t6_valid),
      .t6_side         (t6_side),
      /* verilator lint_off PINCONNECTEMPTY */
      .t6_zero         (),
      .t6_num_man      (),
      .t6_den_man      (),
      .t6_num_len      (),
      .t6_den_len      (),
      .t6_near         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .t6_above        (t6_above)
  );

  // ===========================================================================
  // G8: threshold test
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_valid <= 1'b0;
    else confirm_valid <= t6_valid;
  end

  always @(posedge clk) begin
    confirm_first <= t6_side[SIDE_W-1];
    confirm_last  <= t6_side[SIDE_W-2];
    confirm_pass  <= t6_side[SIDE_W-3] && t6_above;
    confirm_off   <= t6_side[OFFSET_W-1:0];
  end

endmodule
