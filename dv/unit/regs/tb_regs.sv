// =============================================================================
// tb_regs.sv : register block harness wired as in the top
// =============================================================================

`include "vz_ports.vh"

module tb_regs #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                            clk,
  input  wire                            rst_n,

  // APB4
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
  output wire                            irq,

  // receive-path stand-ins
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
  input  wire [NUM_ANT-1:0]              in_ovf,
  input  wire [NUM_ANT-1:0]              in_clip,
  input  wire [15:0]                     tb_ev,

  // observed
  output wire                            sys_rst_n,
  output wire                            rx_rst_n,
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
  output wire [`VZ_CFG_W-1:0]            reg_act_cfg,
  output wire [`VZ_TAG_W-1:0]            reg_act_tag,
  output wire [`VZ_CFG_W-1:0]            reg_pend_cfg,
  output wire [`VZ_FRAME_W-1:0]          reg_pend_frame,
  output wire                            reg_pend_valid,
  output wire                            reg_pend_now,
  output wire [15:0]                     ev_vec
);

`include "vz_defs.vh"
`include "vz_events.vh"

  // ---------------------------------------------------------------------------
  // Resets as in the top
  // ---------------------------------------------------------------------------
  wire rx_rst_req_n = sys_rst_n & ~reg_rx_hold;

  vz_reset_sync u_rst_sys (
    .clk       (clk),
    .rst_in_n  (rst_n),
    .rst_out_n (sys_rst_n)
  );

  vz_reset_sync u_rst_rx (
    .clk       (clk),
    .rst_in_n  (rx_rst_req_n),
    .rst_out_n (rx_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Events as in the top
  // ---------------------------------------------------------------------------
  wire [EV_W-1:0] reg_events;

  genvar e;
  generate
    for (e = 0; e < EV_W; e = e + 1) begin : g_ev
      if (e == EV_CFG_APPLY) begin : g_apply
        assign ev_vec[e] = seq_apply;
      end else if (e == EV_CFG_LATE) begin : g_late
        assign ev_vec[e] = seq_apply & seq_apply_late;
      end else if (e == EV_CFG_ILLEGAL) begin : g_illegal
        assign ev_vec[e] = reg_events[e];
      end else if (e == EV_OVF) begin : g_ovf
        assign ev_vec[e] = |in_ovf;
      end else if (e == EV_CLIP) begin : g_clip
        assign ev_vec[e] = |in_clip;
      end else begin : g_drv
        assign ev_vec[e] = tb_ev[e];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  wire [`VZ_APB_ADDR_W-1:0] st_rd_addr;
  wire [`VZ_APB_DATA_W-1:0] st_rd_data;
  wire                      st_rd_hit;
  wire                      st_clear;
  wire [EV_W-1:0]           irq_status;
  wire [EV_W-1:0]           irq_enable;
  wire [EV_W-1:0]           irq_w1c;

  vz_regs #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_regs (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .rx_rst_n           (rx_rst_n),
    .ob_quiet           (ob_quiet),
    .rp_quiet           (rp_quiet),
    .seq_lock           (seq_lock),
    .seq_search         (seq_search),
    .seq_demod          (seq_demod),
    .seq_frame          (seq_frame),
    .seq_tag            (seq_tag),
    .seq_apply          (seq_apply),
    .seq_apply_late     (seq_apply_late),
    .in_pwr             (in_pwr),
    .in_pwr_valid       (in_pwr_valid),
    .in_nco_inc         (in_nco_inc),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (st_rd_data),
    .st_rd_hit          (st_rd_hit),
    .st_clear           (st_clear),
    .irq_status         (irq_status),
    .irq_enable         (irq_enable),
    .irq_w1c            (irq_w1c),
    .reg_rx_enable      (reg_rx_enable),
    .reg_srst_req       (reg_srst_req),
    .reg_rx_hold        (reg_rx_hold),
    .reg_ant_en         (reg_ant_en),
    .reg_dc_shift       (reg_dc_shift),
    .reg_pwr_len        (reg_pwr_len),
    .reg_lop_level      (reg_lop_level),
    .reg_cfo_shift      (reg_cfo_shift),
    .reg_acq_thresh     (reg_acq_thresh),
    .reg_acq_plateau    (reg_acq_plateau),
    .reg_sbc_thresh     (reg_sbc_thresh),
    .reg_sbc_avg        (reg_sbc_avg),
    .reg_win_backoff    (reg_win_backoff),
    .reg_win_hyst       (reg_win_hyst),
    .reg_ce_tf_shift    (reg_ce_tf_shift),
    .reg_ce_noise_floor (reg_ce_noise_floor),
    .reg_llr_scale      (reg_llr_scale),
    .reg_out_mode       (reg_out_mode),
    .reg_lol_count      (reg_lol_count),
    .reg_sbc_mode       (reg_sbc_mode),
    .reg_act_cfg        (reg_act_cfg),
    .reg_act_tag        (reg_act_tag),
    .reg_pend_cfg       (reg_pend_cfg),
    .reg_pend_frame     (reg_pend_frame),
    .reg_pend_valid     (reg_pend_valid),
    .reg_pend_now       (reg_pend_now),
    .reg_events         (reg_events)
  );

  vz_stats #(
    .NUM_ANT            (NUM_ANT)
  ) u_stats (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .ev_vec             (ev_vec),
    .in_ovf             (in_ovf),
    .in_clip            (in_clip),
    .st_clear           (st_clear),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (st_rd_data),
    .st_rd_hit          (st_rd_hit)
  );

  vz_irq u_irq (
    .clk                (clk),
    .rst_n              (sys_rst_n),
    .ev_vec             (ev_vec),
    .irq_enable         (irq_enable),
    .irq_w1c            (irq_w1c),
    .irq_status         (irq_status),
    .irq                (irq)
  );

endmodule
