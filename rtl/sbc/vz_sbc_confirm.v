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
  // G1 to G4: threshold test of the guarded sum
  // ===========================================================================
  wire              t4_valid;
  wire [SIDE_W-1:0] t4_side;
  wire              t4_above;

  vz_sbc_thresh #(
      .IN_W  (GUARD_W),
      .SIDE_W(SIDE_W)
  ) u_thresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (g0_valid),
      .in_cr      (g0_cr),
      .in_ci      (g0_ci),
      .in_p1      (g0_p1),
      .in_p2      (g0_p2),
      .in_side    (g0_side),
      .ctx_thresh (ctx_thresh),
      /* verilator lint_off PINCONNECTEMPTY */
      .t2_num     (),
      .t2_den     (),
      .t3_num     (),
      .t3_den     (),
      .t4_num     (),
      .t4_den_zero(),
      /* verilator lint_on PINCONNECTEMPTY */
      .t4_valid   (t4_valid),
      .t4_side    (t4_side),
      .t4_above   (t4_above)
  );

  // ===========================================================================
  // G5: threshold test
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirm_valid <= 1'b0;
    else confirm_valid <= t4_valid;
  end

  always @(posedge clk) begin
    confirm_first <= t4_side[SIDE_W-1];
    confirm_last  <= t4_side[SIDE_W-2];
    confirm_pass  <= t4_side[SIDE_W-3] && t4_above;
    confirm_off   <= t4_side[OFFSET_W-1:0];
  end

endmodule
