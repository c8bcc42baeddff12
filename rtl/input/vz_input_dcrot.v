// =============================================================================
// vz_input_dcrot.v : iterative rotator for the window sums
// =============================================================================

module vz_input_dcrot #(
    parameter IN_W    = 26,
    parameter ANGLE_W = 16,
    parameter STAGES  = 14
) (
    input wire clk,
    input wire rst_n,

    input wire               abort,
    input wire               start,
    input wire [   IN_W-1:0] in_x,
    input wire [   IN_W-1:0] in_y,
    input wire [ANGLE_W-1:0] in_angle,

    output reg             busy,
    output reg             done,
    output reg  [IN_W-1:0] out_x,
    output reg  [IN_W-1:0] out_y
);

  localparam X_GUARD = 3;
  localparam Z_GUARD = 3;
  localparam XW = IN_W + 2 + X_GUARD;
  localparam ZW = ANGLE_W + Z_GUARD;
  localparam CNT_W = 4;

  localparam signed [XW-1:0] X_HALF = 1 <<< (X_GUARD - 1);
  localparam [IN_W-1:0] OUT_MAX = {1'b0, {(IN_W - 1) {1'b1}}};
  localparam [IN_W-1:0] OUT_MIN = {1'b1, {(IN_W - 1) {1'b0}}};
  localparam [CNT_W-1:0] LAST = STAGES - 1;

  // ===========================================================================
  // Arctangent table
  // ===========================================================================
  // atan(2^-i) / pi * 2^31, rounded, as in the pipelined CORDIC
  function [31:0] atan_q31;
    input [CNT_W-1:0] i;
    begin
      case (i)
        4'd0:    atan_q31 = 32'd536870912;
        4'd1:    atan_q31 = 32'd316933406;
        4'd2:    atan_q31 = 32'd167458907;
        4'd3:    atan_q31 = 32'd85004756;
        4'd4:    atan_q31 = 32'd42667331;
        4'd5:    atan_q31 = 32'd21354465;
        4'd6:    atan_q31 = 32'd10679838;
        4'd7:    atan_q31 = 32'd5340245;
        4'd8:    atan_q31 = 32'd2670163;
        4'd9:    atan_q31 = 32'd1335087;
        4'd10:   atan_q31 = 32'd667544;
        4'd11:   atan_q31 = 32'd333772;
        4'd12:   atan_q31 = 32'd166886;
        4'd13:   atan_q31 = 32'd83443;
        4'd14:   atan_q31 = 32'd41722;
        default: atan_q31 = 32'd20861;
      endcase
    end
  endfunction

  function [ZW-1:0] atan_z;
    input [CNT_W-1:0] i;
    // only the ZW bits below the rounding point are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [32:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = {1'b0, atan_q31(i)} + (33'd1 << (31 - ZW));
      atan_z  = rounded[32-ZW+:ZW];
    end
  endfunction

  // ===========================================================================
  // Quadrant fold and iterations
  // ===========================================================================
  reg     [CNT_W-1:0] step;
  reg signed [XW-1:0] x_q;
  reg signed [XW-1:0] y_q;
  reg     [   ZW-1:0] z_q;
  reg                 last_q;

  wire signed [XW-1:0] in_x_ext = {{2{in_x[IN_W-1]}}, in_x, {X_GUARD{1'b0}}};
  wire signed [XW-1:0] in_y_ext = {{2{in_y[IN_W-1]}}, in_y, {X_GUARD{1'b0}}};
  wire                 flip = in_angle[ANGLE_W-1] ^ in_angle[ANGLE_W-2];
  wire        [ZW-1:0] z_start = {in_angle[ANGLE_W-1] ^ flip, in_angle[ANGLE_W-2:0], {Z_GUARD{1'b0}}};

  wire signed [XW-1:0] x_shift = x_q >>> step;
  wire signed [XW-1:0] y_shift = y_q >>> step;
  wire                 ccw = ~z_q[ZW-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      step   <= {CNT_W{1'b0}};
      last_q <= 1'b0;
    end else if (abort) begin
      busy   <= 1'b0;
      last_q <= 1'b0;
    end else begin
      last_q <= busy && (step == LAST);
      if (start) begin
        busy <= 1'b1;
        step <= {CNT_W{1'b0}};
      end else if (busy) begin
        busy <= (step != LAST);
        step <= step + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      x_q <= flip ? -in_x_ext : in_x_ext;
      y_q <= flip ? -in_y_ext : in_y_ext;
      z_q <= z_start;
    end else if (busy) begin
      if (ccw) begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - atan_z(step);
      end else begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + atan_z(step);
      end
    end
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================
  wire signed [XW-1:0] x_round = (x_q + X_HALF) >>> X_GUARD;
  wire signed [XW-1:0] y_round = (y_q + X_HALF) >>> X_GUARD;
  wire x_over = (x_round[XW-X_GUARD-1:IN_W-1] != {(XW-X_GUARD-IN_W+1){x_round[XW-X_GUARD-1]}});
  wire y_over = (y_round[XW-X_GUARD-1:IN_W-1] != {(XW-X_GUARD-IN_W+1){y_round[XW-X_GUARD-1]}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done <= 1'b0;
    else done <= last_q && !abort;
  end

  always @(posedge clk) begin
    if (last_q) begin
      out_x <= x_over ? (x_round[XW-X_GUARD-1] ? OUT_MIN : OUT_MAX) : x_round[IN_W-1:0];
      out_y <= y_over ? (y_round[XW-X_GUARD-1] ? OUT_MIN : OUT_MAX) : y_round[IN_W-1:0];
    end
  end

endmodule
