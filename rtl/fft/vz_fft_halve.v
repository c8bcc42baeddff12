// =============================================================================
// vz_fft_halve.v : halve with rounding and saturate
// =============================================================================

module vz_fft_halve #(
  parameter DATA_W = 18
) (
  input  wire [DATA_W:0]   raw,
  output wire [DATA_W-1:0] result,
  output wire              overflow
);

  localparam [DATA_W-1:0] MAX_POS = {1'b0, {(DATA_W-1){1'b1}}};
  localparam [DATA_W-1:0] MAX_NEG = {1'b1, {(DATA_W-1){1'b0}}};

  // Bit 0 of the rounded sum is shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W+1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W:0]   half;

  // round half up
  assign rounded = {raw[DATA_W], raw} + {{(DATA_W+1){1'b0}}, 1'b1};
  assign half    = rounded[DATA_W+1:1];

  // saturate
  assign overflow = half[DATA_W] != half[DATA_W-1];
  assign result   = !overflow    ? half[DATA_W-1:0] :
                    half[DATA_W] ? MAX_NEG          :
                                   MAX_POS;

endmodule
