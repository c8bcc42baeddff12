// =============================================================================
// vz_sbc_ref.v : plateau reference and region threshold constants
// =============================================================================

module vz_sbc_ref (
    input wire clk,
    input wire rst_n,

    input wire seq_lock,

    input wire        acq_ref_valid,
    input wire [15:0] acq_ref_num,
    input wire [ 7:0] acq_ref_num_exp,
    input wire [15:0] acq_ref_den,
    input wire [ 7:0] acq_ref_den_exp,

    input wire        ctx_start,
    input wire        ctx_mode,
    input wire [15:0] ctx_thresh,

    output wire [15:0] rgn_guard,
    output reg         rgn_rel,
    output reg         rgn_floor,
    output reg  [15:0] rgn_ref_den,
    output reg         rgn_ref_den_zero,
    output reg  [31:0] rgn_thr_k,
    output reg  [11:0] rgn_thr_c,
    output reg         rgn_thr_zero,
    output reg  [31:0] rgn_guard_k,
    output reg  [11:0] rgn_guard_c,
    output reg         rgn_guard_zero,

    output wire ref_valid
);

  localparam MAN_W = 16;
  localparam EXP_W = 8;
  localparam MLEN_W = 5;
  localparam PLEN_W = 6;
  localparam PROD_W = 2 * MAN_W;
  localparam FX_W = 12;

  localparam signed [FX_W-1:0] EXP_BASE = 12'sd16;
  localparam signed [FX_W-1:0] FLOOR_SHIFT = 12'sd2;

  function [MLEN_W-1:0] man_length;
    input [MAN_W-1:0] value;
    integer b;
    begin
      man_length = {MLEN_W{1'b0}};
      for (b = 0; b < MAN_W; b = b + 1) if (value[b]) man_length = b[MLEN_W-1:0] + 1'b1;
    end
  endfunction

  function [PLEN_W-1:0] prod_length;
    input [PROD_W-1:0] value;
    integer b;
    begin
      prod_length = {PLEN_W{1'b0}};
      for (b = 0; b < PROD_W; b = b + 1) if (value[b]) prod_length = b[PLEN_W-1:0] + 1'b1;
    end
  endfunction

  function signed [FX_W-1:0] widen;
    input [EXP_W-1:0] value;
    begin
      widen = {{(FX_W - EXP_W) {value[EXP_W-1]}}, value};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference intake
  // ---------------------------------------------------------------------------
  // Mantissas are brought to a leading one at bit 15 with the exponent moved
  // to match, so that the tests below hold for any pair of the same value.
  // A strobe in the cycle of the fall of seq_lock is the newer information
  // and is kept.
  reg               lock_q;
  reg               held;
  reg  [ MAN_W-1:0] ref_num;
  reg  [ MAN_W-1:0] ref_den;
  reg  [  FX_W-1:0] ref_num_exp;
  reg  [  FX_W-1:0] ref_den_exp;

  wire              lock_fall;
  wire [MLEN_W-1:0] num_shift;
  wire [MLEN_W-1:0] den_shift;

  assign lock_fall = lock_q && !seq_lock;
  assign num_shift = MAN_W[MLEN_W-1:0] - man_length(acq_ref_num);
  assign den_shift = MAN_W[MLEN_W-1:0] - man_length(acq_ref_den);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      held   <= 1'b0;
    end else begin
      lock_q <= seq_lock;
      if (acq_ref_valid) held <= 1'b1;
      else if (lock_fall) held <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (acq_ref_valid) begin
      ref_num     <= acq_ref_num << num_shift;
      ref_den     <= acq_ref_den << den_shift;
      ref_num_exp <= widen(acq_ref_num_exp) - {{(FX_W - MLEN_W) {1'b0}}, num_shift};
      ref_den_exp <= widen(acq_ref_den_exp) - {{(FX_W - MLEN_W) {1'b0}}, den_shift};
    end
  end

  assign ref_valid = held;

  // ---------------------------------------------------------------------------
  // Region snapshot
  // ---------------------------------------------------------------------------
  // Reference floor 4·Nr < Dr. With leading ones on both sides the exponents
  // decide unless they differ by exactly two.
  wire                   ref_num_zero;
  wire                   ref_den_zero;
  wire signed [FX_W-1:0] floor_dx;
  wire                   ref_floor;

  assign ref_num_zero = (ref_num == {MAN_W{1'b0}});
  assign ref_den_zero = (ref_den == {MAN_W{1'b0}});
  assign floor_dx = $signed(ref_den_exp) - $signed(ref_num_exp) - FLOOR_SHIFT;
  assign ref_floor = !ref_den_zero && (ref_num_zero || (floor_dx > 0) ||
                                       ((floor_dx == 0) && (ref_num < ref_den)));

  reg [MAN_W-1:0] rgn_ref_num;
  reg [ FX_W-1:0] rgn_num_exp;
  reg [ FX_W-1:0] rgn_den_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgn_rel   <= 1'b0;
      rgn_floor <= 1'b0;
    end else if (ctx_start) begin
      rgn_rel   <= ctx_mode && held;
      rgn_floor <= ctx_mode && held && ref_floor;
    end
  end

  always @(posedge clk) begin
    if (ctx_start) begin
      rgn_ref_num      <= ref_num;
      rgn_ref_den      <= ref_den;
      rgn_ref_den_zero <= ref_den_zero;
      rgn_num_exp      <= ref_num_exp;
      rgn_den_exp      <= ref_den_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Region constants
  // ---------------------------------------------------------------------------
  // k = T·m_Nr with its leading one at bit 31, c = 16 + x(Dr) - x(Nr) plus the
  // shift of k. The inputs hold for the whole region, so the three stages
  // settle within four cycles of ctx_start, long before the first position.
  reg  [PROD_W-1:0] thr_prod;
  reg  [PROD_W-1:0] guard_prod;
  reg  [PLEN_W-1:0] thr_len;
  reg  [PLEN_W-1:0] guard_len;
  reg  [PROD_W-1:0] thr_prod_d;
  reg  [PROD_W-1:0] guard_prod_d;

  wire [PLEN_W-1:0] thr_shift;
  wire [PLEN_W-1:0] guard_shift;
  wire [  FX_W-1:0] ref_dx;

  // The guard level 2·T2 - 2^16 is negative below T2 = 2^15, where every
  // position with den > 0 meets it, so it is clamped to zero there.
  assign rgn_guard   = ctx_thresh[MAN_W-1] ? {ctx_thresh[MAN_W-2:0], 1'b0} : {MAN_W{1'b0}};

  assign thr_shift   = PROD_W[PLEN_W-1:0] - thr_len;
  assign guard_shift = PROD_W[PLEN_W-1:0] - guard_len;
  assign ref_dx      = EXP_BASE + $signed(rgn_den_exp) - $signed(rgn_num_exp);

  always @(posedge clk) begin
    thr_prod       <= ctx_thresh * rgn_ref_num;
    guard_prod     <= rgn_guard * rgn_ref_num;
    thr_len        <= prod_length(thr_prod);
    guard_len      <= prod_length(guard_prod);
    thr_prod_d     <= thr_prod;
    guard_prod_d   <= guard_prod;
    rgn_thr_k      <= thr_prod_d << thr_shift;
    rgn_guard_k    <= guard_prod_d << guard_shift;
    rgn_thr_c      <= ref_dx + {{(FX_W - PLEN_W) {1'b0}}, thr_shift};
    rgn_guard_c    <= ref_dx + {{(FX_W - PLEN_W) {1'b0}}, guard_shift};
    rgn_thr_zero   <= (thr_len == {PLEN_W{1'b0}});
    rgn_guard_zero <= (guard_len == {PLEN_W{1'b0}});
  end

endmodule
