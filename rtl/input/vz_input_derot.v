// =============================================================================
// vz_input_derot.v : NCO derotation, gain compensation and TD bus
// =============================================================================

`include "vz_ports.vh"

module vz_input_derot (
    input wire clk,
    input wire rst_n,

    input wire [             1:0] slot,
    input wire                    in_valid,
    input wire [`VZ_SAMPLE_W-1:0] in_i,
    input wire [`VZ_SAMPLE_W-1:0] in_q,
    input wire [            15:0] in_angle,

    output wire                    td_valid,
    output wire [             1:0] td_slot,
    output wire [`VZ_SAMPLE_W-1:0] td_i,
    output wire [`VZ_SAMPLE_W-1:0] td_q,
    output wire [  `VZ_TIME_W-1:0] td_time
);

  localparam SAMPLE_W = `VZ_SAMPLE_W;
  localparam TIME_W = `VZ_TIME_W;
  localparam SLOT_W = 2;
  localparam ANGLE_W = 16;
  localparam ROT_W = 18;
  localparam CORDIC_ST = 16;
  localparam GAIN_W = 18;
  localparam GAIN_FRAC = 17;
  localparam PROD_W = ROT_W + GAIN_W;

  // bus slot leads the select slot by the datapath depth (23 cycles)
  localparam [SLOT_W-1:0] TD_SLOT_SKEW = 2'd2;

  // 2^17 / K for the 16-stage CORDIC gain K = 1.6467603
  localparam signed [GAIN_W-1:0] GAIN_COMP = 18'sd79594;

  localparam [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // ===========================================================================
  // Rotation
  // ===========================================================================
  wire               rot_valid;
  wire [  ROT_W-1:0] rot_x;
  wire [  ROT_W-1:0] rot_y;
  // residual angle of the rotation is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] rot_residual;
  /* verilator lint_on UNUSEDSIGNAL */

  vz_cordic #(
      .IN_W   (ROT_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_ST)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_rotate(1'b1),
      .in_x     ({{(ROT_W - SAMPLE_W) {in_i[SAMPLE_W-1]}}, in_i}),
      .in_y     ({{(ROT_W - SAMPLE_W) {in_q[SAMPLE_W-1]}}, in_q}),
      .in_angle (in_angle),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y),
      .out_angle(rot_residual)
  );

  // ===========================================================================
  // Gain compensation
  // ===========================================================================
  reg                     g1_valid;
  reg signed [PROD_W-1:0] g1_x;
  reg signed [PROD_W-1:0] g1_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) g1_valid <= 1'b0;
    else g1_valid <= rot_valid;
  end

  always @(posedge clk) begin
    g1_x <= $signed(rot_x) * GAIN_COMP;
    g1_y <= $signed(rot_y) * GAIN_COMP;
  end

  // ===========================================================================
  // Rounding, saturation and bus registers
  // ===========================================================================
  localparam signed [PROD_W-1:0] ROUND_HALF = 1 <<< (GAIN_FRAC - 1);

  wire signed [PROD_W-1:0] g1_x_round;
  wire signed [PROD_W-1:0] g1_y_round;

  assign g1_x_round = (g1_x + ROUND_HALF) >>> GAIN_FRAC;
  assign g1_y_round = (g1_y + ROUND_HALF) >>> GAIN_FRAC;

  function [SAMPLE_W-1:0] sat_round;
    input [PROD_W-1:0] value;
    begin
      if (value[PROD_W-GAIN_FRAC-1:SAMPLE_W-1] != {(PROD_W-GAIN_FRAC-SAMPLE_W+1){value[PROD_W-1]}})
        sat_round = value[PROD_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
      else sat_round = value[SAMPLE_W-1:0];
    end
  endfunction

  reg                td_valid_q;
  reg [  SLOT_W-1:0] td_slot_q;
  reg [SAMPLE_W-1:0] td_i_q;
  reg [SAMPLE_W-1:0] td_q_q;
  reg [  TIME_W-1:0] td_time_q;
  reg [  TIME_W-1:0] td_next_q;

  // The bus slot is a free-running count aligned to the datapath, and the
  // time base counts the groups leaving, which matches the release count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_valid_q <= 1'b0;
      td_slot_q  <= TD_SLOT_SKEW - 1'b1;
      td_time_q  <= {TIME_W{1'b0}};
      td_next_q  <= {TIME_W{1'b0}};
    end else begin
      td_valid_q <= g1_valid;
      td_slot_q  <= slot + TD_SLOT_SKEW;
      if (g1_valid && slot + TD_SLOT_SKEW == {SLOT_W{1'b0}}) begin
        td_time_q <= td_next_q;
        td_next_q <= td_next_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    td_i_q <= sat_round(g1_x_round);
    td_q_q <= sat_round(g1_y_round);
  end

  assign td_valid = td_valid_q;
  assign td_slot  = td_slot_q;
  assign td_i     = td_i_q;
  assign td_q     = td_q_q;
  assign td_time  = td_time_q;

endmodule
