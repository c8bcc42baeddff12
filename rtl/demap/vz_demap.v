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

  localparam UNIT_W   = 22;
  localparam RES_W    = 26;
  localparam GAIN_W   = 18;
  localparam LANES    = 5;
  localparam LAST     = 15;

  // PAM step c = sqrt(3 / (2 (M^2 - 1))) in units of 2^-16, by bits per axis
  localparam [15:0] STEP_1 = 16'd46341;
  localparam [15:0] STEP_2 = 16'd20724;
  localparam [15:0] STEP_3 = 16'd10112;
  localparam [15:0] STEP_4 = 16'd5026;
  localparam [15:0] STEP_5 = 16'd2510;

  integer s;
  integer i;

  // ===========================================================================
  // Symbol context, taken at the input SOS
  // ===========================================================================
  wire       take_sos;
  wire [2:0] desc_bits;
  reg  [2:0] sym_bits;
  reg        sym_mode;
  reg  [7:0] sym_scale;
  reg  [DESC_W-1:0] sym_desc;

  assign take_sos  = mrc_valid & mrc_sos;
  // Codes above 1024-QAM are illegal and never committed; they demap as 1024-QAM
  assign desc_bits = (mrc_desc[DESC_M_LSB+2]) ? 3'd5 : mrc_desc[DESC_M_LSB +: 2] + 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_bits  <= 3'd1;
      sym_mode  <= 1'b0;
      sym_scale <= 8'd0;
      sym_desc  <= {DESC_W{1'b0}};
    end else if (take_sos) begin
      sym_bits  <= desc_bits;
      sym_mode  <= reg_out_mode;
      sym_scale <= reg_llr_scale;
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
  reg  [CSI_W-1:0]  csi_s2;
  reg  [UNIT_W-1:0] unit_d [2:8];
  reg  [GAIN_W-1:0] gain_d [2:12];

  assign unit_full = g_s1 * step;
  assign gain_full = step * scale_s1;

  always @(posedge clk) begin
    unit_d[2] <= unit_full[33:12];
    gain_d[2] <= gain_full[23:6];
    csi_s2  <= g_s1[MRC_G_W-1] ? {CSI_W{1'b1}} : g_s1[MRC_G_W-2 -: CSI_W];
  end

  // ===========================================================================
  // Side band, stages 2 to 15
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
  reg [CSI_W-1:0]          csi_d   [3:LAST];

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
    for (s = 3; s <= LAST; s = s + 1) begin
      sc_d[s]   <= sc_d[s-1];
      yi_d[s]   <= yi_d[s-1];
      yq_d[s]   <= yq_d[s-1];
      g_d[s]    <= g_d[s-1];
      bits_d[s] <= bits_d[s-1];
      mode_d[s] <= mode_d[s-1];
    end
    csi_d[3]  <= csi_s2;
    for (s = 4; s <= LAST; s = s + 1)
      csi_d[s] <= csi_d[s-1];
    for (s = 3; s <= 8; s = s + 1)
      unit_d[s] <= unit_d[s-1];
    for (s = 3; s <= 12; s = s + 1)
      gain_d[s] <= gain_d[s-1];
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
  // Stages 8 to 15: one lane per axis bit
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
        .BIT      (p)
      ) u_lane_i (
        .clk      (clk),
        .level_s7 (lev_i[7]),
        .bits_s7  (bits_d[7]),
        .unit_s8  (unit_d[8]),
        .y_s9     (yi_q4_s9),
        .gain_s12 (gain_d[12]),
        .mag_s15  (mag[p]),
        .gray_s15 (gray[p])
      );

      vz_demap_lane #(
        .BIT      (p)
      ) u_lane_q (
        .clk      (clk),
        .level_s7 (lev_q[7]),
        .bits_s7  (bits_d[7]),
        .unit_s8  (unit_d[8]),
        .y_s9     (yq_q4_s9),
        .gain_s12 (gain_d[12]),
        .mag_s15  (mag[LANES+p]),
        .gray_s15 (gray[LANES+p])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 16: sign, bit order and output register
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
      if (i < width) begin
        lane_sel = width - 4'd1 - i[3:0];
        soft_word[LLR_W*i +: LLR_W] = llr[lane_sel];
      end else if (i < 2 * width) begin
        lane_sel = 4'd5 + 2 * width - 4'd1 - i[3:0];
        soft_word[LLR_W*i +: LLR_W] = llr[lane_sel];
      end
    end
  end

  always @(*) begin
    sym_word = {SB_DATA_W{1'b0}};
    sym_word[SBD_YI_LSB +: MRC_Y_W] = yi_d[LAST];
    sym_word[SBD_YQ_LSB +: MRC_Y_W] = yq_d[LAST];
    sym_word[SBD_G_LSB  +: MRC_G_W] = g_d[LAST];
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
