// =============================================================================
// vz_demap_lane.v : max-log LLR of one axis bit
// =============================================================================

`include "vz_ports.vh"

module vz_demap_lane #(
  parameter BIT = 0
) (
  input  wire                 clk,

  // stage 7 decision
  input  wire [4:0]           level_s7,
  input  wire [2:0]           bits_s7,

  // shared operands, each aligned to the stage that uses it
  input  wire [21:0]          unit_s8,
  input  wire signed [21:0]   y_s9,
  input  wire [17:0]          gain_s12,
  input  wire [5:0]           shift_s14,
  input  wire [52:0]          above_s14,

  output reg  [4:0]           mag_s16,
  output reg                  gray_s16
);

`include "vz_defs.vh"

  localparam PROD_W  = 26;
  localparam AMAX_W  = 26;
  localparam DIFF_W  = AMAX_W + 1;
  localparam P_W     = 44;
  localparam LIFT    = 9;
  localparam S_W     = P_W + LIFT;
  localparam [4:0] MAG_MAX = 5'd31;

  // ---------------------------------------------------------------------------
  // Opposite level across the nearest boundary of this bit
  // ---------------------------------------------------------------------------
  wire [4:0]        opposite;
  wire [5:0]        mirror_top;
  wire [5:0]        dist_full;
  wire [5:0]        sum_full;
  wire              gray_bit;

  genvar b;
  generate
    for (b = 0; b < 5; b = b + 1) begin : g_opp
      if (b > BIT) begin : g_keep
        assign opposite[b] = level_s7[b];
      end else if (b == BIT) begin : g_flip
        assign opposite[b] = ~level_s7[BIT];
      end else begin : g_fill
        assign opposite[b] = level_s7[BIT];
      end
    end
  endgenerate

  assign mirror_top = (6'd1 << bits_s7) - 6'd1;
  // Both results fit six bits signed, so modulo arithmetic is exact
  assign dist_full  = {1'b0, opposite} - {1'b0, level_s7};
  assign sum_full   = {1'b0, opposite} + {1'b0, level_s7} - mirror_top;

  if (BIT == 4) begin : g_gray_top
    assign gray_bit = level_s7[BIT];
  end else begin : g_gray
    assign gray_bit = level_s7[BIT] ^ level_s7[BIT+1];
  end

  reg signed [5:0]  dist_s8;
  reg signed [5:0]  sum_s8;
  reg               gray_s8;

  always @(posedge clk) begin
    dist_s8 <= dist_full;
    sum_s8  <= sum_full;
    gray_s8 <= gray_bit;
  end

  // ---------------------------------------------------------------------------
  // Distance to the boundary midpoint
  // ---------------------------------------------------------------------------
  reg signed [PROD_W-1:0] mid_s9;
  reg signed [PROD_W-1:0] err_s10;
  reg signed [5:0]        dist_s9;
  reg signed [5:0]        dist_s10;

  always @(posedge clk) begin
    mid_s9   <= $signed({1'b0, unit_s8}) * sum_s8;
    dist_s9  <= dist_s8;
    err_s10  <= mid_s9 - {{(PROD_W-22){y_s9[21]}}, y_s9};
    dist_s10 <= dist_s9;
  end

  // ---------------------------------------------------------------------------
  // Metric difference
  // ---------------------------------------------------------------------------
  // The difference never exceeds 2^25 (1024-QAM, y = -2^17, u = 0), so the
  // product is formed at DIFF_W bits and needs no upper clamp.
  reg signed [DIFF_W-1:0] diff_s11;
  reg [AMAX_W-1:0]        clamp_s12;

  always @(posedge clk) begin
    diff_s11 <= err_s10 * dist_s10;
  end

  // A negative difference cannot occur with a consistent decision; it is
  // taken as zero so that a fault shows as a weak bit, never a strong one.
  always @(posedge clk) begin
    if (diff_s11[DIFF_W-1])
      clamp_s12 <= {AMAX_W{1'b0}};
    else
      clamp_s12 <= diff_s11[AMAX_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Scale, split into two partial products
  // ---------------------------------------------------------------------------
  reg [35:0]    low_s13;
  reg [25:0]    high_s13;
  reg [P_W-1:0] prod_s14;

  always @(posedge clk) begin
    low_s13  <= clamp_s12[17:0] * gain_s12;
    high_s13 <= clamp_s12[AMAX_W-1:18] * gain_s12;
    prod_s14 <= {high_s13, 18'd0} + {8'd0, low_s13};
  end

  // ---------------------------------------------------------------------------
  // Exponent shift
  // ---------------------------------------------------------------------------
  // The product is lifted by LIFT bits so that one right shift of 0 to 48
  // covers P / 2^(15 + g) for every g from -24 to 24. Bit 0 of the shifted
  // value is the rounding bit. Only its six low bits are kept; whether any
  // higher bit is set comes from the lifted product and the shared mask of
  // the bits at or above the shift plus 6.
  wire [S_W-1:0] lifted;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [5:0]     low_s15;
  reg            over_s15;

  assign lifted  = {prod_s14, {LIFT{1'b0}}};
  assign shifted = lifted >> shift_s14;

  always @(posedge clk) begin
    low_s15  <= shifted[5:0];
    over_s15 <= |(lifted & above_s14);
  end

  // ---------------------------------------------------------------------------
  // Round half up and saturate
  // ---------------------------------------------------------------------------
  wire saturate;
  reg  gray_s9;
  reg  gray_s10;
  reg  gray_s11;
  reg  gray_s12;
  reg  gray_s13;
  reg  gray_s14;
  reg  gray_s15;

  assign saturate = over_s15 | (&low_s15);

  always @(posedge clk) begin
    gray_s9  <= gray_s8;
    gray_s10 <= gray_s9;
    gray_s11 <= gray_s10;
    gray_s12 <= gray_s11;
    gray_s13 <= gray_s12;
    gray_s14 <= gray_s13;
    gray_s15 <= gray_s14;
    gray_s16 <= gray_s15;
    mag_s16  <= saturate ? MAG_MAX : low_s15[5:1] + {4'd0, low_s15[0]};
  end

endmodule
