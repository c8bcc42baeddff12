// =============================================================================
// vz_input_power.v : windowed mean power and loss of power
// =============================================================================

`include "vz_ports.vh"

module vz_input_power #(
    parameter NUM_ANT = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_ANT-1:0] ant_en,
    input wire [       15:0] reg_lop_level,

    input wire                    in_valid,
    input wire [             1:0] in_slot,
    input wire [`VZ_SAMPLE_W-1:0] in_i,
    input wire [`VZ_SAMPLE_W-1:0] in_q,
    input wire                    in_first,
    input wire                    in_last,
    input wire [             3:0] in_len,

    output wire [NUM_ANT*`VZ_PWR_W-1:0] pwr,
    output wire                         pwr_valid,
    output wire                         lop
);

  localparam SAMPLE_W = `VZ_SAMPLE_W;
  localparam PWR_W = `VZ_PWR_W;
  localparam SLOT_W = 2;
  localparam ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam SQ_W = 2 * SAMPLE_W;
  localparam ACC_LO_W = 24;
  localparam ACC_HI_W = 23;
  localparam ACC_W = ACC_LO_W + ACC_HI_W;

  integer                    a;

  // ===========================================================================
  // P3: squares
  // ===========================================================================
  reg                        p3_valid;
  reg         [  SLOT_W-1:0] p3_slot;
  reg         [    SQ_W-1:0] p3_sq_i;
  reg         [    SQ_W-1:0] p3_sq_q;
  reg                        p3_first;
  reg                        p3_last;
  reg         [         3:0] p3_len;
  wire signed [SAMPLE_W-1:0] in_i_signed;
  wire signed [SAMPLE_W-1:0] in_q_signed;

  assign in_i_signed = in_i;
  assign in_q_signed = in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p3_valid <= 1'b0;
    else p3_valid <= in_valid;
  end

  always @(posedge clk) begin
    p3_slot  <= in_slot;
    p3_sq_i  <= in_i_signed * in_i_signed;
    p3_sq_q  <= in_q_signed * in_q_signed;
    p3_first <= in_first;
    p3_last  <= in_last;
    p3_len   <= in_len;
  end

  // ===========================================================================
  // P4: |y|^2 of one sample
  // ===========================================================================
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

  // ===========================================================================
  // P5 and P6: window sums
  // ===========================================================================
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

  // ===========================================================================
  // P7: window mean and loss of power
  // ===========================================================================
  // all antennas presented together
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

  assign lop_cond  = (|ant_en) & (&(below | ~ant_en)) & (reg_lop_level != 16'd0);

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

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_pwr
      assign below[g] = (pwr_out[g] < {reg_lop_level, 8'd0});
      assign pwr[g*PWR_W+:PWR_W] = pwr_out[g];
    end
  endgenerate

  assign pwr_valid = pwr_valid_q;
  assign lop       = lop_q;

endmodule
