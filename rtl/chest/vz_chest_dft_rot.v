// =============================================================================
// vz_chest_dft_rot.v : rotation by a 32-bit phase
// =============================================================================

module vz_chest_dft_rot (
  input  wire        clk,
  input  wire        rst_n,

  input  wire        in_valid,
  input  wire [15:0] in_i,
  input  wire [15:0] in_q,
  // phase bits 31 to 21, the rest never reach the table
  input  wire [10:0] in_phase,

  output reg         out_valid,
  output reg  [15:0] out_i,
  output reg  [15:0] out_q
);

  // ===========================================================================
  // R1 : table phase
  // ===========================================================================
  reg  [3:0]         valid_r;
  reg  [9:0]         phase_r1;
  reg  signed [15:0] in_i_r1;
  reg  signed [15:0] in_q_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_r <= 4'd0;
    else valid_r <= {valid_r[2:0], in_valid};
  end

  always @(posedge clk) begin
    phase_r1 <= in_phase[10:1] + {9'd0, in_phase[0]};
    in_i_r1  <= in_i;
    in_q_r1  <= in_q;
  end

  // ===========================================================================
  // R2 : cosine and sine
  // ===========================================================================
  wire [9:0]  phase_cos = phase_r1 + 10'd256;
  wire [16:0] sin_mag;
  wire [16:0] cos_mag;

  vz_chest_sinrom u_sin (
    .addr (phase_r1[8] ? (9'd256 - {1'b0, phase_r1[7:0]}) : {1'b0, phase_r1[7:0]}),
    .data (sin_mag)
  );

  vz_chest_sinrom u_cos (
    .addr (phase_cos[8] ? (9'd256 - {1'b0, phase_cos[7:0]}) : {1'b0, phase_cos[7:0]}),
    .data (cos_mag)
  );

  reg  signed [17:0] sin_r2;
  reg  signed [17:0] cos_r2;
  reg  signed [15:0] in_i_r2;
  reg  signed [15:0] in_q_r2;

  always @(posedge clk) begin
    sin_r2  <= phase_r1[9] ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
    cos_r2  <= phase_cos[9] ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});
    in_i_r2 <= in_i_r1;
    in_q_r2 <= in_q_r1;
  end

  // ===========================================================================
  // R3 to R5 : products, sums, rounding
  // ===========================================================================
  reg  signed [33:0] prod_ic_r3;
  reg  signed [33:0] prod_qs_r3;
  reg  signed [33:0] prod_is_r3;
  reg  signed [33:0] prod_qc_r3;
  reg  signed [34:0] re_r4;
  reg  signed [34:0] im_r4;

  always @(posedge clk) begin
    prod_ic_r3 <= in_i_r2 * cos_r2;
    prod_qs_r3 <= in_q_r2 * sin_r2;
    prod_is_r3 <= in_i_r2 * sin_r2;
    prod_qc_r3 <= in_q_r2 * cos_r2;

    re_r4 <= {prod_ic_r3[33], prod_ic_r3} - {prod_qs_r3[33], prod_qs_r3};
    im_r4 <= {prod_is_r3[33], prod_is_r3} + {prod_qc_r3[33], prod_qc_r3};
  end

  function [15:0] round_sat16;
    input signed [34:0] x;
    reg   signed [35:0] y;
    begin
      y = ($signed({x[34], x}) + 36'sd32768) >>> 16;
      if (y > 36'sd32767) round_sat16 = 16'h7FFF;
      else if (y < -36'sd32768) round_sat16 = 16'h8000;
      else round_sat16 = y[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_r[3];
  end

  always @(posedge clk) begin
    out_i <= round_sat16(re_r4);
    out_q <= round_sat16(im_r4);
  end

endmodule
