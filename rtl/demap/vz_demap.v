// =============================================================================
// vz_demap.v : max-log soft-bit demapper for Gray square QAM
// =============================================================================

`include "vz_ports.vh"

module vz_demap (
  input  wire                      clk,
  input  wire                      rst_n,

  input  wire [7:0]                reg_llr_scale,
  input  wire                      reg_out_mode,

  input  wire                      mrc_valid,
  input  wire                      mrc_sos,
  input  wire                      mrc_eos,
  input  wire [`VZ_SC_W-1:0]       mrc_sc,
  input  wire [`VZ_MRC_Y_W-1:0]    mrc_y_i,
  input  wire [`VZ_MRC_Y_W-1:0]    mrc_y_q,
  input  wire [`VZ_MRC_G_W-1:0]    mrc_g,
  input  wire [`VZ_DESC_W-1:0]     mrc_desc,

  output reg                       dm_valid,
  output reg                       dm_sos,
  output reg                       dm_eos,
  output reg  [`VZ_SC_W-1:0]       dm_sc,
  output reg  [`VZ_SB_DATA_W-1:0]  dm_data,
  output reg  [`VZ_CSI_W-1:0]      dm_csi,
  output reg  [`VZ_DESC_W-1:0]     dm_desc
);

`include "vz_defs.vh"
`include "vz_desc.vh"
`include "vz_stream.vh"

  localparam UNIT_W    = 22;
  localparam RES_W     = 26;
  localparam GAIN_W    = 18;
  localparam LANES     = 5;
  localparam LAST      = 16;
  localparam CSI_SUM_W = 10;
  localparam SHIFTED_W = 53;

  // PAM step c = sqrt(3 / (2 (M^2 - 1))) in units of 2^-16, by bits per axis
  localparam [15:0] STEP_1 = 16'd46341;
  localparam [15:0] STEP_2 = 16'd20724;
  localparam [15:0] STEP_3 = 16'd10112;
  localparam [15:0] STEP_4 = 16'd5026;
  localparam [15:0] STEP_5 = 16'd2510;

  // combined-gain exponent g, clamped to the combiner's range
  localparam signed [DESC_BEXP_W-1:0] EXP_MIN    = -6'sd24;
  localparam signed [DESC_BEXP_W-1:0] EXP_MAX    = 6'sd24;
  localparam [DESC_BEXP_W-1:0]        SHIFT_BIAS = 6'd24;

  // CSI code 64 is 0 dB; the extra 1 centres each eighth of an octave
  localparam signed [CSI_SUM_W-1:0]   CSI_OFFSET = 10'sd65;
  localparam signed [CSI_SUM_W-1:0]   CSI_TOP    = 10'sd255;

  integer s;
  integer i;
  integer n;
  integer m;
  integer slot;

  // exponent clamp
  function [DESC_BEXP_W-1:0] exp_clamp;
    input [DESC_BEXP_W-1:0] field;
    begin
      if ($signed(field) > EXP_MAX)
        exp_clamp = EXP_MAX;
      else if ($signed(field) < EXP_MIN)
        exp_clamp = EXP_MIN;
      else
        exp_clamp = field;
    end
  endfunction

  // ===========================================================================
  // Symbol context, taken at the input SOS
  // ===========================================================================
  wire                   take_sos;
  wire [2:0]             desc_bits;
  wire [DESC_BEXP_W-1:0] desc_exp;
  reg  [2:0]             sym_bits;
  reg                    sym_mode;
  reg  [7:0]             sym_scale;
  reg  [DESC_BEXP_W-1:0] sym_exp;
  reg  [DESC_W-1:0]      sym_desc;

  assign take_sos  = mrc_valid & mrc_sos;
  assign desc_exp  = mrc_desc[DESC_BEXP_LSB +: DESC_BEXP_W];
  // Codes above 1024-QAM are illegal and never committed; they demap as 1024-QAM
  assign desc_bits = (mrc_desc[DESC_M_LSB+2]) ? 3'd5 : mrc_desc[DESC_M_LSB +: 2] + 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_bits  <= 3'd1;
      sym_mode  <= 1'b0;
      sym_scale <= 8'd0;
      sym_exp   <= {DESC_BEXP_W{1'b0}};
      sym_desc  <= {DESC_W{1'b0}};
    end else if (take_sos) begin
      sym_bits  <= desc_bits;
      sym_mode  <= reg_out_mode;
      sym_scale <= reg_llr_scale;
      sym_exp   <= desc_exp;
      sym_desc  <= mrc_desc;
    end
  end

  // ===========================================================================
  // Stage 1: input register
  // ===========================================================================
  reg                      valid_s1;
  reg                      sos_s1;
  reg                      eos_s1;
  reg [SC_W-1:0]           sc_s1;
  reg signed [MRC_Y_W-1:0] yi_s1;
  reg signed [MRC_Y_W-1:0] yq_s1;
  reg [MRC_G_W-1:0]        g_s1;
  reg [2:0]                bits_s1;
  reg                      mode_s1;
  reg [7:0]                scale_s1;
  reg [DESC_BEXP_W-1:0]    exp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      sos_s1   <= 1'b0;
      eos_s1   <= 1'b0;
    end else begin
      valid_s1 <= mrc_valid;
      sos_s1   <= take_sos;
      eos_s1   <= mrc_valid & mrc_eos;
    end
  end

  always @(posedge clk) begin
    sc_s1    <= mrc_sc;
    yi_s1    <= mrc_y_i;
    yq_s1    <= mrc_y_q;
    g_s1     <= mrc_g;
    bits_s1  <= take_sos ? desc_bits : sym_bits;
    mode_s1  <= take_sos ? reg_out_mode : sym_mode;
    scale_s1 <= take_sos ? reg_llr_scale : sym_scale;
    exp_s1   <= take_sos ? desc_exp : sym_exp;
  end

  // ===========================================================================
  // Stage 2: threshold unit c*g and scale gain c*s
  // ===========================================================================
  reg [15:0] step;

  always @(*) begin
    case (bits_s1)
      3'd1:    step = STEP_1;
      3'd2:    step = STEP_2;
      3'd3:    step = STEP_3;
      3'd4:    step = STEP_4;
      default: step = STEP_5;
    endcase
  end

  // Low product bits are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] unit_full;
  wire [23:0] gain_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [UNIT_W-1:0] unit_d [2:8];
  reg  [GAIN_W-1:0] gain_d [2:12];

  assign unit_full = g_s1 * step;
  assign gain_full = step * scale_s1;

  always @(posedge clk) begin
    unit_d[2] <= unit_full[33:12];
    gain_d[2] <= gain_full[23:6];
  end

  // ===========================================================================
  // Side band, stages 2 to 16
  // ===========================================================================
  reg                      valid_d [2:LAST];
  reg                      sos_d   [2:LAST];
  reg                      eos_d   [2:LAST];
  reg [SC_W-1:0]           sc_d    [2:LAST];
  reg [MRC_Y_W-1:0]        yi_d    [2:LAST];
  reg [MRC_Y_W-1:0]        yq_d    [2:LAST];
  reg [MRC_G_W-1:0]        g_d     [2:LAST];
  reg [2:0]                bits_d  [2:LAST];
  reg                      mode_d  [2:LAST];
  reg [DESC_BEXP_W-1:0]    exp_d   [2:LAST];
  reg [CSI_W-1:0]          csi_s4;
  reg [CSI_W-1:0]          csi_d   [5:LAST];
  reg [DESC_BEXP_W-1:0]    shift_s14;
  reg [SHIFTED_W-1:0]      above_s14;
  reg [DESC_BEXP_W-1:0]    shift_next;
  reg [DESC_BEXP_W:0]      above_lsb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 2; s <= LAST; s = s + 1) begin
        valid_d[s] <= 1'b0;
        sos_d[s]   <= 1'b0;
        eos_d[s]   <= 1'b0;
      end
    end else begin
      valid_d[2] <= valid_s1;
      sos_d[2]   <= sos_s1;
      eos_d[2]   <= eos_s1;
      for (s = 3; s <= LAST; s = s + 1) begin
        valid_d[s] <= valid_d[s-1];
        sos_d[s]   <= sos_d[s-1];
        eos_d[s]   <= eos_d[s-1];
      end
    end
  end

  always @(posedge clk) begin
    sc_d[2]   <= sc_s1;
    yi_d[2]   <= yi_s1;
    yq_d[2]   <= yq_s1;
    g_d[2]    <= g_s1;
    bits_d[2] <= bits_s1;
    mode_d[2] <= mode_s1;
    exp_d[2]  <= exp_s1;
    for (s = 3; s <= LAST; s = s + 1) begin
      sc_d[s]   <= sc_d[s-1];
      yi_d[s]   <= yi_d[s-1];
      yq_d[s]   <= yq_d[s-1];
      g_d[s]    <= g_d[s-1];
      bits_d[s] <= bits_d[s-1];
      mode_d[s] <= mode_d[s-1];
      exp_d[s]  <= exp_d[s-1];
    end
    csi_d[5]  <= csi_s4;
    for (s = 6; s <= LAST; s = s + 1)
      csi_d[s] <= csi_d[s-1];
    for (s = 3; s <= 8; s = s + 1)
      unit_d[s] <= unit_d[s-1];
    for (s = 3; s <= 12; s = s + 1)
      gain_d[s] <= gain_d[s-1];
  end

  // ===========================================================================
  // Stage 14: exponent shift of the lane products and the bits that saturate
  // ===========================================================================
  always @(*) begin
    shift_next = exp_clamp(exp_d[13]) + SHIFT_BIAS;
    above_lsb  = {1'b0, shift_next} + 7'd6;
  end

  always @(posedge clk) begin
    shift_s14 <= shift_next;
    for (m = 0; m < SHIFTED_W; m = m + 1)
      above_s14[m] <= (m[DESC_BEXP_W:0] >= above_lsb);
  end

  // ===========================================================================
  // CSI, stages 2 to 4: eighths of an octave of G 2^-g
  // ===========================================================================
  reg  [4:0]                  lead;
  reg  [4:0]                  csi_lead_s2;
  reg                         csi_zero_s2;
  reg  [DESC_BEXP_W-1:0]      csi_exp_s2;
  // Only the three bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MRC_G_W+2:0]          csi_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CSI_SUM_W-1:0] csi_sum;
  reg  signed [CSI_SUM_W-1:0] csi_sum_s3;
  reg                         csi_zero_s3;

  // leading one of G
  always @(*) begin
    lead = 5'd0;
    for (n = 0; n < MRC_G_W; n = n + 1)
      if (g_s1[n])
        lead = n[4:0];
  end

  always @(posedge clk) begin
    csi_lead_s2 <= lead;
    csi_zero_s2 <= ~|g_s1;
    csi_exp_s2  <= exp_clamp(exp_s1);
  end

  // three bits below the leading one, then 8 (lead - g) + bits + 65
  assign csi_norm = {g_d[2], 3'd0} >> csi_lead_s2;
  assign csi_sum  = $signed({2'd0, csi_lead_s2, csi_norm[2:0]})
                  - $signed({csi_exp_s2[DESC_BEXP_W-1], csi_exp_s2, 3'd0})
                  + CSI_OFFSET;

  always @(posedge clk) begin
    csi_sum_s3  <= csi_sum;
    csi_zero_s3 <= csi_zero_s2;
  end

  always @(posedge clk) begin
    if (csi_zero_s3 || csi_sum_s3[CSI_SUM_W-1])
      csi_s4 <= {CSI_W{1'b0}};
    else if (csi_sum_s3 > CSI_TOP)
      csi_s4 <= {CSI_W{1'b1}};
    else
      csi_s4 <= csi_sum_s3[CSI_W-1:0];
  end

  // ===========================================================================
  // Stages 3 to 7: level decision, one bit per stage
  // ===========================================================================
  // Stage 3 decides level bit 4 and stage 7 bit 0. The residual is y*16 minus
  // the trial threshold; bits at or above the axis width stay zero.
  reg signed [RES_W-1:0] res_i [2:6];
  reg signed [RES_W-1:0] res_q [2:6];
  reg [4:0]              lev_i [3:7];
  reg [4:0]              lev_q [3:7];

  always @(*) begin
    res_i[2] = {{(RES_W-MRC_Y_W-4){yi_d[2][MRC_Y_W-1]}}, yi_d[2], 4'd0};
    res_q[2] = {{(RES_W-MRC_Y_W-4){yq_d[2][MRC_Y_W-1]}}, yq_d[2], 4'd0};
  end

  genvar k;
  generate
    for (k = 4; k >= 0; k = k - 1) begin : g_sar
      localparam ST = 7 - k;
      wire                    active;
      wire                    bit_i;
      wire                    bit_q;

      assign active = (bits_d[ST-1] > k);
      assign bit_i  = active & ~res_i[ST-1][RES_W-1];
      assign bit_q  = active & ~res_q[ST-1][RES_W-1];

      if (k == 4) begin : g_first
        always @(posedge clk) begin
          lev_i[ST] <= {bit_i, 4'd0};
          lev_q[ST] <= {bit_q, 4'd0};
        end
      end else begin : g_next
        always @(posedge clk) begin
          lev_i[ST] <= lev_i[ST-1] | ({4'd0, bit_i} << k);
          lev_q[ST] <= lev_q[ST-1] | ({4'd0, bit_q} << k);
        end
      end

      if (k > 0) begin : g_res
        wire [RES_W-1:0] step_k;

        assign step_k = {{(RES_W-UNIT_W){1'b0}}, unit_d[ST-1]} << k;

        always @(posedge clk) begin
          if (!active)
            res_i[ST] <= res_i[ST-1];
          else if (bit_i)
            res_i[ST] <= res_i[ST-1] - $signed(step_k);
          else
            res_i[ST] <= res_i[ST-1] + $signed(step_k);
          if (!active)
            res_q[ST] <= res_q[ST-1];
          else if (bit_q)
            res_q[ST] <= res_q[ST-1] - $signed(step_k);
          else
            res_q[ST] <= res_q[ST-1] + $signed(step_k);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Stages 8 to 16: one lane per axis bit
  // ===========================================================================
  wire signed [UNIT_W-1:0] yi_q4_s9;
  wire signed [UNIT_W-1:0] yq_q4_s9;
  wire [4:0]               mag  [0:2*LANES-1];
  wire                     gray [0:2*LANES-1];

  assign yi_q4_s9 = {yi_d[9], 4'd0};
  assign yq_q4_s9 = {yq_d[9], 4'd0};

  genvar p;
  generate
    for (p = 0; p < LANES; p = p + 1) begin : g_lane
      vz_demap_lane #(
        .BIT (p)
      ) u_lane_i (
        .clk       (clk),
        .level_s7  (lev_i[7]),
        .bits_s7   (bits_d[7]),
        .unit_s8   (unit_d[8]),
        .y_s9      (yi_q4_s9),
        .gain_s12  (gain_d[12]),
        .shift_s14 (shift_s14),
        .above_s14 (above_s14),
        .mag_s16   (mag[p]),
        .gray_s16  (gray[p])
      );

      vz_demap_lane #(
        .BIT (p)
      ) u_lane_q (
        .clk       (clk),
        .level_s7  (lev_q[7]),
        .bits_s7   (bits_d[7]),
        .unit_s8   (unit_d[8]),
        .y_s9      (yq_q4_s9),
        .gain_s12  (gain_d[12]),
        .shift_s14 (shift_s14),
        .above_s14 (above_s14),
        .mag_s16   (mag[LANES+p]),
        .gray_s16  (gray[LANES+p])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 17: sign, bit order and output register
  // ===========================================================================
  // Soft bit i of the subcarrier is b_i: in-phase bits from the most
  // significant down, then quadrature bits the same way.
  reg [LLR_W-1:0]     llr [0:2*LANES-1];
  reg [SB_DATA_W-1:0] soft_word;
  reg [SB_DATA_W-1:0] sym_word;
  reg [3:0]           lane_sel;
  reg [3:0]           width;

  always @(*) begin
    for (i = 0; i < 2 * LANES; i = i + 1)
      llr[i] = gray[i] ? (~{1'b0, mag[i]} + 1'b1) : {1'b0, mag[i]};
  end

  always @(*) begin
    soft_word = {SB_DATA_W{1'b0}};
    width     = {1'b0, bits_d[LAST]};
    lane_sel  = 4'd0;
    for (i = 0; i < 2 * LANES; i = i + 1) begin
      if (i < width)
        lane_sel = width - 4'd1 - i[3:0];
      else
        lane_sel = 4'd5 + 2 * width - 4'd1 - i[3:0];

      // select by comparison, so that no lane number reads past the table
      if (i < 2 * width) begin
        for (slot = 0; slot < 2 * LANES; slot = slot + 1)
          if (lane_sel == slot[3:0])
            soft_word[LLR_W*i +: LLR_W] = llr[slot];
      end
    end
  end

  always @(*) begin
    sym_word = {SB_DATA_W{1'b0}};
    sym_word[SBD_YI_LSB +: MRC_Y_W] = yi_d[LAST];
    sym_word[SBD_YQ_LSB +: MRC_Y_W] = yq_d[LAST];
    sym_word[SBD_G_LSB  +: MRC_G_W] = g_d[LAST];
    sym_word[SBD_GEXP_LSB +: DESC_BEXP_W] = exp_d[LAST];
    sym_word[SBD_MODE_BIT]          = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid <= 1'b0;
      dm_sos   <= 1'b0;
      dm_eos   <= 1'b0;
      dm_desc  <= {DESC_W{1'b0}};
    end else begin
      dm_valid <= valid_d[LAST];
      dm_sos   <= sos_d[LAST];
      dm_eos   <= eos_d[LAST];
      if (sos_d[LAST])
        dm_desc <= sym_desc;
    end
  end

  always @(posedge clk) begin
    dm_sc   <= sc_d[LAST];
    dm_csi  <= csi_d[LAST];
    dm_data <= mode_d[LAST] ? sym_word : soft_word;
  end

endmodule
