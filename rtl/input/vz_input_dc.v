// =============================================================================
// vz_input_dc.v : clip detection and DC removal per antenna
// =============================================================================

`include "vz_ports.vh"

module vz_input_dc #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] reg_dc_shift,
    input wire [2:0] reg_act_ncode,
    input wire       seq_lock,
    input wire       win_mode,

    input wire [NUM_ANT*34-1:0] upd_i,
    input wire [NUM_ANT*34-1:0] upd_q,

    input wire                    in_valid,
    input wire [             1:0] in_slot,
    input wire [`VZ_SAMPLE_W-1:0] in_i,
    input wire [`VZ_SAMPLE_W-1:0] in_q,
    input wire                    in_en,
    input wire [            15:0] in_angle,
    input wire                    in_first,
    input wire                    in_last,
    input wire [             3:0] in_len,
    input wire                    in_apply,

    output wire                    out_valid,
    output wire [             1:0] out_slot,
    output wire [`VZ_SAMPLE_W-1:0] out_i,
    output wire [`VZ_SAMPLE_W-1:0] out_q,
    output wire [            15:0] out_angle,
    output wire                    out_first,
    output wire                    out_last,
    output wire [             3:0] out_len,
    output wire [     NUM_ANT-1:0] clip,
    output wire [  NUM_ANT*37-1:0] acc_i,
    output wire [  NUM_ANT*37-1:0] acc_q
);

  // only the DC constants of the shared include are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DC_FRAC = 19;
  localparam DWELL_W = LOG2_NMAX + 6;
  localparam SHIFT_W = 5;
  localparam DC_W = SAMPLE_W + DC_FRAC + 2;
  localparam DIFF_W = SAMPLE_W + 2;
  localparam ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam ANGLE_W = 16;
  localparam U_W = 34;
  localparam U_SHIFT = DC_FRAC - 15;

  localparam STEP_W = DC_W + 2;

  localparam signed [STEP_W-1:0] ACC_MAX = {4'b0000, {(STEP_W - 4) {1'b1}}};
  localparam signed [STEP_W-1:0] ACC_MIN = {4'b1111, {(STEP_W - 4) {1'b0}}};

  localparam [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam signed [DC_W-1:0] DC_HALF = 1 <<< (DC_FRAC - 1);

  integer               a;

  // ===========================================================================
  // Gears
  // ===========================================================================
  // After lock each gear below k runs for 2^(g+n) groups, one of its own time
  // constants, before the next. The gear only sets the step size, so the
  // integrators never see a change of gear.
  reg     [        3:0] gear_q;
  reg     [DWELL_W-1:0] dwell_q;
  wire    [        3:0] gear_low;
  wire    [        3:0] gear_range;
  wire                  gear_high;
  wire                  gear_outside;
  wire                  gear_read;
  wire    [        3:0] dc_gear;

  function [DWELL_W-1:0] dwell_len;
    input [4:0] shift;
    begin
      dwell_len = ~({DWELL_W{1'b1}} << shift);
    end
  endfunction

  assign gear_low     = (reg_dc_shift < DC_SEARCH_SHIFT) ? reg_dc_shift : DC_SEARCH_SHIFT;
  assign gear_high    = (gear_q > reg_dc_shift);
  assign gear_outside = (gear_q < gear_low) | gear_high;
  assign gear_range   = gear_high ? reg_dc_shift : gear_outside ? gear_low : gear_q;
  assign gear_read    = in_valid & (in_slot == {SLOT_W{1'b0}}) & (gear_q < reg_dc_shift);
  assign dc_gear      = seq_lock ? gear_range : gear_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q  <= 4'd0;
      dwell_q <= {DWELL_W{1'b0}};
    end else if (!seq_lock || gear_outside) begin
      gear_q  <= dc_gear;
      dwell_q <= dwell_len({1'b0, dc_gear} + {2'b00, reg_act_ncode});
    end else if (gear_read) begin
      if (dwell_q == {DWELL_W{1'b0}}) begin
        gear_q  <= gear_q + 1'b1;
        dwell_q <= dwell_len({1'b0, gear_q} + {2'b00, reg_act_ncode} + 5'd1);
      end else begin
        dwell_q <= dwell_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // S1: DC estimate subtraction
  // ===========================================================================
  reg signed  [    DC_W-1:0] dc_acc_i [0:NUM_ANT-1];
  reg signed  [    DC_W-1:0] dc_acc_q [0:NUM_ANT-1];
  reg                        s1_valid;
  reg         [  SLOT_W-1:0] s1_slot;
  reg                        s1_en;
  reg                        s1_clip;
  reg signed  [  DIFF_W-1:0] s1_i;
  reg signed  [  DIFF_W-1:0] s1_q;
  reg         [SAMPLE_W-1:0] s1_raw_i;
  reg         [SAMPLE_W-1:0] s1_raw_q;
  reg         [ ANGLE_W-1:0] s1_angle;
  reg                        s1_first;
  reg                        s1_last;
  reg         [         3:0] s1_len;
  reg                        s1_on;
  reg         [ SHIFT_W-1:0] s1_shift;
  reg         [ NUM_ANT-1:0] clip_q;
  reg                        s1_win;
  reg                        s1_apply;
  wire signed [  DIFF_W-1:0] dc_est_i;
  wire signed [  DIFF_W-1:0] dc_est_q;
  wire                       in_clip;

  // integrator value with DC_FRAC fraction bits, floored in search and
  // rounded in lock
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DC_W-1:0] dc_read_i = dc_acc_i[in_slot[ANT_W-1:0]] + (seq_lock ? DC_HALF : {DC_W{1'b0}});
  wire signed [DC_W-1:0] dc_read_q = dc_acc_q[in_slot[ANT_W-1:0]] + (seq_lock ? DC_HALF : {DC_W{1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_est_i = dc_read_i[DC_W-1-:DIFF_W];
  assign dc_est_q = dc_read_q[DC_W-1-:DIFF_W];
  assign in_clip  = (in_i == SAMPLE_MAX) | (in_i == SAMPLE_MIN) |
                    (in_q == SAMPLE_MAX) | (in_q == SAMPLE_MIN);

  // The gear and the N code are taken with the integrator read and set the
  // step of this sample only.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_win   <= 1'b0;
      s1_apply <= 1'b0;
      s1_on    <= 1'b0;
      s1_shift <= {SHIFT_W{1'b0}};
      clip_q   <= {NUM_ANT{1'b0}};
    end else begin
      s1_valid <= in_valid;
      s1_win   <= win_mode;
      s1_apply <= in_valid & in_apply & win_mode;
      s1_on    <= (reg_dc_shift != 4'd0);
      s1_shift <= {1'b0, dc_gear} + {2'b00, reg_act_ncode};
      for (a = 0; a < NUM_ANT; a = a + 1)
      clip_q[a] <= in_valid & in_clip & (in_slot == a[SLOT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    s1_slot  <= in_slot;
    s1_en    <= in_en;
    s1_clip  <= in_clip;
    s1_i     <= in_en ? $signed({{2{in_i[SAMPLE_W-1]}}, in_i}) - dc_est_i : {DIFF_W{1'b0}};
    s1_q     <= in_en ? $signed({{2{in_q[SAMPLE_W-1]}}, in_q}) - dc_est_q : {DIFF_W{1'b0}};
    s1_raw_i <= in_en ? in_i : {SAMPLE_W{1'b0}};
    s1_raw_q <= in_en ? in_q : {SAMPLE_W{1'b0}};
    s1_angle <= in_angle;
    s1_first <= in_first;
    s1_last  <= in_last;
    s1_len   <= in_len;
  end

  // ===========================================================================
  // S2: integrator step and saturation
  // ===========================================================================
  // A clipped sample gives no step. Its value is the rail rather than the
  // input, and an overdriven burst would otherwise leave a residual of
  // the burst in the estimate for the time constant of the gear in force.
  // In window mode the step register carries only the window updates.
  reg                        s2_valid;
  reg         [  SLOT_W-1:0] s2_slot;
  reg signed  [SAMPLE_W-1:0] s2_i;
  reg signed  [SAMPLE_W-1:0] s2_q;
  reg         [ ANGLE_W-1:0] s2_angle;
  reg                        s2_first;
  reg                        s2_last;
  reg         [         3:0] s2_len;
  reg                        s2_step_valid;
  reg signed  [  STEP_W-1:0] s2_step_i;
  reg signed  [  STEP_W-1:0] s2_step_q;
  wire signed [    DC_W-1:0] dc_step_i;
  wire signed [    DC_W-1:0] dc_step_q;
  wire                       dc_on;

  function [SAMPLE_W-1:0] sat_diff;
    input [DIFF_W-1:0] value;
    begin
      if (value[DIFF_W-1:SAMPLE_W-1] != {(DIFF_W - SAMPLE_W + 1) {value[DIFF_W-1]}})
        sat_diff = value[DIFF_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
      else sat_diff = value[SAMPLE_W-1:0];
    end
  endfunction

  assign dc_on = (reg_dc_shift != 4'd0);

  // window update of the slot read in S1, at the integrator scale
  wire [U_W-1:0] upd_sel_i = upd_i[s1_slot[ANT_W-1:0]*U_W+:U_W];
  wire [U_W-1:0] upd_sel_q = upd_q[s1_slot[ANT_W-1:0]*U_W+:U_W];
  wire signed [STEP_W-1:0] upd_step_i = {{(STEP_W - U_W - U_SHIFT) {upd_sel_i[U_W-1]}}, upd_sel_i, {U_SHIFT{1'b0}}};
  wire signed [STEP_W-1:0] upd_step_q = {{(STEP_W - U_W - U_SHIFT) {upd_sel_q[U_W-1]}}, upd_sel_q, {U_SHIFT{1'b0}}};
  assign dc_step_i = ($signed({{(DC_W - DIFF_W) {s1_i[DIFF_W-1]}}, s1_i}) <<< DC_FRAC) >>> s1_shift;
  assign dc_step_q = ($signed({{(DC_W - DIFF_W) {s1_q[DIFF_W-1]}}, s1_q}) <<< DC_FRAC) >>> s1_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid      <= 1'b0;
      s2_step_valid <= 1'b0;
    end else begin
      s2_valid      <= s1_valid;
      s2_step_valid <= dc_on & (s1_apply | (s1_valid & s1_en & s1_on & ~s1_clip & ~s1_win));
    end
  end

  always @(posedge clk) begin
    s2_slot   <= s1_slot;
    s2_i      <= s1_on ? sat_diff(s1_i) : s1_raw_i;
    s2_q      <= s1_on ? sat_diff(s1_q) : s1_raw_q;
    s2_angle  <= s1_angle;
    s2_first  <= s1_first;
    s2_last   <= s1_last;
    s2_len    <= s1_len;
    s2_step_i <= s1_apply ? upd_step_i : {{2{dc_step_i[DC_W-1]}}, dc_step_i};
    s2_step_q <= s1_apply ? upd_step_q : {{2{dc_step_q[DC_W-1]}}, dc_step_q};
  end

  // ---------------------------------------------------------------------------
  // Integrator update
  // ---------------------------------------------------------------------------
  // A window update can be large, so the sum is held to +-2^16 LSB, where
  // the rounded estimate still fits the difference width.
  function [DC_W-1:0] limit_acc;
    input [STEP_W-1:0] value;
    begin
      if ($signed(value) > ACC_MAX) limit_acc = ACC_MAX[DC_W-1:0];
      else if ($signed(value) < ACC_MIN) limit_acc = ACC_MIN[DC_W-1:0];
      else limit_acc = value[DC_W-1:0];
    end
  endfunction

  // The step is added at the end of S2, a cycle after the shift, to keep the
  // shift and the 37-bit add in separate stages. An antenna's next sample
  // reads its integrator four cycles after its last one and sees the sum.
  // A zero shift clears every integrator and drops the steps and window
  // updates in flight, so after it each integrator holds only steps of
  // samples read later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        dc_acc_i[a] <= {DC_W{1'b0}};
        dc_acc_q[a] <= {DC_W{1'b0}};
      end
    end else begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        if (!dc_on) begin
          dc_acc_i[a] <= {DC_W{1'b0}};
          dc_acc_q[a] <= {DC_W{1'b0}};
        end else if (s2_step_valid && s2_slot == a[SLOT_W-1:0]) begin
          dc_acc_i[a] <= limit_acc({{2{dc_acc_i[a][DC_W-1]}}, dc_acc_i[a]} + s2_step_i);
          dc_acc_q[a] <= limit_acc({{2{dc_acc_q[a][DC_W-1]}}, dc_acc_q[a]} + s2_step_q);
        end
      end
    end
  end

  assign out_valid = s2_valid;
  assign out_slot  = s2_slot;
  assign out_i     = s2_i;
  assign out_q     = s2_q;
  assign out_angle = s2_angle;
  assign out_first = s2_first;
  assign out_last  = s2_last;
  assign out_len   = s2_len;
  assign clip      = clip_q;

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_acc
      assign acc_i[g*DC_W+:DC_W] = dc_acc_i[g];
      assign acc_q[g*DC_W+:DC_W] = dc_acc_q[g];
    end
  endgenerate

endmodule
