// =============================================================================
// vz_chest_interp.v : grid-span delay and frequency interpolation
// =============================================================================

`include "vz_ports.vh"

module vz_chest_interp #(
  parameter NUM_ANT = 4
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // items after the update
  input  wire                          est_valid_p9,
  input  wire                          est_sos_p9,
  input  wire                          est_eos_p9,
  input  wire [`VZ_SC_W-1:0]           est_k_p9,
  input  wire [1:0]                    est_ant_p9,
  input  wire [`VZ_KIND_W-1:0]         est_kind_p9,
  input  wire [2:0]                    est_f_p9,
  input  wire [1:0]                    est_lg_p9,
  input  wire                          est_pop_p9,
  input  wire                          est_dc0_p9,
  input  wire                          est_dc1_p9,
  input  wire [`VZ_SAMPLE_W-1:0]       est_ri_p9,
  input  wire [`VZ_SAMPLE_W-1:0]       est_rq_p9,
  input  wire                          est_gw_valid,
  input  wire [NUM_ANT*32-1:0]         est_gw_data,

  // per-symbol values of the symbol entering
  input  wire                          est_sos_p0,
  input  wire [`VZ_DESC_W-1:0]         est_desc_p0,
  input  wire                          trk_wload,
  input  wire [NUM_ANT*16-1:0]         trk_w_man,
  input  wire [NUM_ANT*6-1:0]          trk_w_exp,
  input  wire [5:0]                    trk_g_exp,
  input  wire signed [17:0]            trk_dc_cos,
  input  wire signed [17:0]            trk_dc_sin,

  // estimator output
  output reg                           ce_valid,
  output reg                           ce_sos,
  output reg                           ce_eos,
  output reg  [`VZ_SC_W-1:0]           ce_sc,
  output reg  [1:0]                    ce_ant,
  output reg  [`VZ_KIND_W-1:0]         ce_kind,
  output reg  [`VZ_SAMPLE_W-1:0]       ce_r_i,
  output reg  [`VZ_SAMPLE_W-1:0]       ce_r_q,
  output reg  [`VZ_SAMPLE_W-1:0]       ce_h_i,
  output reg  [`VZ_SAMPLE_W-1:0]       ce_h_q,
  output reg  [`VZ_DESC_W-1:0]         ce_desc,
  output reg  [NUM_ANT*16-1:0]         ce_w_man,
  output reg  [NUM_ANT*6-1:0]          ce_w_exp,
  output reg  [5:0]                    ce_g_exp,

  // occupancy for the bound checker
  output wire [7:0]                    itp_occ,
  output wire [3:0]                    itp_gq_occ
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam FIFO_DEPTH = 32 * NUM_ANT;
  localparam FIFO_AW    = $clog2(FIFO_DEPTH);
  localparam ENTRY_W    = 2 + KIND_W + 3 + 2 + 2 + 3 + SC_W + 32;
  localparam WORD_W     = NUM_ANT * 32;
  localparam NA_SHIFT   = (NUM_ANT == 4) ? 2 : 1;

  // ===========================================================================
  // Per-symbol values waiting for the output start
  // ===========================================================================
  reg  [DESC_W-1:0]        pend_desc;
  reg  [NUM_ANT*16-1:0]    pend_w_man;
  reg  [NUM_ANT*6-1:0]     pend_w_exp;
  reg  [5:0]               pend_g_exp;
  reg  signed [17:0]       pend_dc_cos;
  reg  signed [17:0]       pend_dc_sin;

  always @(posedge clk) begin
    if (est_sos_p0) pend_desc <= est_desc_p0;
    if (trk_wload) begin
      pend_w_man <= trk_w_man;
      pend_w_exp <= trk_w_exp;
      pend_g_exp <= trk_g_exp;
      pend_dc_cos <= trk_dc_cos;
      pend_dc_sin <= trk_dc_sin;
    end
  end

  // ===========================================================================
  // Item delay
  // ===========================================================================
  reg  [FIFO_AW-1:0] wp;
  reg  [FIFO_AW-1:0] rp;
  reg  [FIFO_AW:0]   occ;
  reg  [3:0]         eos_cnt;
  reg  [1:0]         th_lg;
  wire [FIFO_AW:0]   thresh = ((({{(FIFO_AW-3){1'b0}}, 4'd2} << th_lg)) + 1'b1) << NA_SHIFT;
  wire               pop    = (occ != 0) & ((occ >= thresh) | (eos_cnt != 4'd0));
  wire [ENTRY_W-1:0] wr_entry = {est_sos_p9, est_eos_p9, est_kind_p9, est_f_p9, est_ant_p9,
                                 est_lg_p9, est_pop_p9, est_dc0_p9, est_dc1_p9, est_k_p9,
                                 est_rq_p9, est_ri_p9};
  wire [ENTRY_W-1:0] rd_entry;

  // eos of the head entry, kept beside the RAM
  reg  [FIFO_DEPTH-1:0] eos_bits;
  wire                  pop_eos = pop & eos_bits[rp];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp      <= {FIFO_AW{1'b0}};
      rp      <= {FIFO_AW{1'b0}};
      occ     <= {(FIFO_AW+1){1'b0}};
      eos_cnt <= 4'd0;
      th_lg   <= 2'd1;
    end else begin
      if (est_valid_p9) begin
        wp    <= wp + 1'b1;
        th_lg <= est_lg_p9;
      end
      if (pop) rp <= rp + 1'b1;
      occ     <= occ + {{FIFO_AW{1'b0}}, est_valid_p9} - {{FIFO_AW{1'b0}}, pop};
      eos_cnt <= eos_cnt + {3'd0, est_valid_p9 & est_eos_p9} - {3'd0, pop_eos};
    end
  end

  always @(posedge clk) begin
    if (est_valid_p9) eos_bits[wp] <= est_eos_p9;
  end

  vz_ram_dp #(
    .DEPTH   (FIFO_DEPTH),
    .WIDTH   (ENTRY_W)
  ) u_delay (
    .clk     (clk),
    .wr_en   (est_valid_p9),
    .wr_addr (wp),
    .wr_data (wr_entry),
    .rd_en   (pop),
    .rd_addr (rp),
    .rd_data (rd_entry)
  );

  assign itp_occ = {{(7-FIFO_AW){1'b0}}, occ};

  // ===========================================================================
  // Grid words
  // ===========================================================================
  reg  [WORD_W-1:0] gq [0:7];
  reg  [2:0]        gq_wp;
  reg  [2:0]        gq_rp;
  reg  [WORD_W-1:0] prev;

  always @(posedge clk) begin
    if (est_gw_valid) gq[gq_wp] <= est_gw_data;
  end

  // ===========================================================================
  // Q0 : head item
  // ===========================================================================
  reg                    v_q0;
  wire                   sos_q0  = rd_entry[ENTRY_W-1];
  wire                   eos_q0  = rd_entry[ENTRY_W-2];
  wire [KIND_W-1:0]      kind_q0 = rd_entry[ENTRY_W-3-:KIND_W];
  wire [2:0]             f_q0    = rd_entry[ENTRY_W-3-KIND_W-:3];
  wire [1:0]             a_q0    = rd_entry[ENTRY_W-6-KIND_W-:2];
  wire [1:0]             lg_q0   = rd_entry[ENTRY_W-8-KIND_W-:2];
  wire                   pop_q0  = rd_entry[ENTRY_W-10-KIND_W];
  wire                   dc0_q0  = rd_entry[ENTRY_W-11-KIND_W];
  wire                   dc1_q0  = rd_entry[ENTRY_W-12-KIND_W];
  wire [SC_W-1:0]        k_q0    = rd_entry[32+:SC_W];
  wire [15:0]            rq_q0   = rd_entry[16+:16];
  wire [15:0]            ri_q0   = rd_entry[0+:16];

  wire                   gpop    = v_q0 & pop_q0;
  wire [2:0]             rp_eff  = gq_rp + {2'b00, gpop};
  wire [WORD_W-1:0]      w0      = gq[rp_eff];
  wire [WORD_W-1:0]      w1      = gq[rp_eff+3'd1];
  wire [WORD_W-1:0]      w2      = gq[rp_eff+3'd2];
  wire [WORD_W-1:0]      wp_prev = gpop ? gq[gq_rp] : prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q0  <= 1'b0;
      gq_wp <= 3'd0;
      gq_rp <= 3'd0;
    end else begin
      v_q0  <= pop;
      if (est_gw_valid) gq_wp <= gq_wp + 3'd1;
      if (gpop) gq_rp <= rp_eff;
    end
  end

  always @(posedge clk) begin
    if (gpop) prev <= gq[gq_rp];
  end

  assign itp_gq_occ = {1'b0, gq_wp - gq_rp};

  // ===========================================================================
  // Q1 : values of this antenna
  // ===========================================================================
  reg                    v_q1;
  reg                    sos_q1;
  reg                    eos_q1;
  reg  [KIND_W-1:0]      kind_q1;
  reg  [2:0]             f_q1;
  reg  [1:0]             a_q1;
  reg  [1:0]             lg_q1;
  reg                    dc0_q1;
  reg                    dc1_q1;
  reg  [SC_W-1:0]        k_q1;
  reg  [15:0]            ri_q1;
  reg  [15:0]            rq_q1;
  reg  signed [15:0]     x0i_q1;
  reg  signed [15:0]     x0q_q1;
  reg  signed [15:0]     x1i_q1;
  reg  signed [15:0]     x1q_q1;
  reg  signed [15:0]     x2i_q1;
  reg  signed [15:0]     x2q_q1;
  reg  signed [15:0]     xpi_q1;
  reg  signed [15:0]     xpq_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_q1 <= 1'b0;
    else v_q1 <= v_q0;
  end

  always @(posedge clk) begin
    sos_q1  <= sos_q0;
    eos_q1  <= eos_q0;
    kind_q1 <= kind_q0;
    f_q1    <= f_q0;
    a_q1    <= a_q0;
    lg_q1   <= lg_q0;
    dc0_q1  <= dc0_q0;
    dc1_q1  <= dc1_q0;
    k_q1    <= k_q0;
    ri_q1   <= ri_q0;
    rq_q1   <= rq_q0;
    x0i_q1  <= w0[a_q0*32+:16];
    x0q_q1  <= w0[a_q0*32+16+:16];
    x1i_q1  <= w1[a_q0*32+:16];
    x1q_q1  <= w1[a_q0*32+16+:16];
    x2i_q1  <= w2[a_q0*32+:16];
    x2q_q1  <= w2[a_q0*32+16+:16];
    xpi_q1  <= wp_prev[a_q0*32+:16];
    xpq_q1  <= wp_prev[a_q0*32+16+:16];
  end

  // ===========================================================================
  // R1 to R3 : subcarrier 0 from its neighbours with the slope removed
  // ===========================================================================
  // v(0) = (v(G)·exp(-jθ) + v(-G)·exp(+jθ)) / 2, written as cos·sum and sin·difference
  reg  signed [17:0]     dc_cos;
  reg  signed [17:0]     dc_sin;

  always @(posedge clk) begin
    if (v_q0 & sos_q0) begin
      dc_cos <= pend_dc_cos;
      dc_sin <= pend_dc_sin;
    end
  end

  wire signed [15:0] lo_i = dc0_q1 ? xpi_q1 : x0i_q1;
  wire signed [15:0] lo_q = dc0_q1 ? xpq_q1 : x0q_q1;
  wire signed [15:0] hi_i = dc0_q1 ? x1i_q1 : x2i_q1;
  wire signed [15:0] hi_q = dc0_q1 ? x1q_q1 : x2q_q1;

  reg  signed [16:0]     si_r1;
  reg  signed [16:0]     sq_r1;
  reg  signed [16:0]     di_r1;
  reg  signed [16:0]     dq_r1;
  reg  signed [34:0]     m_ci_r2;
  reg  signed [34:0]     m_sq_r2;
  reg  signed [34:0]     m_cq_r2;
  reg  signed [34:0]     m_si_r2;
  reg  signed [35:0]     re_r3;
  reg  signed [35:0]     im_r3;

  always @(posedge clk) begin
    si_r1   <= {hi_i[15], hi_i} + {lo_i[15], lo_i};
    sq_r1   <= {hi_q[15], hi_q} + {lo_q[15], lo_q};
    di_r1   <= {hi_i[15], hi_i} - {lo_i[15], lo_i};
    dq_r1   <= {hi_q[15], hi_q} - {lo_q[15], lo_q};

    m_ci_r2 <= dc_cos * si_r1;
    m_sq_r2 <= dc_sin * dq_r1;
    m_cq_r2 <= dc_cos * sq_r1;
    m_si_r2 <= dc_sin * di_r1;

    re_r3   <= {m_ci_r2[34], m_ci_r2} + {m_sq_r2[34], m_sq_r2};
    im_r3   <= {m_cq_r2[34], m_cq_r2} - {m_si_r2[34], m_si_r2};
  end

  // item fields beside the rotation
  localparam SB_W = 2 + KIND_W + 3 + 2 + 2 + 2 + SC_W + 96;
  wire [SB_W-1:0] sb_q1 = {sos_q1, eos_q1, kind_q1, f_q1, a_q1, lg_q1, dc0_q1, dc1_q1, k_q1,
                           ri_q1, rq_q1, x0i_q1, x0q_q1, x1i_q1, x1q_q1};
  reg  [SB_W-1:0] sb_r1;
  reg  [SB_W-1:0] sb_r2;
  reg  [SB_W-1:0] sb_r3;
  reg  [2:0]      v_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_r <= 3'd0;
    else v_r <= {v_r[1:0], v_q1};
  end

  always @(posedge clk) begin
    sb_r1 <= sb_q1;
    sb_r2 <= sb_r1;
    sb_r3 <= sb_r2;
  end

  wire                   v_r3    = v_r[2];
  wire                   sos_r3  = sb_r3[SB_W-1];
  wire                   eos_r3  = sb_r3[SB_W-2];
  wire [KIND_W-1:0]      kind_r3 = sb_r3[SB_W-3-:KIND_W];
  wire [2:0]             f_r3    = sb_r3[SB_W-3-KIND_W-:3];
  wire [1:0]             a_r3    = sb_r3[SB_W-6-KIND_W-:2];
  wire [1:0]             lg_r3   = sb_r3[SB_W-8-KIND_W-:2];
  wire                   dc0_r3  = sb_r3[SB_W-10-KIND_W];
  wire                   dc1_r3  = sb_r3[SB_W-11-KIND_W];
  wire [SC_W-1:0]        k_r3    = sb_r3[96+:SC_W];
  wire [15:0]            ri_r3   = sb_r3[80+:16];
  wire [15:0]            rq_r3   = sb_r3[64+:16];
  wire [15:0]            x0i_r3  = sb_r3[48+:16];
  wire [15:0]            x0q_r3  = sb_r3[32+:16];
  wire [15:0]            x1i_r3  = sb_r3[16+:16];
  wire [15:0]            x1q_r3  = sb_r3[0+:16];

  // ===========================================================================
  // Q2 : span ends
  // ===========================================================================
  function [15:0] sat16;
    input signed [35:0] x;
    begin
      if (x > 36'sd32767) sat16 = 16'h7FFF;
      else if (x < -36'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  wire signed [35:0] dc_i = (re_r3 + 36'sd65536) >>> 17;
  wire signed [35:0] dc_q = (im_r3 + 36'sd65536) >>> 17;

  reg                    v_q2;
  reg                    sos_q2;
  reg                    eos_q2;
  reg  [KIND_W-1:0]      kind_q2;
  reg  [2:0]             f_q2;
  reg  [1:0]             a_q2;
  reg  [1:0]             lg_q2;
  reg  [SC_W-1:0]        k_q2;
  reg  [15:0]            ri_q2;
  reg  [15:0]            rq_q2;
  reg  signed [15:0]     v0i_q2;
  reg  signed [15:0]     v0q_q2;
  reg  signed [15:0]     v1i_q2;
  reg  signed [15:0]     v1q_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_q2 <= 1'b0;
    else v_q2 <= v_r3;
  end

  always @(posedge clk) begin
    sos_q2  <= sos_r3;
    eos_q2  <= eos_r3;
    kind_q2 <= kind_r3;
    f_q2    <= f_r3;
    a_q2    <= a_r3;
    lg_q2   <= lg_r3;
    k_q2    <= k_r3;
    ri_q2   <= ri_r3;
    rq_q2   <= rq_r3;
    v0i_q2  <= dc0_r3 ? sat16(dc_i) : x0i_r3;
    v0q_q2  <= dc0_r3 ? sat16(dc_q) : x0q_r3;
    v1i_q2  <= dc1_r3 ? sat16(dc_i) : x1i_r3;
    v1q_q2  <= dc1_r3 ? sat16(dc_q) : x1q_r3;
  end

  // ===========================================================================
  // Q3 : interpolation weights
  // ===========================================================================
  wire [3:0] span   = 4'd1 << lg_q2;
  wire [3:0] w_left = span - {1'b0, f_q2};

  reg                    v_q3;
  reg                    sos_q3;
  reg                    eos_q3;
  reg  [KIND_W-1:0]      kind_q3;
  reg  [1:0]             a_q3;
  reg  [1:0]             lg_q3;
  reg  [SC_W-1:0]        k_q3;
  reg  [15:0]            ri_q3;
  reg  [15:0]            rq_q3;
  reg  signed [20:0]     p0i_q3;
  reg  signed [20:0]     p0q_q3;
  reg  signed [20:0]     p1i_q3;
  reg  signed [20:0]     p1q_q3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_q3 <= 1'b0;
    else v_q3 <= v_q2;
  end

  always @(posedge clk) begin
    sos_q3  <= sos_q2;
    eos_q3  <= eos_q2;
    kind_q3 <= kind_q2;
    a_q3    <= a_q2;
    lg_q3   <= lg_q2;
    k_q3    <= k_q2;
    ri_q3   <= ri_q2;
    rq_q3   <= rq_q2;
    p0i_q3  <= v0i_q2 * $signed({1'b0, w_left});
    p0q_q3  <= v0q_q2 * $signed({1'b0, w_left});
    p1i_q3  <= v1i_q2 * $signed({2'b00, f_q2});
    p1q_q3  <= v1q_q2 * $signed({2'b00, f_q2});
  end

  // ===========================================================================
  // Q4 : output
  // ===========================================================================
  wire signed [21:0] half   = $signed({18'd0, 4'd1 << lg_q3}) >>> 1;
  wire signed [21:0] sum_i  = p0i_q3 + p1i_q3 + half;
  wire signed [21:0] sum_q  = p0q_q3 + p1q_q3 + half;
  // a weighted mean of two 16-bit values fits 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [21:0] int_i  = sum_i >>> lg_q3;
  wire signed [21:0] int_q  = sum_q >>> lg_q3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               zero_h = (kind_q3 == KIND_GUARD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid <= 1'b0;
      ce_sos   <= 1'b0;
      ce_eos   <= 1'b0;
    end else begin
      ce_valid <= v_q3;
      ce_sos   <= v_q3 & sos_q3;
      ce_eos   <= v_q3 & eos_q3;
    end
  end

  always @(posedge clk) begin
    ce_sc   <= k_q3;
    ce_ant  <= a_q3;
    ce_kind <= kind_q3;
    ce_r_i  <= ri_q3;
    ce_r_q  <= rq_q3;
    ce_h_i  <= zero_h ? 16'd0 : int_i[15:0];
    ce_h_q  <= zero_h ? 16'd0 : int_q[15:0];
    if (v_q3 & sos_q3) begin
      ce_desc  <= pend_desc;
      ce_w_man <= pend_w_man;
      ce_w_exp <= pend_w_exp;
      ce_g_exp <= pend_g_exp;
    end
  end

endmodule
