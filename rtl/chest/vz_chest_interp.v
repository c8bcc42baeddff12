// =============================================================================
// vz_chest_interp.v : grid-span delay and cubic frequency interpolation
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
  output wire [4:0]                    itp_gq_occ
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
  reg  [31:0]              pend_slope5;

  always @(posedge clk) begin
    if (est_sos_p0) pend_desc <= est_desc_p0;
    if (trk_wload) begin
      pend_w_man <= trk_w_man;
      pend_w_exp <= trk_w_exp;
      pend_g_exp <= trk_g_exp;
      pend_slope  <= trk_slope;
      pend_slope3 <= trk_slope + {trk_slope[30:0], 1'b0};
      pend_slope5 <= trk_slope + {trk_slope[29:0], 2'b00};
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
  wire [FIFO_AW:0]   thresh = ((({{(FIFO_AW-3){1'b0}}, 4'd3} << th_lg)) + 1'b1) << NA_SHIFT;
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
    .rst_n   (rst_n),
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
  // A symbol that starts while the previous one drains stays ahead of its own
  // threshold. After a D 24 symbol on four antennas it can lead by 84 items,
  // twelve grid words at D 6, so the large build queues 16 words. The
  // pointers carry bits above the index to give the exact occupancy.
  localparam GQ_AW    = (NUM_ANT == 4) ? 4 : 3;
  localparam GQ_DEPTH = 1 << GQ_AW;

  reg  [WORD_W-1:0] gq [0:GQ_DEPTH-1];
  reg  [4:0]        gq_wp;
  reg  [4:0]        gq_rp;
  reg  [WORD_W-1:0] prev;
  reg  [WORD_W-1:0] prev2;

  always @(posedge clk) begin
    if (est_gw_valid) gq[gq_wp[GQ_AW-1:0]] <= est_gw_data;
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

  wire                   gpop     = v_q0 & pop_q0;
  wire [4:0]             rp_eff   = gq_rp + {4'd0, gpop};
  wire [GQ_AW-1:0]       rx_0     = rp_eff[GQ_AW-1:0];
  wire [GQ_AW-1:0]       rx_1     = rx_0 + {{(GQ_AW-2){1'b0}}, 2'd1};
  wire [GQ_AW-1:0]       rx_2     = rx_0 + {{(GQ_AW-2){1'b0}}, 2'd2};
  wire [GQ_AW-1:0]       rx_3     = rx_0 + {{(GQ_AW-2){1'b0}}, 2'd3};
  wire [WORD_W-1:0]      w0       = gq[rx_0];
  wire [WORD_W-1:0]      w1       = gq[rx_1];
  wire [WORD_W-1:0]      w2       = gq[rx_2];
  wire [WORD_W-1:0]      w3       = gq[rx_3];
  wire [WORD_W-1:0]      wm1      = gpop ? gq[gq_rp[GQ_AW-1:0]] : prev;
  wire [WORD_W-1:0]      wm2      = gpop ? prev : prev2;
  wire [ANT_W-1:0]       ant_q0   = a_q0[ANT_W-1:0];

  // grid index of the band edge, Ku/G = 13·2^(n_code + 3 - log2 G)
  wire [NCODE_W-1:0]     ncode_q0  = pend_desc[DESC_N_LSB+:NCODE_W];
  wire [3:0]             edge_sh   = {1'b0, ncode_q0} + 4'd3 - {2'b00, lg_q0};
  wire [SC_W-1:0]        edge_q0   = {{(SC_W-4){1'b0}}, 4'd13} << edge_sh;
  reg  [SC_W-1:0]        edge_low;
  reg  [SC_W-1:0]        edge_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q0  <= 1'b0;
      gq_wp <= 5'd0;
      gq_rp <= 5'd0;
    end else begin
      v_q0  <= pop;
      if (est_gw_valid) gq_wp <= gq_wp + 5'd1;
      if (gpop) gq_rp <= rp_eff;
    end
  end

  always @(posedge clk) begin
    if (gpop) begin
      prev  <= gq[gq_rp[GQ_AW-1:0]];
      prev2 <= prev;
    end
    if (v_q0 & sos_q0) begin
      edge_low  <= -edge_q0;
      edge_high <= edge_q0 - 1'b1;
    end
  end

  assign itp_gq_occ = gq_wp - gq_rp;

  // ===========================================================================
  // Q1 : grid values of this antenna, gL - 2G to gL + 3G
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
  reg  [191:0]           x_q1;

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
    x_q1    <= {w3[ant_q0*32+:32], w2[ant_q0*32+:32], w1[ant_q0*32+:32],
                w0[ant_q0*32+:32], wm1[ant_q0*32+:32], wm2[ant_q0*32+:32]};
  end

  // ===========================================================================
  // T1 : stencil, tap values and tap offsets
  // ===========================================================================
  localparam [2:0] ST_INNER = 3'd0;
  localparam [2:0] ST_LOW   = 3'd1;
  localparam [2:0] ST_HIGH  = 3'd2;
  localparam [2:0] ST_DC_A  = 3'd3;
  localparam [2:0] ST_DC_B  = 3'd4;
  localparam [2:0] ST_DC_C  = 3'd5;
  localparam [2:0] ST_DC_D  = 3'd6;

  wire signed [SC_W-1:0] kg_q1     = $signed(k_q1) >>> lg_q1;
  reg  [2:0]             stencil_q1;

  always @(*) begin
    if (dc1_q1) stencil_q1 = ST_DC_B;
    else if (dc0_q1) stencil_q1 = ST_DC_C;
    else if (kg_q1 == -2) stencil_q1 = ST_DC_A;
    else if (kg_q1 == 1) stencil_q1 = ST_DC_D;
    else if (kg_q1 == $signed(edge_low)) stencil_q1 = ST_LOW;
    else if (kg_q1 >= $signed(edge_high)) stencil_q1 = ST_HIGH;
    else stencil_q1 = ST_INNER;
  end

  // tap words, 0 to 5 for gL - 2G to gL + 3G
  function [11:0] tap_words;
    input [2:0] stencil;
    begin
      case (stencil)
        ST_LOW:  tap_words = {3'd2, 3'd3, 3'd4, 3'd5};
        ST_HIGH: tap_words = {3'd0, 3'd1, 3'd2, 3'd3};
        ST_DC_A: tap_words = {3'd1, 3'd2, 3'd3, 3'd5};
        ST_DC_B: tap_words = {3'd1, 3'd2, 3'd4, 3'd5};
        ST_DC_C: tap_words = {3'd0, 3'd1, 3'd3, 3'd4};
        ST_DC_D: tap_words = {3'd0, 3'd2, 3'd3, 3'd4};
        default: tap_words = {3'd1, 3'd2, 3'd3, 3'd4};
      endcase
    end
  endfunction

  wire [11:0]            words_q1  = tap_words(stencil_q1);

  function [31:0] tap_value;
    input [191:0] values;
    input [2:0]   word;
    begin
      case (word)
        3'd0:    tap_value = values[0+:32];
        3'd1:    tap_value = values[32+:32];
        3'd2:    tap_value = values[64+:32];
        3'd3:    tap_value = values[96+:32];
        3'd4:    tap_value = values[128+:32];
        default: tap_value = values[160+:32];
      endcase
    end
  endfunction

  localparam SB_W = 2 + KIND_W + 2 + SC_W + 32;

  reg  [SB_W-1:0]        sb_t1;
  reg  [7:0]             wa_t1;

  always @(posedge clk) begin
    sb_t1 <= {sos_q1, eos_q1, kind_q1, a_q1, k_q1, ri_q1, rq_q1};
    wa_t1 <= {stencil_q1, lg_q1 - 2'd1, f_q1};
  end

  // ===========================================================================
  // Slope of the symbol at T1
  // ===========================================================================
  reg  [31:0]            slope;
  reg  [31:0]            slope3;
  reg  [31:0]            slope5;

  always @(posedge clk) begin
    if (v_q1 & sos_q1) begin
      slope  <= pend_slope;
      slope3 <= pend_slope3;
      slope5 <= pend_slope5;
    end
  end

  function [31:0] slope_times;
    input [2:0]  m;
    input [31:0] r;
    input [31:0] r3;
    input [31:0] r5;
    begin
      case (m)
        3'd0:    slope_times = 32'd0;
        3'd1:    slope_times = r;
        3'd2:    slope_times = {r[30:0], 1'b0};
        3'd3:    slope_times = r3;
        3'd4:    slope_times = {r[29:0], 2'b00};
        3'd5:    slope_times = r5;
        default: slope_times = {r3[30:0], 1'b0};
      endcase
    end
  endfunction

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

  // ===========================================================================
  // Weights and side band
  // ===========================================================================
  reg  [SB_W-1:0]        sb_t2;
  reg  [SB_W-1:0]        sb_t3;
  reg  [SB_W-1:0]        sb_t4;
  reg  [SB_W-1:0]        sb_t5;
  reg  [SB_W-1:0]        sb_t6;
  reg  [SB_W-1:0]        sb_t7;
  reg  [SB_W-1:0]        sb_t8;
  reg  [7:0]             wa_t2;
  reg  [7:0]             wa_t3;
  reg  [7:0]             wa_t4;
  reg  [7:0]             wa_t5;
  reg  [7:0]             wa_t6;
  wire [71:0]            weights_t6;

  always @(posedge clk) begin
    sb_t2 <= sb_t1;
    sb_t3 <= sb_t2;
    sb_t4 <= sb_t3;
    sb_t5 <= sb_t4;
    sb_t6 <= sb_t5;
    sb_t7 <= sb_t6;
    sb_t8 <= sb_t7;
    wa_t2 <= wa_t1;
    wa_t3 <= wa_t2;
    wa_t4 <= wa_t3;
    wa_t5 <= wa_t4;
    wa_t6 <= wa_t5;
  end

  vz_chest_wtrom u_weights (
    .addr (wa_t6),
    .data (weights_t6)
  );

  // ===========================================================================
  // T1 to T8 : each tap turned to the phase of the item and weighted
  // ===========================================================================
  // A tap right of the item (m = k - g below 0) is turned by -|m|·R, so
  // every phase is formed from a non-negative product as in the alignment.
  genvar tp;
  generate
    for (tp = 0; tp < 4; tp = tp + 1) begin : g_tap
      wire [2:0]         word_q1 = words_q1[9-3*tp+:3];
      reg  [31:0]        value_t1;
      reg  signed [5:0]  m_t1;

      always @(posedge clk) begin
        value_t1 <= tap_value(x_q1, word_q1);
        m_t1     <= $signed({3'b000, f_q1}) - ($signed({3'b000, word_q1} - 6'sd2) <<< lg_q1);
      end

      // an offset lies within ±24, so five bits hold its magnitude
      /* verilator lint_off UNUSEDSIGNAL */
      wire [5:0]         mag_t1  = m_t1[5] ? -m_t1 : m_t1;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [31:0]        value_t2;
      reg                neg_t2;
      reg  [31:0]        lo_t2;
      reg  [31:0]        hi_t2;

      always @(posedge clk) begin
        value_t2 <= value_t1;
        neg_t2   <= m_t1[5];
        lo_t2    <= slope_times({1'b0, mag_t1[1:0]}, slope, slope3, slope5);
        hi_t2    <= slope_times(mag_t1[4:2], slope, slope3, slope5) << 2;
      end

      // eleven bits of the phase form the rounded table index
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0]        th_t2   = lo_t2 + hi_t2;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [31:0]        value_t3;
      reg                neg_t3;
      reg  [10:0]        th_t3;

      always @(posedge clk) begin
        value_t3 <= value_t2;
        neg_t3   <= neg_t2;
        th_t3    <= th_t2[31:21];
      end

      wire [9:0]         ph_sin  = th_t3[10:1] + {9'd0, th_t3[0]};
      wire [9:0]         ph_cos  = ph_sin + 10'd256;
      wire [16:0]        mag_sin;
      wire [16:0]        mag_cos;

      vz_chest_sinrom u_sin (
        .addr (fold(ph_sin[8:0])),
        .data (mag_sin)
      );

      vz_chest_sinrom u_cos (
        .addr (fold(ph_cos[8:0])),
        .data (mag_cos)
      );

      reg  [31:0]        value_t4;
      reg  signed [17:0] cos_t4;
      reg  signed [17:0] sin_t4;

      always @(posedge clk) begin
        value_t4 <= value_t3;
        cos_t4   <= signed_mag(mag_cos, ph_cos[9]);
        sin_t4   <= signed_mag(mag_sin, ph_sin[9] ^ neg_t3);
      end

      reg  signed [33:0] ci_t5;
      reg  signed [33:0] sq_t5;
      reg  signed [33:0] si_t5;
      reg  signed [33:0] cq_t5;

      always @(posedge clk) begin
        ci_t5 <= cos_t4 * $signed(value_t4[15:0]);
        sq_t5 <= sin_t4 * $signed(value_t4[31:16]);
        si_t5 <= sin_t4 * $signed(value_t4[15:0]);
        cq_t5 <= cos_t4 * $signed(value_t4[31:16]);
      end

      reg  signed [34:0] re_t6;
      reg  signed [34:0] im_t6;

      always @(posedge clk) begin
        re_t6 <= {ci_t5[33], ci_t5} - {sq_t5[33], sq_t5};
        im_t6 <= {si_t5[33], si_t5} + {cq_t5[33], cq_t5};
      end

      // a turned 16-bit value stays below 2^16 in magnitude, so 18 bits hold it
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [34:0] re_rnd  = (re_t6 + 35'sd32768) >>> 16;
      wire signed [34:0] im_rnd  = (im_t6 + 35'sd32768) >>> 16;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  signed [17:0] ai_t7;
      reg  signed [17:0] aq_t7;
      reg  signed [17:0] wt_t7;

      always @(posedge clk) begin
        ai_t7 <= re_rnd[17:0];
        aq_t7 <= im_rnd[17:0];
        wt_t7 <= $signed(weights_t6[54-18*tp+:18]);
      end

      reg  signed [35:0] pi_t8;
      reg  signed [35:0] pq_t8;

      always @(posedge clk) begin
        pi_t8 <= wt_t7 * ai_t7;
        pq_t8 <= wt_t7 * aq_t7;
      end
    end
  endgenerate

  // ===========================================================================
  // T9 and T10 : sum of the weighted taps
  // ===========================================================================
  reg  [SB_W-1:0]        sb_t9;
  reg  signed [36:0]     si_lo_t9;
  reg  signed [36:0]     si_hi_t9;
  reg  signed [36:0]     sq_lo_t9;
  reg  signed [36:0]     sq_hi_t9;

  always @(posedge clk) begin
    sb_t9    <= sb_t8;
    si_lo_t9 <= {g_tap[0].pi_t8[35], g_tap[0].pi_t8} + {g_tap[1].pi_t8[35], g_tap[1].pi_t8};
    si_hi_t9 <= {g_tap[2].pi_t8[35], g_tap[2].pi_t8} + {g_tap[3].pi_t8[35], g_tap[3].pi_t8};
    sq_lo_t9 <= {g_tap[0].pq_t8[35], g_tap[0].pq_t8} + {g_tap[1].pq_t8[35], g_tap[1].pq_t8};
    sq_hi_t9 <= {g_tap[2].pq_t8[35], g_tap[2].pq_t8} + {g_tap[3].pq_t8[35], g_tap[3].pq_t8};
  end

  reg  [SB_W-1:0]        sb_t10;
  reg  signed [37:0]     sum_i_t10;
  reg  signed [37:0]     sum_q_t10;

  always @(posedge clk) begin
    sb_t10    <= sb_t9;
    sum_i_t10 <= {si_lo_t9[36], si_lo_t9} + {si_hi_t9[36], si_hi_t9};
    sum_q_t10 <= {sq_lo_t9[36], sq_lo_t9} + {sq_hi_t9[36], sq_hi_t9};
  end

  reg  [9:0]             v_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_t <= 10'd0;
    else v_t <= {v_t[8:0], v_q1};
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  function [15:0] sat16;
    input signed [37:0] x;
    begin
      if (x > 38'sd32767) sat16 = 16'h7FFF;
      else if (x < -38'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  wire                   v_t10     = v_t[9];
  wire                   sos_t10   = sb_t10[SB_W-1];
  wire                   eos_t10   = sb_t10[SB_W-2];
  wire [KIND_W-1:0]      kind_t10  = sb_t10[SB_W-3-:KIND_W];
  wire [1:0]             a_t10     = sb_t10[SB_W-3-KIND_W-:2];
  wire [SC_W-1:0]        k_t10     = sb_t10[32+:SC_W];
  wire [15:0]            ri_t10    = sb_t10[16+:16];
  wire [15:0]            rq_t10    = sb_t10[0+:16];
  wire signed [37:0]     int_i     = (sum_i_t10 + 38'sd32768) >>> 16;
  wire signed [37:0]     int_q     = (sum_q_t10 + 38'sd32768) >>> 16;
  wire                   zero_h    = (kind_t10 == KIND_GUARD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid <= 1'b0;
      ce_sos   <= 1'b0;
      ce_eos   <= 1'b0;
    end else begin
      ce_valid <= v_t10;
      ce_sos   <= v_t10 & sos_t10;
      ce_eos   <= v_t10 & eos_t10;
    end
  end

  always @(posedge clk) begin
    ce_sc   <= k_t10;
    ce_ant  <= a_t10;
    ce_kind <= kind_t10;
    ce_r_i  <= ri_t10;
    ce_r_q  <= rq_t10;
    ce_h_i  <= zero_h ? 16'd0 : sat16(int_i);
    ce_h_q  <= zero_h ? 16'd0 : sat16(int_q);
    if (v_t10 & sos_t10) begin
      ce_desc  <= pend_desc;
      ce_w_man <= pend_w_man;
      ce_w_exp <= pend_w_exp;
      ce_g_exp <= pend_g_exp;
    end
  end

endmodule
