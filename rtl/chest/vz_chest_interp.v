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
  input  wire [31:0]                   trk_slope,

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
  localparam ANT_W      = NA_SHIFT;

  // ===========================================================================
  // Per-symbol values waiting for the output start
  // ===========================================================================
  reg  [DESC_W-1:0]        pend_desc;
  reg  [NUM_ANT*16-1:0]    pend_w_man;
  reg  [NUM_ANT*6-1:0]     pend_w_exp;
  reg  [5:0]               pend_g_exp;
  reg  [31:0]              pend_slope;
  reg  [31:0]              pend_slope3;

  always @(posedge clk) begin
    if (est_sos_p0) pend_desc <= est_desc_p0;
    if (trk_wload) begin
      pend_w_man <= trk_w_man;
      pend_w_exp <= trk_w_exp;
      pend_g_exp <= trk_g_exp;
      pend_slope  <= trk_slope;
      pend_slope3 <= trk_slope + {trk_slope[30:0], 1'b0};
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
  wire [ANT_W-1:0]       ant_q0  = a_q0[ANT_W-1:0];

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
    x0i_q1  <= w0[ant_q0*32+:16];
    x0q_q1  <= w0[ant_q0*32+16+:16];
    x1i_q1  <= w1[ant_q0*32+:16];
    x1q_q1  <= w1[ant_q0*32+16+:16];
    x2i_q1  <= w2[ant_q0*32+:16];
    x2q_q1  <= w2[ant_q0*32+16+:16];
    xpi_q1  <= wp_prev[ant_q0*32+:16];
    xpq_q1  <= wp_prev[ant_q0*32+16+:16];
  end

  // ===========================================================================
  // Slope of the symbol at Q1
  // ===========================================================================
  reg  [31:0]            slope;
  reg  [31:0]            slope3;

  always @(posedge clk) begin
    if (v_q0 & sos_q0) begin
      slope  <= pend_slope;
      slope3 <= pend_slope3;
    end
  end

  // ===========================================================================
  // T1 : span ends and phase terms
  // ===========================================================================
  // Items next to subcarrier 0 span -G to +G. The offset within that span
  // is f + G above subcarrier 0, and G is a power of two above f.
  wire                   near_q1   = dc0_q1 | dc1_q1;
  wire [3:0]             gsp_q1    = 4'd1 << lg_q1;
  wire [3:0]             off_q1    = {1'b0, f_q1} | (dc0_q1 ? gsp_q1 : 4'd0);
  wire [2:0]             lgs_q1    = {1'b0, lg_q1} + {2'b00, near_q1};
  wire [4:0]             span_q1   = 5'd1 << lgs_q1;
  // the right-end phase is unused at offset 0, where S - f would need a fifth bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0]             rest_q1   = span_q1 - {1'b0, off_q1};
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] slope_times;
    input [1:0]  m;
    input [31:0] r;
    input [31:0] r3;
    begin
      case (m)
        2'd0:    slope_times = 32'd0;
        2'd1:    slope_times = r;
        2'd2:    slope_times = {r[30:0], 1'b0};
        default: slope_times = r3;
      endcase
    end
  endfunction

  localparam SB_W = 2 + KIND_W + 2 + 3 + 4 + SC_W + 32;

  reg  [SB_W-1:0]        sb_t1;
  reg  signed [15:0]     left_i_t1;
  reg  signed [15:0]     left_q_t1;
  reg  signed [15:0]     right_i_t1;
  reg  signed [15:0]     right_q_t1;
  reg  [31:0]            pa_lo_t1;
  reg  [31:0]            pa_hi_t1;
  reg  [31:0]            pb_lo_t1;
  reg  [31:0]            pb_hi_t1;

  always @(posedge clk) begin
    sb_t1      <= {sos_q1, eos_q1, kind_q1, a_q1, lgs_q1, off_q1, k_q1, ri_q1, rq_q1};
    left_i_t1  <= dc0_q1 ? xpi_q1 : x0i_q1;
    left_q_t1  <= dc0_q1 ? xpq_q1 : x0q_q1;
    right_i_t1 <= dc1_q1 ? x2i_q1 : x1i_q1;
    right_q_t1 <= dc1_q1 ? x2q_q1 : x1q_q1;
    pa_lo_t1   <= slope_times(off_q1[1:0], slope, slope3);
    pa_hi_t1   <= slope_times(off_q1[3:2], slope, slope3) << 2;
    pb_lo_t1   <= slope_times(rest_q1[1:0], slope, slope3);
    pb_hi_t1   <= slope_times(rest_q1[3:2], slope, slope3) << 2;
  end

  // ===========================================================================
  // T2 : phases f·R and (S - f)·R
  // ===========================================================================
  reg  [SB_W-1:0]        sb_t2;
  reg  signed [15:0]     left_i_t2;
  reg  signed [15:0]     left_q_t2;
  reg  signed [15:0]     right_i_t2;
  reg  signed [15:0]     right_q_t2;
  reg  [31:0]            tha_t2;
  reg  [31:0]            thb_t2;

  always @(posedge clk) begin
    sb_t2      <= sb_t1;
    left_i_t2  <= left_i_t1;
    left_q_t2  <= left_q_t1;
    right_i_t2 <= right_i_t1;
    right_q_t2 <= right_q_t1;
    tha_t2     <= pa_lo_t1 + pa_hi_t1;
    thb_t2     <= pb_lo_t1 + pb_hi_t1;
  end

  // ===========================================================================
  // T3 : table values
  // ===========================================================================
  // eleven bits of each phase form the rounded table index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0]            tha_w     = tha_t2;
  wire [31:0]            thb_w     = thb_t2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0]             pha_sin   = tha_w[31:22] + {9'd0, tha_w[21]};
  wire [9:0]             phb_sin   = thb_w[31:22] + {9'd0, thb_w[21]};
  wire [9:0]             pha_cos   = pha_sin + 10'd256;
  wire [9:0]             phb_cos   = phb_sin + 10'd256;
  wire [16:0]            mag_sa;
  wire [16:0]            mag_ca;
  wire [16:0]            mag_sb;
  wire [16:0]            mag_cb;

  function [8:0] fold;
    input [8:0] ph;
    begin
      fold = ph[8] ? (9'd256 - {1'b0, ph[7:0]}) : {1'b0, ph[7:0]};
    end
  endfunction

  function signed [17:0] signed_mag;
    input [16:0] mag;
    input        neg;
    begin
      signed_mag = neg ? -$signed({1'b0, mag}) : $signed({1'b0, mag});
    end
  endfunction

  vz_chest_sinrom u_sin_a (
    .addr (fold(pha_sin[8:0])),
    .data (mag_sa)
  );

  vz_chest_sinrom u_cos_a (
    .addr (fold(pha_cos[8:0])),
    .data (mag_ca)
  );

  vz_chest_sinrom u_sin_b (
    .addr (fold(phb_sin[8:0])),
    .data (mag_sb)
  );

  vz_chest_sinrom u_cos_b (
    .addr (fold(phb_cos[8:0])),
    .data (mag_cb)
  );

  reg  [SB_W-1:0]        sb_t3;
  reg  signed [15:0]     left_i_t3;
  reg  signed [15:0]     left_q_t3;
  reg  signed [15:0]     right_i_t3;
  reg  signed [15:0]     right_q_t3;
  reg  signed [17:0]     cos_a_t3;
  reg  signed [17:0]     sin_a_t3;
  reg  signed [17:0]     cos_b_t3;
  reg  signed [17:0]     sin_b_t3;

  always @(posedge clk) begin
    sb_t3      <= sb_t2;
    left_i_t3  <= left_i_t2;
    left_q_t3  <= left_q_t2;
    right_i_t3 <= right_i_t2;
    right_q_t3 <= right_q_t2;
    cos_a_t3   <= signed_mag(mag_ca, pha_cos[9]);
    sin_a_t3   <= signed_mag(mag_sa, pha_sin[9]);
    cos_b_t3   <= signed_mag(mag_cb, phb_cos[9]);
    sin_b_t3   <= signed_mag(mag_sb, phb_sin[9]);
  end

  // ===========================================================================
  // T4 to T6 : left end turned by +f·R, right end by -(S - f)·R
  // ===========================================================================
  reg  [SB_W-1:0]        sb_t4;
  reg  signed [33:0]     m_ca_li_t4;
  reg  signed [33:0]     m_sa_lq_t4;
  reg  signed [33:0]     m_sa_li_t4;
  reg  signed [33:0]     m_ca_lq_t4;
  reg  signed [33:0]     m_cb_ri_t4;
  reg  signed [33:0]     m_sb_rq_t4;
  reg  signed [33:0]     m_sb_ri_t4;
  reg  signed [33:0]     m_cb_rq_t4;

  always @(posedge clk) begin
    sb_t4      <= sb_t3;
    m_ca_li_t4 <= cos_a_t3 * left_i_t3;
    m_sa_lq_t4 <= sin_a_t3 * left_q_t3;
    m_sa_li_t4 <= sin_a_t3 * left_i_t3;
    m_ca_lq_t4 <= cos_a_t3 * left_q_t3;
    m_cb_ri_t4 <= cos_b_t3 * right_i_t3;
    m_sb_rq_t4 <= sin_b_t3 * right_q_t3;
    m_sb_ri_t4 <= sin_b_t3 * right_i_t3;
    m_cb_rq_t4 <= cos_b_t3 * right_q_t3;
  end

  reg  [SB_W-1:0]        sb_t5;
  reg  signed [34:0]     ai_t5;
  reg  signed [34:0]     aq_t5;
  reg  signed [34:0]     bi_t5;
  reg  signed [34:0]     bq_t5;

  always @(posedge clk) begin
    sb_t5 <= sb_t4;
    ai_t5 <= {m_ca_li_t4[33], m_ca_li_t4} - {m_sa_lq_t4[33], m_sa_lq_t4};
    aq_t5 <= {m_sa_li_t4[33], m_sa_li_t4} + {m_ca_lq_t4[33], m_ca_lq_t4};
    bi_t5 <= {m_cb_ri_t4[33], m_cb_ri_t4} + {m_sb_rq_t4[33], m_sb_rq_t4};
    bq_t5 <= {m_cb_rq_t4[33], m_cb_rq_t4} - {m_sb_ri_t4[33], m_sb_ri_t4};
  end

  // a turned 16-bit value stays below 2^16 in magnitude, so 18 bits hold it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [34:0]     ai_rnd    = (ai_t5 + 35'sd32768) >>> 16;
  wire signed [34:0]     aq_rnd    = (aq_t5 + 35'sd32768) >>> 16;
  wire signed [34:0]     bi_rnd    = (bi_t5 + 35'sd32768) >>> 16;
  wire signed [34:0]     bq_rnd    = (bq_t5 + 35'sd32768) >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [SB_W-1:0]        sb_t6;
  reg  signed [17:0]     ai_t6;
  reg  signed [17:0]     aq_t6;
  reg  signed [17:0]     bi_t6;
  reg  signed [17:0]     bq_t6;

  always @(posedge clk) begin
    sb_t6 <= sb_t5;
    ai_t6 <= ai_rnd[17:0];
    aq_t6 <= aq_rnd[17:0];
    bi_t6 <= bi_rnd[17:0];
    bq_t6 <= bq_rnd[17:0];
  end

  // ===========================================================================
  // T7 and T8 : weighted sum
  // ===========================================================================
  wire [2:0]             lgs_t6    = sb_t6[SC_W+36+:3];
  wire [3:0]             off_t6    = sb_t6[SC_W+32+:4];
  wire [4:0]             left_weight_t6 = (5'd1 << lgs_t6) - {1'b0, off_t6};

  reg  [SB_W-1:0]        sb_t7;
  reg  signed [23:0]     pli_t7;
  reg  signed [23:0]     plq_t7;
  reg  signed [23:0]     pri_t7;
  reg  signed [23:0]     prq_t7;

  always @(posedge clk) begin
    sb_t7  <= sb_t6;
    pli_t7 <= ai_t6 * $signed({1'b0, left_weight_t6});
    plq_t7 <= aq_t6 * $signed({1'b0, left_weight_t6});
    pri_t7 <= bi_t6 * $signed({2'b00, off_t6});
    prq_t7 <= bq_t6 * $signed({2'b00, off_t6});
  end

  reg  [SB_W-1:0]        sb_t8;
  reg  signed [24:0]     sum_i_t8;
  reg  signed [24:0]     sum_q_t8;

  always @(posedge clk) begin
    sb_t8    <= sb_t7;
    sum_i_t8 <= {pli_t7[23], pli_t7} + {pri_t7[23], pri_t7};
    sum_q_t8 <= {plq_t7[23], plq_t7} + {prq_t7[23], prq_t7};
  end

  reg  [7:0]             v_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_t <= 8'd0;
    else v_t <= {v_t[6:0], v_q1};
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  function [15:0] sat16;
    input signed [24:0] x;
    begin
      if (x > 25'sd32767) sat16 = 16'h7FFF;
      else if (x < -25'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  wire                   v_t8      = v_t[7];
  wire                   sos_t8    = sb_t8[SB_W-1];
  wire                   eos_t8    = sb_t8[SB_W-2];
  wire [KIND_W-1:0]      kind_t8   = sb_t8[SB_W-3-:KIND_W];
  wire [1:0]             a_t8      = sb_t8[SB_W-3-KIND_W-:2];
  wire [2:0]             lgs_t8    = sb_t8[SC_W+36+:3];
  wire [SC_W-1:0]        k_t8      = sb_t8[32+:SC_W];
  wire [15:0]            ri_t8     = sb_t8[16+:16];
  wire [15:0]            rq_t8     = sb_t8[0+:16];
  wire signed [24:0]     half_t8   = $signed({20'd0, 5'd1 << lgs_t8}) >>> 1;
  wire signed [24:0]     int_i     = (sum_i_t8 + half_t8) >>> lgs_t8;
  wire signed [24:0]     int_q     = (sum_q_t8 + half_t8) >>> lgs_t8;
  wire                   zero_h    = (kind_t8 == KIND_GUARD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid <= 1'b0;
      ce_sos   <= 1'b0;
      ce_eos   <= 1'b0;
    end else begin
      ce_valid <= v_t8;
      ce_sos   <= v_t8 & sos_t8;
      ce_eos   <= v_t8 & eos_t8;
    end
  end

  always @(posedge clk) begin
    ce_sc   <= k_t8;
    ce_ant  <= a_t8;
    ce_kind <= kind_t8;
    ce_r_i  <= ri_t8;
    ce_r_q  <= rq_t8;
    ce_h_i  <= zero_h ? 16'd0 : sat16(int_i);
    ce_h_q  <= zero_h ? 16'd0 : sat16(int_q);
    if (v_t8 & sos_t8) begin
      ce_desc  <= pend_desc;
      ce_w_man <= pend_w_man;
      ce_w_exp <= pend_w_exp;
      ce_g_exp <= pend_g_exp;
    end
  end

endmodule
