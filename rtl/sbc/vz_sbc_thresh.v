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

    // region constants
    input wire [15:0] ctx_thresh,
    input wire [15:0] ctx_guard,
    input wire        ctx_rel,
    input wire [15:0] ctx_ref_den,
    input wire        ctx_ref_den_zero,
    input wire [31:0] ctx_thr_k,
    input wire [11:0] ctx_thr_c,
    input wire        ctx_thr_zero,
    input wire [31:0] ctx_guard_k,
    input wire [11:0] ctx_guard_c,
    input wire        ctx_guard_zero,

    output reg               t6_valid,
    output reg  [SIDE_W-1:0] t6_side,
    output reg               t6_zero,
    output reg  [      15:0] t6_num_man,
    output reg  [      15:0] t6_den_man,
    output reg  [       5:0] t6_num_len,
    output reg  [       5:0] t6_den_len,
    output wire              t6_above,
    output wire              t6_near
);

  localparam MAN_W = 16;
  localparam EXP_W = 5;
  localparam NUM_W = 32;
  localparam DEN_W = 30;
  localparam BLEN_W = 6;
  localparam FX_W = 12;
  localparam PROD_W = 2 * MAN_W;
  localparam WIN_W = PROD_W + 2;
  localparam QHI_W = PROD_W + 1;

  localparam signed [FX_W-1:0] WIN_LO = 12'sd15;
  localparam signed [FX_W-1:0] WIN_HI = 12'sd17;

  function [BLEN_W-1:0] bit_length;
    input [NUM_W-1:0] value;
    integer b;
    begin
      bit_length = {BLEN_W{1'b0}};
      for (b = 0; b < NUM_W; b = b + 1) if (value[b]) bit_length = b[BLEN_W-1:0] + 1'b1;
    end
  endfunction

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
  reg [ NUM_W-1:0] t2_num;
  reg [ DEN_W-1:0] t2_den;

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
  // T3: threshold products and bit lengths
  // ===========================================================================
  reg              t3_valid;
  reg [SIDE_W-1:0] t3_side;
  reg [ NUM_W-1:0] t3_num;
  reg [ DEN_W-1:0] t3_den;
  reg              t3_den_zero;
  reg [ DEN_W-1:0] t3_thr_hi;
  reg [PROD_W-1:0] t3_thr_lo;
  reg [ DEN_W-1:0] t3_guard_hi;
  reg [PROD_W-1:0] t3_guard_lo;
  reg [BLEN_W-1:0] t3_num_len;
  reg [BLEN_W-1:0] t3_den_len;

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
    t3_guard_hi <= ctx_guard * t2_den[DEN_W-1:MAN_W];
    t3_guard_lo <= ctx_guard * t2_den[MAN_W-1:0];
    t3_num_len  <= bit_length(t2_num);
    t3_den_len  <= bit_length({{(NUM_W - DEN_W) {1'b0}}, t2_den});
  end

  // ===========================================================================
  // T4: threshold sums and leading-one mantissas
  // ===========================================================================
  // num·2^16 >= thr_hi·2^16 + thr_lo is tested as num >= thr_hi + thr_lo[31:16]
  // plus one when thr_lo has low bits set, which keeps the adder narrow.
  function [NUM_W-1:0] level_sum;
    input [DEN_W-1:0] hi;
    input [PROD_W-1:0] lo;
    begin
      level_sum = {{(NUM_W - DEN_W) {1'b0}}, hi} + {{(NUM_W - MAN_W) {1'b0}}, lo[PROD_W-1:MAN_W]} +
          {{(NUM_W - 1) {1'b0}}, (lo[MAN_W-1:0] != {MAN_W{1'b0}})};
    end
  endfunction

  reg               t4_valid;
  reg  [SIDE_W-1:0] t4_side;
  reg  [ NUM_W-1:0] t4_num;
  reg               t4_den_zero;
  reg               t4_zero;
  reg  [ NUM_W-1:0] t4_thr;
  reg  [ NUM_W-1:0] t4_guard;
  reg  [ MAN_W-1:0] t4_num_man;
  reg  [ MAN_W-1:0] t4_den_man;
  reg  [BLEN_W-1:0] t4_num_len;
  reg  [BLEN_W-1:0] t4_den_len;

  // only the top sixteen bits form the mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NUM_W-1:0] num_shift;
  wire [ NUM_W-1:0] den_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign num_shift = t3_num << (NUM_W[BLEN_W-1:0] - t3_num_len);
  assign den_shift = {{(NUM_W - DEN_W) {1'b0}}, t3_den} << (NUM_W[BLEN_W-1:0] - t3_den_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t4_valid <= 1'b0;
    else t4_valid <= t3_valid;
  end

  always @(posedge clk) begin
    t4_side     <= t3_side;
    t4_num      <= t3_num;
    t4_den_zero <= t3_den_zero;
    t4_zero     <= t3_den_zero || (t3_num == {NUM_W{1'b0}});
    t4_thr      <= level_sum(t3_thr_hi, t3_thr_lo);
    t4_guard    <= level_sum(t3_guard_hi, t3_guard_lo);
    t4_num_man  <= num_shift[NUM_W-1-:MAN_W];
    t4_den_man  <= den_shift[NUM_W-1-:MAN_W];
    t4_num_len  <= t3_num_len;
    t4_den_len  <= t3_den_len;
  end

  // ===========================================================================
  // T5: absolute tests, relative cross products
  // ===========================================================================
  // The relative test num'·2^16·Dr >= T·Nr·den' is taken as P·2^F >= Q with
  // P = m_num·m_Dr and Q = k·m_den, where k is T·m_Nr shifted to a leading one
  // and F holds every exponent. P lies in [2^30, 2^32) and Q in [2^46, 2^48),
  // so only F = 15 to 17 needs the products compared.
  reg                      t5_valid;
  reg         [SIDE_W-1:0] t5_side;
  reg                      t5_den_zero;
  reg                      t5_left_zero;
  reg                      t5_zero;
  reg                      t5_abs_above;
  reg                      t5_abs_near;
  reg         [PROD_W-1:0] t5_cross;
  reg         [PROD_W-1:0] t5_thr_hi;
  reg         [PROD_W-1:0] t5_thr_lo;
  reg         [PROD_W-1:0] t5_guard_hi;
  reg         [PROD_W-1:0] t5_guard_lo;
  reg signed  [  FX_W-1:0] t5_thr_f;
  reg signed  [  FX_W-1:0] t5_guard_f;
  reg         [ MAN_W-1:0] t5_num_man;
  reg         [ MAN_W-1:0] t5_den_man;
  reg         [BLEN_W-1:0] t5_num_len;
  reg         [BLEN_W-1:0] t5_den_len;

  wire signed [  FX_W-1:0] len_diff;

  assign len_diff = $signed(
      {{(FX_W - BLEN_W) {1'b0}}, t4_num_len}
  ) - $signed(
      {{(FX_W - BLEN_W) {1'b0}}, t4_den_len}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t5_valid <= 1'b0;
    else t5_valid <= t4_valid;
  end

  always @(posedge clk) begin
    t5_side      <= t4_side;
    t5_den_zero  <= t4_den_zero;
    t5_left_zero <= (t4_num_len == {BLEN_W{1'b0}}) || ctx_ref_den_zero;
    t5_zero      <= t4_zero;
    t5_abs_above <= !t4_den_zero && (t4_num >= t4_thr);
    t5_abs_near  <= !t4_den_zero && (t4_num >= t4_guard);
    t5_cross     <= t4_num_man * ctx_ref_den;
    t5_thr_hi    <= t4_den_man * ctx_thr_k[PROD_W-1:MAN_W];
    t5_thr_lo    <= t4_den_man * ctx_thr_k[MAN_W-1:0];
    t5_guard_hi  <= t4_den_man * ctx_guard_k[PROD_W-1:MAN_W];
    t5_guard_lo  <= t4_den_man * ctx_guard_k[MAN_W-1:0];
    t5_thr_f     <= $signed(ctx_thr_c) + len_diff;
    t5_guard_f   <= $signed(ctx_guard_c) + len_diff;
    t5_num_man   <= t4_num_man;
    t5_den_man   <= t4_den_man;
    t5_num_len   <= t4_num_len;
    t5_den_len   <= t4_den_len;
  end

  // ===========================================================================
  // T6: Q and the aligned P
  // ===========================================================================
  // Q[47:15] is formed with one 32-bit add, and Q[14:0] only counts as nonzero.
  // P is shifted by F - 15 so that P·2^F >= Q reads {P', 1} > {Q[47:15], q}.
  function [QHI_W-1:0] q_high;
    input [PROD_W-1:0] hi;
    input [PROD_W-1:0] lo;
    reg [PROD_W-1:0] top;
    begin
      top    = hi + {{MAN_W{1'b0}}, lo[PROD_W-1:MAN_W]};
      q_high = {top, lo[MAN_W-1]};
    end
  endfunction

  function [WIN_W-1:0] p_align;
    input [PROD_W-1:0] prod;
    input signed [FX_W-1:0] f;
    begin
      case (f)
        WIN_LO:  p_align = {2'b00, prod};
        WIN_HI:  p_align = {prod, 2'b00};
        default: p_align = {1'b0, prod, 1'b0};
      endcase
    end
  endfunction

  reg             t6_den_zero;
  reg             t6_left_zero;
  reg             t6_abs_above;
  reg             t6_abs_near;
  reg             t6_thr_win;
  reg             t6_thr_pass;
  reg [WIN_W-1:0] t6_thr_p;
  reg [QHI_W-1:0] t6_thr_q;
  reg             t6_thr_rest;
  reg             t6_guard_win;
  reg             t6_guard_pass;
  reg [WIN_W-1:0] t6_guard_p;
  reg [QHI_W-1:0] t6_guard_q;
  reg             t6_guard_rest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t6_valid <= 1'b0;
    else t6_valid <= t5_valid;
  end

  always @(posedge clk) begin
    t6_side       <= t5_side;
    t6_zero       <= t5_zero;
    t6_den_zero   <= t5_den_zero;
    t6_left_zero  <= t5_left_zero;
    t6_abs_above  <= t5_abs_above;
    t6_abs_near   <= t5_abs_near;
    t6_thr_win    <= (t5_thr_f >= WIN_LO) && (t5_thr_f <= WIN_HI);
    t6_thr_pass   <= (t5_thr_f > WIN_HI);
    t6_thr_p      <= p_align(t5_cross, t5_thr_f);
    t6_thr_q      <= q_high(t5_thr_hi, t5_thr_lo);
    t6_thr_rest   <= (t5_thr_lo[MAN_W-2:0] != {(MAN_W - 1) {1'b0}});
    t6_guard_win  <= (t5_guard_f >= WIN_LO) && (t5_guard_f <= WIN_HI);
    t6_guard_pass <= (t5_guard_f > WIN_HI);
    t6_guard_p    <= p_align(t5_cross, t5_guard_f);
    t6_guard_q    <= q_high(t5_guard_hi, t5_guard_lo);
    t6_guard_rest <= (t5_guard_lo[MAN_W-2:0] != {(MAN_W - 1) {1'b0}});
    t6_num_man    <= t5_num_man;
    t6_den_man    <= t5_den_man;
    t6_num_len    <= t5_num_len;
    t6_den_len    <= t5_den_len;
  end

  // ===========================================================================
  // Threshold and guard tests
  // ===========================================================================
  // A zero level passes every value with den > 0. Otherwise a zero num or Dr
  // fails, and the products decide inside the window.
  wire thr_rel;
  wire guard_rel;

  assign thr_rel = !t6_den_zero && (ctx_thr_zero || (!t6_left_zero && (t6_thr_pass ||
      (t6_thr_win && ({t6_thr_p, 1'b1} > {1'b0, t6_thr_q, t6_thr_rest})))));
  assign guard_rel = !t6_den_zero && (ctx_guard_zero || (!t6_left_zero && (t6_guard_pass ||
      (t6_guard_win && ({t6_guard_p, 1'b1} > {1'b0, t6_guard_q, t6_guard_rest})))));

  assign t6_above = ctx_rel ? thr_rel : t6_abs_above;
  assign t6_near = ctx_rel ? guard_rel : t6_abs_near;

endmodule
