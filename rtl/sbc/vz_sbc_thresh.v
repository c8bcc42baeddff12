// =============================================================================
// vz_sbc_thresh.v : correlation energy against the threshold product
// =============================================================================

module vz_sbc_thresh #(
    parameter IN_W   = 44,
    parameter SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire              in_valid,
    input wire [  IN_W-1:0] in_cr,
    input wire [  IN_W-1:0] in_ci,
    input wire [  IN_W-1:0] in_p1,
    input wire [  IN_W-1:0] in_p2,
    input wire [SIDE_W-1:0] in_side,

    input wire [15:0] ctx_thresh,

    output reg [31:0] t2_num,
    output reg [29:0] t2_den,
    output reg [31:0] t3_num,
    output reg [29:0] t3_den,

    output reg               t4_valid,
    output reg  [SIDE_W-1:0] t4_side,
    output reg  [      31:0] t4_num,
    output reg               t4_den_zero,
    output wire              t4_above
);

  localparam MAN_W = 16;
  localparam EXP_W = 5;
  localparam NUM_W = 32;
  localparam DEN_W = 30;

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
      .IN_W (IN_W),
      .OUT_W(MAN_W),
      .EXP_W(EXP_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (in_cr),
      .in_b     (in_ci),
      .in_c     (in_p1),
      .in_d     (in_p2),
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
    n_side_early <= in_side;
    n_side       <= n_side_early;
  end

  // ===========================================================================
  // T1: squares and energy product
  // ===========================================================================
  reg                      t1_valid;
  reg        [ SIDE_W-1:0] t1_side;
  reg signed [2*MAN_W-1:0] t1_crcr;
  reg signed [2*MAN_W-1:0] t1_cici;
  // the top two bits of P1·P2 are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [2*MAN_W-1:0] t1_p1p2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t1_valid <= 1'b0;
    else t1_valid <= n_valid;
  end

  always @(posedge clk) begin
    t1_side <= n_side;
    t1_crcr <= $signed(n_cr) * $signed(n_cr);
    t1_cici <= $signed(n_ci) * $signed(n_ci);
    t1_p1p2 <= $signed(n_p1) * $signed(n_p2);
  end

  // ===========================================================================
  // T2: numerator and denominator
  // ===========================================================================
  // Energies are sums of squares, so the product is never negative and below
  // 2^30; the top bits are dropped.
  reg              t2_valid;
  reg [SIDE_W-1:0] t2_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t2_valid <= 1'b0;
    else t2_valid <= t1_valid;
  end

  always @(posedge clk) begin
    t2_side <= t1_side;
    t2_num  <= t1_crcr + t1_cici;
    t2_den  <= t1_p1p2[DEN_W-1:0];
  end

  // ===========================================================================
  // T3: threshold products
  // ===========================================================================
  reg               t3_valid;
  reg [ SIDE_W-1:0] t3_side;
  reg               t3_den_zero;
  reg [  DEN_W-1:0] t3_thr_hi;
  reg [2*MAN_W-1:0] t3_thr_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t3_valid <= 1'b0;
    else t3_valid <= t2_valid;
  end

  always @(posedge clk) begin
    t3_side     <= t2_side;
    t3_num      <= t2_num;
    t3_den      <= t2_den;
    t3_den_zero <= (t2_den == {DEN_W{1'b0}});
    t3_thr_hi   <= ctx_thresh * t2_den[DEN_W-1:MAN_W];
    t3_thr_lo   <= ctx_thresh * t2_den[MAN_W-1:0];
  end

  // ===========================================================================
  // T4: threshold sum
  // ===========================================================================
  // num·2^16 >= thr_hi·2^16 + thr_lo is tested as num >= thr_hi + thr_lo[31:16]
  // plus one when thr_lo has low bits set, which keeps the adder narrow.
  reg [NUM_W-1:0] t4_thr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t4_valid <= 1'b0;
    else t4_valid <= t3_valid;
  end

  always @(posedge clk) begin
    t4_side <= t3_side;
    t4_num <= t3_num;
    t4_den_zero <= t3_den_zero;
    t4_thr      <= {{(NUM_W-DEN_W){1'b0}}, t3_thr_hi} +
                   {{(NUM_W-MAN_W){1'b0}}, t3_thr_lo[2*MAN_W-1:MAN_W]} +
                   {{(NUM_W-1){1'b0}}, (t3_thr_lo[MAN_W-1:0] != {MAN_W{1'b0}})};
  end

  // ===========================================================================
  // Threshold test
  // ===========================================================================
  assign t4_above = !t4_den_zero && (t4_num >= t4_thr);

endmodule
