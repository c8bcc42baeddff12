// =============================================================================
// tb_winseq.sv : harness for window control, sequencer and registers
// =============================================================================

`include "vz_ports.vh"

module tb_winseq #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,
  input  wire                          rx_rst_n,

  // APB
  input  wire                          apb_psel,
  input  wire                          apb_penable,
  input  wire                          apb_pwrite,
  input  wire [`VZ_APB_ADDR_W-1:0]     apb_paddr,
  input  wire [`VZ_APB_DATA_W-1:0]     apb_pwdata,
  output wire [`VZ_APB_DATA_W-1:0]     apb_prdata,
  output wire                          apb_pready,
  output wire                          apb_pslverr,

  // sample player
  input  wire [7:0]                    td_gap_mask,
  input  wire                          td_load,
  input  wire [`VZ_TIME_W-1:0]         td_load_time,
  output reg  [`VZ_TIME_W-1:0]         td_time,
  output reg  [31:0]                   cycle,
  input  wire                          drv_ovf,
  input  wire                          drv_lop,

  // timed correlator estimates
  input  wire                          est_load,
  input  wire [`VZ_TIME_W-1:0]         est_at,
  input  wire [`VZ_SEQ_W-1:0]          est_seq,
  input  wire [`VZ_TAG_W-1:0]          est_tag,
  input  wire [`VZ_OFFSET_W-1:0]       est_isi,
  input  wire [`VZ_OFFSET_W-1:0]       est_end,
  input  wire [`VZ_OFFSET_W-1:0]       est_max,
  input  wire                          est_noisi,

  // timed preamble checks and finds
  input  wire                          chk_load,
  input  wire [`VZ_TIME_W-1:0]         chk_at,
  input  wire                          chk_ok,
  input  wire                          found_load,
  input  wire [`VZ_TIME_W-1:0]         found_at,
  input  wire [`VZ_TIME_W-1:0]         found_pre,

  // monitors
  output wire                          mon_rgn_valid,
  output wire                          mon_frame_valid,
  output reg  [31:0]                   err_bubble,
  output reg  [31:0]                   err_hold,
  output reg  [31:0]                   err_content,
  output reg  [31:0]                   err_length,
  output reg  [31:0]                   win_count,
  output reg  [31:0]                   zero_groups
);

`include "vz_defs.vh"
`include "vz_desc.vh"

  // ===========================================================================
  // Sample player
  // ===========================================================================
  reg  [1:0]        slot;
  reg  [15:0]       lfsr;
  reg               rel;
  reg               in_td_valid;
  reg  [1:0]        in_td_slot;
  reg  [15:0]       in_td_i;
  reg  [15:0]       in_td_q;
  reg  [TIME_W-1:0] in_td_time;
  wire              rel_now = ((lfsr[7:0] & td_gap_mask) != 8'd0) || (td_gap_mask == 8'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot    <= 2'd0;
      lfsr    <= 16'hACE1;
      rel     <= 1'b0;
      td_time <= 32'd0;
      cycle   <= 32'd0;
    end else begin
      cycle <= cycle + 1;
      slot  <= slot + 1'b1;
      if (td_load)
        td_time <= td_load_time;
      else if (slot == 2'd3 && rel)
        td_time <= td_time + 1;
      if (slot == 2'd3) begin
        lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
        rel  <= rel_now;
      end
    end
  end

  // release at slot 0 of the frame after the decision
  always @(*) begin
    in_td_slot  = slot;
    in_td_valid = rel && ({30'd0, slot} < NUM_ANT);
    in_td_time  = td_time;
    in_td_i     = td_time[15:0];
    in_td_q     = {td_time[13:0], slot};
  end

  // ===========================================================================
  // Timed event queues
  // ===========================================================================
  localparam QD = 8;
  reg  [TIME_W-1:0]   eq_at    [0:QD-1];
  reg  [SEQ_W-1:0]    eq_seq   [0:QD-1];
  reg  [TAG_W-1:0]    eq_tag   [0:QD-1];
  reg  [OFFSET_W-1:0] eq_isi   [0:QD-1];
  reg  [OFFSET_W-1:0] eq_end   [0:QD-1];
  reg  [OFFSET_W-1:0] eq_max   [0:QD-1];
  reg                 eq_noisi [0:QD-1];
  reg  [3:0]          eq_wr, eq_rd;
  reg  [TIME_W-1:0]   cq_at [0:QD-1];
  reg                 cq_ok [0:QD-1];
  reg  [3:0]          cq_wr, cq_rd;
  reg                 fq_valid;
  reg  [TIME_W-1:0]   fq_at, fq_pre;

  reg                 sbc_est_valid;
  reg  [SEQ_W-1:0]    sbc_est_seq;
  reg  [TAG_W-1:0]    sbc_est_tag;
  reg  [OFFSET_W-1:0] sbc_est_isi;
  reg  [OFFSET_W-1:0] sbc_est_end;
  reg  [OFFSET_W-1:0] sbc_est_max;
  reg                 sbc_est_noisi;
  reg                 acq_chk_valid;
  reg                 acq_chk_ok;
  reg                 acq_found;
  reg  [TIME_W-1:0]   acq_pre_time;

  wire [TIME_W-1:0] e_diff = td_time - eq_at[eq_rd[2:0]];
  wire [TIME_W-1:0] c_diff = td_time - cq_at[cq_rd[2:0]];
  wire [TIME_W-1:0] f_diff = td_time - fq_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_wr <= 0; eq_rd <= 0; cq_wr <= 0; cq_rd <= 0; fq_valid <= 0;
      fq_at <= 0; fq_pre <= 0;
      sbc_est_valid <= 0; sbc_est_seq <= 0; sbc_est_tag <= 0;
      sbc_est_isi <= 0; sbc_est_end <= 0; sbc_est_max <= 0; sbc_est_noisi <= 0;
      acq_chk_valid <= 0; acq_chk_ok <= 0; acq_found <= 0; acq_pre_time <= 0;
    end else begin
      sbc_est_valid <= 0;
      acq_chk_valid <= 0;
      acq_found     <= 0;
      if (est_load) begin
        eq_at[eq_wr[2:0]] <= est_at;   eq_seq[eq_wr[2:0]] <= est_seq;
        eq_tag[eq_wr[2:0]] <= est_tag; eq_isi[eq_wr[2:0]] <= est_isi;
        eq_end[eq_wr[2:0]] <= est_end; eq_noisi[eq_wr[2:0]] <= est_noisi;
        eq_max[eq_wr[2:0]] <= est_max;
        eq_wr <= eq_wr + 1;
      end
      if (chk_load) begin
        cq_at[cq_wr[2:0]] <= chk_at; cq_ok[cq_wr[2:0]] <= chk_ok;
        cq_wr <= cq_wr + 1;
      end
      if (found_load) begin
        fq_valid <= 1; fq_at <= found_at; fq_pre <= found_pre;
      end
      if (slot == 2'd1 && eq_wr != eq_rd && !e_diff[TIME_W-1]) begin
        sbc_est_valid <= 1;
        sbc_est_seq   <= eq_seq[eq_rd[2:0]];
        sbc_est_tag   <= eq_tag[eq_rd[2:0]];
        sbc_est_isi   <= eq_isi[eq_rd[2:0]];
        sbc_est_end   <= eq_end[eq_rd[2:0]];
        sbc_est_max   <= eq_max[eq_rd[2:0]];
        sbc_est_noisi <= eq_noisi[eq_rd[2:0]];
        eq_rd <= eq_rd + 1;
      end
      if (slot == 2'd2 && cq_wr != cq_rd && !c_diff[TIME_W-1]) begin
        acq_chk_valid <= 1;
        acq_chk_ok    <= cq_ok[cq_rd[2:0]];
        cq_rd <= cq_rd + 1;
      end
      if (slot == 2'd3 && fq_valid && !f_diff[TIME_W-1] && !found_load) begin
        acq_found    <= 1;
        acq_pre_time <= fq_pre;
        fq_valid     <= 0;
      end
    end
  end

  // ===========================================================================
  // Registers, sequencer and window control
  // ===========================================================================
  wire                reg_rx_enable, reg_srst_req, reg_rx_hold;
  wire [NUM_ANT-1:0]  reg_ant_en;
  wire [3:0]          reg_dc_shift, reg_pwr_len, reg_cfo_shift, reg_lol_count;
  wire [15:0]         reg_lop_level, reg_acq_thresh, reg_sbc_thresh, reg_ce_noise_floor;
  wire [11:0]         reg_acq_plateau;
  wire [4:0]          reg_sbc_avg;
  wire [9:0]          reg_win_backoff;
  wire [7:0]          reg_win_hyst, reg_llr_scale;
  wire [2:0]          reg_ce_tf_shift;
  wire                reg_out_mode;
  wire [CFG_W-1:0]    reg_act_cfg, reg_pend_cfg;
  wire [TAG_W-1:0]    reg_act_tag;
  wire [FRAME_W-1:0]  reg_pend_frame;
  wire                reg_pend_valid, reg_pend_now;
  wire [15:0]         reg_events;
  wire [`VZ_APB_ADDR_W-1:0] st_rd_addr;
  wire                st_clear;
  wire [15:0]         irq_enable, irq_w1c;

  wire seq_search, seq_search_start, seq_lock, seq_demod, seq_apply, seq_apply_late;
  wire [TAG_W-1:0]    seq_tag;
  wire [FRAME_W-1:0]  seq_frame;
  wire seq_frame_go, seq_lock_acq, seq_lock_lost, seq_pre_miss, seq_frame_skip;
  wire win_frame_valid, win_frame_start, win_frame_demod;
  wire [TIME_W-1:0]   win_frame_pre;
  wire                win_rgn_valid, win_rgn_first, win_sym_bound;
  wire [TIME_W-1:0]   win_rgn_start, win_rgn_end, win_rgn_sched;
  wire [DESC_W-1:0]   win_rgn_desc, win_desc, win_rpt_desc;
  wire                win_push, win_valid, win_sos;
  wire [1:0]          win_slot;
  wire [15:0]         win_i, win_q;
  wire                win_rpt_valid, win_rpt_demod;
  wire [OFFSET_W-1:0] win_rpt_timing, win_rpt_spread;

  vz_regs #(
    .NUM_ANT            (NUM_ANT),
    .LOG2_NMAX          (LOG2_NMAX)
  ) u_regs (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (4'hF),
    .apb_pprot          (3'd0),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .rx_rst_n           (rx_rst_n),
    .ob_quiet           (1'b1),
    .rp_quiet           (1'b1),
    .seq_lock           (seq_lock),
    .seq_search         (seq_search),
    .seq_demod          (seq_demod),
    .seq_frame          (seq_frame),
    .seq_tag            (seq_tag),
    .seq_apply          (seq_apply),
    .seq_apply_late     (seq_apply_late),
    .in_pwr             ({(NUM_ANT*`VZ_PWR_W){1'b0}}),
    .in_pwr_valid       (1'b0),
    .in_nco_inc         (32'd0),
    .st_rd_addr         (st_rd_addr),
    .st_rd_data         (32'd0),
    .st_rd_hit          (1'b0),
    .st_clear           (st_clear),
    .irq_status         (16'd0),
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
    .reg_act_cfg        (reg_act_cfg),
    .reg_act_tag        (reg_act_tag),
    .reg_pend_cfg       (reg_pend_cfg),
    .reg_pend_frame     (reg_pend_frame),
    .reg_pend_valid     (reg_pend_valid),
    .reg_pend_now       (reg_pend_now),
    .reg_events         (reg_events)
  );

  vz_seq #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_seq (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_time       (in_td_time),
    .in_ovf           ({NUM_ANT{drv_ovf}}),
    .in_lop           (drv_lop),
    .reg_rx_enable    (reg_rx_enable),
    .reg_lol_count    (reg_lol_count),
    .reg_act_cfg      (reg_act_cfg),
    .reg_act_tag      (reg_act_tag),
    .reg_pend_valid   (reg_pend_valid),
    .reg_pend_cfg     (reg_pend_cfg),
    .reg_pend_frame   (reg_pend_frame),
    .reg_pend_now     (reg_pend_now),
    .acq_found        (acq_found),
    .acq_pre_time     (acq_pre_time),
    .acq_chk_valid    (acq_chk_valid),
    .acq_chk_ok       (acq_chk_ok),
    .win_frame_valid  (win_frame_valid),
    .win_frame_pre    (win_frame_pre),
    .win_frame_start  (win_frame_start),
    .win_frame_demod  (win_frame_demod),
    .seq_search       (seq_search),
    .seq_search_start (seq_search_start),
    .seq_lock         (seq_lock),
    .seq_demod        (seq_demod),
    .seq_apply        (seq_apply),
    .seq_apply_late   (seq_apply_late),
    .seq_tag          (seq_tag),
    .seq_frame        (seq_frame),
    .seq_frame_go     (seq_frame_go),
    .seq_lock_acq     (seq_lock_acq),
    .seq_lock_lost    (seq_lock_lost),
    .seq_pre_miss     (seq_pre_miss),
    .seq_frame_skip   (seq_frame_skip)
  );

  vz_win #(
    .NUM_ANT          (NUM_ANT),
    .LOG2_NMAX        (LOG2_NMAX)
  ) u_win (
    .clk              (clk),
    .rst_n            (rx_rst_n),
    .in_td_valid      (in_td_valid),
    .in_td_slot       (in_td_slot),
    .in_td_i          (in_td_i),
    .in_td_q          (in_td_q),
    .in_td_time       (in_td_time),
    .reg_act_cfg      (reg_act_cfg),
    .reg_act_tag      (reg_act_tag),
    .reg_win_backoff  (reg_win_backoff),
    .reg_win_hyst     (reg_win_hyst),
    .reg_sbc_avg      (reg_sbc_avg),
    .seq_lock         (seq_lock),
    .seq_lock_acq     (seq_lock_acq),
    .seq_apply        (seq_apply),
    .seq_apply_late   (seq_apply_late),
    .seq_frame        (seq_frame),
    .seq_frame_go     (seq_frame_go),
    .acq_found        (acq_found),
    .acq_pre_time     (acq_pre_time),
    .sbc_est_valid    (sbc_est_valid),
    .sbc_est_seq      (sbc_est_seq),
    .sbc_est_tag      (sbc_est_tag),
    .sbc_est_max      (sbc_est_max),
    .sbc_est_isi      (sbc_est_isi),
    .sbc_est_end      (sbc_est_end),
    .sbc_est_noisi    (sbc_est_noisi),
    .win_frame_valid  (win_frame_valid),
    .win_frame_pre    (win_frame_pre),
    .win_frame_start  (win_frame_start),
    .win_frame_demod  (win_frame_demod),
    .win_rgn_valid    (win_rgn_valid),
    .win_rgn_start    (win_rgn_start),
    .win_rgn_end      (win_rgn_end),
    .win_rgn_sched    (win_rgn_sched),
    .win_rgn_first    (win_rgn_first),
    .win_rgn_desc     (win_rgn_desc),
    .win_sym_bound    (win_sym_bound),
    .win_push         (win_push),
    .win_valid        (win_valid),
    .win_sos          (win_sos),
    .win_slot         (win_slot),
    .win_i            (win_i),
    .win_q            (win_q),
    .win_desc         (win_desc),
    .win_rpt_valid    (win_rpt_valid),
    .win_rpt_desc     (win_rpt_desc),
    .win_rpt_timing   (win_rpt_timing),
    .win_rpt_spread   (win_rpt_spread),
    .win_rpt_demod    (win_rpt_demod)
  );

  assign mon_rgn_valid   = win_rgn_valid;
  assign mon_frame_valid = win_frame_valid;

  // ===========================================================================
  // Stream checks
  // ===========================================================================
  // Outside a window every used slot of every frame carries a bubble. Inside
  // one the pushes are consecutive groups of the sample player, antenna by
  // antenna, or zero groups once the window is aborted.
  reg [15:0] in_win_left;
  reg [2:0]  frame_push;
  reg        frame_out;
  reg [15:0] exp_i;
  reg [1:0]  exp_slot;
  reg        zero_fill;
  reg [3:0]  settle;

  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      in_win_left <= 0;
      frame_push  <= 0;
      frame_out   <= 0;
      err_bubble  <= 0;
      err_hold    <= 0;
      err_content <= 0;
      err_length  <= 0;
      win_count   <= 0;
      zero_groups <= 0;
      exp_i       <= 0;
      exp_slot    <= 0;
      zero_fill   <= 0;
      settle      <= 4'd12;
    end else begin
      if (settle != 4'd0)
        settle <= settle - 1'b1;
      if (win_push && win_sos) begin
        if (in_win_left != 0)
          err_length <= err_length + 1;
        in_win_left <= (16'd1 << (win_desc[DESC_N_LSB +: NCODE_W] + 8)) * NUM_ANT - 1;
        win_count   <= win_count + 1;
        zero_fill   <= 1'b0;
        exp_i       <= (NUM_ANT == 1) ? win_i + 1'b1 : win_i;
        exp_slot    <= (NUM_ANT == 1) ? 2'd0 : 2'd1;
        if (win_slot != 0 || !win_valid || win_q != {win_i[13:0], 2'd0})
          err_content <= err_content + 1;
      end else if (win_push && win_valid) begin
        if (in_win_left == 0)
          err_length <= err_length + 1;
        else
          in_win_left <= in_win_left - 1;
        if (win_slot != exp_slot)
          err_content <= err_content + 1;
        else if (win_desc[DESC_FLAG_LSB + FLAG_ABORT] && win_i == 0 && win_q == 0 && win_slot == 0) begin
          zero_fill   <= 1'b1;
          zero_groups <= zero_groups + 1;
        end
        else if (zero_fill && (win_i != 0 || win_q != 0))
          err_content <= err_content + 1;
        else if (!zero_fill && (win_i != exp_i || win_q != {exp_i[13:0], win_slot}))
          err_content <= err_content + 1;
        if ({30'd0, exp_slot} == NUM_ANT - 1) begin
          exp_slot <= 2'd0;
          exp_i    <= exp_i + 1'b1;
        end else begin
          exp_slot <= exp_slot + 1'b1;
        end
      end
      if (win_push && !win_valid && (in_win_left != 0 || win_sos))
        err_hold <= err_hold + 1;
      // pushes per four-cycle frame while no window is open
      if (win_slot == 2'd0) begin
        if (frame_out && frame_push != NUM_ANT && settle == 4'd0)
          err_bubble <= err_bubble + 1;
        frame_push <= win_push ? 3'd1 : 3'd0;
        frame_out  <= (in_win_left == 0) && !(win_push && win_sos);
      end else begin
        frame_push <= frame_push + (win_push ? 3'd1 : 3'd0);
        if (in_win_left != 0 || (win_push && win_valid))
          frame_out <= 1'b0;
      end
    end
  end

endmodule
