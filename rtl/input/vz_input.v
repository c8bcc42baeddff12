// =============================================================================
// vz_input.v : input stage with alignment, DC removal, power and NCO
// =============================================================================

`include "vz_ports.vh"

/* verilator lint_off UNUSEDPARAM */
module vz_input #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    input wire [             NUM_ANT-1:0] adc_valid,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_i,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_q,

    input wire [NUM_ANT-1:0] reg_ant_en,
    input wire [        3:0] reg_dc_shift,
    input wire [        3:0] reg_pwr_len,
    input wire [       15:0] reg_lop_level,
    input wire [        3:0] reg_cfo_shift,

    input wire                 seq_search_start,
    input wire                 seq_lock,
    input wire                 win_sym_bound,
    input wire                 acq_found,
    input wire [`VZ_NCO_W-1:0] acq_cfo_inc,
    input wire                 sbc_est_valid,
    input wire                 sbc_est_cfo_ok,
    input wire [`VZ_NCO_W-1:0] sbc_est_cfo_inc,

    output wire                         in_td_valid,
    output wire [                  1:0] in_td_slot,
    output wire [     `VZ_SAMPLE_W-1:0] in_td_i,
    output wire [     `VZ_SAMPLE_W-1:0] in_td_q,
    output wire [       `VZ_TIME_W-1:0] in_td_time,
    output wire [          NUM_ANT-1:0] in_ant_en,
    output wire [        `VZ_NCO_W-1:0] in_nco_inc,
    output wire [NUM_ANT*`VZ_PWR_W-1:0] in_pwr,
    output wire                         in_pwr_valid,
    output wire [          NUM_ANT-1:0] in_ovf,
    output wire [          NUM_ANT-1:0] in_clip,
    output wire                         in_lop
);

  // The shared include holds constants for every unit, and LOG2_NMAX is only
  // part of the common parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PWR_W = `VZ_PWR_W;
  localparam FIFO_DEPTH = 4;
  localparam PTR_W = 2;
  localparam CNT_W = 3;
  localparam PAIR_W = 2 * SAMPLE_W;
  localparam DC_FRAC = 16;
  localparam DC_W = SAMPLE_W + DC_FRAC + 2;
  localparam DIFF_W = SAMPLE_W + 2;
  localparam ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam SQ_W = 2 * SAMPLE_W;
  localparam ACC_LO_W = 24;
  localparam ACC_HI_W = 23;
  localparam ACC_W = ACC_LO_W + ACC_HI_W;
  localparam WIN_W = 15;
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

  integer               a;

  // ===========================================================================
  // Frame slot and antenna enable
  // ===========================================================================
  reg     [ SLOT_W-1:0] slot_q;
  reg                   en_init_q;
  reg     [NUM_ANT-1:0] ant_en_q;
  wire                  en_load;
  wire    [NUM_ANT-1:0] en_now;

  // The enable is taken in the first cycle after reset and at search start,
  // and a sample arriving in that cycle already sees the new value.
  assign en_load = en_init_q | seq_search_start;
  assign en_now  = en_load ? reg_ant_en : ant_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q    <= {SLOT_W{1'b0}};
      en_init_q <= 1'b1;
      ant_en_q  <= {NUM_ANT{1'b0}};
    end else begin
      slot_q    <= slot_q + 1'b1;
      en_init_q <= 1'b0;
      if (en_load) ant_en_q <= reg_ant_en;
    end
  end

  // ===========================================================================
  // Alignment FIFOs
  // ===========================================================================
  wire [ PAIR_W-1:0] fifo_head   [0:NUM_ANT-1];
  wire [NUM_ANT-1:0] ovf_now;
  reg  [NUM_ANT-1:0] ovf_q;
  wire [NUM_ANT-1:0] fifo_push;
  wire [NUM_ANT-1:0] fifo_full;
  wire [NUM_ANT-1:0] fifo_ready;
  wire               release_grp;

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_fifo
      reg  [PAIR_W-1:0] mem    [0:FIFO_DEPTH-1];
      reg  [ PTR_W-1:0] wr_ptr;
      reg  [ PTR_W-1:0] rd_ptr;
      reg  [ CNT_W-1:0] count;
      wire              arrive;
      wire              pop;

      assign arrive        = adc_valid[g] & en_now[g];
      assign fifo_full[g]  = (count == FIFO_DEPTH[CNT_W-1:0]) & ~en_load;
      assign fifo_push[g]  = arrive & ~fifo_full[g];
      assign ovf_now[g]    = arrive & fifo_full[g];
      assign fifo_ready[g] = ~ant_en_q[g] | (count != {CNT_W{1'b0}});
      assign fifo_head[g]  = mem[rd_ptr];
      assign pop           = release_grp & ant_en_q[g];

      always @(posedge clk) begin
        if (fifo_push[g]) mem[wr_ptr] <= {adc_q[g*SAMPLE_W+:SAMPLE_W], adc_i[g*SAMPLE_W+:SAMPLE_W]};
      end

      // search start discards the contents but keeps a sample of that cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr <= {PTR_W{1'b0}};
          rd_ptr <= {PTR_W{1'b0}};
          count  <= {CNT_W{1'b0}};
        end else begin
          if (fifo_push[g]) wr_ptr <= wr_ptr + 1'b1;
          if (en_load) begin
            rd_ptr <= wr_ptr;
            count  <= {{(CNT_W - 1) {1'b0}}, fifo_push[g]};
          end else begin
            if (pop) rd_ptr <= rd_ptr + 1'b1;
            count <= count + {{(CNT_W - 1) {1'b0}}, fifo_push[g]} - {{(CNT_W - 1) {1'b0}}, pop};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovf_q <= {NUM_ANT{1'b0}};
    else ovf_q <= ovf_now;
  end

  assign release_grp = (slot_q == 2'd3) & ~en_load & (|ant_en_q) & (&fifo_ready);

  // ===========================================================================
  // NCO increment control
  // ===========================================================================
  reg  [NCO_W-1:0] inc_q;
  reg  [NCO_W-1:0] coarse_q;
  reg  [NCO_W-1:0] integ_q;
  reg  [NCO_W-1:0] est_q;
  reg              est_valid_q;
  reg              est_gate_q;
  reg  [NCO_W-1:0] phase_q;
  wire             bound_take;

  assign bound_take = win_sym_bound & seq_lock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q       <= {NCO_W{1'b0}};
      coarse_q    <= {NCO_W{1'b0}};
      integ_q     <= {NCO_W{1'b0}};
      est_q       <= {NCO_W{1'b0}};
      est_valid_q <= 1'b0;
      est_gate_q  <= 1'b0;
    end else begin
      // loop estimate, scaled by the loop gain
      est_valid_q <= sbc_est_valid & sbc_est_cfo_ok & seq_lock & est_gate_q;
      est_q       <= $signed(sbc_est_cfo_inc) >>> reg_cfo_shift;

      // The new coarse value adds the increment the preamble was measured
      // with, because the measurement sees the derotated samples.
      if (acq_found) begin
        coarse_q <= acq_cfo_inc + inc_q;
        integ_q  <= {NCO_W{1'b0}};
      end else if (est_valid_q) begin
        integ_q <= integ_q + est_q;
      end

      // Estimates are ignored from a lock until the first symbol boundary
      // after it, because they were measured with the previous increment.
      if (acq_found | seq_search_start) est_gate_q <= 1'b0;
      else if (bound_take) est_gate_q <= 1'b1;

      if (bound_take) inc_q <= coarse_q + integ_q;
    end
  end

  // ===========================================================================
  // Group release
  // ===========================================================================
  reg  [SAMPLE_W-1:0] hold_i      [0:NUM_ANT-1];
  reg  [SAMPLE_W-1:0] hold_q      [0:NUM_ANT-1];
  reg                 hold_valid;
  reg  [ NUM_ANT-1:0] hold_en;
  reg  [ ANGLE_W-1:0] hold_angle;
  reg                 hold_first;
  reg                 hold_last;
  reg  [         3:0] hold_len;
  reg  [  TIME_W-1:0] time_q;
  reg  [   WIN_W-1:0] win_cnt_q;
  reg  [         3:0] win_len_q;
  wire [         3:0] win_len_now;
  wire [   WIN_W-1:0] win_mask;
  wire                win_last;

  assign win_len_now = (win_cnt_q == {WIN_W{1'b0}}) ? reg_pwr_len : win_len_q;
  assign win_mask    = ~({WIN_W{1'b1}} << win_len_now);
  assign win_last    = (win_cnt_q == win_mask);

  always @(posedge clk) begin
    if (release_grp) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        hold_i[a] <= ant_en_q[a] ? fifo_head[a][0+:SAMPLE_W] : {SAMPLE_W{1'b0}};
        hold_q[a] <= ant_en_q[a] ? fifo_head[a][SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
      end
      hold_en    <= ant_en_q;
      hold_angle <= phase_q[NCO_W-1-:ANGLE_W];
      hold_first <= (win_cnt_q == {WIN_W{1'b0}});
      hold_last  <= win_last;
      hold_len   <= win_len_now;
    end
  end

  // The phase runs backwards so that its top bits are the derotation angle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      time_q     <= {TIME_W{1'b0}};
      phase_q    <= {NCO_W{1'b0}};
      win_cnt_q  <= {WIN_W{1'b0}};
      win_len_q  <= 4'd0;
    end else if (slot_q == 2'd3) begin
      hold_valid <= release_grp;
      if (release_grp) begin
        time_q    <= time_q + 1'b1;
        phase_q   <= phase_q - inc_q;
        win_cnt_q <= win_last ? {WIN_W{1'b0}} : win_cnt_q + 1'b1;
        if (win_cnt_q == {WIN_W{1'b0}}) win_len_q <= reg_pwr_len;
      end
    end
  end

  // ===========================================================================
  // S0: slot select and clip detection
  // ===========================================================================
  reg                 s0_valid;
  reg  [  SLOT_W-1:0] s0_slot;
  reg  [SAMPLE_W-1:0] s0_i;
  reg  [SAMPLE_W-1:0] s0_q;
  reg                 s0_en;
  reg  [ ANGLE_W-1:0] s0_angle;
  reg                 s0_first;
  reg                 s0_last;
  reg  [         3:0] s0_len;
  wire                slot_used;

  assign slot_used = ({1'b0, slot_q} < NUM_ANT[SLOT_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_slot  <= {SLOT_W{1'b0}};
    end else begin
      s0_valid <= hold_valid & slot_used;
      s0_slot  <= slot_q;
    end
  end

  always @(posedge clk) begin
    s0_i     <= slot_used ? hold_i[slot_q[ANT_W-1:0]] : {SAMPLE_W{1'b0}};
    s0_q     <= slot_used ? hold_q[slot_q[ANT_W-1:0]] : {SAMPLE_W{1'b0}};
    s0_en    <= hold_en[slot_q[ANT_W-1:0]];
    s0_angle <= hold_angle;
    s0_first <= hold_first;
    s0_last  <= hold_last;
    s0_len   <= hold_len;
  end

  // ===========================================================================
  // S1: DC estimate subtraction
  // ===========================================================================
  reg signed  [   DC_W-1:0] dc_acc_i [0:NUM_ANT-1];
  reg signed  [   DC_W-1:0] dc_acc_q [0:NUM_ANT-1];
  reg                       s1_valid;
  reg         [ SLOT_W-1:0] s1_slot;
  reg                       s1_en;
  reg signed  [ DIFF_W-1:0] s1_i;
  reg signed  [ DIFF_W-1:0] s1_q;
  reg         [ANGLE_W-1:0] s1_angle;
  reg                       s1_first;
  reg                       s1_last;
  reg         [        3:0] s1_len;
  reg         [NUM_ANT-1:0] clip_q;
  wire signed [ DIFF_W-1:0] dc_est_i;
  wire signed [ DIFF_W-1:0] dc_est_q;
  wire                      s0_clip;

  // integrator value with DC_FRAC fraction bits, floored
  assign dc_est_i = dc_acc_i[s0_slot[ANT_W-1:0]][DC_W-1-:DIFF_W];
  assign dc_est_q = dc_acc_q[s0_slot[ANT_W-1:0]][DC_W-1-:DIFF_W];
  assign s0_clip  = (s0_i == SAMPLE_MAX) | (s0_i == SAMPLE_MIN) |
                    (s0_q == SAMPLE_MAX) | (s0_q == SAMPLE_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      clip_q   <= {NUM_ANT{1'b0}};
    end else begin
      s1_valid <= s0_valid;
      for (a = 0; a < NUM_ANT; a = a + 1)
      clip_q[a] <= s0_valid & s0_clip & (s0_slot == a[SLOT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    s1_slot  <= s0_slot;
    s1_en    <= s0_en;
    s1_i     <= s0_en ? $signed({{2{s0_i[SAMPLE_W-1]}}, s0_i}) - dc_est_i : {DIFF_W{1'b0}};
    s1_q     <= s0_en ? $signed({{2{s0_q[SAMPLE_W-1]}}, s0_q}) - dc_est_q : {DIFF_W{1'b0}};
    s1_angle <= s0_angle;
    s1_first <= s0_first;
    s1_last  <= s0_last;
    s1_len   <= s0_len;
  end

  // ===========================================================================
  // S2: integrator update and saturation
  // ===========================================================================
  reg                        s2_valid;
  reg         [  SLOT_W-1:0] s2_slot;
  reg signed  [SAMPLE_W-1:0] s2_i;
  reg signed  [SAMPLE_W-1:0] s2_q;
  reg         [ ANGLE_W-1:0] s2_angle;
  reg                        s2_first;
  reg                        s2_last;
  reg         [         3:0] s2_len;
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
  assign dc_step_i = ($signed(
      {{(DC_W - DIFF_W) {s1_i[DIFF_W-1]}}, s1_i}
  ) <<< DC_FRAC) >>> reg_dc_shift;
  assign dc_step_q = ($signed(
      {{(DC_W - DIFF_W) {s1_q[DIFF_W-1]}}, s1_q}
  ) <<< DC_FRAC) >>> reg_dc_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        dc_acc_i[a] <= {DC_W{1'b0}};
        dc_acc_q[a] <= {DC_W{1'b0}};
      end
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        if (!dc_on) begin
          dc_acc_i[a] <= {DC_W{1'b0}};
          dc_acc_q[a] <= {DC_W{1'b0}};
        end else if (s1_valid && s1_en && s1_slot == a[SLOT_W-1:0]) begin
          dc_acc_i[a] <= dc_acc_i[a] + dc_step_i;
          dc_acc_q[a] <= dc_acc_q[a] + dc_step_q;
        end
      end
    end
  end

  always @(posedge clk) begin
    s2_slot  <= s1_slot;
    s2_i     <= sat_diff(s1_i);
    s2_q     <= sat_diff(s1_q);
    s2_angle <= s1_angle;
    s2_first <= s1_first;
    s2_last  <= s1_last;
    s2_len   <= s1_len;
  end

  // ===========================================================================
  // Power accumulation
  // ===========================================================================
  reg              p3_valid;
  reg [SLOT_W-1:0] p3_slot;
  reg [  SQ_W-1:0] p3_sq_i;
  reg [  SQ_W-1:0] p3_sq_q;
  reg              p3_first;
  reg              p3_last;
  reg [       3:0] p3_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p3_valid <= 1'b0;
    else p3_valid <= s2_valid;
  end

  always @(posedge clk) begin
    p3_slot  <= s2_slot;
    p3_sq_i  <= s2_i * s2_i;
    p3_sq_q  <= s2_q * s2_q;
    p3_first <= s2_first;
    p3_last  <= s2_last;
    p3_len   <= s2_len;
  end

  // |y|^2 of one sample
  reg              p4_valid;
  reg [SLOT_W-1:0] p4_slot;
  reg [ PWR_W-1:0] p4_pwr;
  reg              p4_first;
  reg              p4_last;
  reg [       3:0] p4_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p4_valid <= 1'b0;
    else p4_valid <= p3_valid;
  end

  always @(posedge clk) begin
    p4_slot  <= p3_slot;
    p4_pwr   <= p3_sq_i + p3_sq_q;
    p4_first <= p3_first;
    p4_last  <= p3_last;
    p4_len   <= p3_len;
  end

  // Window sums are split in two halves with a registered carry, so each
  // antenna's sum takes two cycles and is ready before its next sample.
  reg  [      ACC_LO_W-1:0] pwr_lo   [0:NUM_ANT-1];
  reg  [      ACC_HI_W-1:0] pwr_hi   [0:NUM_ANT-1];
  reg                       p5_valid;
  reg  [        SLOT_W-1:0] p5_slot;
  reg                       p5_carry;
  reg  [      ACC_LO_W-1:0] p5_lo;
  reg  [PWR_W-ACC_LO_W-1:0] p5_top;
  reg                       p5_first;
  reg                       p5_last;
  reg  [               3:0] p5_len;
  wire [        ACC_LO_W:0] lo_sum;

  assign lo_sum = {1'b0, p4_first ? {ACC_LO_W{1'b0}} : pwr_lo[p4_slot[ANT_W-1:0]]} +
                  {1'b0, p4_pwr[ACC_LO_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid <= 1'b0;
      for (a = 0; a < NUM_ANT; a = a + 1) pwr_lo[a] <= {ACC_LO_W{1'b0}};
    end else begin
      p5_valid <= p4_valid;
      for (a = 0; a < NUM_ANT; a = a + 1)
      if (p4_valid && p4_slot == a[SLOT_W-1:0]) pwr_lo[a] <= lo_sum[ACC_LO_W-1:0];
    end
  end

  always @(posedge clk) begin
    p5_slot  <= p4_slot;
    p5_carry <= lo_sum[ACC_LO_W];
    p5_lo    <= lo_sum[ACC_LO_W-1:0];
    p5_top   <= p4_pwr[PWR_W-1:ACC_LO_W];
    p5_first <= p4_first;
    p5_last  <= p4_last;
    p5_len   <= p4_len;
  end

  reg                 p6_valid;
  reg  [  SLOT_W-1:0] p6_slot;
  reg  [   ACC_W-1:0] p6_sum;
  reg                 p6_last;
  reg  [         3:0] p6_len;
  wire [ACC_HI_W-1:0] hi_sum;

  assign hi_sum = (p5_first ? {ACC_HI_W{1'b0}} : pwr_hi[p5_slot[ANT_W-1:0]]) +
                  {{(ACC_HI_W - PWR_W + ACC_LO_W) {1'b0}}, p5_top} +
                  {{(ACC_HI_W - 1) {1'b0}}, p5_carry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p6_valid <= 1'b0;
      for (a = 0; a < NUM_ANT; a = a + 1) pwr_hi[a] <= {ACC_HI_W{1'b0}};
    end else begin
      p6_valid <= p5_valid & p5_last;
      for (a = 0; a < NUM_ANT; a = a + 1)
      if (p5_valid && p5_slot == a[SLOT_W-1:0]) pwr_hi[a] <= hi_sum;
    end
  end

  always @(posedge clk) begin
    p6_slot <= p5_slot;
    p6_sum  <= {hi_sum, p5_lo};
    p6_len  <= p5_len;
    p6_last <= p5_last;
  end

  // window mean, all antennas presented together
  reg  [  PWR_W-1:0] pwr_next    [0:NUM_ANT-1];
  reg                p7_done;
  reg  [  PWR_W-1:0] pwr_out     [0:NUM_ANT-1];
  reg                pwr_valid_q;
  reg                lop_state_q;
  reg                lop_q;
  reg                lop_check_q;
  // a window mean never exceeds 2^31, so the top bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ACC_W-1:0] mean_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_ANT-1:0] below;
  wire               lop_cond;

  assign lop_cond  = (|ant_en_q) & (&(below | ~ant_en_q)) & (reg_lop_level != 16'd0);

  assign mean_full = p6_sum >> p6_len;

  always @(posedge clk) begin
    if (p6_valid) pwr_next[p6_slot[ANT_W-1:0]] <= mean_full[PWR_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p7_done     <= 1'b0;
      pwr_valid_q <= 1'b0;
      lop_check_q <= 1'b0;
      lop_state_q <= 1'b0;
      lop_q       <= 1'b0;
      for (a = 0; a < NUM_ANT; a = a + 1) pwr_out[a] <= {PWR_W{1'b0}};
    end else begin
      p7_done     <= p6_valid & p6_last & (p6_slot == NUM_ANT[SLOT_W-1:0] - 1'b1);
      pwr_valid_q <= p7_done;
      lop_check_q <= p7_done;
      if (p7_done) for (a = 0; a < NUM_ANT; a = a + 1) pwr_out[a] <= pwr_next[a];

      // loss of power pulses once on entering the all-below condition
      lop_q <= lop_check_q & lop_cond & ~lop_state_q;
      if (lop_check_q) lop_state_q <= lop_cond;
    end
  end

  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_pwr
      assign below[g] = (pwr_out[g] < {reg_lop_level, 8'd0});
      assign in_pwr[g*PWR_W+:PWR_W] = pwr_out[g];
    end
  endgenerate

  // ===========================================================================
  // Derotation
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
      .in_valid (s2_valid),
      .in_rotate(1'b1),
      .in_x     ({{(ROT_W - SAMPLE_W) {s2_i[SAMPLE_W-1]}}, s2_i}),
      .in_y     ({{(ROT_W - SAMPLE_W) {s2_q[SAMPLE_W-1]}}, s2_q}),
      .in_angle (s2_angle),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y),
      .out_angle(rot_residual)
  );

  // gain compensation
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

  // rounding and saturation to the bus width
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
      td_slot_q  <= slot_q + TD_SLOT_SKEW;
      if (g1_valid && slot_q + TD_SLOT_SKEW == {SLOT_W{1'b0}}) begin
        td_time_q <= td_next_q;
        td_next_q <= td_next_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    td_i_q <= sat_round(g1_x_round);
    td_q_q <= sat_round(g1_y_round);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign in_td_valid  = td_valid_q;
  assign in_td_slot   = td_slot_q;
  assign in_td_i      = td_i_q;
  assign in_td_q      = td_q_q;
  assign in_td_time   = td_time_q;
  assign in_ant_en    = ant_en_q;
  assign in_nco_inc   = inc_q;
  assign in_pwr_valid = pwr_valid_q;
  assign in_ovf       = ovf_q;
  assign in_clip      = clip_q;
  assign in_lop       = lop_q;

endmodule
