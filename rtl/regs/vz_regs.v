// =============================================================================
// vz_regs.v : APB4 registers and shadow configuration
// =============================================================================

`include "vz_ports.vh"

module vz_regs #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                            clk,
  input  wire                            rst_n,

  // ---------------------------------------------------------------------------
  // APB4 completer
  // ---------------------------------------------------------------------------
  input  wire                            apb_psel,
  input  wire                            apb_penable,
  input  wire                            apb_pwrite,
  input  wire [`VZ_APB_ADDR_W-1:0]       apb_paddr,
  input  wire [`VZ_APB_DATA_W-1:0]       apb_pwdata,
  input  wire [`VZ_APB_DATA_W/8-1:0]     apb_pstrb,
  input  wire [2:0]                      apb_pprot,
  output wire [`VZ_APB_DATA_W-1:0]       apb_prdata,
  output wire                            apb_pready,
  output wire                            apb_pslverr,

  // ---------------------------------------------------------------------------
  // Receive-path status
  // ---------------------------------------------------------------------------
  input  wire                            rx_rst_n,
  input  wire                            ob_quiet,
  input  wire                            rp_quiet,
  input  wire                            seq_lock,
  input  wire                            seq_search,
  input  wire                            seq_demod,
  input  wire [`VZ_FRAME_W-1:0]          seq_frame,
  input  wire [`VZ_TAG_W-1:0]            seq_tag,
  input  wire                            seq_apply,
  input  wire                            seq_apply_late,
  input  wire [NUM_ANT*`VZ_PWR_W-1:0]    in_pwr,
  input  wire                            in_pwr_valid,
  input  wire [`VZ_NCO_W-1:0]            in_nco_inc,

  // ---------------------------------------------------------------------------
  // Statistics and interrupt
  // ---------------------------------------------------------------------------
  output wire [`VZ_APB_ADDR_W-1:0]       st_rd_addr,
  input  wire [`VZ_APB_DATA_W-1:0]       st_rd_data,
  input  wire                            st_rd_hit,
  output wire                            st_clear,
  input  wire [15:0]                     irq_status,
  output wire [15:0]                     irq_enable,
  output wire [15:0]                     irq_w1c,

  // ---------------------------------------------------------------------------
  // Control and parameters
  // ---------------------------------------------------------------------------
  output wire                            reg_rx_enable,
  output wire                            reg_srst_req,
  output wire                            reg_rx_hold,
  output wire [NUM_ANT-1:0]              reg_ant_en,
  output wire [3:0]                      reg_dc_shift,
  output wire [3:0]                      reg_pwr_len,
  output wire [15:0]                     reg_lop_level,
  output wire [3:0]                      reg_cfo_shift,
  output wire [15:0]                     reg_acq_thresh,
  output wire [11:0]                     reg_acq_plateau,
  output wire [15:0]                     reg_sbc_thresh,
  output wire [4:0]                      reg_sbc_avg,
  output wire [9:0]                      reg_win_backoff,
  output wire [7:0]                      reg_win_hyst,
  output wire [2:0]                      reg_ce_tf_shift,
  output wire [15:0]                     reg_ce_noise_floor,
  output wire [7:0]                      reg_llr_scale,
  output wire                            reg_out_mode,
  output wire [3:0]                      reg_lol_count,
  output wire                            reg_sbc_mode,

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  output wire [`VZ_CFG_W-1:0]            reg_act_cfg,
  output wire [`VZ_TAG_W-1:0]            reg_act_tag,
  output wire [`VZ_CFG_W-1:0]            reg_pend_cfg,
  output wire [`VZ_FRAME_W-1:0]          reg_pend_frame,
  output wire                            reg_pend_valid,
  output wire                            reg_pend_now,
  output wire [15:0]                     reg_events
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_events.vh"
`include "vz_regmap.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W    = `VZ_APB_ADDR_W;
  localparam DATA_W    = `VZ_APB_DATA_W;
  localparam STRB_W    = DATA_W / 8;
  localparam PWR_W     = `VZ_PWR_W;
  localparam ANT_IDX_W = 2;
  localparam MASK_W    = 16;

  // The protection attributes carry no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // APB transfer
  // ===========================================================================
  // Read data and the error answer are captured while PSEL is high and the
  // transfer has not completed, so the read mux has a whole cycle and PREADY
  // follows in the ACCESS phase. A transfer whose SETUP fell inside reset is
  // answered one cycle late because the capture flag starts cleared.
  reg                 apb_ready_q;
  reg  [DATA_W-1:0]   apb_rdata_q;
  reg                 apb_err_q;
  reg  [DATA_W-1:0]   rd_data;
  reg                 rd_hit;
  wire                acc_err;
  wire                apb_done;
  wire                apb_wr;
  wire [MASK_W-1:0]   wr_mask;

  assign apb_done    = apb_psel & apb_penable & apb_ready_q;
  assign apb_wr      = apb_done & apb_pwrite & ~apb_err_q;
  assign apb_pready  = apb_done;
  assign apb_pslverr = apb_done & apb_err_q;
  assign apb_prdata  = apb_rdata_q;

  // byte enables of the parameter words, none of which is wider than 16 bits
  assign wr_mask = {{8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_rdata_q <= {DATA_W{1'b0}};
      apb_err_q   <= 1'b0;
    end else begin
      apb_ready_q <= apb_psel & ~apb_done;
      if (apb_psel & ~apb_done) begin
        apb_rdata_q <= apb_pwrite ? {DATA_W{1'b0}} : rd_data;
        apb_err_q   <= acc_err;
      end
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  wire dec_ctrl      = (apb_paddr == RA_CTRL);
  wire dec_shd_cfg0  = (apb_paddr == RA_SHD_CFG0);
  wire dec_shd_cfg1  = (apb_paddr == RA_SHD_CFG1);
  wire dec_commit    = (apb_paddr == RA_COMMIT);
  wire dec_ant_en    = (apb_paddr == RA_ANT_EN);
  wire dec_dc_shift  = (apb_paddr == RA_DC_SHIFT);
  wire dec_pwr_len   = (apb_paddr == RA_PWR_LEN);
  wire dec_lop_level = (apb_paddr == RA_LOP_LEVEL);
  wire dec_cfo_shift = (apb_paddr == RA_CFO_SHIFT);
  wire dec_acq_thr   = (apb_paddr == RA_ACQ_THRESH);
  wire dec_acq_plat  = (apb_paddr == RA_ACQ_PLATEAU);
  wire dec_sbc_thr   = (apb_paddr == RA_SBC_THRESH);
  wire dec_sbc_avg   = (apb_paddr == RA_SBC_AVG);
  wire dec_backoff   = (apb_paddr == RA_WIN_BACKOFF);
  wire dec_hyst      = (apb_paddr == RA_WIN_HYST);
  wire dec_tf_shift  = (apb_paddr == RA_CE_TF_SHIFT);
  wire dec_floor     = (apb_paddr == RA_CE_NOISE_FLOOR);
  wire dec_llr       = (apb_paddr == RA_LLR_SCALE);
  wire dec_out_mode  = (apb_paddr == RA_OUT_MODE);
  wire dec_lol       = (apb_paddr == RA_LOL_COUNT);
  wire dec_sbc_mode  = (apb_paddr == RA_SBC_MODE);
  wire dec_irq_stat  = (apb_paddr == RA_IRQ_STATUS);
  wire dec_irq_en    = (apb_paddr == RA_IRQ_ENABLE);
  wire dec_stat_ctrl = (apb_paddr == RA_STAT_CTRL);

  // Write targets are decoded with the read word and held for the ACCESS cycle
  localparam SEL_N = 24;
  reg  [SEL_N-1:0] sel_q;
  wire [SEL_N-1:0] dec_all = {dec_sbc_mode,
                              dec_stat_ctrl,
                              dec_irq_en,
                              dec_irq_stat,
                              dec_lol,
                              dec_out_mode,
                              dec_llr,
                              dec_floor,
                              dec_tf_shift,
                              dec_hyst,
                              dec_backoff,
                              dec_sbc_avg,
                              dec_sbc_thr,
                              dec_acq_plat,
                              dec_acq_thr,
                              dec_cfo_shift,
                              dec_lop_level,
                              dec_pwr_len,
                              dec_dc_shift,
                              dec_ant_en,
                              dec_commit,
                              dec_shd_cfg1,
                              dec_shd_cfg0,
                              dec_ctrl};
  wire sel_ctrl;
  wire sel_shd_cfg0;
  wire sel_shd_cfg1;
  wire sel_commit;
  wire sel_ant_en;
  wire sel_dc_shift;
  wire sel_pwr_len;
  wire sel_lop_level;
  wire sel_cfo_shift;
  wire sel_acq_thr;
  wire sel_acq_plat;
  wire sel_sbc_thr;
  wire sel_sbc_avg;
  wire sel_backoff;
  wire sel_hyst;
  wire sel_tf_shift;
  wire sel_floor;
  wire sel_llr;
  wire sel_out_mode;
  wire sel_lol;
  wire sel_irq_stat;
  wire sel_irq_en;
  wire sel_stat_ctrl;
  wire sel_sbc_mode;

  assign {sel_sbc_mode,
          sel_stat_ctrl,
          sel_irq_en,
          sel_irq_stat,
          sel_lol,
          sel_out_mode,
          sel_llr,
          sel_floor,
          sel_tf_shift,
          sel_hyst,
          sel_backoff,
          sel_sbc_avg,
          sel_sbc_thr,
          sel_acq_plat,
          sel_acq_thr,
          sel_cfo_shift,
          sel_lop_level,
          sel_pwr_len,
          sel_dc_shift,
          sel_ant_en,
          sel_commit,
          sel_shd_cfg1,
          sel_shd_cfg0,
          sel_ctrl} = sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      sel_q <= {SEL_N{1'b0}};
    else if (apb_psel & ~apb_done)
      sel_q <= dec_all;
  end

  // per-antenna power words
  wire [ANT_IDX_W-1:0] pwr_idx = apb_paddr[ANT_IDX_W+1:2];
  wire                 sel_pwr = (apb_paddr[ADDR_W-1:ANT_IDX_W+2] ==
                                  RA_IN_PWR[ADDR_W-1:ANT_IDX_W+2]) &&
                                 (apb_paddr[1:0] == 2'b00) &&
                                 ({1'b0, pwr_idx} < NUM_ANT[ANT_IDX_W:0]);

  // write-value checks
  wire [RF_SBC_AVG_VALUE_W-1:0] avg_wdata = apb_pwdata[RF_SBC_AVG_VALUE_W-1:0];
  wire avg_bad    = dec_sbc_avg & apb_pstrb[0] &
                    ((avg_wdata < RC_SBC_AVG_MIN) | (avg_wdata > RC_SBC_AVG_MAX));
  wire commit_bad = dec_commit & (apb_pstrb != {STRB_W{1'b1}});

  assign acc_err = ~rd_hit | (apb_pwrite & (avg_bad | commit_bad));

  // ===========================================================================
  // Control
  // ===========================================================================
  reg  rx_enable_q;
  reg  srst_q;
  reg  rx_hold_q;
  wire ctrl_wr = apb_wr & sel_ctrl & apb_pstrb[0];
  wire srst_d  = ctrl_wr ? apb_pwdata[RF_CTRL_SOFT_RESET_LSB] : srst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_enable_q <= RV_CTRL[RF_CTRL_RX_ENABLE_LSB];
      srst_q      <= RV_CTRL[RF_CTRL_SOFT_RESET_LSB];
      rx_hold_q   <= 1'b0;
    end else begin
      if (ctrl_wr) begin
        rx_enable_q <= apb_pwdata[RF_CTRL_RX_ENABLE_LSB];
        srst_q      <= apb_pwdata[RF_CTRL_SOFT_RESET_LSB];
      end

      // The hold sets only once the request has been out for a whole cycle,
      // and falls together with the request
      rx_hold_q <= srst_d & srst_q & (rx_hold_q | (ob_quiet & rp_quiet));
    end
  end

  assign reg_rx_enable = rx_enable_q;
  assign reg_srst_req  = srst_q;
  assign reg_rx_hold   = rx_hold_q;

  // ===========================================================================
  // Receiver parameters
  // ===========================================================================
  reg [NUM_ANT-1:0] ant_en_q;
  reg [3:0]         dc_shift_q;
  reg [3:0]         pwr_len_q;
  reg [15:0]        lop_level_q;
  reg [3:0]         cfo_shift_q;
  reg [15:0]        acq_thresh_q;
  reg [11:0]        acq_plateau_q;
  reg [15:0]        sbc_thresh_q;
  reg [4:0]         sbc_avg_q;
  reg [9:0]         win_backoff_q;
  reg [7:0]         win_hyst_q;
  reg [2:0]         ce_tf_shift_q;
  reg [15:0]        ce_floor_q;
  reg [7:0]         llr_scale_q;
  reg               out_mode_q;
  reg [3:0]         lol_count_q;
  reg               sbc_mode_q;
  reg [15:0]        irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_en_q      <= RV_ANT_EN[NUM_ANT-1:0];
      dc_shift_q    <= RV_DC_SHIFT[3:0];
      pwr_len_q     <= RV_PWR_LEN[3:0];
      lop_level_q   <= RV_LOP_LEVEL[15:0];
      cfo_shift_q   <= RV_CFO_SHIFT[3:0];
      acq_thresh_q  <= RV_ACQ_THRESH[15:0];
      acq_plateau_q <= RV_ACQ_PLATEAU[11:0];
      sbc_thresh_q  <= RV_SBC_THRESH[15:0];
      sbc_avg_q     <= RV_SBC_AVG[4:0];
      win_backoff_q <= RV_WIN_BACKOFF[9:0];
      win_hyst_q    <= RV_WIN_HYST[7:0];
      ce_tf_shift_q <= RV_CE_TF_SHIFT[2:0];
      ce_floor_q    <= RV_CE_NOISE_FLOOR[15:0];
      llr_scale_q   <= RV_LLR_SCALE[7:0];
      out_mode_q    <= RV_OUT_MODE[0];
      lol_count_q   <= RV_LOL_COUNT[3:0];
      sbc_mode_q    <= RV_SBC_MODE[RF_SBC_MODE_REL_LSB];
      irq_enable_q  <= RV_IRQ_ENABLE[15:0];
    end else if (apb_wr) begin
      if (sel_ant_en)
        ant_en_q <= (ant_en_q & ~wr_mask[NUM_ANT-1:0]) |
                    (apb_pwdata[NUM_ANT-1:0] & wr_mask[NUM_ANT-1:0]);
      if (sel_dc_shift)
        dc_shift_q <= (dc_shift_q & ~wr_mask[3:0]) | (apb_pwdata[3:0] & wr_mask[3:0]);
      if (sel_pwr_len)
        pwr_len_q <= (pwr_len_q & ~wr_mask[3:0]) | (apb_pwdata[3:0] & wr_mask[3:0]);
      if (sel_lop_level)
        lop_level_q <= (lop_level_q & ~wr_mask[15:0]) | (apb_pwdata[15:0] & wr_mask[15:0]);
      if (sel_cfo_shift)
        cfo_shift_q <= (cfo_shift_q & ~wr_mask[3:0]) | (apb_pwdata[3:0] & wr_mask[3:0]);
      if (sel_acq_thr)
        acq_thresh_q <= (acq_thresh_q & ~wr_mask[15:0]) | (apb_pwdata[15:0] & wr_mask[15:0]);
      if (sel_acq_plat)
        acq_plateau_q <= (acq_plateau_q & ~wr_mask[11:0]) |
                         (apb_pwdata[11:0] & wr_mask[11:0]);
      if (sel_sbc_thr)
        sbc_thresh_q <= (sbc_thresh_q & ~wr_mask[15:0]) | (apb_pwdata[15:0] & wr_mask[15:0]);
      if (sel_sbc_avg)
        sbc_avg_q <= (sbc_avg_q & ~wr_mask[4:0]) | (apb_pwdata[4:0] & wr_mask[4:0]);
      if (sel_backoff)
        win_backoff_q <= (win_backoff_q & ~wr_mask[9:0]) |
                         (apb_pwdata[9:0] & wr_mask[9:0]);
      if (sel_hyst)
        win_hyst_q <= (win_hyst_q & ~wr_mask[7:0]) | (apb_pwdata[7:0] & wr_mask[7:0]);
      if (sel_tf_shift)
        ce_tf_shift_q <= (ce_tf_shift_q & ~wr_mask[2:0]) | (apb_pwdata[2:0] & wr_mask[2:0]);
      if (sel_floor)
        ce_floor_q <= (ce_floor_q & ~wr_mask[15:0]) | (apb_pwdata[15:0] & wr_mask[15:0]);
      if (sel_llr)
        llr_scale_q <= (llr_scale_q & ~wr_mask[7:0]) | (apb_pwdata[7:0] & wr_mask[7:0]);
      if (sel_out_mode)
        out_mode_q <= (out_mode_q & ~wr_mask[0]) | (apb_pwdata[0] & wr_mask[0]);
      if (sel_lol)
        lol_count_q <= (lol_count_q & ~wr_mask[3:0]) | (apb_pwdata[3:0] & wr_mask[3:0]);
      if (sel_sbc_mode)
        sbc_mode_q <= (sbc_mode_q & ~wr_mask[RF_SBC_MODE_REL_LSB]) |
                      (apb_pwdata[RF_SBC_MODE_REL_LSB] & wr_mask[RF_SBC_MODE_REL_LSB]);
      if (sel_irq_en)
        irq_enable_q <= (irq_enable_q & ~wr_mask[15:0]) |
                        (apb_pwdata[15:0] & wr_mask[15:0]);
    end
  end

  assign reg_ant_en         = ant_en_q;
  assign reg_dc_shift       = dc_shift_q;
  assign reg_pwr_len        = pwr_len_q;
  assign reg_lop_level      = lop_level_q;
  assign reg_cfo_shift      = cfo_shift_q;
  assign reg_acq_thresh     = acq_thresh_q;
  assign reg_acq_plateau    = acq_plateau_q;
  assign reg_sbc_thresh     = sbc_thresh_q;
  assign reg_sbc_avg        = sbc_avg_q;
  assign reg_win_backoff    = win_backoff_q;
  assign reg_win_hyst       = win_hyst_q;
  assign reg_ce_tf_shift    = ce_tf_shift_q;
  assign reg_ce_noise_floor = ce_floor_q;
  assign reg_llr_scale      = llr_scale_q;
  assign reg_out_mode       = out_mode_q;
  assign reg_lol_count      = lol_count_q;
  assign reg_sbc_mode       = sbc_mode_q;

  // ===========================================================================
  // Interrupt and statistics strobes
  // ===========================================================================
  assign irq_enable = irq_enable_q;
  assign irq_w1c    = (apb_wr & sel_irq_stat) ? (apb_pwdata[15:0] & wr_mask[15:0]) : 16'd0;
  assign st_clear   = apb_wr & sel_stat_ctrl & apb_pstrb[0] & apb_pwdata[RF_STAT_CTRL_CLEAR_LSB];
  assign st_rd_addr = apb_paddr;

  // ===========================================================================
  // Shadow, pending and active configuration
  // ===========================================================================
  wire [CFG_W-1:0]   shd_cfg;
  wire [CFG_W-1:0]   act_cfg_q;
  wire [TAG_W-1:0]   act_tag_q;
  wire [CFG_W-1:0]   pend_cfg_q;
  wire [FRAME_W-1:0] pend_frame_q;
  wire               pend_valid_q;
  wire               pend_now_q;
  wire               late_q;
  wire               illegal_q;
  wire [3:0]         cause_q;
  wire               commit_bad_cfg;

  vz_regs_cfg #(
    .LOG2_NMAX      (LOG2_NMAX)
  ) u_cfg (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_wr         (apb_wr),
    .cfg_sel_shd0   (sel_shd_cfg0),
    .cfg_sel_shd1   (sel_shd_cfg1),
    .cfg_sel_commit (sel_commit),
    .cfg_wdata      (apb_pwdata),
    .cfg_wstrb      (apb_pstrb),
    .seq_apply      (seq_apply),
    .seq_apply_late (seq_apply_late),
    .cfg_shadow     (shd_cfg),
    .cfg_act        (act_cfg_q),
    .cfg_act_tag    (act_tag_q),
    .cfg_pend       (pend_cfg_q),
    .cfg_pend_frame (pend_frame_q),
    .cfg_pend_valid (pend_valid_q),
    .cfg_pend_now   (pend_now_q),
    .cfg_late       (late_q),
    .cfg_illegal    (illegal_q),
    .cfg_cause      (cause_q),
    .cfg_commit_bad (commit_bad_cfg)
  );

  assign reg_act_cfg    = act_cfg_q;
  assign reg_act_tag    = act_tag_q;
  assign reg_pend_cfg   = pend_cfg_q;
  assign reg_pend_frame = pend_frame_q;
  assign reg_pend_valid = pend_valid_q;
  assign reg_pend_now   = pend_now_q;

  // Only the illegal commit is raised here, in the cycle the commit completes
  assign reg_events = {{(EV_W-1-EV_CFG_ILLEGAL){1'b0}}, commit_bad_cfg, {EV_CFG_ILLEGAL{1'b0}}};

  // ===========================================================================
  // Power measurement
  // ===========================================================================
  reg  [NUM_ANT*PWR_W-1:0]     pwr_q;
  wire [RN_IN_PWR*PWR_W-1:0]   pwr_pad;
  wire [PWR_W-1:0]             pwr_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      pwr_q <= {NUM_ANT{RV_IN_PWR[PWR_W-1:0]}};
    else if (in_pwr_valid)
      pwr_q <= in_pwr;
  end

  // padded to the largest build so that the index never leaves the vector
  generate
    if (NUM_ANT < RN_IN_PWR) begin : g_pwr_pad
      assign pwr_pad = {{(RN_IN_PWR-NUM_ANT)*PWR_W{1'b0}}, pwr_q};
    end else begin : g_pwr_full
      assign pwr_pad = pwr_q;
    end
  endgenerate

  assign pwr_word = pwr_pad[pwr_idx*PWR_W +: PWR_W];

  // ===========================================================================
  // Read mux
  // ===========================================================================
  function [DATA_W-1:0] cfg_word0;
    input [NCODE_W-1:0] n;
    input [BCODE_W-1:0] b;
    input [DCODE_W-1:0] d;
    input [MCODE_W-1:0] m;
    begin
      cfg_word0 = {DATA_W{1'b0}};
      cfg_word0[RF_CFG0_N_LSB +: RF_CFG0_N_W]     = n;
      cfg_word0[RF_CFG0_B_LSB +: RF_CFG0_B_W]     = b;
      cfg_word0[RF_CFG0_D_LSB +: RF_CFG0_D_W]     = d;
      cfg_word0[RF_CFG0_MOD_LSB +: RF_CFG0_MOD_W] = m;
    end
  endfunction

  function [DATA_W-1:0] cfg_word1;
    input [LCODE_W-1:0] l;
    input [KDATA_W-1:0] k;
    begin
      cfg_word1 = {DATA_W{1'b0}};
      cfg_word1[RF_CFG1_L_LSB +: RF_CFG1_L_W] = l;
      cfg_word1[RF_CFG1_K_LSB +: RF_CFG1_K_W] = k;
    end
  endfunction

  wire [3:0] build_ant  = NUM_ANT[3:0];
  wire [3:0] build_nmax = LOG2_NMAX[3:0];

  always @* begin
    rd_hit  = 1'b1;
    rd_data = {DATA_W{1'b0}};
    case (apb_paddr)
      RA_ID: begin
        rd_data[RF_ID_REV_LSB +: RF_ID_REV_W]             = RC_ID_REV;
        rd_data[RF_ID_ANT_LSB +: RF_ID_ANT_W]             = build_ant;
        rd_data[RF_ID_LOG2_NMAX_LSB +: RF_ID_LOG2_NMAX_W] = build_nmax;
        rd_data[RF_ID_MAGIC_LSB +: RF_ID_MAGIC_W]         = RC_ID_MAGIC;
      end
      RA_CTRL: begin
        rd_data[RF_CTRL_RX_ENABLE_LSB]  = rx_enable_q;
        rd_data[RF_CTRL_SOFT_RESET_LSB] = srst_q;
      end
      RA_STATUS: begin
        rd_data[RF_STATUS_SEARCH_LSB]                 = seq_search;
        rd_data[RF_STATUS_LOCK_LSB]                   = seq_lock;
        rd_data[RF_STATUS_DEMOD_LSB]                  = seq_demod;
        rd_data[RF_STATUS_SRST_DONE_LSB]              = ~rx_rst_n;
        rd_data[RF_STATUS_TAG_LSB +: RF_STATUS_TAG_W] = seq_tag;
        rd_data[RF_STATUS_FRAME_LSB +: RF_STATUS_FRAME_W] = seq_frame;
      end
      RA_CFG_STATUS: begin
        rd_data[RF_CFG_STATUS_PEND_VALID_LSB] = pend_valid_q;
        rd_data[RF_CFG_STATUS_PEND_NOW_LSB]   = pend_now_q;
        rd_data[RF_CFG_STATUS_LATE_LSB]       = late_q;
        rd_data[RF_CFG_STATUS_ILLEGAL_LSB]    = illegal_q;
        rd_data[RF_CFG_STATUS_ERR_N_LSB]      = cause_q[0];
        rd_data[RF_CFG_STATUS_ERR_CODE_LSB]   = cause_q[1];
        rd_data[RF_CFG_STATUS_ERR_L_LSB]      = cause_q[2];
        rd_data[RF_CFG_STATUS_ERR_K_LSB]      = cause_q[3];
        rd_data[RF_CFG_STATUS_ACT_TAG_LSB +: RF_CFG_STATUS_ACT_TAG_W] = act_tag_q;
        rd_data[RF_CFG_STATUS_PEND_FRAME_LSB +: RF_CFG_STATUS_PEND_FRAME_W] = pend_frame_q;
      end
      RA_SHD_CFG0:       rd_data = cfg_word0(shd_cfg[CFG_N_LSB +: NCODE_W], shd_cfg[CFG_B_LSB +: BCODE_W],
                                   shd_cfg[CFG_D_LSB +: DCODE_W], shd_cfg[CFG_M_LSB +: MCODE_W]);
      RA_SHD_CFG1:       rd_data = cfg_word1(shd_cfg[CFG_L_LSB +: LCODE_W], shd_cfg[CFG_K_LSB +: KDATA_W]);
      RA_COMMIT:         rd_data = {DATA_W{1'b0}};
      RA_ACT_CFG0:       rd_data = cfg_word0(act_cfg_q[CFG_N_LSB +: NCODE_W], act_cfg_q[CFG_B_LSB +: BCODE_W],
                                   act_cfg_q[CFG_D_LSB +: DCODE_W], act_cfg_q[CFG_M_LSB +: MCODE_W]);
      RA_ACT_CFG1:       rd_data = cfg_word1(act_cfg_q[CFG_L_LSB +: LCODE_W], act_cfg_q[CFG_K_LSB +: KDATA_W]);
      RA_PEND_CFG0:      rd_data = cfg_word0(pend_cfg_q[CFG_N_LSB +: NCODE_W], pend_cfg_q[CFG_B_LSB +: BCODE_W],
                                   pend_cfg_q[CFG_D_LSB +: DCODE_W], pend_cfg_q[CFG_M_LSB +: MCODE_W]);
      RA_PEND_CFG1:      rd_data = cfg_word1(pend_cfg_q[CFG_L_LSB +: LCODE_W], pend_cfg_q[CFG_K_LSB +: KDATA_W]);
      RA_NCO_INC:        rd_data = in_nco_inc;
      RA_ANT_EN:         rd_data[NUM_ANT-1:0] = ant_en_q;
      RA_DC_SHIFT:       rd_data[3:0] = dc_shift_q;
      RA_PWR_LEN:        rd_data[3:0] = pwr_len_q;
      RA_LOP_LEVEL:      rd_data[15:0] = lop_level_q;
      RA_CFO_SHIFT:      rd_data[3:0] = cfo_shift_q;
      RA_ACQ_THRESH:     rd_data[15:0] = acq_thresh_q;
      RA_ACQ_PLATEAU:    rd_data[11:0] = acq_plateau_q;
      RA_SBC_THRESH:     rd_data[15:0] = sbc_thresh_q;
      RA_SBC_AVG:        rd_data[4:0] = sbc_avg_q;
      RA_WIN_BACKOFF:    rd_data[9:0] = win_backoff_q;
      RA_WIN_HYST:       rd_data[7:0] = win_hyst_q;
      RA_CE_TF_SHIFT:    rd_data[2:0] = ce_tf_shift_q;
      RA_CE_NOISE_FLOOR: rd_data[15:0] = ce_floor_q;
      RA_LLR_SCALE:      rd_data[7:0] = llr_scale_q;
      RA_OUT_MODE:       rd_data[0] = out_mode_q;
      RA_LOL_COUNT:      rd_data[3:0] = lol_count_q;
      RA_SBC_MODE:       rd_data[RF_SBC_MODE_REL_LSB] = sbc_mode_q;
      RA_IRQ_STATUS:     rd_data[15:0] = irq_status;
      RA_IRQ_ENABLE:     rd_data[15:0] = irq_enable_q;
      RA_STAT_CTRL:      rd_data = {DATA_W{1'b0}};
      default: begin
        if (sel_pwr) begin
          rd_data = pwr_word;
        end else if (st_rd_hit) begin
          rd_data = st_rd_data;
        end else begin
          rd_hit = 1'b0;
        end
      end
    endcase
  end

endmodule
