// =============================================================================
// vz_sbc_norm.v : shared-exponent mantissa normalizer
// =============================================================================

module vz_sbc_norm #(
    parameter IN_W  = 40,
    parameter OUT_W = 16,
    parameter EXP_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [ IN_W-1:0] in_a,
    input  wire [ IN_W-1:0] in_b,
    input  wire [ IN_W-1:0] in_c,
    input  wire [ IN_W-1:0] in_d,
    output reg              out_valid,
    output reg  [OUT_W-1:0] out_a,
    output reg  [OUT_W-1:0] out_b,
    output reg  [OUT_W-1:0] out_c,
    output reg  [OUT_W-1:0] out_d,
    output reg  [EXP_W-1:0] out_exp
);

  localparam MAG_W = IN_W - 1;

  // ---------------------------------------------------------------------------
  // Stage 1: highest bit that differs from the sign
  // ---------------------------------------------------------------------------
  wire [MAG_W-1:0] mag_a;
  wire [MAG_W-1:0] mag_b;
  wire [MAG_W-1:0] mag_c;
  wire [MAG_W-1:0] mag_d;
  wire [MAG_W-1:0] mag_any;

  assign mag_a   = in_a[MAG_W-1:0] ^ {MAG_W{in_a[IN_W-1]}};
  assign mag_b   = in_b[MAG_W-1:0] ^ {MAG_W{in_b[IN_W-1]}};
  assign mag_c   = in_c[MAG_W-1:0] ^ {MAG_W{in_c[IN_W-1]}};
  assign mag_d   = in_d[MAG_W-1:0] ^ {MAG_W{in_d[IN_W-1]}};
  assign mag_any = mag_a | mag_b | mag_c | mag_d;

  localparam [EXP_W-1:0] EXP_BIAS = OUT_W - 2;

  reg [EXP_W-1:0] exp_next;
  integer k;

  always @(*) begin
    exp_next = {EXP_W{1'b0}};
    for (k = OUT_W - 1; k < MAG_W; k = k + 1) begin
      if (mag_any[k]) exp_next = k[EXP_W-1:0] - EXP_BIAS;
    end
  end

  reg             s1_valid;
  reg [ IN_W-1:0] s1_a;
  reg [ IN_W-1:0] s1_b;
  reg [ IN_W-1:0] s1_c;
  reg [ IN_W-1:0] s1_d;
  reg [EXP_W-1:0] s1_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    s1_a   <= in_a;
    s1_b   <= in_b;
    s1_c   <= in_c;
    s1_d   <= in_d;
    s1_exp <= exp_next;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: arithmetic shift
  // ---------------------------------------------------------------------------
  // the exponent guarantees that the bits above OUT_W repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IN_W-1:0] shift_a;
  wire signed [IN_W-1:0] shift_b;
  wire signed [IN_W-1:0] shift_c;
  wire signed [IN_W-1:0] shift_d;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift_a = $signed(s1_a) >>> s1_exp;
  assign shift_b = $signed(s1_b) >>> s1_exp;
  assign shift_c = $signed(s1_c) >>> s1_exp;
  assign shift_d = $signed(s1_d) >>> s1_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s1_valid;
  end

  always @(posedge clk) begin
    out_a   <= shift_a[OUT_W-1:0];
    out_b   <= shift_b[OUT_W-1:0];
    out_c   <= shift_c[OUT_W-1:0];
    out_d   <= shift_d[OUT_W-1:0];
    out_exp <= s1_exp;
  end

endmodule
