// =============================================================================
// vz_win_sched.v : symbol schedule, region and window issue
// =============================================================================

`include "vz_ports.vh"

module vz_win_sched #(
  parameter LOG2_NMAX = 12
) (
  input  wire                        clk,
  input  wire                        rst_n,

  // time base
  input  wire                        in_td_valid,
  input  wire [1:0]                  in_td_slot,
  input  wire [`VZ_TIME_W-1:0]       in_td_time,

  // registers
  input  wire [`VZ_CFG_W-1:0]        reg_act_cfg,
  input  wire [`VZ_TAG_W-1:0]        reg_act_tag,
  input  wire [9:0]                  reg_win_backoff,
  input  wire [4:0]                  reg_sbc_avg,

  // sequencer and acquisition
  input  wire                        seq_lock,
  input  wire                        seq_lock_acq,
  input  wire                        seq_apply,
  input  wire                        seq_apply_late,
  input  wire [`VZ_FRAME_W-1:0]      seq_frame,
  input  wire                        seq_frame_go,
  input  wire                        acq_found,
  input  wire [`VZ_TIME_W-1:0]       acq_pre_time,

  // decisions from the estimate path
  input  wire                        dec_wr,
  input  wire [`VZ_SEQ_W-1:0]        dec_seq,
  input  wire [1:0]                  dec_mv,
  input  wire                        dec_upd,
  input  wire [`VZ_OFFSET_W-1:0]     dec_spread,
  input  wire                        dec_noisi,
  input  wire [`VZ_SEQ_W-1:0]        dec_epoch,
  input  wire                        step_wr,
  input  wire [`VZ_OFFSET_W-1:0]     step_val,
  input  wire [`VZ_SEQ_W-1:0]        step_min,
  input  wire [`VZ_OFFSET_W-1:0]     step_spread,
  input  wire                        retry,

  // state for the estimate path
  output reg  [`VZ_SEQ_W-1:0]        epoch_seq,
  output reg  [4:0]                  epoch_m,
  output reg                         step_done,

  // issued symbol
  output reg                         iss_valid,
  output reg  [`VZ_SEQ_W-1:0]        iss_seq,
  output reg  [`VZ_DESC_W-1:0]       iss_desc,
  output reg  [`VZ_OFFSET_W-1:0]     iss_w,
  output reg                         iss_demod,
  output reg                         iss_first,
  output reg  [1:0]                  iss_mv,
  output reg  [`VZ_TIME_W-1:0]       iss_wstart,
  output reg  [LOG2_NMAX:0]          iss_len,
  output reg                         bnd_push,
  output reg  [`VZ_TIME_W-1:0]       bnd_time,

  // region descriptor
  output reg                         win_rgn_valid,
  output reg  [`VZ_TIME_W-1:0]       win_rgn_start,
  output reg  [`VZ_TIME_W-1:0]       win_rgn_end,
  output reg  [`VZ_TIME_W-1:0]       win_rgn_sched,
  output reg                         win_rgn_first,
  output reg  [`VZ_DESC_W-1:0]       win_rgn_desc,

  // frame schedule to the sequencer
  output reg                         win_frame_valid,
  output wire [`VZ_TIME_W-1:0]       win_frame_pre,
  output reg                         win_frame_start,
  output reg                         win_frame_demod
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam ISSUE_LEAD   = 72;
  localparam FIRST_MARGIN = 8;
  localparam SYM_W        = 14;
  localparam NLEN_W       = LOG2_NMAX + 1;
  localparam OFS_W        = `VZ_OFFSET_W;

  localparam [4:0] ST_IDLE   = 5'd0;
  localparam [4:0] ST_XP1    = 5'd1;
  localparam [4:0] ST_XP2    = 5'd2;
  localparam [4:0] ST_EVAL   = 5'd3;
  localparam [4:0] ST_WAIT   = 5'd4;
  localparam [4:0] ST_ADV    = 5'd5;
  localparam [4:0] ST_XWAIT  = 5'd6;
  localparam [4:0] ST_XLATCH = 5'd7;
  localparam [4:0] ST_I0     = 5'd8;
  localparam [4:0] ST_I1     = 5'd9;
  localparam [4:0] ST_I2     = 5'd10;
  localparam [4:0] ST_I3     = 5'd11;
  localparam [4:0] ST_I4     = 5'd12;
  localparam [4:0] ST_I5     = 5'd13;
  localparam [4:0] ST_I6     = 5'd14;
  localparam [4:0] ST_I7     = 5'd15;
  localparam [4:0] ST_I8     = 5'd16;

  // ===========================================================================
  // Time base
  // ===========================================================================
  reg [TIME_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      now_q <= {TIME_W{1'b0}};
    else if (in_td_valid && in_td_slot == 2'd0)
      now_q <= in_td_time;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [4:0]          state_q;
  reg  [TIME_W-1:0]   pre_q;
  reg  [TIME_W-1:0]   sched_q;
  reg  [SYMIDX_W-1:0] idx_q;
  reg  [SEQ_W-1:0]    seq_q;
  reg  [FRAME_W-1:0]  fnum_q;
  reg  [TAG_W-1:0]    ftag_q;
  reg  [CFG_W-1:0]    fcfg_q;
  reg                 fnew_q;
  reg                 flate_q;
  reg                 fdemod_q;
  reg                 fchg_q;
  reg                 apply_seen_q;
  reg                 late_seen_q;
  reg  [1:0]          go_q;
  reg                 go_seen_q;

  reg  [SYM_W-1:0]    sym_len_q;
  reg  [8:0]          widen_q;
  reg  [6:0]          two_b_q;
  reg  [11:0]         l2b_q;
  reg  [9:0]          lead_f_q;
  reg  [9:0]          miss_off_q;

  reg  [TIME_W-1:0]   t_issue_q;
  reg  [TIME_W-1:0]   t_miss_q;
  reg                 issue_ok_q;
  reg                 missed_q;
  reg  [1:0]          cmp_cnt_q;

  reg                 scan_q;
  reg                 need_first_q;
  reg  [SEQ_W-1:0]    first_min_q;
  reg                 reeval_q;
  reg                 lock_first_q;
  reg                 step_pend_q;
  reg  [OFS_W-1:0]    step_val_q;
  reg  [SEQ_W-1:0]    step_min_q;
  reg  [OFS_W-1:0]    step_spread_q;
  reg                 step_hit_q;
  reg  [OFS_W-1:0]    smove_acc_q;

  reg  [1:0]          slot_valid_q;
  reg  [SEQ_W-1:0]    slot_seq_q    [0:1];
  reg  [1:0]          slot_mv_q     [0:1];
  reg  [1:0]          slot_upd_q;
  reg  [OFS_W-1:0]    slot_spread_q [0:1];
  reg  [1:0]          slot_noisi_q;

  reg  [OFS_W-1:0]    spread_q;
  reg                 noisi_q;
  reg  [OFS_W-1:0]    w_prev_q;
  reg  [OFS_W-1:0]    w_new_q;
  reg  [9:0]          bo_q;
  reg  [1:0]          smv_q;
  reg                 jump_q;
  reg                 first_q;
  reg  [OFS_W-1:0]    lb_q;
  reg  [OFS_W-1:0]    t1_q;
  reg  [OFS_W-1:0]    wt_q;
  reg  [12:0]         off_s_q;
  reg  [12:0]         off_e_q;
  reg  [TIME_W-1:0]   wstart_q;
  reg  [OFS_W-1:0]    dw_q;
  reg  [OFS_W-1:0]    smove_q;
  reg  [OFS_W-1:0]    move_q;

  // ===========================================================================
  // Frame configuration fields
  // ===========================================================================
  wire [NCODE_W-1:0] f_ncode = fcfg_q[CFG_N_LSB +: NCODE_W];
  wire [LCODE_W-1:0] f_lcode = fcfg_q[CFG_L_LSB +: LCODE_W];
  wire [BCODE_W-1:0] f_bcode = fcfg_q[CFG_B_LSB +: BCODE_W];
  wire [KDATA_W-1:0] f_k     = fcfg_q[CFG_K_LSB +: KDATA_W];
  wire [12:0]        f_n     = 13'd1 << (f_ncode + LOG2_NMIN);
  wire [10:0]        f_l     = {f_lcode, 3'b000};
  wire [5:0]         f_b     = 6'd8 << f_bcode;

  wire               a_chg   = (reg_act_cfg[CFG_N_LSB +: NCODE_W] != f_ncode) ||
                               (reg_act_cfg[CFG_L_LSB +: LCODE_W] != f_lcode) ||
                               (reg_act_cfg[CFG_B_LSB +: BCODE_W] != f_bcode);

  // ===========================================================================
  // Issue and miss comparisons
  // ===========================================================================
  wire [TIME_W-1:0] d_issue = now_q - t_issue_q;
  wire [TIME_W-1:0] d_miss  = now_q - t_miss_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ok_q <= 1'b0;
      missed_q   <= 1'b0;
    end else begin
      issue_ok_q <= ~d_issue[TIME_W-1];
      missed_q   <= ~d_miss[TIME_W-1] && (d_miss != {TIME_W{1'b0}});
    end
  end

  // ===========================================================================
  // Issue arithmetic helpers
  // ===========================================================================
  wire [4:0]        m_eff      = (reg_sbc_avg == 5'd0) ? 5'd1 :
                                 (reg_sbc_avg > 5'd16) ? 5'd16 : reg_sbc_avg;
  wire              cur_slot   = seq_q[0];
  wire              slot_ok    = slot_valid_q[cur_slot] && (slot_seq_q[cur_slot] == seq_q);
  wire              m_change   = (m_eff != epoch_m);
  wire              cfg_epoch  = (idx_q == {SYMIDX_W{1'b0}}) && fchg_q;
  wire              epoch_now  = step_hit_q || cfg_epoch || lock_first_q;
  wire [SEQ_W-1:0]  step_dist  = seq_q - step_min_q;
  wire [SEQ_W-1:0]  first_dist = seq_q - first_min_q;
  wire              first_now  = need_first_q && (idx_q != {SYMIDX_W{1'b0}}) &&
                                 !first_dist[SEQ_W-1];
  wire              step_elig  = step_pend_q && (idx_q != {SYMIDX_W{1'b0}}) &&
                                 !step_dist[SEQ_W-1];
  wire [OFS_W-1:0]  smv_ext    = {{(OFS_W-1){smv_q[1]}}, smv_q[0]};
  wire [OFS_W-1:0]  f_l_ext    = {{(OFS_W-11){1'b0}}, f_l};
  wire [OFS_W-1:0]  lb_minus   = lb_q - spread_q;
  wire [OFS_W-1:0]  wt_minus_w = wt_q - w_prev_q;
  wire [OFS_W-1:0]  l_minus_t1 = f_l_ext - t1_q;
  wire              move_hi    = !move_q[OFS_W-1] && (|move_q[OFS_W-2:DESC_MOVE_W-1]);
  wire              move_lo    = move_q[OFS_W-1] && !(&move_q[OFS_W-2:DESC_MOVE_W-1]);
  wire [DESC_MOVE_W-1:0] move_sat = move_hi ? {1'b0, {(DESC_MOVE_W-1){1'b1}}} :
                                    move_lo ? {1'b1, {(DESC_MOVE_W-1){1'b0}}} :
                                    move_q[DESC_MOVE_W-1:0];

  // descriptor of the symbol being issued
  reg [DESC_W-1:0] desc_w;
  always @(*) begin
    desc_w = {DESC_W{1'b0}};
    desc_w[DESC_SEQ_LSB   +: SEQ_W]       = seq_q;
    desc_w[DESC_FRAME_LSB +: FRAME_W]     = fnum_q;
    desc_w[DESC_SYM_LSB   +: SYMIDX_W]    = idx_q;
    desc_w[DESC_TAG_LSB   +: TAG_W]       = ftag_q;
    desc_w[DESC_N_LSB     +: CFG_W]       = fcfg_q;
    desc_w[DESC_MOVE_LSB  +: DESC_MOVE_W] = lock_first_q ? {DESC_MOVE_W{1'b0}} : move_sat;
    desc_w[DESC_FLAG_LSB + FLAG_NOISI]      = noisi_q;
    desc_w[DESC_FLAG_LSB + FLAG_LATE]       = (idx_q == {SYMIDX_W{1'b0}}) && flate_q;
    desc_w[DESC_FLAG_LSB + FLAG_CFG_NEW]    = (idx_q == {SYMIDX_W{1'b0}}) && fnew_q;
    desc_w[DESC_FLAG_LSB + FLAG_LOCK_FIRST] = first_q;
  end

  assign win_frame_pre = sched_q;

  // ===========================================================================
  // Schedule state machine
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      pre_q           <= {TIME_W{1'b0}};
      sched_q         <= {TIME_W{1'b0}};
      idx_q           <= {SYMIDX_W{1'b0}};
      seq_q           <= {SEQ_W{1'b0}};
      fnum_q          <= {FRAME_W{1'b0}};
      ftag_q          <= {TAG_W{1'b0}};
      fcfg_q          <= {CFG_W{1'b0}};
      fnew_q          <= 1'b0;
      flate_q         <= 1'b0;
      fdemod_q        <= 1'b0;
      fchg_q          <= 1'b0;
      apply_seen_q    <= 1'b0;
      late_seen_q     <= 1'b0;
      go_q            <= 2'b00;
      go_seen_q       <= 1'b0;
      sym_len_q       <= {SYM_W{1'b0}};
      widen_q         <= 9'd0;
      two_b_q         <= 7'd0;
      l2b_q           <= 12'd0;
      lead_f_q        <= 10'd0;
      miss_off_q      <= 10'd0;
      t_issue_q       <= {TIME_W{1'b0}};
      t_miss_q        <= {TIME_W{1'b0}};
      cmp_cnt_q       <= 2'd0;
      scan_q          <= 1'b0;
      need_first_q    <= 1'b0;
      first_min_q     <= {SEQ_W{1'b0}};
      reeval_q        <= 1'b0;
      lock_first_q    <= 1'b0;
      step_pend_q     <= 1'b0;
      step_val_q      <= {OFS_W{1'b0}};
      step_min_q      <= {SEQ_W{1'b0}};
      step_spread_q   <= {OFS_W{1'b0}};
      step_hit_q      <= 1'b0;
      step_done       <= 1'b0;
      smove_acc_q     <= {OFS_W{1'b0}};
      slot_valid_q    <= 2'b00;
      slot_seq_q[0]   <= {SEQ_W{1'b0}};
      slot_seq_q[1]   <= {SEQ_W{1'b0}};
      slot_mv_q[0]    <= 2'b00;
      slot_mv_q[1]    <= 2'b00;
      slot_upd_q      <= 2'b00;
      slot_spread_q[0] <= {OFS_W{1'b0}};
      slot_spread_q[1] <= {OFS_W{1'b0}};
      slot_noisi_q    <= 2'b00;
      spread_q        <= {OFS_W{1'b0}};
      noisi_q         <= 1'b0;
      w_prev_q        <= {OFS_W{1'b0}};
      w_new_q         <= {OFS_W{1'b0}};
      bo_q            <= 10'd0;
      smv_q           <= 2'b00;
      jump_q          <= 1'b0;
      first_q         <= 1'b0;
      lb_q            <= {OFS_W{1'b0}};
      t1_q            <= {OFS_W{1'b0}};
      wt_q            <= {OFS_W{1'b0}};
      off_s_q         <= 13'd0;
      off_e_q         <= 13'd0;
      wstart_q        <= {TIME_W{1'b0}};
      dw_q            <= {OFS_W{1'b0}};
      smove_q         <= {OFS_W{1'b0}};
      move_q          <= {OFS_W{1'b0}};
      epoch_seq       <= {SEQ_W{1'b0}};
      epoch_m         <= 5'd1;
      iss_valid       <= 1'b0;
      iss_seq         <= {SEQ_W{1'b0}};
      iss_desc        <= {DESC_W{1'b0}};
      iss_w           <= {OFS_W{1'b0}};
      iss_demod       <= 1'b0;
      iss_first       <= 1'b0;
      iss_mv          <= 2'b00;
      iss_wstart      <= {TIME_W{1'b0}};
      iss_len         <= {NLEN_W{1'b0}};
      bnd_push        <= 1'b0;
      bnd_time        <= {TIME_W{1'b0}};
      win_rgn_valid   <= 1'b0;
      win_rgn_start   <= {TIME_W{1'b0}};
      win_rgn_end     <= {TIME_W{1'b0}};
      win_rgn_sched   <= {TIME_W{1'b0}};
      win_rgn_first   <= 1'b0;
      win_rgn_desc    <= {DESC_W{1'b0}};
      win_frame_valid <= 1'b0;
      win_frame_start <= 1'b0;
      win_frame_demod <= 1'b0;
    end else begin
      iss_valid       <= 1'b0;
      bnd_push        <= 1'b0;
      win_rgn_valid   <= 1'b0;
      win_frame_valid <= 1'b0;
      win_frame_start <= 1'b0;

      if (acq_found)
        pre_q <= acq_pre_time;

      // application points seen since the last frame start
      go_q <= {go_q[0], seq_frame_go};
      if (go_q[1])
        go_seen_q <= 1'b1;
      if (seq_lock && seq_apply) begin
        apply_seen_q <= 1'b1;
        late_seen_q  <= late_seen_q | seq_apply_late;
      end

      if (cmp_cnt_q != 2'd0)
        cmp_cnt_q <= cmp_cnt_q - 1'b1;

      // decisions and the lock step from the estimate path
      // a decision made before the current epoch began is dropped
      if (dec_wr && dec_epoch == epoch_seq) begin
        slot_valid_q[dec_seq[0]]  <= 1'b1;
        slot_seq_q[dec_seq[0]]    <= dec_seq;
        slot_mv_q[dec_seq[0]]     <= dec_mv;
        slot_upd_q[dec_seq[0]]    <= dec_upd;
        slot_spread_q[dec_seq[0]] <= dec_spread;
        slot_noisi_q[dec_seq[0]]  <= dec_noisi;
      end
      if (step_wr) begin
        step_pend_q   <= 1'b1;
        step_val_q    <= step_val;
        step_min_q    <= step_min;
        step_spread_q <= step_spread;
      end
      if (retry) begin
        need_first_q <= 1'b1;
        first_min_q  <= step_min;
        reeval_q     <= 1'b1;
      end

      if (!seq_lock && !seq_lock_acq) begin
        state_q      <= ST_IDLE;
        scan_q       <= 1'b0;
        need_first_q <= 1'b0;
        step_pend_q  <= 1'b0;
        step_hit_q   <= 1'b0;
        slot_valid_q <= 2'b00;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (seq_lock_acq) begin
              sched_q         <= pre_q;
              idx_q           <= {SYMIDX_W{1'b0}};
              fcfg_q          <= reg_act_cfg;
              ftag_q          <= reg_act_tag;
              fnum_q          <= seq_frame;
              fnew_q          <= 1'b0;
              flate_q         <= 1'b0;
              fdemod_q        <= 1'b0;
              fchg_q          <= 1'b0;
              apply_seen_q    <= 1'b0;
              late_seen_q     <= 1'b0;
              go_seen_q       <= 1'b0;
              scan_q          <= 1'b1;
              need_first_q    <= 1'b1;
              first_min_q     <= seq_q;
              reeval_q        <= 1'b0;
              lock_first_q    <= 1'b1;
              step_pend_q     <= 1'b0;
              step_hit_q      <= 1'b0;
              step_done       <= 1'b0;
              smove_acc_q     <= {OFS_W{1'b0}};
              slot_valid_q    <= 2'b00;
              spread_q        <= {OFS_W{1'b0}};
              noisi_q         <= 1'b0;
              w_prev_q        <= {OFS_W{1'b0}};
              win_frame_start <= 1'b1;
              win_frame_demod <= 1'b0;
              state_q         <= ST_XP1;
            end
          end

          // derived quantities of the frame configuration
          ST_XP1: begin
            sym_len_q <= {{(SYM_W-13){1'b0}}, f_n} + {{(SYM_W-11){1'b0}}, f_l};
            widen_q   <= f_n[12:4];
            two_b_q   <= {f_b, 1'b0};
            state_q   <= ST_XP2;
          end

          ST_XP2: begin
            l2b_q      <= {1'b0, f_l} + {5'd0, two_b_q};
            lead_f_q   <= {1'b0, widen_q} + ISSUE_LEAD[9:0];
            miss_off_q <= {1'b0, widen_q} + {3'd0, two_b_q} + FIRST_MARGIN[9:0];
            state_q    <= ST_EVAL;
          end

          ST_EVAL: begin
            t_issue_q <= sched_q - (first_now ?
                                    {{(TIME_W-10){1'b0}}, lead_f_q} : ISSUE_LEAD[TIME_W-1:0]);
            t_miss_q  <= sched_q - {{(TIME_W-10){1'b0}}, miss_off_q};
            reeval_q  <= 1'b0;
            cmp_cnt_q <= 2'd3;
            state_q   <= ST_WAIT;
          end

          ST_WAIT: begin
            if (cmp_cnt_q == 2'd0) begin
              if (step_elig) begin
                // The step moves the issue time too, so it is applied before
                // the issue comparison rather than in the issue pipeline.
                sched_q     <= sched_q + {{(TIME_W-OFS_W){step_val_q[OFS_W-1]}}, step_val_q};
                smove_acc_q <= step_val_q;
                step_hit_q  <= 1'b1;
                step_pend_q <= 1'b0;
                state_q     <= ST_EVAL;
              end else if (reeval_q) begin
                state_q <= ST_EVAL;
              end else if (scan_q && (idx_q == {SYMIDX_W{1'b0}} || missed_q)) begin
                state_q <= ST_ADV;
              end else if (issue_ok_q) begin
                state_q <= ST_I0;
              end
            end
          end

          ST_ADV: begin
            sched_q <= sched_q + {{(TIME_W-SYM_W){1'b0}}, sym_len_q};
            if (idx_q == f_k) begin
              idx_q           <= {SYMIDX_W{1'b0}};
              win_frame_valid <= 1'b1;
              state_q         <= ST_XWAIT;
            end else begin
              idx_q   <= idx_q + 1'b1;
              state_q <= ST_EVAL;
            end
          end

          // wait until the sequencer has passed this frame's application point
          ST_XWAIT: begin
            if (go_seen_q)
              state_q <= ST_XLATCH;
          end

          ST_XLATCH: begin
            fcfg_q          <= reg_act_cfg;
            ftag_q          <= reg_act_tag;
            fnew_q          <= apply_seen_q;
            flate_q         <= late_seen_q;
            fchg_q          <= a_chg;
            apply_seen_q    <= 1'b0;
            late_seen_q     <= 1'b0;
            go_seen_q       <= 1'b0;
            fnum_q          <= fnum_q + 1'b1;
            fdemod_q        <= step_done;
            win_frame_start <= 1'b1;
            win_frame_demod <= step_done;
            state_q         <= ST_XP1;
          end

          // apply decisions of earlier estimates
          ST_I0: begin
            smv_q   <= (slot_ok && !epoch_now) ? slot_mv_q[cur_slot] : 2'b00;
            jump_q  <= step_hit_q || cfg_epoch || lock_first_q;
            first_q <= first_now;
            bo_q    <= reg_win_backoff;
            if (first_now)
              need_first_q <= 1'b0;
            if (slot_ok) begin
              slot_valid_q[cur_slot] <= 1'b0;
              if (slot_upd_q[cur_slot]) begin
                noisi_q <= slot_noisi_q[cur_slot];
                if (!slot_noisi_q[cur_slot])
                  spread_q <= slot_spread_q[cur_slot];
              end
            end
            if (step_hit_q) begin
              spread_q  <= step_spread_q;
              noisi_q   <= 1'b0;
              step_done <= 1'b1;
            end
            if (epoch_now) begin
              epoch_seq <= seq_q;
              slot_valid_q[~cur_slot] <= 1'b0;
            end
            state_q <= ST_I1;
          end

          ST_I1: begin
            sched_q <= sched_q + {{(TIME_W-2){smv_q[1]}}, smv_q};
            lb_q    <= f_l_ext - {{(OFS_W-10){1'b0}}, bo_q};
            state_q <= ST_I2;
          end

          // window offset: later of backoff point and ISI end, within the prefix
          ST_I2: begin
            t1_q    <= (noisi_q || !lb_minus[OFS_W-1]) ? lb_q : spread_q;
            state_q <= ST_I3;
          end

          ST_I3: begin
            wt_q    <= t1_q[OFS_W-1] ? {OFS_W{1'b0}} : (l_minus_t1[OFS_W-1] ? f_l_ext : t1_q);
            state_q <= ST_I4;
          end

          ST_I4: begin
            if (jump_q || wt_minus_w == {OFS_W{1'b0}})
              w_new_q <= wt_q;
            else if (wt_minus_w[OFS_W-1])
              w_new_q <= w_prev_q - 1'b1;
            else
              w_new_q <= w_prev_q + 1'b1;
            off_s_q <= {6'd0, two_b_q} + (first_q ? {4'd0, widen_q} : 13'd0);
            off_e_q <= {1'b0, l2b_q} + (first_q ? {4'd0, widen_q} : 13'd0);
            state_q <= ST_I5;
          end

          ST_I5: begin
            win_rgn_start <= sched_q - {{(TIME_W-13){1'b0}}, off_s_q};
            win_rgn_end   <= sched_q + {{(TIME_W-13){1'b0}}, off_e_q};
            wstart_q      <= sched_q + {{(TIME_W-OFS_W){w_new_q[OFS_W-1]}}, w_new_q};
            dw_q          <= w_new_q - w_prev_q;
            smove_q       <= smove_acc_q + smv_ext;
            state_q       <= ST_I6;
          end

          ST_I6: begin
            move_q   <= smove_q + dw_q;
            bnd_time <= wstart_q + {{(TIME_W-13){1'b0}}, f_n};
            state_q  <= ST_I7;
          end

          ST_I7: begin
            win_rgn_valid <= 1'b1;
            win_rgn_sched <= sched_q;
            win_rgn_first <= first_q;
            win_rgn_desc  <= desc_w;
            iss_valid     <= 1'b1;
            iss_seq       <= seq_q;
            iss_desc      <= desc_w;
            iss_w         <= w_new_q;
            iss_demod     <= fdemod_q;
            iss_first     <= first_q;
            iss_mv        <= smv_q;
            iss_wstart    <= wstart_q;
            iss_len       <= f_n[NLEN_W-1:0];
            seq_q         <= seq_q + 1'b1;
            w_prev_q      <= w_new_q;
            scan_q        <= 1'b0;
            lock_first_q  <= 1'b0;
            step_hit_q    <= 1'b0;
            smove_acc_q   <= {OFS_W{1'b0}};
            state_q       <= ST_I8;
          end

          // M is taken with the region strobe, in the cycle the correlator
          // takes it. A new M starts the epoch at the symbol just issued, whose
          // schedule move is already applied and stays.
          ST_I8: begin
            bnd_push <= 1'b1;
            epoch_m  <= m_eff;
            if (m_change) begin
              epoch_seq <= iss_seq;
              slot_valid_q[seq_q[0]] <= 1'b0;
            end
            state_q  <= ST_ADV;
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
