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

    input wire [15:0] ctx_thresh,

    output reg                    confirm_valid,
    output reg                    confirm_first,
    output reg                    confirm_last,
    output reg                    confirm_pass,
    output reg [`VZ_OFFSET_W-1:0] confirm_off
);

  localparam OFFSET_W = `VZ_OFFSET_W;
  localparam SUM_W = 44;
  localparam PAIR_W = SUM_W + 1;
  localparam GUARD_W = SUM_W + 2;
  localparam MAN_W = 16;
  localparam EXP_W = 5;
  localparam NUM_W = 32;
  localparam DEN_W = 30;
  localparam SIDE_W = 3 + OFFSET_W;

  function [PAIR_W-1:0] to_pair;
    input [SUM_W-1:0] value;
    begin
      to_pair = {value[SUM_W-1], value};
    end
  endfunction

  function [GUARD_W-1:0] to_guard;
    input [PAIR_W-1:0] value;
    begin
      to_guard = {value[PAIR_W-1], value};
    end
  endfunction

  // ===========================================================================
  // Previous positions
  // ===========================================================================
  // pair holds S'(j-1) + S(j) for j = p - 1, formed when p - 1 arrived, so
  // the guarded sum of p - 1 needs one add when p arrives.
  reg  [   SUM_W-1:0] prev_cr;
  reg  [   SUM_W-1:0] prev_ci;
  reg  [   SUM_W-1:0] prev_p1;
  reg  [   SUM_W-1:0] prev_p2;
  reg                 prev_near;
  reg                 prev_above;
  reg  [OFFSET_W-1:0] prev_off;
  reg  [  PAIR_W-1:0] pair_cr;
  reg  [  PAIR_W-1:0] pair_ci;
  reg  [  PAIR_W-1:0] pair_p1;
  reg  [  PAIR_W-1:0] pair_p2;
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
    if (!rst_n) seen <= 2'd0;
    else if (pos_valid) seen <= pos_first ? 2'd1 : (seen == 2'd2) ? 2'd2 : seen + 1'b1;
  end

  always @(posedge clk) begin
    if (pos_valid) begin
      prev_cr    <= pos_cr;
      prev_ci    <= pos_ci;
      prev_p1    <= pos_p1;
      prev_p2    <= pos_p2;
      prev_near  <= pos_near;
      prev_above <= pos_above;
      prev_off   <= pos_off;
      pair_cr    <= to_pair(left_cr) + to_pair(pos_cr);
      pair_ci    <= to_pair(left_ci) + to_pair(pos_ci);
      pair_p1    <= to_pair(left_p1) + to_pair(pos_p1);
      pair_p2    <= to_pair(left_p2) + to_pair(pos_p2);
    end
  end

  // ===========================================================================
  // G0: guarded sum of the previous position
  // ===========================================================================
  reg               g0_valid;
  reg [ SIDE_W-1:0] g0_side;
  reg [GUARD_W-1:0] g0_cr;
  reg [GUARD_W-1:0] g0_ci;
  reg [GUARD_W-1:0] g0_p1;
  reg [GUARD_W-1:0] g0_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g0_valid <= 1'b0;
    else g0_valid <= pos_valid;
  end

  always @(posedge clk) begin
    g0_side <= {pos_first, pos_last, check, prev_off};
    g0_cr   <= to_guard(pair_cr) + to_guard(to_pair(right_cr));
    g0_ci   <= to_guard(pair_ci) + to_guard(to_pair(right_ci));
    g0_p1   <= to_guard(pair_p1) + to_guard(to_pair(right_p1));
    g0_p2   <= to_guard(pair_p2) + to_guard(to_pair(right_p2));
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================
  wire              n_valid;
  wire [ MAN_W-1:0] n_cr;
  wire [ MAN_W-1:0] n_ci;
  wire [ MAN_W-1:0] n_p1;
  wire [ MAN_W-1:0] n_p2;
  reg  [SIDE_W-1:0] n_side_early;
  reg  [SIDE_W-1:0] n_side;

  vz_sbc_norm #(
      .IN_W (GUARD_W),
      .OUT_W(MAN_W),
      .EXP_W(EXP_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (g0_valid),
      .in_a     (g0_cr),
      .in_b     (g0_ci),
      .in_c     (g0_p1),
      .in_d     (g0_p2),
      .out_valid(n_valid),
      .out_a    (n_cr),
      .out_b    (n_ci),
      .out_c    (n_p1),
      .out_d    (n_p2),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_exp  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk) begin
    n_side_early <= g0_side;
    n_side       <= n_side_early;
  end

  // ===========================================================================
  // G1: squares and energy product
  // ===========================================================================
  reg                      g1_valid;
  reg        [ SIDE_W-1:0] g1_side;
  reg signed [2*MAN_W-1:0] g1_crcr;
  reg signed [2*MAN_W-1:0] g1_cici;
  // the top two bits of P1·P2 are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*MAN_W-1:0] g1_p1p2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g1_valid <= 1'b0;
    else g1_valid <= n_valid;
  end

  always @(posedge clk) begin
    g1_side <= n_side;
    g1_crcr <= $signed(n_cr) * $signed(n_cr);
    g1_cici <= $signed(n_ci) * $signed(n_ci);
    g1_p1p2 <= $signed(n_p1) * $signed(n_p2);
  end

  // ===========================================================================
  // G2: numerator and denominator
  // ===========================================================================
  reg              g2_valid;
  reg [SIDE_W-1:0] g2_side;
  reg [ NUM_W-1:0] g2_num;
  reg [ DEN_W-1:0] g2_den;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g2_valid <= 1'b0;
    else g2_valid <= g1_valid;
  end

  always @(posedge clk) begin
    g2_side <= g1_side;
    g2_num  <= g1_crcr + g1_cici;
    g2_den  <= g1_p1p2[DEN_W-1:0];
  end

  // ===========================================================================
  // G3: threshold products
  // ===========================================================================
  reg               g3_valid;
  reg [ SIDE_W-1:0] g3_side;
  reg [  NUM_W-1:0] g3_num;
  reg               g3_den_zero;
  reg [  DEN_W-1:0] g3_thr_hi;
  reg [2*MAN_W-1:0] g3_thr_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g3_valid <= 1'b0;
    else g3_valid <= g2_valid;
  end

  always @(posedge clk) begin
    g3_side     <= g2_side;
    g3_num      <= g2_num;
    g3_den_zero <= (g2_den == {DEN_W{1'b0}});
    g3_thr_hi   <= ctx_thresh * g2_den[DEN_W-1:MAN_W];
    g3_thr_lo   <= ctx_thresh * g2_den[MAN_W-1:0];
  end

  // ===========================================================================
  // G4: threshold sum
  // ===========================================================================
  reg              g4_valid;
  reg [SIDE_W-1:0] g4_side;
  reg [ NUM_W-1:0] g4_num;
  reg              g4_den_zero;
  reg [ NUM_W-1:0] g4_thr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g4_valid <= 1'b0;
    else g4_valid <= g3_valid;
  end

  always @(posedge clk) begin
    g4_side <= g3_side;
    g4_num <= g3_num;
    g4_den_zero <= g3_den_zero;
    g4_thr      <= {{(NUM_W-DEN_W){1'b0}}, g3_thr_hi} +
                   {{(NUM_W-MAN_W){1'b0}}, g3_thr_lo[2*MAN_W-1:MAN_W]} +
                   {{(NUM_W-1){1'b0}}, (g3_thr_lo[MAN_W-1:0] != {MAN_W{1'b0}})};
  end

  // ===========================================================================
  // G5: threshold test
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_valid <= 1'b0;
    else confirm_valid <= g4_valid;
  end

  always @(posedge clk) begin
    confirm_first <= g4_side[SIDE_W-1];
    confirm_last  <= g4_side[SIDE_W-2];
    confirm_pass  <= g4_side[SIDE_W-3] && !g4_den_zero && (g4_num >= g4_thr);
    confirm_off   <= g4_side[OFFSET_W-1:0];
  end

endmodule
