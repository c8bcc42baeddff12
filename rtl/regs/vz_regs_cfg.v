// =============================================================================
// vz_regs_cfg.v : shadow, pending and active configuration
// =============================================================================

`include "vz_ports.vh"

module vz_regs_cfg #(
  parameter LOG2_NMAX = 12
) (
  input  wire                            clk,
  input  wire                            rst_n,

  // register writes
  input  wire                            cfg_wr,
  input  wire                            cfg_sel_shd0,
  input  wire                            cfg_sel_shd1,
  input  wire                            cfg_sel_commit,
  input  wire [`VZ_APB_DATA_W-1:0]       cfg_wdata,
  input  wire [`VZ_APB_DATA_W/8-1:0]     cfg_wstrb,

  // application point
  input  wire                            seq_apply,
  input  wire                            seq_apply_late,

  // configuration sets and commit status
  output wire [`VZ_CFG_W-1:0]            cfg_shadow,
  output wire [`VZ_CFG_W-1:0]            cfg_act,
  output wire [`VZ_TAG_W-1:0]            cfg_act_tag,
  output wire [`VZ_CFG_W-1:0]            cfg_pend,
  output wire [`VZ_FRAME_W-1:0]          cfg_pend_frame,
  output wire                            cfg_pend_valid,
  output wire                            cfg_pend_now,
  output wire                            cfg_late,
  output wire                            cfg_illegal,
  output wire [3:0]                      cfg_cause,
  output wire                            cfg_commit_bad
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_regmap.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam NCODE_MAX = LOG2_NMAX - LOG2_NMIN;

  // ===========================================================================
  // Shadow registers
  // ===========================================================================
  reg [NCODE_W-1:0] shd_n_q;
  reg [LCODE_W-1:0] shd_l_q;
  reg [BCODE_W-1:0] shd_b_q;
  reg [DCODE_W-1:0] shd_d_q;
  reg [MCODE_W-1:0] shd_m_q;
  reg [KDATA_W-1:0] shd_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_n_q <= CFG_DEF_N;
      shd_l_q <= CFG_DEF_L;
      shd_b_q <= CFG_DEF_B;
      shd_d_q <= CFG_DEF_D;
      shd_m_q <= CFG_DEF_M;
      shd_k_q <= CFG_DEF_K;
    end else if (cfg_wr) begin
      if (cfg_sel_shd0 & cfg_wstrb[RF_CFG0_N_LSB/8])
        shd_n_q <= cfg_wdata[RF_CFG0_N_LSB +: RF_CFG0_N_W];
      if (cfg_sel_shd0 & cfg_wstrb[RF_CFG0_B_LSB/8])
        shd_b_q <= cfg_wdata[RF_CFG0_B_LSB +: RF_CFG0_B_W];
      if (cfg_sel_shd0 & cfg_wstrb[RF_CFG0_D_LSB/8])
        shd_d_q <= cfg_wdata[RF_CFG0_D_LSB +: RF_CFG0_D_W];
      if (cfg_sel_shd0 & cfg_wstrb[RF_CFG0_MOD_LSB/8])
        shd_m_q <= cfg_wdata[RF_CFG0_MOD_LSB +: RF_CFG0_MOD_W];
      if (cfg_sel_shd1 & cfg_wstrb[RF_CFG1_L_LSB/8])
        shd_l_q <= cfg_wdata[RF_CFG1_L_LSB +: RF_CFG1_L_W];
      if (cfg_sel_shd1 & cfg_wstrb[RF_CFG1_K_LSB/8])
        shd_k_q <= cfg_wdata[RF_CFG1_K_LSB +: RF_CFG1_K_W];
    end
  end

  // commit check
  reg  [LCODE_W-1:0] l_max;
  reg  [LCODE_W-1:0] l_min;
  wire               n_ok;
  wire               b_ok;
  wire               err_n;
  wire               err_code;
  wire               err_l;
  wire               err_k;
  wire               cfg_legal;

  always @* begin
    case (shd_n_q)
      NCODE_256: l_max = 8'd8;
      NCODE_512: l_max = 8'd16;
      NCODE_1K:  l_max = 8'd32;
      NCODE_2K:  l_max = 8'd64;
      NCODE_4K:  l_max = 8'd128;
      default:   l_max = 8'd0;
    endcase
    case (shd_b_q)
      BCODE_8:   l_min = 8'd1;
      BCODE_16:  l_min = 8'd2;
      BCODE_32:  l_min = 8'd4;
      default:   l_min = 8'd0;
    endcase
  end

  assign n_ok      = ({1'b0, shd_n_q} <= NCODE_MAX[NCODE_W:0]);
  assign b_ok      = (shd_b_q <= BCODE_32);
  assign err_n     = ~n_ok;
  assign err_code  = ~b_ok | (shd_d_q > DCODE_24) | (shd_m_q > MCODE_1KQ);
  assign err_l     = n_ok & b_ok & ((shd_l_q < l_min) | (shd_l_q > l_max));
  assign err_k     = (shd_k_q == {KDATA_W{1'b0}});
  assign cfg_legal = ~(err_n | err_code | err_l | err_k);

  wire [CFG_W-1:0] shd_cfg = {shd_k_q, shd_m_q, shd_d_q, shd_b_q, shd_l_q, shd_n_q};

  // commit and apply
  reg [CFG_W-1:0]   pend_cfg_q;
  reg [FRAME_W-1:0] pend_frame_q;
  reg               pend_valid_q;
  reg               pend_now_q;
  reg [CFG_W-1:0]   act_cfg_q;
  reg [TAG_W-1:0]   act_tag_q;
  reg               late_q;
  reg               illegal_q;
  reg [3:0]         cause_q;

  wire commit_go      = cfg_wr & cfg_sel_commit;
  wire commit_ok      = commit_go & cfg_legal;
  wire commit_bad_cfg = commit_go & ~cfg_legal;
  wire apply_go       = seq_apply & pend_valid_q;

  // A commit that completes in the apply cycle is not part of that application
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_cfg_q   <= {CFG_DEF_K, CFG_DEF_M, CFG_DEF_D, CFG_DEF_B, CFG_DEF_L, CFG_DEF_N};
      pend_frame_q <= {FRAME_W{1'b0}};
      pend_valid_q <= 1'b0;
      pend_now_q   <= 1'b0;
    end else if (commit_ok) begin
      pend_cfg_q   <= shd_cfg;
      pend_frame_q <= cfg_wdata[RF_COMMIT_FRAME_LSB +: RF_COMMIT_FRAME_W];
      pend_valid_q <= 1'b1;
      pend_now_q   <= cfg_wdata[RF_COMMIT_IMMEDIATE_LSB];
    end else if (apply_go) begin
      pend_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_cfg_q <= {CFG_DEF_K, CFG_DEF_M, CFG_DEF_D, CFG_DEF_B, CFG_DEF_L, CFG_DEF_N};
      act_tag_q <= {TAG_W{1'b0}};
      late_q    <= 1'b0;
    end else if (apply_go) begin
      act_cfg_q <= pend_cfg_q;
      act_tag_q <= act_tag_q + 1'b1;
      late_q    <= seq_apply_late;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      illegal_q <= 1'b0;
      cause_q   <= 4'd0;
    end else if (commit_go) begin
      illegal_q <= ~cfg_legal;
      cause_q   <= {err_k, err_l, err_code, err_n};
    end
  end

  assign cfg_shadow     = shd_cfg;
  assign cfg_act        = act_cfg_q;
  assign cfg_act_tag    = act_tag_q;
  assign cfg_pend       = pend_cfg_q;
  assign cfg_pend_frame = pend_frame_q;
  assign cfg_pend_valid = pend_valid_q;
  assign cfg_pend_now   = pend_now_q;
  assign cfg_late       = late_q;
  assign cfg_illegal    = illegal_q;
  assign cfg_cause      = cause_q;
  assign cfg_commit_bad = commit_bad_cfg;

endmodule
