// =============================================================================
// vz_chest_angle.v : angles of the pilot correlation sums
// =============================================================================

module vz_chest_angle (
  input  wire               clk,
  input  wire               rst_n,

  // finisher steps
  input  wire               sts_done,
  input  wire               fin_busy,
  input  wire [5:0]         fin_step,

  // sums of the symbol
  input  wire [47:0]        sts_sp_re,
  input  wire [47:0]        sts_sp_im,
  input  wire [47:0]        sts_sd_re,
  input  wire [47:0]        sts_sd_im,

  // seed vector, normalized
  input  wire               seed_load,
  input  wire [23:0]        seed_x,
  input  wire [23:0]        seed_y,

  // common-phase sum and slope correlation
  output reg  [5:0]         sh_sp,
  output reg                zero_sp,
  output reg  [23:0]        mag_sp,
  output reg  signed [23:0] ang_sp,
  output reg  [5:0]         sh_sd,
  output reg  [23:0]        mag_sd,
  output reg  signed [23:0] ang_sd,
  output reg  signed [23:0] ang_seed
);

  // ===========================================================================
  // Normalization, steps 0 to 3
  // ===========================================================================
  // leading-bit normalization of a complex sum
  function [5:0] norm_shift;
    input [47:0] re;
    input [47:0] im;
    reg   [47:0] ones;
    reg   [5:0]  bl;
    integer      b;
    begin
      ones = (re ^ {48{re[47]}}) | (im ^ {48{im[47]}});
      bl   = 6'd0;
      for (b = 0; b < 48; b = b + 1)
        if (ones[b]) bl = b[5:0] + 6'd1;
      norm_shift = (bl > 6'd21) ? (bl - 6'd21) : 6'd0;
    end
  endfunction

  reg         zero_sd;
  reg  [47:0] nx_re;
  reg  [47:0] nx_im;
  reg         cord_in_valid;
  reg  [23:0] cord_in_x;
  reg  [23:0] cord_in_y;
  reg  [1:0]  cord_cnt;
  wire        step0    = fin_busy & (fin_step == 6'd0);
  wire        step1    = fin_busy & (fin_step == 6'd1);
  wire        step2    = fin_busy & (fin_step == 6'd2);
  wire        step3    = fin_busy & (fin_step == 6'd3);

  always @(posedge clk) begin
    if (step0) begin
      sh_sp <= norm_shift(sts_sp_re, sts_sp_im);
      sh_sd <= norm_shift(sts_sd_re, sts_sd_im);
    end
    // one enable and a select, so that synthesis has no undefined default
    if (step1 | step2) begin
      nx_re <= step1 ? ($signed(sts_sp_re) >>> sh_sp) : ($signed(sts_sd_re) >>> sh_sd);
      nx_im <= step1 ? ($signed(sts_sp_im) >>> sh_sp) : ($signed(sts_sd_im) >>> sh_sd);
    end
    if (step2) zero_sp <= (nx_re == 48'd0) & (nx_im == 48'd0);
    if (step3) zero_sd <= (nx_re == 48'd0) & (nx_im == 48'd0);
    if (step2 | step3 | seed_load) begin
      cord_in_x <= seed_load ? seed_x : nx_re[23:0];
      cord_in_y <= seed_load ? seed_y : nx_im[23:0];
    end
  end

  // ===========================================================================
  // Shared CORDIC, results in issue order
  // ===========================================================================
  wire        cord_out_valid;
  wire [23:0] cord_out_x;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] cord_out_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] cord_out_angle;

  vz_cordic #(
    .IN_W      (24),
    .ANGLE_W   (24),
    .STAGES    (22)
  ) u_cordic (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cord_in_valid),
    .in_rotate (1'b0),
    .in_x      (cord_in_x),
    .in_y      (cord_in_y),
    .in_angle  (24'd0),
    .out_valid (cord_out_valid),
    .out_x     (cord_out_x),
    .out_y     (cord_out_y),
    .out_angle (cord_out_angle)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cord_in_valid <= 1'b0;
      cord_cnt      <= 2'd0;
    end else begin
      cord_in_valid <= step2 | step3 | seed_load;
      if (sts_done) cord_cnt <= 2'd0;
      else if (cord_out_valid) cord_cnt <= cord_cnt + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (cord_out_valid) begin
      if (cord_cnt == 2'd0) begin
        mag_sp <= zero_sp ? 24'd0 : cord_out_x;
        ang_sp <= zero_sp ? 24'sd0 : $signed(cord_out_angle);
      end else if (cord_cnt == 2'd1) begin
        mag_sd <= zero_sd ? 24'd0 : cord_out_x;
        ang_sd <= zero_sd ? 24'sd0 : $signed(cord_out_angle);
      end else begin
        ang_seed <= $signed(cord_out_angle);
      end
    end
  end

endmodule
