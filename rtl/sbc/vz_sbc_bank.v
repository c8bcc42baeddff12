// =============================================================================
// vz_sbc_bank.v : subblock correlator banks
// =============================================================================

`include "vz_ports.vh"

module vz_sbc_bank #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire                    dl_valid,
    input wire [             1:0] dl_slot,
    input wire [`VZ_SAMPLE_W-1:0] dl_cur_i,
    input wire [`VZ_SAMPLE_W-1:0] dl_cur_q,
    input wire [`VZ_SAMPLE_W-1:0] dl_lag_i,
    input wire [`VZ_SAMPLE_W-1:0] dl_lag_q,
    input wire [     NUM_ANT-1:0] in_ant_en,
    input wire [   4*NUM_ANT-1:0] ctx_shift,

    input wire                    grp_acc,
    input wire                    grp_clear,
    input wire                    grp_half_end,
    input wire                    grp_emit,
    input wire                    grp_pos_first,
    input wire                    grp_pos_last,
    input wire [   LOG2_NMAX-3:0] grp_pos,
    input wire [`VZ_OFFSET_W-1:0] grp_off,

    output reg                    tri_valid,
    output reg [            39:0] tri_cr,
    output reg [            39:0] tri_ci,
    output reg [            39:0] tri_p1,
    output reg [            39:0] tri_p2,
    output reg                    tri_first,
    output reg                    tri_last,
    output reg [   LOG2_NMAX-3:0] tri_pos,
    output reg [`VZ_OFFSET_W-1:0] tri_off
);

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = LOG2_NMAX - 2;
  localparam PROD_W = 2 * SAMPLE_W;
  localparam TERM_W = PROD_W + 1;
  localparam TRI_W = 40;
  localparam SIDE_W = 2 + POS_W + OFFSET_W;
  localparam [SLOT_W-1:0] SLOT_LAST = NUM_ANT[SLOT_W-1:0] - 1'b1;

  // ---------------------------------------------------------------------------
  // Stage 1: sample pair
  // ---------------------------------------------------------------------------
  reg                       b1_valid;
  reg        [  SLOT_W-1:0] b1_slot;
  reg signed [SAMPLE_W-1:0] b1_xi;
  reg signed [SAMPLE_W-1:0] b1_xq;
  reg signed [SAMPLE_W-1:0] b1_yi;
  reg signed [SAMPLE_W-1:0] b1_yq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) b1_valid <= 1'b0;
    else b1_valid <= dl_valid;
  end

  always @(posedge clk) begin
    b1_slot <= dl_slot;
    b1_xi   <= dl_lag_i;
    b1_xq   <= dl_lag_q;
    b1_yi   <= dl_cur_i;
    b1_yq   <= dl_cur_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------
  reg     b1_enabled;
  reg     [3:0] b1_shift;
  wire    b1_first_slot;
  wire    b1_last_slot;
  integer a;

  // an antenna with shift 15 is left out like a disabled one
  always @(*) begin
    b1_enabled = 1'b0;
    b1_shift   = 4'd0;
    for (a = 0; a < NUM_ANT; a = a + 1)
    if (b1_slot == a[SLOT_W-1:0]) begin
      b1_enabled = in_ant_en[a] & (ctx_shift[4*a+:4] != 4'd15);
      b1_shift   = ctx_shift[4*a+:4];
    end
  end

  assign b1_first_slot = b1_valid && (b1_slot == {SLOT_W{1'b0}});
  assign b1_last_slot  = b1_valid && (b1_slot == SLOT_LAST);

  reg                     b2_use;
  reg                     b2_clear;
  reg                     b2_half_end;
  reg                     b2_emit;
  reg        [       3:0] b2_shift;
  reg        [SIDE_W-1:0] b2_side;
  reg signed [PROD_W-1:0] b2_xiyi;
  reg signed [PROD_W-1:0] b2_xqyq;
  reg signed [PROD_W-1:0] b2_xqyi;
  reg signed [PROD_W-1:0] b2_xiyq;
  reg signed [PROD_W-1:0] b2_xixi;
  reg signed [PROD_W-1:0] b2_xqxq;
  reg signed [PROD_W-1:0] b2_yiyi;
  reg signed [PROD_W-1:0] b2_yqyq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_use <= 1'b0;
      b2_clear <= 1'b0;
      b2_half_end <= 1'b0;
      b2_emit <= 1'b0;
    end else begin
      b2_use <= b1_valid && b1_enabled && grp_acc;
      b2_clear <= b1_first_slot && grp_clear;
      b2_half_end <= b1_last_slot && grp_half_end;
      b2_emit <= b1_last_slot && grp_emit;
    end
  end

  always @(posedge clk) begin
    b2_side <= {grp_pos_first, grp_pos_last, grp_pos, grp_off};
    b2_shift <= b1_shift;
    b2_xiyi <= b1_xi * b1_yi;
    b2_xqyq <= b1_xq * b1_yq;
    b2_xqyi <= b1_xq * b1_yi;
    b2_xiyq <= b1_xi * b1_yq;
    b2_xixi <= b1_xi * b1_xi;
    b2_xqxq <= b1_xq * b1_xq;
    b2_yiyi <= b1_yi * b1_yi;
    b2_yqyq <= b1_yq * b1_yq;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: per-sample terms
  // ---------------------------------------------------------------------------
  reg                     b3_clear;
  reg                     b3_half_end;
  reg                     b3_emit;
  reg        [       3:0] b3_shift;
  reg        [SIDE_W-1:0] b3_side;
  reg signed [TERM_W-1:0] b3_cr;
  reg signed [TERM_W-1:0] b3_ci;
  reg signed [TERM_W-1:0] b3_e1;
  reg signed [TERM_W-1:0] b3_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b3_clear <= 1'b0;
      b3_half_end <= 1'b0;
      b3_emit <= 1'b0;
    end else begin
      b3_clear <= b2_clear;
      b3_half_end <= b2_half_end;
      b3_emit <= b2_emit;
    end
  end

  // The weight shift of the antenna rounds here and shifts in front of the
  // accumulators, so each term is (v + 2^(u-1)) >> u.
  wire [TERM_W-1:0] b2_round;

  assign b2_round = (b2_shift == 4'd0) ? {TERM_W{1'b0}} :
                    ({{(TERM_W - 1) {1'b0}}, 1'b1} << (b2_shift - 1'b1));

  always @(posedge clk) begin
    b3_side  <= b2_side;
    b3_shift <= b2_shift;
    if (b2_use) begin
      b3_cr <= {b2_xiyi[PROD_W-1], b2_xiyi} + {b2_xqyq[PROD_W-1], b2_xqyq} + b2_round;
      b3_ci <= {b2_xqyi[PROD_W-1], b2_xqyi} - {b2_xiyq[PROD_W-1], b2_xiyq} + b2_round;
      b3_e1 <= {b2_xixi[PROD_W-1], b2_xixi} + {b2_xqxq[PROD_W-1], b2_xqxq} + b2_round;
      b3_e2 <= {b2_yiyi[PROD_W-1], b2_yiyi} + {b2_yqyq[PROD_W-1], b2_yqyq} + b2_round;
    end else begin
      b3_cr <= {TERM_W{1'b0}};
      b3_ci <= {TERM_W{1'b0}};
      b3_e1 <= {TERM_W{1'b0}};
      b3_e2 <= {TERM_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: half-subblock accumulators
  // ---------------------------------------------------------------------------
  // Both banks share these sums. Bank 0 owns even positions and bank 1 the
  // odd ones, each the sum of two neighbouring half-subblocks.
  localparam EXT_W = TRI_W - TERM_W;

  reg                     b4_half_end;
  reg                     b4_emit;
  reg        [SIDE_W-1:0] b4_side;
  reg signed [ TRI_W-1:0] acc_cr;
  reg signed [ TRI_W-1:0] acc_ci;
  reg signed [ TRI_W-1:0] acc_e1;
  reg signed [ TRI_W-1:0] acc_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b4_half_end <= 1'b0;
      b4_emit <= 1'b0;
    end else begin
      b4_half_end <= b3_half_end;
      b4_emit <= b3_emit;
    end
  end

  wire signed [TERM_W-1:0] b3_cr_w;
  wire signed [TERM_W-1:0] b3_ci_w;
  wire signed [TERM_W-1:0] b3_e1_w;
  wire signed [TERM_W-1:0] b3_e2_w;

  assign b3_cr_w = b3_cr >>> b3_shift;
  assign b3_ci_w = b3_ci >>> b3_shift;
  assign b3_e1_w = b3_e1 >>> b3_shift;
  assign b3_e2_w = b3_e2 >>> b3_shift;

  always @(posedge clk) begin
    b4_side <= b3_side;
    acc_cr  <= (b3_clear ? {TRI_W{1'b0}} : acc_cr) + {{EXT_W{b3_cr_w[TERM_W-1]}}, b3_cr_w};
    acc_ci  <= (b3_clear ? {TRI_W{1'b0}} : acc_ci) + {{EXT_W{b3_ci_w[TERM_W-1]}}, b3_ci_w};
    acc_e1  <= (b3_clear ? {TRI_W{1'b0}} : acc_e1) + {{EXT_W{b3_e1_w[TERM_W-1]}}, b3_e1_w};
    acc_e2  <= (b3_clear ? {TRI_W{1'b0}} : acc_e2) + {{EXT_W{b3_e2_w[TERM_W-1]}}, b3_e2_w};
  end

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: triples
  // ---------------------------------------------------------------------------
  // The sum of the two half-subblocks is added in a low half of LO_W bits and
  // a high half one cycle later, because a 40-bit add behind the accumulators
  // left no margin in the full build.
  localparam LO_W = 20;
  localparam HI_W = TRI_W - LO_W;

  function [LO_W:0] add_lo;
    input [LO_W-1:0] left;
    input [LO_W-1:0] right;
    begin
      add_lo = {1'b0, left} + {1'b0, right};
    end
  endfunction

  function [TRI_W-1:0] join_hi;
    input [HI_W-1:0] left;
    input [HI_W-1:0] right;
    input [LO_W:0] lo;
    begin
      join_hi = {left + right + {{(HI_W - 1) {1'b0}}, lo[LO_W]}, lo[LO_W-1:0]};
    end
  endfunction

  reg signed [ TRI_W-1:0] prev_cr;
  reg signed [ TRI_W-1:0] prev_ci;
  reg signed [ TRI_W-1:0] prev_e1;
  reg signed [ TRI_W-1:0] prev_e2;

  reg                     b5_emit;
  reg        [SIDE_W-1:0] b5_side;
  reg        [    LO_W:0] b5_lo_cr;
  reg        [    LO_W:0] b5_lo_ci;
  reg        [    LO_W:0] b5_lo_e1;
  reg        [    LO_W:0] b5_lo_e2;
  reg        [  HI_W-1:0] b5_prev_cr;
  reg        [  HI_W-1:0] b5_prev_ci;
  reg        [  HI_W-1:0] b5_prev_e1;
  reg        [  HI_W-1:0] b5_prev_e2;
  reg        [  HI_W-1:0] b5_acc_cr;
  reg        [  HI_W-1:0] b5_acc_ci;
  reg        [  HI_W-1:0] b5_acc_e1;
  reg        [  HI_W-1:0] b5_acc_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b5_emit   <= 1'b0;
      tri_valid <= 1'b0;
    end else begin
      b5_emit   <= b4_emit;
      tri_valid <= b5_emit;
    end
  end

  always @(posedge clk) begin
    if (b4_half_end) begin
      prev_cr <= acc_cr;
      prev_ci <= acc_ci;
      prev_e1 <= acc_e1;
      prev_e2 <= acc_e2;
    end
    if (b4_emit) begin
      b5_lo_cr   <= add_lo(prev_cr[LO_W-1:0], acc_cr[LO_W-1:0]);
      b5_lo_ci   <= add_lo(prev_ci[LO_W-1:0], acc_ci[LO_W-1:0]);
      b5_lo_e1   <= add_lo(prev_e1[LO_W-1:0], acc_e1[LO_W-1:0]);
      b5_lo_e2   <= add_lo(prev_e2[LO_W-1:0], acc_e2[LO_W-1:0]);
      b5_prev_cr <= prev_cr[TRI_W-1:LO_W];
      b5_prev_ci <= prev_ci[TRI_W-1:LO_W];
      b5_prev_e1 <= prev_e1[TRI_W-1:LO_W];
      b5_prev_e2 <= prev_e2[TRI_W-1:LO_W];
      b5_acc_cr  <= acc_cr[TRI_W-1:LO_W];
      b5_acc_ci  <= acc_ci[TRI_W-1:LO_W];
      b5_acc_e1  <= acc_e1[TRI_W-1:LO_W];
      b5_acc_e2  <= acc_e2[TRI_W-1:LO_W];
      b5_side    <= b4_side;
    end
    if (b5_emit) begin
      tri_cr <= join_hi(b5_prev_cr, b5_acc_cr, b5_lo_cr);
      tri_ci <= join_hi(b5_prev_ci, b5_acc_ci, b5_lo_ci);
      tri_p1 <= join_hi(b5_prev_e1, b5_acc_e1, b5_lo_e1);
      tri_p2 <= join_hi(b5_prev_e2, b5_acc_e2, b5_lo_e2);
      {tri_first, tri_last, tri_pos, tri_off} <= b5_side;
    end
  end

endmodule
