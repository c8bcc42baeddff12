// =============================================================================
// vz_sbc_confirm.v : guarded test and crossing blends of each position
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
    output reg [             2:0] confirm_step,
    output reg [`VZ_OFFSET_W-1:0] confirm_off
);

  localparam OFFSET_W = `VZ_OFFSET_W;
  localparam SUM_W = 44;
  localparam GUARD_W = SUM_W + 2;
  localparam SIDE_W = 3 + OFFSET_W;
  localparam KIND_W = 2;
  localparam TSIDE_W = KIND_W + SIDE_W;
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
  reg  [   SUM_W-1:0] prev2_cr;
  reg  [   SUM_W-1:0] prev2_ci;
  reg  [   SUM_W-1:0] prev2_p1;
  reg  [   SUM_W-1:0] prev2_p2;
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
      prev2_cr      <= prev_cr;
      prev2_ci      <= prev_ci;
      prev2_p1      <= prev_p1;
      prev2_p2      <= prev_p2;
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
  // C1 to C4: crossing blends of the previous position
  // ===========================================================================
  // With a = S(j-1) and b = S(j) for the position j whose guarded sum is
  // tested, s = a + b gives B1 = s + 2a, B2 = 2s and B3 = s + 2b, each added in
  // low and high halves. They enter the threshold test in the three cycles
  // after C4, well clear of the next guarded sum.
  function [HI_W+1:0] add_blend_hi;
    input [HI_W:0] a;
    input [HI_W:0] b;
    input carry;
    begin
      add_blend_hi = {a[HI_W], a} + {b[HI_W], b} + {{(HI_W + 1) {1'b0}}, carry};
    end
  endfunction

  reg                   c1_valid;
  reg                   c2_valid;
  reg                   c3_valid;
  reg                   c4_valid;
  reg [            1:0] feed_count;

  reg [    4*SUM_W-1:0] c1_a;
  reg [    4*SUM_W-1:0] c1_b;
  reg [ 4*(LO_W+1)-1:0] c1_lo;
  reg [    4*SUM_W-1:0] c2_a;
  reg [    4*SUM_W-1:0] c2_b;
  reg [4*(SUM_W+1)-1:0] c2_s;
  reg [ 4*(LO_W+1)-1:0] c3_lo1;
  reg [ 4*(LO_W+1)-1:0] c3_lo3;
  reg [ 4*(HI_W+1)-1:0] c3_s_hi;
  reg [ 4*(HI_W+1)-1:0] c3_a_hi;
  reg [ 4*(HI_W+1)-1:0] c3_b_hi;
  reg [4*(SUM_W+1)-1:0] c3_s;
  reg [  4*GUARD_W-1:0] c4_blend1;
  reg [  4*GUARD_W-1:0] c4_blend2;
  reg [  4*GUARD_W-1:0] c4_blend3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid   <= 1'b0;
      c2_valid   <= 1'b0;
      c3_valid   <= 1'b0;
      c4_valid   <= 1'b0;
      feed_count <= 2'd0;
    end else begin
      c1_valid <= pos_valid;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
      if (c4_valid) feed_count <= 2'd1;
      else if (feed_count == 2'd1) feed_count <= 2'd2;
      else feed_count <= 2'd0;
    end
  end

  wire    [4*SUM_W-1:0] prev_all;
  wire    [4*SUM_W-1:0] prev2_all;
  integer               c;

  assign prev_all  = {prev_p2, prev_p1, prev_ci, prev_cr};
  assign prev2_all = {prev2_p2, prev2_p1, prev2_ci, prev2_cr};

  // Each stage loads once per position and holds, so C4 keeps the blends
  // for the three cycles that feed them.
  always @(posedge clk) begin
    if (pos_valid) begin
      c1_a <= prev2_all;
      c1_b <= prev_all;
      for (c = 0; c < 4; c = c + 1) begin
        c1_lo[c*(LO_W+1)+:LO_W+1] <= add_lo(prev2_all[c*SUM_W+:LO_W], prev_all[c*SUM_W+:LO_W]);
      end
    end

    if (c1_valid) begin
      c2_a <= c1_a;
      c2_b <= c1_b;
      for (c = 0; c < 4; c = c + 1) begin
        c2_s[c*(SUM_W+1)+:SUM_W+1] <= {
          add_pair_hi(c1_a[c*SUM_W+LO_W+:HI_W], c1_b[c*SUM_W+LO_W+:HI_W], c1_lo[c*(LO_W+1)+LO_W]),
          c1_lo[c*(LO_W+1)+:LO_W]
        };
      end
    end

    if (c2_valid) begin
      c3_s <= c2_s;
      for (c = 0; c < 4; c = c + 1) begin
        c3_lo1[c*(LO_W+1)+:LO_W+1] <= add_lo(
            c2_s[c*(SUM_W+1)+:LO_W], {c2_a[c*SUM_W+:LO_W-1], 1'b0}
        );
        c3_lo3[c*(LO_W+1)+:LO_W+1] <= add_lo(
            c2_s[c*(SUM_W+1)+:LO_W], {c2_b[c*SUM_W+:LO_W-1], 1'b0}
        );
        c3_s_hi[c*(HI_W+1)+:HI_W+1] <= c2_s[c*(SUM_W+1)+LO_W+:HI_W+1];
        c3_a_hi[c*(HI_W+1)+:HI_W+1] <= {c2_a[c*SUM_W+SUM_W-1], c2_a[c*SUM_W+LO_W-1+:HI_W]};
        c3_b_hi[c*(HI_W+1)+:HI_W+1] <= {c2_b[c*SUM_W+SUM_W-1], c2_b[c*SUM_W+LO_W-1+:HI_W]};
      end
    end

    if (c3_valid) begin
      for (c = 0; c < 4; c = c + 1) begin
        c4_blend1[c*GUARD_W+:GUARD_W] <= {
          add_blend_hi(
              c3_s_hi[c*(HI_W+1)+:HI_W+1], c3_a_hi[c*(HI_W+1)+:HI_W+1], c3_lo1[c*(LO_W+1)+LO_W]
          ),
          c3_lo1[c*(LO_W+1)+:LO_W]
        };
        c4_blend2[c*GUARD_W+:GUARD_W] <= {c3_s[c*(SUM_W+1)+:SUM_W+1], 1'b0};
        c4_blend3[c*GUARD_W+:GUARD_W] <= {
          add_blend_hi(
              c3_s_hi[c*(HI_W+1)+:HI_W+1], c3_b_hi[c*(HI_W+1)+:HI_W+1], c3_lo3[c*(LO_W+1)+LO_W]
          ),
          c3_lo3[c*(LO_W+1)+:LO_W]
        };
      end
    end
  end

  // ===========================================================================
  // Threshold test input
  // ===========================================================================
  // The guarded sum enters as kind 0 and the blends as kinds 1 to 3.
  reg                  th_valid;
  reg  [  TSIDE_W-1:0] th_side;
  reg  [  GUARD_W-1:0] th_cr;
  reg  [  GUARD_W-1:0] th_ci;
  reg  [  GUARD_W-1:0] th_p1;
  reg  [  GUARD_W-1:0] th_p2;
  wire                 feed_now;
  wire [4*GUARD_W-1:0] feed_word;

  assign feed_now  = c4_valid || (feed_count != 2'd0);
  assign feed_word = c4_valid ? c4_blend1 : (feed_count == 2'd1) ? c4_blend2 : c4_blend3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) th_valid <= 1'b0;
    else th_valid <= g1_valid || feed_now;
  end

  always @(posedge clk) begin
    if (g1_valid) begin
      th_side <= {2'd0, g1_side};
      {th_p2, th_p1, th_ci, th_cr} <= {g1_p2, g1_p1, g1_ci, g1_cr};
    end else begin
      th_side <= {c4_valid ? 2'd1 : (feed_count == 2'd1) ? 2'd2 : 2'd3, {SIDE_W{1'b0}}};
      {th_p2, th_p1, th_ci, th_cr} <= feed_word;
    end
  end

  // ===========================================================================
  // T1 to T6: threshold test of the guarded sum and the blends
  // ===========================================================================
  wire               t6_valid;
  wire [TSIDE_W-1:0] t6_side;
  wire               t6_above;

  vz_sbc_thresh #(
      .IN_W  (GUARD_W),
      .SIDE_W(TSIDE_W)
  ) u_thresh (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (th_valid),
      .in_cr           (th_cr),
      .in_ci           (th_ci),
      .in_p1           (th_p1),
      .in_p2           (th_p2),
      .in_side         (th_side),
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
  // Result of the position
  // ===========================================================================
  // The step is the smallest q whose blend passes, or 4. The result of the
  // position leaves with the last blend.
  wire [  KIND_W-1:0] t6_kind;
  reg                 pass_q1;
  reg                 pass_q2;
  reg                 g_first;
  reg                 g_last;
  reg                 g_pass;
  reg  [OFFSET_W-1:0] g_off;

  assign t6_kind = t6_side[TSIDE_W-1-:KIND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_valid <= 1'b0;
    else confirm_valid <= t6_valid && (t6_kind == 2'd3);
  end

  always @(posedge clk) begin
    if (t6_valid) begin
      case (t6_kind)
        2'd0: begin
          g_first <= t6_side[SIDE_W-1];
          g_last  <= t6_side[SIDE_W-2];
          g_pass  <= t6_side[SIDE_W-3] && t6_above;
          g_off   <= t6_side[OFFSET_W-1:0];
        end
        2'd1: pass_q1 <= t6_above;
        2'd2: pass_q2 <= t6_above;
        default: begin
          confirm_first <= g_first;
          confirm_last  <= g_last;
          confirm_pass  <= g_pass;
          confirm_off   <= g_off;
          confirm_step  <= pass_q1 ? 3'd1 : pass_q2 ? 3'd2 : t6_above ? 3'd3 : 3'd4;
        end
      endcase
    end
  end

endmodule
