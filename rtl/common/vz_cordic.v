// =============================================================================
// vz_cordic.v : pipelined vectoring and rotation CORDIC
// =============================================================================

module vz_cordic #(
    parameter IN_W    = 18,
    parameter ANGLE_W = 16,
    parameter STAGES  = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire               in_rotate,
    input  wire [   IN_W-1:0] in_x,
    input  wire [   IN_W-1:0] in_y,
    input  wire [ANGLE_W-1:0] in_angle,
    output wire               out_valid,
    output wire [   IN_W-1:0] out_x,
    output wire [   IN_W-1:0] out_y,
    output wire [ANGLE_W-1:0] out_angle
);

  // ---------------------------------------------------------------------------
  // Internal widths
  // ---------------------------------------------------------------------------
  localparam X_GUARD = 3;
  localparam Z_GUARD = 3;
  localparam XW = IN_W + 2 + X_GUARD;
  localparam ZW = ANGLE_W + Z_GUARD;

  // ---------------------------------------------------------------------------
  // Arctangent table
  // ---------------------------------------------------------------------------
  // atan(2^-i) / pi * 2^31, rounded
  function [31:0] atan_q31;
    input integer i;
    begin
      case (i)
        0:       atan_q31 = 32'd536870912;
        1:       atan_q31 = 32'd316933406;
        2:       atan_q31 = 32'd167458907;
        3:       atan_q31 = 32'd85004756;
        4:       atan_q31 = 32'd42667331;
        5:       atan_q31 = 32'd21354465;
        6:       atan_q31 = 32'd10679838;
        7:       atan_q31 = 32'd5340245;
        8:       atan_q31 = 32'd2670163;
        9:       atan_q31 = 32'd1335087;
        10:      atan_q31 = 32'd667544;
        11:      atan_q31 = 32'd333772;
        12:      atan_q31 = 32'd166886;
        13:      atan_q31 = 32'd83443;
        14:      atan_q31 = 32'd41722;
        15:      atan_q31 = 32'd20861;
        16:      atan_q31 = 32'd10430;
        17:      atan_q31 = 32'd5215;
        18:      atan_q31 = 32'd2608;
        19:      atan_q31 = 32'd1304;
        20:      atan_q31 = 32'd652;
        21:      atan_q31 = 32'd326;
        22:      atan_q31 = 32'd163;
        23:      atan_q31 = 32'd81;
        default: atan_q31 = 32'd0;
      endcase
    end
  endfunction

  function [ZW-1:0] atan_z;
    input integer i;
    // only the ZW bits below the rounding point are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [32:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = {1'b0, atan_q31(i)} + (33'd1 << (31 - ZW));
      atan_z  = rounded[32-ZW+:ZW];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  reg                  valid_q   [0:STAGES];
  reg                  rotate_q  [0:STAGES];
  reg signed  [XW-1:0] x_q       [0:STAGES];
  reg signed  [XW-1:0] y_q       [0:STAGES];
  reg         [ZW-1:0] z_q       [0:STAGES];

  // ---------------------------------------------------------------------------
  // Quadrant pre-rotation
  // ---------------------------------------------------------------------------
  // Inputs are folded by pi into the right half plane (vectoring) or to an
  // angle below pi/2 (rotation), which the stages can always reach.
  wire signed [XW-1:0] in_x_ext;
  wire signed [XW-1:0] in_y_ext;
  wire                 pre_flip;
  wire        [ZW-1:0] pre_angle;
  wire        [ZW-1:0] pre_z;

  assign in_x_ext = {{2{in_x[IN_W-1]}}, in_x, {X_GUARD{1'b0}}};
  assign in_y_ext = {{2{in_y[IN_W-1]}}, in_y, {X_GUARD{1'b0}}};
  assign pre_angle = {in_angle, {Z_GUARD{1'b0}}};
  assign pre_flip = in_rotate ? (in_angle[ANGLE_W-1] ^ in_angle[ANGLE_W-2]) : in_x[IN_W-1];
  assign pre_z     = in_rotate ? {pre_angle[ZW-1] ^ pre_flip, pre_angle[ZW-2:0]}
                               : {pre_flip, {(ZW-1){1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q[0] <= 1'b0;
    else valid_q[0] <= in_valid;
  end

  always @(posedge clk) begin
    rotate_q[0] <= in_rotate;
    x_q[0]      <= pre_flip ? -in_x_ext : in_x_ext;
    y_q[0]      <= pre_flip ? -in_y_ext : in_y_ext;
    z_q[0]      <= pre_z;
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      wire signed [XW-1:0] x_shift;
      wire signed [XW-1:0] y_shift;
      wire                 ccw;

      assign x_shift = x_q[s] >>> s;
      assign y_shift = y_q[s] >>> s;

      // counter-clockwise step when the residual angle is positive (rotation)
      // or the vector lies below the axis (vectoring)
      assign ccw = rotate_q[s] ? ~z_q[s][ZW-1] : y_q[s][XW-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid_q[s+1] <= 1'b0;
        else valid_q[s+1] <= valid_q[s];
      end

      always @(posedge clk) begin
        rotate_q[s+1] <= rotate_q[s];
        if (ccw) begin
          x_q[s+1] <= x_q[s] - y_shift;
          y_q[s+1] <= y_q[s] + x_shift;
          z_q[s+1] <= z_q[s] - atan_z(s);
        end else begin
          x_q[s+1] <= x_q[s] + y_shift;
          y_q[s+1] <= y_q[s] - x_shift;
          z_q[s+1] <= z_q[s] + atan_z(s);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  localparam signed [XW-1:0] X_HALF = 1 <<< (X_GUARD - 1);
  localparam [ZW-1:0] Z_HALF = 1 << (Z_GUARD - 1);
  localparam [IN_W-1:0] OUT_MAX = {1'b0, {(IN_W - 1) {1'b1}}};
  localparam [IN_W-1:0] OUT_MIN = {1'b1, {(IN_W - 1) {1'b0}}};

  wire signed [XW-1:0] x_round;
  wire signed [XW-1:0] y_round;
  // guard bits of the rounded angle are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ZW-1:0] z_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 x_over;
  wire                 y_over;

  assign x_round = (x_q[STAGES] + X_HALF) >>> X_GUARD;
  assign y_round = (y_q[STAGES] + X_HALF) >>> X_GUARD;
  assign z_round = z_q[STAGES] + Z_HALF;

  // top bits above the output sign must all equal it
  assign x_over = (x_round[XW-X_GUARD-1:IN_W-1] != {(XW-X_GUARD-IN_W+1){x_round[XW-X_GUARD-1]}});
  assign y_over = (y_round[XW-X_GUARD-1:IN_W-1] != {(XW-X_GUARD-IN_W+1){y_round[XW-X_GUARD-1]}});

  reg               out_valid_q;
  reg [   IN_W-1:0] out_x_q;
  reg [   IN_W-1:0] out_y_q;
  reg [ANGLE_W-1:0] out_angle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q[STAGES];
  end

  always @(posedge clk) begin
    out_x_q     <= x_over ? (x_round[XW-X_GUARD-1] ? OUT_MIN : OUT_MAX) : x_round[IN_W-1:0];
    out_y_q     <= y_over ? (y_round[XW-X_GUARD-1] ? OUT_MIN : OUT_MAX) : y_round[IN_W-1:0];
    out_angle_q <= z_round[ZW-1:Z_GUARD];
  end

  assign out_valid = out_valid_q;
  assign out_x     = out_x_q;
  assign out_y     = out_y_q;
  assign out_angle = out_angle_q;

endmodule
