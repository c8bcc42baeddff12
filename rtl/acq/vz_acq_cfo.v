// =============================================================================
// vz_acq_cfo.v : preamble time and coarse CFO of a run
// =============================================================================

`include "vz_ports.vh"

module vz_acq_cfo (
    input wire clk,
    input wire rst_n,

    input wire       seq_search,
    input wire [2:0] ncode,
    input wire [7:0] act_lcode,

    input wire                         run_done,
    input wire        [`VZ_TIME_W-1:0] run_start,
    input wire        [`VZ_TIME_W-1:0] run_end,
    input wire signed [          31:0] run_re,
    input wire signed [          31:0] run_im,
    input wire signed [          17:0] run_ref_re,
    input wire signed [          17:0] run_ref_im,
    input wire                         run_ref_high,

    output wire                  cfo_launch,
    output wire                  cfo_found,
    output wire                  acq_found,
    output wire [`VZ_TIME_W-1:0] acq_pre_time,
    output wire [ `VZ_NCO_W-1:0] acq_cfo_inc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SHIFT_W = 5;
  localparam PM_W = 18;
  localparam CSUM_W = 32;
  localparam CIN_W = 18;  // CORDIC input
  localparam ANGLE_W = 16;

  // ===========================================================================
  // E1: span, CFO source and magnitude
  // ===========================================================================
  // Above the level the reference group's own P is taken, because the run sum
  // holds the flanks, whose cross terms of data and preamble bias its angle.
  // Below it noise dominates that bias and the sum averages more products.
  reg                       e1_valid;
  reg         [ TIME_W-1:0] e1_start;
  reg         [ TIME_W-1:0] e1_span;
  reg         [ TIME_W-1:0] e1_offset;
  reg         [NCODE_W-1:0] e1_ncode;
  reg signed  [ CSUM_W-1:0] e1_re;
  reg signed  [ CSUM_W-1:0] e1_im;
  reg         [ CSUM_W-1:0] e1_mag;
  wire signed [ CSUM_W-1:0] cfo_re;
  wire signed [ CSUM_W-1:0] cfo_im;
  wire        [ CSUM_W-1:0] abs_re;
  wire        [ CSUM_W-1:0] abs_im;
  wire        [ TIME_W-1:0] n_force;

  assign cfo_re  = run_ref_high ? {{(CSUM_W - PM_W) {run_ref_re[PM_W-1]}}, run_ref_re} : run_re;
  assign cfo_im  = run_ref_high ? {{(CSUM_W - PM_W) {run_ref_im[PM_W-1]}}, run_ref_im} : run_im;
  assign abs_re  = cfo_re[CSUM_W-1] ? -cfo_re : cfo_re;
  assign abs_im  = cfo_im[CSUM_W-1] ? -cfo_im : cfo_im;
  assign n_force = {{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + ncode);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e1_valid <= 1'b0;
    else e1_valid <= run_done;
  end

  // offset (N - 1) + L/2 from the midpoint back to the prefix start
  always @(posedge clk) begin
    e1_start  <= run_start;
    e1_span   <= run_end - run_start;
    e1_offset <= n_force - 1'b1 + {{(TIME_W - LCODE_W - 2) {1'b0}}, act_lcode, 2'b00};
    e1_ncode  <= ncode;
    e1_re     <= cfo_re;
    e1_im     <= cfo_im;
    e1_mag    <= abs_re | abs_im;
  end

  // ===========================================================================
  // E2: midpoint and normalization shift
  // ===========================================================================
  function [SHIFT_W-1:0] sum_shift;
    input [CSUM_W-1:0] value;
    integer b;
    begin
      sum_shift = {SHIFT_W{1'b0}};
      for (b = CIN_W - 2; b < CSUM_W; b = b + 1)
      if (value[b]) sum_shift = b[SHIFT_W-1:0] - (CIN_W[SHIFT_W-1:0] - 5'd2) + 1'b1;
    end
  endfunction

  reg                      e2_valid;
  reg        [ TIME_W-1:0] e2_mid;
  reg        [ TIME_W-1:0] e2_offset;
  reg        [NCODE_W-1:0] e2_ncode;
  reg signed [ CSUM_W-1:0] e2_re;
  reg signed [ CSUM_W-1:0] e2_im;
  reg        [SHIFT_W-1:0] e2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e2_valid <= 1'b0;
    else e2_valid <= e1_valid;
  end

  always @(posedge clk) begin
    e2_mid    <= e1_start + (e1_span >> 1);
    e2_offset <= e1_offset;
    e2_ncode  <= e1_ncode;
    e2_re     <= e1_re;
    e2_im     <= e1_im;
    e2_shift  <= sum_shift(e1_mag);
  end

  // ===========================================================================
  // E3: preamble start and CORDIC input
  // ===========================================================================
  reg                       e3_valid;
  reg         [ TIME_W-1:0] e3_pre;
  reg         [NCODE_W-1:0] e3_ncode;
  reg         [  CIN_W-1:0] e3_x;
  reg         [  CIN_W-1:0] e3_y;
  // the shift leaves the value inside the CORDIC input width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ CSUM_W-1:0] e2_re_norm;
  wire signed [ CSUM_W-1:0] e2_im_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign e2_re_norm = e2_re >>> e2_shift;
  assign e2_im_norm = e2_im >>> e2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e3_valid <= 1'b0;
    else e3_valid <= e2_valid;
  end

  always @(posedge clk) begin
    e3_pre   <= e2_mid - e2_offset;
    e3_ncode <= e2_ncode;
    e3_x     <= e2_re_norm[CIN_W-1:0];
    e3_y     <= e2_im_norm[CIN_W-1:0];
  end

  // ===========================================================================
  // Angle of the CFO source
  // ===========================================================================
  // The result registers hold one run in flight; a run that ends while the
  // CORDIC is busy is dropped, which needs runs shorter than five groups.
  reg  [        4:0] busy_q;
  reg  [ TIME_W-1:0] hold_pre_q;
  reg  [NCODE_W-1:0] hold_ncode_q;
  wire               cfo_valid;
  // only the angle of the vectoring result is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  CIN_W-1:0] cfo_x;
  wire [  CIN_W-1:0] cfo_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] cfo_angle;
  wire               launch;

  assign launch = e3_valid & (busy_q == 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 5'd0;
      hold_pre_q   <= {TIME_W{1'b0}};
      hold_ncode_q <= {NCODE_W{1'b0}};
    end else begin
      // a launch needs an idle counter, so one select covers both cases
      if (launch | (busy_q != 5'd0)) busy_q <= launch ? 5'd20 : busy_q - 1'b1;
      if (launch) begin
        hold_pre_q   <= e3_pre;
        hold_ncode_q <= e3_ncode;
      end
    end
  end

  vz_cordic #(
      .IN_W   (CIN_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (16)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_rotate(1'b0),
      .in_x     (e3_x),
      .in_y     (e3_y),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_valid(cfo_valid),
      .out_x    (cfo_x),
      .out_y    (cfo_y),
      .out_angle(cfo_angle)
  );

  // angle pi*eps to eps * 2^32 / N
  reg               found_q;
  reg  [TIME_W-1:0] pre_time_q;
  reg  [ NCO_W-1:0] cfo_inc_q;
  wire [ NCO_W-1:0] angle_ext;

  assign angle_ext = {{(NCO_W - ANGLE_W) {cfo_angle[ANGLE_W-1]}}, cfo_angle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q    <= 1'b0;
      pre_time_q <= {TIME_W{1'b0}};
      cfo_inc_q  <= {NCO_W{1'b0}};
    end else begin
      found_q <= cfo_found;
      if (cfo_valid) begin
        pre_time_q <= hold_pre_q;
        cfo_inc_q  <= angle_ext << (5'd9 - {2'b00, hold_ncode_q});
      end
    end
  end

  assign cfo_launch   = launch;
  assign cfo_found    = cfo_valid & seq_search;
  assign acq_found    = found_q;
  assign acq_pre_time = pre_time_q;
  assign acq_cfo_inc  = cfo_inc_q;

endmodule
