// =============================================================================
// vz_mrc.v : noise-weighted maximum-ratio combiner
// =============================================================================

`include "vz_ports.vh"

module vz_mrc #(
  parameter NUM_ANT = 4
) (
  input  wire                          clk,
  input  wire                          rst_n,
  input  wire [NUM_ANT-1:0]            in_ant_en,

  // estimator output
  input  wire                          ce_valid,
  input  wire                          ce_sos,
  input  wire                          ce_eos,
  input  wire [`VZ_SC_W-1:0]           ce_sc,
  input  wire [1:0]                    ce_ant,
  input  wire [`VZ_KIND_W-1:0]         ce_kind,
  input  wire [`VZ_SAMPLE_W-1:0]       ce_r_i,
  input  wire [`VZ_SAMPLE_W-1:0]       ce_r_q,
  input  wire [`VZ_SAMPLE_W-1:0]       ce_h_i,
  input  wire [`VZ_SAMPLE_W-1:0]       ce_h_q,
  input  wire [`VZ_DESC_W-1:0]         ce_desc,
  input  wire [NUM_ANT*16-1:0]         ce_w_man,
  input  wire [NUM_ANT*6-1:0]          ce_w_exp,
  input  wire [5:0]                    ce_g_exp,

  // combined data subcarriers
  output reg                           mrc_valid,
  output reg                           mrc_sos,
  output reg                           mrc_eos,
  output reg  [`VZ_SC_W-1:0]           mrc_sc,
  output reg  [`VZ_MRC_Y_W-1:0]        mrc_y_i,
  output reg  [`VZ_MRC_Y_W-1:0]        mrc_y_q,
  output reg  [`VZ_MRC_G_W-1:0]        mrc_g,
  output reg  [`VZ_DESC_W-1:0]         mrc_desc
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam U_SHIFT  = 14;
  localparam ANT_LAST = NUM_ANT - 1;
  localparam ACC_W    = 40;
  localparam AW       = (NUM_ANT > 2) ? 2 : 1;

  // ===========================================================================
  // Per-symbol weights and context
  // ===========================================================================
  // The output shift, data flag and descriptor are used up to eight cycles
  // after the input SOS, when the next symbol may already have started. They
  // are kept in two banks, and every item carries the bank of its own symbol
  // from M1b on. At M1 the bank is ctx_wr itself, which the SOS item has just
  // switched and the next SOS has not yet.
  reg  [15:0]       w_man    [0:NUM_ANT-1];
  reg  [5:0]        w_sh     [0:NUM_ANT-1];
  reg  signed [6:0] ctx_sh   [0:1];
  reg  [DESC_W-1:0] ctx_desc [0:1];
  reg  [1:0]        ctx_data;
  reg               ctx_wr;
  reg  [5:0]        e_min;
  integer           a;

  // smallest exponent of a live antenna
  always @(*) begin
    e_min = 6'd63;
    for (a = 0; a < NUM_ANT; a = a + 1)
      if (in_ant_en[a] && (ce_w_man[a*16+:16] != 16'd0) && (ce_w_exp[a*6+:6] < e_min))
        e_min = ce_w_exp[a*6+:6];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr    <= 1'b0;
      ctx_data  <= 2'b00;
      ctx_sh[0] <= 7'sd0;
      ctx_sh[1] <= 7'sd0;
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        w_man[a] <= 16'd0;
        w_sh[a]  <= 6'd0;
      end
    end else if (ce_valid & ce_sos) begin
      ctx_wr            <= ~ctx_wr;
      ctx_data[~ctx_wr] <= (ce_desc[DESC_SYM_LSB+:SYMIDX_W] != {SYMIDX_W{1'b0}});
      ctx_sh[~ctx_wr]   <= $signed({1'b0, e_min}) - 7'sd14;
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        w_man[a] <= in_ant_en[a] ? ce_w_man[a*16+:16] : 16'd0;
        w_sh[a]  <= ((ce_w_exp[a*6+:6] - e_min) > 6'd31) ? 6'd31 : (ce_w_exp[a*6+:6] - e_min);
      end
    end
  end

  // descriptor with g in the block-exponent field
  reg  [DESC_W-1:0] desc_in;

  always @(*) begin
    desc_in = ce_desc;
    desc_in[DESC_BEXP_LSB+:DESC_BEXP_W] = ce_g_exp;
  end

  always @(posedge clk) begin
    if (ce_valid & ce_sos)
      ctx_desc[~ctx_wr] <= desc_in;
  end

  // ===========================================================================
  // M1 : weighted estimate
  // ===========================================================================
  reg                    v_m1;
  reg                    sos_m1;
  reg                    eos_m1;
  reg                    dat_m1;
  reg                    last_m1;
  reg  [SC_W-1:0]        sc_m1;
  reg  [5:0]             sh_m1;
  reg  signed [15:0]     hi_m1;
  reg  signed [15:0]     hq_m1;
  reg  signed [15:0]     ri_m1;
  reg  signed [15:0]     rq_m1;
  reg  signed [32:0]     ui_m1;
  reg  signed [32:0]     uq_m1;

  // the symbol start item takes the weights it carries
  wire          first    = ce_valid & ce_sos;
  wire [AW-1:0] ant      = ce_ant[AW-1:0];
  wire [15:0] man_in   = in_ant_en[ant] ? ce_w_man[ant*16+:16] : 16'd0;
  wire [5:0]  dexp_in  = ce_w_exp[ant*6+:6] - e_min;
  wire [15:0] man_now  = first ? man_in : w_man[ant];
  wire [5:0]  sh_now   = first ? ((dexp_in > 6'd31) ? 6'd31 : dexp_in) : w_sh[ant];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m1 <= 1'b0;
    else v_m1 <= ce_valid;
  end

  always @(posedge clk) begin
    sos_m1  <= ce_sos;
    eos_m1  <= ce_eos;
    dat_m1  <= (ce_kind == KIND_DATA);
    last_m1 <= (ce_ant == ANT_LAST[1:0]);
    sc_m1   <= ce_sc;
    sh_m1   <= sh_now;
    hi_m1   <= ce_h_i;
    hq_m1   <= ce_h_q;
    ri_m1   <= ce_r_i;
    rq_m1   <= ce_r_q;
    ui_m1   <= $signed(ce_h_i) * $signed({1'b0, man_now});
    uq_m1   <= $signed(ce_h_q) * $signed({1'b0, man_now});
  end

  // ===========================================================================
  // M2 : shift to the common exponent
  // ===========================================================================
  // shifted one bit short so the next stage only rounds
  function signed [33:0] shift_short;
    input signed [32:0] x;
    input [5:0]         sh;
    reg   [5:0]         s;
    begin
      s = sh + U_SHIFT[5:0] - 6'd1;
      shift_short = $signed({x[32], x}) >>> s;
    end
  endfunction

  function [17:0] round_sat18;
    input signed [33:0] x;
    reg   signed [33:0] t;
    begin
      t = (x + 34'sd1) >>> 1;
      if (t > 34'sd131071) round_sat18 = 18'h1FFFF;
      else if (t < -34'sd131072) round_sat18 = 18'h20000;
      else round_sat18 = t[17:0];
    end
  endfunction

  reg                    v_m1b;
  reg                    sos_m1b;
  reg                    eos_m1b;
  reg                    dat_m1b;
  reg                    last_m1b;
  reg                    ctx_m1b;
  reg  [SC_W-1:0]        sc_m1b;
  reg  signed [15:0]     hi_m1b;
  reg  signed [15:0]     hq_m1b;
  reg  signed [15:0]     ri_m1b;
  reg  signed [15:0]     rq_m1b;
  reg  signed [33:0]     ui_m1b;
  reg  signed [33:0]     uq_m1b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m1b <= 1'b0;
    else v_m1b <= v_m1;
  end

  always @(posedge clk) begin
    sos_m1b  <= sos_m1;
    eos_m1b  <= eos_m1;
    dat_m1b  <= dat_m1;
    last_m1b <= last_m1;
    ctx_m1b  <= ctx_wr;
    sc_m1b   <= sc_m1;
    hi_m1b   <= hi_m1;
    hq_m1b   <= hq_m1;
    ri_m1b   <= ri_m1;
    rq_m1b   <= rq_m1;
    ui_m1b   <= shift_short(ui_m1, sh_m1);
    uq_m1b   <= shift_short(uq_m1, sh_m1);
  end

  reg                    v_m2;
  reg                    sos_m2;
  reg                    eos_m2;
  reg                    dat_m2;
  reg                    last_m2;
  reg                    ctx_m2;
  reg  [SC_W-1:0]        sc_m2;
  reg  signed [15:0]     hi_m2;
  reg  signed [15:0]     hq_m2;
  reg  signed [15:0]     ri_m2;
  reg  signed [15:0]     rq_m2;
  reg  signed [17:0]     ui_m2;
  reg  signed [17:0]     uq_m2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m2 <= 1'b0;
    else v_m2 <= v_m1b;
  end

  always @(posedge clk) begin
    sos_m2  <= sos_m1b;
    eos_m2  <= eos_m1b;
    dat_m2  <= dat_m1b;
    last_m2 <= last_m1b;
    ctx_m2  <= ctx_m1b;
    sc_m2   <= sc_m1b;
    hi_m2   <= hi_m1b;
    hq_m2   <= hq_m1b;
    ri_m2   <= ri_m1b;
    rq_m2   <= rq_m1b;
    ui_m2   <= round_sat18(ui_m1b);
    uq_m2   <= round_sat18(uq_m1b);
  end

  // ===========================================================================
  // M3 and M4 : products and per-antenna terms
  // ===========================================================================
  reg                    v_m3;
  reg                    sos_m3;
  reg                    eos_m3;
  reg                    dat_m3;
  reg                    last_m3;
  reg                    ctx_m3;
  reg  [SC_W-1:0]        sc_m3;
  reg  signed [33:0]     p_ir_m3;
  reg  signed [33:0]     p_qq_m3;
  reg  signed [33:0]     p_iq_m3;
  reg  signed [33:0]     p_qi_m3;
  reg  signed [33:0]     p_ih_m3;
  reg  signed [33:0]     p_qh_m3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m3 <= 1'b0;
    else v_m3 <= v_m2;
  end

  always @(posedge clk) begin
    sos_m3  <= sos_m2;
    eos_m3  <= eos_m2;
    dat_m3  <= dat_m2;
    last_m3 <= last_m2;
    ctx_m3  <= ctx_m2;
    sc_m3   <= sc_m2;
    p_ir_m3 <= ui_m2 * ri_m2;
    p_qq_m3 <= uq_m2 * rq_m2;
    p_iq_m3 <= ui_m2 * rq_m2;
    p_qi_m3 <= uq_m2 * ri_m2;
    p_ih_m3 <= ui_m2 * hi_m2;
    p_qh_m3 <= uq_m2 * hq_m2;
  end

  reg                    v_m4;
  reg                    sos_m4;
  reg                    eos_m4;
  reg                    dat_m4;
  reg                    last_m4;
  reg                    ctx_m4;
  reg  [SC_W-1:0]        sc_m4;
  reg  signed [34:0]     ty_i_m4;
  reg  signed [34:0]     ty_q_m4;
  reg  signed [34:0]     tg_m4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m4 <= 1'b0;
    else v_m4 <= v_m3;
  end

  always @(posedge clk) begin
    sos_m4  <= sos_m3;
    eos_m4  <= eos_m3;
    dat_m4  <= dat_m3;
    last_m4 <= last_m3;
    ctx_m4  <= ctx_m3;
    sc_m4   <= sc_m3;
    ty_i_m4 <= {p_ir_m3[33], p_ir_m3} + {p_qq_m3[33], p_qq_m3};
    ty_q_m4 <= {p_iq_m3[33], p_iq_m3} - {p_qi_m3[33], p_qi_m3};
    tg_m4   <= {p_ih_m3[33], p_ih_m3} + {p_qh_m3[33], p_qh_m3};
  end

  // ===========================================================================
  // M5 : sum over antennas
  // ===========================================================================
  reg                    v_m5;
  reg                    sos_m5;
  reg                    eos_m5;
  reg                    dat_m5;
  reg                    ctx_m5;
  reg  signed [6:0]      sh_m5;
  reg  [SC_W-1:0]        sc_m5;
  reg  signed [ACC_W-1:0] acc_yi;
  reg  signed [ACC_W-1:0] acc_yq;
  reg  signed [ACC_W-1:0] acc_g;
  reg                    first_ant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_m5      <= 1'b0;
      first_ant <= 1'b1;
    end else begin
      v_m5 <= v_m4 & last_m4;
      if (v_m4) first_ant <= last_m4;
    end
  end

  always @(posedge clk) begin
    if (v_m4) begin
      acc_yi <= (first_ant ? {ACC_W{1'b0}} : acc_yi) + {{(ACC_W-35){ty_i_m4[34]}}, ty_i_m4};
      acc_yq <= (first_ant ? {ACC_W{1'b0}} : acc_yq) + {{(ACC_W-35){ty_q_m4[34]}}, ty_q_m4};
      acc_g  <= (first_ant ? {ACC_W{1'b0}} : acc_g) + {{(ACC_W-35){tg_m4[34]}}, tg_m4};
      if (first_ant) begin
        sos_m5 <= sos_m4;
        dat_m5 <= dat_m4 & ctx_data[ctx_m4];
        ctx_m5 <= ctx_m4;
        sh_m5  <= ctx_sh[ctx_m4];
        sc_m5  <= sc_m4;
      end
      eos_m5 <= eos_m4;
    end
  end

  // ===========================================================================
  // M6 : output scale
  // ===========================================================================
  // twice the scaled value, rounded in the next stage
  function signed [ACC_W+15:0] scale2;
    input signed [ACC_W-1:0] x;
    input signed [6:0]       sh;
    reg   signed [ACC_W+15:0] t;
    begin
      t = {{16{x[ACC_W-1]}}, x};
      if (sh > 7'sd0) scale2 = t >>> (sh - 7'sd1);
      else scale2 = t <<< (7'sd1 - sh);
    end
  endfunction

  function [17:0] sat_s18;
    input signed [ACC_W+15:0] x2;
    reg   signed [ACC_W+15:0] x;
    begin
      x = (x2 + 56'sd1) >>> 1;
      if (x > 56'sd131071) sat_s18 = 18'h1FFFF;
      else if (x < -56'sd131072) sat_s18 = 18'h20000;
      else sat_s18 = x[17:0];
    end
  endfunction

  function [17:0] sat_u18;
    input signed [ACC_W+15:0] x2;
    reg   signed [ACC_W+15:0] x;
    begin
      x = (x2 + 56'sd1) >>> 1;
      if (x > 56'sd262143) sat_u18 = 18'h3FFFF;
      else if (x < 56'sd0) sat_u18 = 18'h00000;
      else sat_u18 = x[17:0];
    end
  endfunction

  reg                      v_m5b;
  reg                      sos_m5b;
  reg                      eos_m5b;
  reg                      dat_m5b;
  reg                      ctx_m5b;
  reg  [SC_W-1:0]          sc_m5b;
  reg  signed [ACC_W+15:0] yi2_m5b;
  reg  signed [ACC_W+15:0] yq2_m5b;
  reg  signed [ACC_W+15:0] g2_m5b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m5b <= 1'b0;
    else v_m5b <= v_m5;
  end

  always @(posedge clk) begin
    sos_m5b <= sos_m5;
    eos_m5b <= eos_m5;
    dat_m5b <= dat_m5;
    ctx_m5b <= ctx_m5;
    sc_m5b  <= sc_m5;
    yi2_m5b <= scale2(acc_yi, sh_m5);
    yq2_m5b <= scale2(acc_yq, sh_m5);
    g2_m5b  <= scale2(acc_g, sh_m5);
  end

  reg               v_m6;
  reg               sos_m6;
  reg               ctx_m6;
  reg  [SC_W-1:0]   sc_m6;
  reg  [17:0]       yi_m6;
  reg  [17:0]       yq_m6;
  reg  [17:0]       g_m6;
  reg               pend_sos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_m6     <= 1'b0;
      pend_sos <= 1'b0;
    end else begin
      v_m6 <= v_m5b & dat_m5b;
      if (v_m5b & sos_m5b) pend_sos <= 1'b1;
      else if (v_m5b & dat_m5b) pend_sos <= 1'b0;
    end
  end

  always @(posedge clk) begin
    sos_m6 <= (v_m5b & sos_m5b) | pend_sos;
    ctx_m6 <= ctx_m5b;
    sc_m6  <= sc_m5b;
    yi_m6  <= sat_s18(yi2_m5b);
    yq_m6  <= sat_s18(yq2_m5b);
    g_m6   <= sat_u18(g2_m5b);
  end

  // ===========================================================================
  // Output, one subcarrier held back so the last one carries eos
  // ===========================================================================
  reg held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      mrc_valid <= 1'b0;
      mrc_eos   <= 1'b0;
    end else begin
      mrc_valid <= 1'b0;
      mrc_eos   <= 1'b0;
      if (v_m6) begin
        mrc_valid <= held;
        held      <= 1'b1;
      end else if (v_m5b & eos_m5b & held) begin
        mrc_valid <= 1'b1;
        mrc_eos   <= 1'b1;
        held      <= 1'b0;
      end
    end
  end

  // held subcarrier
  reg  [SC_W-1:0] h_sc;
  reg  [17:0]     h_yi;
  reg  [17:0]     h_yq;
  reg  [17:0]     h_g;
  reg             h_sos;
  reg             h_ctx;

  always @(posedge clk) begin
    if (v_m6) begin
      h_sc  <= sc_m6;
      h_yi  <= yi_m6;
      h_yq  <= yq_m6;
      h_g   <= g_m6;
      h_sos <= sos_m6;
      h_ctx <= ctx_m6;
    end
    if ((v_m6 & held) | (v_m5b & eos_m5b & held & ~v_m6)) begin
      mrc_sc   <= h_sc;
      mrc_y_i  <= h_yi;
      mrc_y_q  <= h_yq;
      mrc_g    <= h_g;
      mrc_desc <= ctx_desc[h_ctx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mrc_sos <= 1'b0;
    else if ((v_m6 & held) | (v_m5b & eos_m5b & held & ~v_m6)) mrc_sos <= h_sos;
    else mrc_sos <= 1'b0;
  end

endmodule
