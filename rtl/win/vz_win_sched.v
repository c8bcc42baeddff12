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
  input  wire [`VZ_OFFSET_W-1:0]     dec_err,
  input  wire [`VZ_SEQ_W-1:0]        dec_epoch,
  input  wire                        step_wr,
  input  wire [`VZ_OFFSET_W-1:0]     step_val,
  input  wire [`VZ_SEQ_W-1:0]        step_min,
  input  wire [`VZ_OFFSET_W-1:0]     step_spread,
  input  wire                        step_noisi,
  input  wire                        step_skip,

  // state for the estimate path
  output wire [`VZ_SEQ_W-1:0]        epoch_seq,
  output wire [4:0]                  epoch_m,
  output reg                         step_done,

  // issued symbol
  output reg                         iss_valid,
  output reg  [`VZ_SEQ_W-1:0]        iss_seq,
  output reg  [`VZ_DESC_W-1:0]       iss_desc,
  output reg  [`VZ_OFFSET_W-1:0]     iss_w,
  output reg                         iss_demod,
  output reg                         iss_window,
  output reg                         iss_first,
  output reg  [1:0]                  iss_mv,
  output reg  [`VZ_TIME_W-1:0]       iss_wstart,
  output reg  [LOG2_NMAX:0]          iss_len,
  output reg                         bnd_push,
  output reg  [`VZ_TIME_W-1:0]       bnd_time,

  // windowed symbol placed from the complete lock step
  output reg                         dcw_valid,
  output reg  [`VZ_TIME_W-1:0]       dcw_sched,
  output reg  [`VZ_TIME_W-1:0]       dcw_start,
  output reg  [2:0]                  dcw_ncode,
  output reg                         dcw_pre,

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
  localparam REPORT_LEAD  = 88;
  localparam FIRST_MARGIN = 8;
  localparam TRAIN_MARGIN = 4;
  localparam WIN_GAP      = 7;
  localparam SYM_W        = 14;
  localparam NLEN_W       = LOG2_NMAX + 1;
  localparam OFS_W        = `VZ_OFFSET_W;

  localparam [4:0] ST_IDLE       = 5'd0;
  localparam [4:0] ST_SIZES      = 5'd1;
  localparam [4:0] ST_OFFSETS    = 5'd2;
  localparam [4:0] ST_TIMES      = 5'd3;
  localparam [4:0] ST_COMPARE    = 5'd4;
  localparam [4:0] ST_ADVANCE    = 5'd5;
  localparam [4:0] ST_FRAME_WAIT = 5'd6;
  localparam [4:0] ST_FRAME_TAKE = 5'd7;
  localparam [4:0] ST_DECIDE     = 5'd8;
  localparam [4:0] ST_MOVE       = 5'd9;
  localparam [4:0] ST_TARGET     = 5'd10;
  localparam [4:0] ST_LIMIT      = 5'd11;
  localparam [4:0] ST_OFFSET     = 5'd12;
  localparam [4:0] ST_REGION     = 5'd13;
  localparam [4:0] ST_MOVE_SUM   = 5'd14;
  localparam [4:0] ST_STROBE     = 5'd15;
  localparam [4:0] ST_EPOCH_M    = 5'd16;
  localparam [4:0] ST_GUARD      = 5'd17;
  localparam [4:0] ST_HOLD_TIME  = 5'd18;
  localparam [4:0] ST_HOLD       = 5'd19;
  localparam [4:0] ST_REPORT     = 5'd20;
  localparam [4:0] ST_SPACE      = 5'd21;
  localparam [4:0] ST_RAISE      = 5'd22;
  localparam [4:0] ST_APPLY      = 5'd23;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg  [4:0]          state_q;
  reg  [TIME_W-1:0]   found_pre_q;
  reg  [TIME_W-1:0]   sched_q;
  reg  [SYMIDX_W-1:0] sym_idx_q;
  reg  [SEQ_W-1:0]    seq_q;

  // current frame
  reg  [FRAME_W-1:0]  frame_num_q;
  reg  [TAG_W-1:0]    frame_tag_q;
  reg  [CFG_W-1:0]    frame_cfg_q;
  reg                 frame_cfg_new_q;
  reg                 frame_late_q;
  reg                 frame_demod_q;
  reg                 frame_reshape_q;
  reg                 frame_report_q;
  reg                 after_first_q;
  reg                 apply_seen_q;
  reg                 late_seen_q;
  reg  [1:0]          go_delay_q;
  reg                 go_seen_q;

  // sizes of the frame configuration
  reg  [SYM_W-1:0]    sym_len_q;
  reg  [8:0]          widen_q;
  reg  [6:0]          two_b_q;
  reg  [11:0]         l_plus_2b_q;
  reg  [9:0]          first_lead_q;
  reg  [12:0]         skip_offset_q;
  reg                 train_room_q;

  // issue and skip times
  reg  [TIME_W-1:0]   issue_time_q;
  reg  [TIME_W-1:0]   skip_time_q;
  wire [TIME_W-1:0]   now_q;
  wire                issue_due_q;
  wire                skip_due_q;
  reg  [1:0]          compare_wait_q;

  // lock step
  reg                 scan_q;
  reg                 need_first_q;
  reg                 refirst_q;
  reg                 lock_first_q;
  reg                 step_hit_q;
  reg                 step_hit_last_q;
  reg                 step_seen_q;
  reg                 step_complete_q;

  // correlation order and window spacing
  reg  [12:0]         n_minus_2b_q;
  reg  [13:0]         n_gap_q;
  wire [OFS_W-1:0]    raise_q;
  wire                blocked_q;
  reg  [TIME_W-1:0]   tap_end_q;
  reg                 have_rgn_q;
  reg  [OFS_W-1:0]    step_move_q;

  // decisions and step from vz_win_dec
  wire                slot_ok;
  wire                slot_upd;
  wire [1:0]          slot_mv;
  wire [OFS_W-1:0]    slot_spread;
  wire                slot_noisi;
  wire [OFS_W-1:0]    slot_err;
  wire                step_eligible;
  wire                step_fit;
  wire                tap_clash;
  wire [OFS_W-1:0]    step_part_q;
  wire                step_last_q;
  wire [OFS_W-1:0]    step_spread_q;
  wire                step_noisi_q;

  // window placement
  wire [OFS_W-1:0]    offset_q;
  wire [DESC_MOVE_W-1:0] move_field;
  reg  [OFS_W-1:0]    spread_q;
  reg                 noisi_q;
  reg  [OFS_W-1:0]    end_err_q;
  reg  [1:0]          sched_move_q;
  reg                 first_rgn_q;
  reg  [12:0]         rgn_before_q;
  reg  [12:0]         rgn_after_q;
  reg  [TIME_W-1:0]   win_start_q;
  reg                 train_q;

  // ===========================================================================
  // Frame configuration fields
  // ===========================================================================
  wire [NCODE_W-1:0] frame_ncode = frame_cfg_q[CFG_N_LSB +: NCODE_W];
  wire [LCODE_W-1:0] frame_lcode = frame_cfg_q[CFG_L_LSB +: LCODE_W];
  wire [BCODE_W-1:0] frame_bcode = frame_cfg_q[CFG_B_LSB +: BCODE_W];
  wire [KDATA_W-1:0] frame_k     = frame_cfg_q[CFG_K_LSB +: KDATA_W];
  wire [12:0]        frame_n     = 13'd1 << (frame_ncode + LOG2_NMIN);
  wire [10:0]        frame_l     = {frame_lcode, 3'b000};
  wire [5:0]         frame_b     = 6'd8 << frame_bcode;

  wire act_reshape = (reg_act_cfg[CFG_N_LSB +: NCODE_W] != frame_ncode) ||
                     (reg_act_cfg[CFG_L_LSB +: LCODE_W] != frame_lcode) ||
                     (reg_act_cfg[CFG_B_LSB +: BCODE_W] != frame_bcode);

  // ===========================================================================
  // Step check state
  // ===========================================================================
  wire       hold_now  = (state_q == ST_HOLD_TIME) || (state_q == ST_HOLD);
  wire [6:0] step_lead = hold_now ? REPORT_LEAD[6:0] : ISSUE_LEAD[6:0];

  // ===========================================================================
  // Issue arithmetic
  // ===========================================================================
  wire             preamble_now  = (sym_idx_q == {SYMIDX_W{1'b0}});
  wire             cfg_epoch     = frame_reshape_q;
  wire             epoch_now     = step_hit_q || cfg_epoch || lock_first_q;
  wire             first_now     = need_first_q && !preamble_now;
  wire             slot_used     = slot_ok && slot_upd;

  wire [OFS_W-1:0] frame_l_ext = {{(OFS_W-11){1'b0}}, frame_l};
  wire             frame_grid  = (frame_bcode == 2'd2) && frame_l[3];

  wire [TIME_W-1:0] start_lead  = win_start_q - now_q - TRAIN_MARGIN[TIME_W-1:0];

  // issue times of a symbol and of a held preamble report
  wire [TIME_W-1:0] symbol_issue = sched_q - (first_now ? {{(TIME_W-10){1'b0}}, first_lead_q} :
                                                          ISSUE_LEAD[TIME_W-1:0]);
  wire [TIME_W-1:0] report_issue = sched_q - REPORT_LEAD[TIME_W-1:0];

  // The symbols of a demodulated frame take no step part, so every one of
  // them is windowed.
  wire demod_now = frame_demod_q;

  // descriptor of the symbol being issued
  reg [DESC_W-1:0] desc_now;
  always @(*) begin
    desc_now = {DESC_W{1'b0}};
    desc_now[DESC_SEQ_LSB   +: SEQ_W]       = seq_q;
    desc_now[DESC_FRAME_LSB +: FRAME_W]     = frame_num_q;
    desc_now[DESC_SYM_LSB   +: SYMIDX_W]    = sym_idx_q;
    desc_now[DESC_TAG_LSB   +: TAG_W]       = frame_tag_q;
    desc_now[DESC_N_LSB     +: CFG_W]       = frame_cfg_q;
    desc_now[DESC_MOVE_LSB  +: DESC_MOVE_W] = lock_first_q ? {DESC_MOVE_W{1'b0}} : move_field;
    desc_now[DESC_FLAG_LSB + FLAG_NOISI]      = noisi_q;
    desc_now[DESC_FLAG_LSB + FLAG_LATE]       = preamble_now && frame_late_q;
    desc_now[DESC_FLAG_LSB + FLAG_CFG_NEW]    = preamble_now && frame_cfg_new_q;
    desc_now[DESC_FLAG_LSB + FLAG_LOCK_FIRST] = first_rgn_q && !refirst_q;
    desc_now[DESC_FLAG_LSB + FLAG_TRAIN]      = train_q;
  end

  assign win_frame_pre = sched_q;

  // One expression for the region flag, so that synthesis leaves no
  // unreachable select default in the reference
  wire have_rgn_next;

  assign have_rgn_next = (!seq_lock && !seq_lock_acq)         ? have_rgn_q :
                         (state_q == ST_IDLE && seq_lock_acq) ? 1'b0 :
                         (state_q == ST_STROBE)               ? 1'b1 :
                                                                have_rgn_q;

  // ===========================================================================
  // Schedule and frame registers
  // ===========================================================================
  // Each register below is loaded from exclusive states through one select,
  // which keeps the synthesized select free of an unreachable default.
  wire in_run        = seq_lock || seq_lock_acq;
  wire unlock        = !in_run;
  wire lock_start    = in_run && (state_q == ST_IDLE) && seq_lock_acq;
  wire hold_wait     = !need_first_q && !step_seen_q && !after_first_q;
  wire step_check    = in_run && ((state_q == ST_COMPARE) || (state_q == ST_HOLD)) && (compare_wait_q == 2'd0);
  wire step_take     = step_check && step_eligible && step_fit;
  wire step_defer    = step_check && step_eligible && !step_fit && (state_q == ST_COMPARE);
  wire order_skip    = in_run && (state_q == ST_COMPARE) && (compare_wait_q == 2'd0) &&
                       !step_eligible && tap_clash;
  wire skip_report   = order_skip && preamble_now && frame_report_q;
  wire demod_block   = in_run && (state_q == ST_APPLY) && preamble_now && blocked_q;
  wire at_advance    = in_run && (state_q == ST_ADVANCE);
  wire frame_take    = in_run && (state_q == ST_FRAME_TAKE);
  wire at_decide     = in_run && (state_q == ST_DECIDE);
  wire at_move       = in_run && (state_q == ST_MOVE);
  wire at_strobe     = in_run && (state_q == ST_STROBE);
  wire at_epoch_m    = in_run && (state_q == ST_EPOCH_M);
  wire at_times      = in_run && (state_q == ST_TIMES);
  wire at_hold_time  = in_run && (state_q == ST_HOLD_TIME);
  wire at_region     = in_run && (state_q == ST_REGION);
  wire at_apply      = in_run && (state_q == ST_APPLY);
  wire strobe_report = at_strobe && preamble_now && frame_report_q;
  wire first_clear   = at_decide && first_now;
  wire demod_decide  = at_decide && preamble_now;
  wire done_set      = at_decide && step_hit_q;
  wire spread_take   = at_decide && (slot_used || step_hit_q);

  // held prefix-end error
  wire [OFS_W-1:0] err_decayed = end_err_q - {{(OFS_W-1){1'b0}}, 1'b1};
  wire [OFS_W-1:0] err_over    = slot_err - err_decayed;
  wire [OFS_W-1:0] err_held    = err_over[OFS_W-1] ? err_decayed : slot_err;
  wire epoch_decide  = at_decide && epoch_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q         <= {TIME_W{1'b0}};
      sym_idx_q       <= {SYMIDX_W{1'b0}};
      frame_num_q     <= {FRAME_W{1'b0}};
      frame_cfg_new_q <= 1'b0;
      frame_late_q    <= 1'b0;
      frame_reshape_q <= 1'b0;
      frame_demod_q   <= 1'b0;
      frame_report_q  <= 1'b0;
      after_first_q   <= 1'b0;
      win_frame_demod <= 1'b0;
      scan_q          <= 1'b0;
      need_first_q    <= 1'b0;
      refirst_q       <= 1'b0;
      lock_first_q    <= 1'b0;
      step_hit_q      <= 1'b0;
      step_done       <= 1'b0;
      step_complete_q <= 1'b0;
      step_hit_last_q <= 1'b0;
      step_seen_q     <= 1'b0;
      step_move_q     <= {OFS_W{1'b0}};
      spread_q        <= {OFS_W{1'b0}};
      noisi_q         <= 1'b0;
      end_err_q       <= {OFS_W{1'b0}};
      issue_time_q    <= {TIME_W{1'b0}};
      win_start_q     <= {TIME_W{1'b0}};
    end else begin
      // The step moves the issue time too, so it is applied before the issue
      // comparison rather than in the issue pipeline.
      if (lock_start || step_take || at_advance || at_move)
        sched_q <= lock_start ? found_pre_q :
                   step_take  ? sched_q + {{(TIME_W-OFS_W){step_part_q[OFS_W-1]}}, step_part_q} :
                   at_advance ? sched_q + {{(TIME_W-SYM_W){1'b0}}, sym_len_q} :
                                sched_q + {{(TIME_W-2){sched_move_q[1]}}, sched_move_q};

      // The two issue times are merged as an AND-OR of their exclusive
      // states. Written as a select, they let synthesis share one subtractor
      // behind the state decode, which lengthened the path into issue_time_q.
      if (at_times || at_hold_time)
        issue_time_q <= ({TIME_W{at_times}}     & symbol_issue) |
                        ({TIME_W{at_hold_time}} & report_issue);

      // window start from the offset, then raised to the least spacing
      if (at_region || at_apply)
        win_start_q <= at_region ? sched_q + {{(TIME_W-OFS_W){offset_q[OFS_W-1]}}, offset_q} :
                                   win_start_q + {{(TIME_W-OFS_W){1'b0}}, raise_q};

      if (lock_start || at_advance)
        sym_idx_q <= (lock_start || sym_idx_q == frame_k) ? {SYMIDX_W{1'b0}} : sym_idx_q + 1'b1;

      // frame fields
      if (lock_start || frame_take) begin
        frame_num_q     <= lock_start ? seq_frame : frame_num_q + 1'b1;
        frame_cfg_new_q <= frame_take && apply_seen_q;
        frame_late_q    <= frame_take && late_seen_q;
      end

      // A new N, L or B starts an epoch at the first issued symbol of the
      // frame, which is a data symbol when the preamble was skipped.
      if (lock_start || frame_take || at_strobe)
        frame_reshape_q <= frame_take && act_reshape;

      // demodulation from the preamble that completes the step
      if (lock_start || frame_take || demod_decide || demod_block)
        frame_demod_q <= demod_decide && (step_complete_q || (step_hit_q && step_hit_last_q));

      if (unlock || lock_start || at_strobe)
        after_first_q <= at_strobe && first_rgn_q;

      if (lock_start || frame_take || strobe_report || skip_report)
        frame_report_q <= frame_take && !scan_q;

      if (lock_start || frame_take || strobe_report || skip_report)
        win_frame_demod <= strobe_report && frame_demod_q;

      // lock progress
      if (unlock || lock_start || at_strobe)
        scan_q <= lock_start;

      // A first estimate set aside makes the next data symbol a first region
      // again. It comes after the first region's issue, so never with
      // first_clear.
      if (unlock || lock_start || first_clear || step_skip)
        need_first_q <= lock_start || (step_skip && !unlock);

      if (unlock || lock_start || step_skip)
        refirst_q <= step_skip && !unlock;

      if (lock_start || at_strobe)
        lock_first_q <= lock_start;

      if (unlock || lock_start || step_take || at_strobe)
        step_hit_q <= step_take;

      if (lock_start || done_set)
        step_done <= done_set;

      if (lock_start || (done_set && step_hit_last_q))
        step_complete_q <= !lock_start;

      if (step_take)
        step_hit_last_q <= step_last_q;

      if (lock_start || step_wr)
        step_seen_q <= !lock_start;

      if (lock_start || step_take || at_strobe)
        step_move_q <= step_take ? step_part_q : {OFS_W{1'b0}};

      // The lock step overrides a decision for the same symbol. It moves the
      // schedule by the whole prefix-end error, which leaves none. A single
      // estimate often reads the prefix end early over an echo's ISI, so an
      // earlier end lowers the held error by one sample only.
      if (lock_start || spread_take) begin
        spread_q  <= lock_start ? {OFS_W{1'b0}} :
                     step_hit_q ? step_spread_q : slot_spread;
        noisi_q   <= lock_start ? 1'b0 :
                     step_hit_q ? step_noisi_q : slot_noisi;
        end_err_q <= (lock_start || step_hit_q) ? {OFS_W{1'b0}} : err_held;
      end
    end
  end

  // ===========================================================================
  // Decisions and lock step
  // ===========================================================================
  vz_win_dec u_dec (
    .clk           (clk),
    .rst_n         (rst_n),
    .dec_wr        (dec_wr),
    .dec_seq       (dec_seq),
    .dec_mv        (dec_mv),
    .dec_upd       (dec_upd),
    .dec_spread    (dec_spread),
    .dec_noisi     (dec_noisi),
    .dec_err       (dec_err),
    .dec_epoch     (dec_epoch),
    .step_wr       (step_wr),
    .step_val      (step_val),
    .step_min      (step_min),
    .step_spread   (step_spread),
    .step_noisi    (step_noisi),
    .seq           (seq_q),
    .reg_sbc_avg   (reg_sbc_avg),
    .epoch_decide  (epoch_decide),
    .epoch_take    (at_epoch_m),
    .iss_seq       (iss_seq),
    .epoch_seq     (epoch_seq),
    .epoch_m       (epoch_m),
    .clear_all     (unlock || lock_start),
    .clear_used    (at_decide && slot_ok),
    .clear_other   (at_decide && epoch_now),
    .step_take     (step_take),
    .step_defer    (step_defer),
    .in_td_valid   (in_td_valid),
    .in_td_slot    (in_td_slot),
    .in_td_time    (in_td_time),
    .issue_time    (issue_time_q),
    .skip_time     (skip_time_q),
    .sched         (sched_q),
    .hold          (hold_now),
    .lead          (step_lead),
    .n_minus_2b    (n_minus_2b_q),
    .tap_end       (tap_end_q),
    .have_rgn      (have_rgn_q),
    .slot_ok       (slot_ok),
    .slot_upd      (slot_upd),
    .slot_mv       (slot_mv),
    .slot_spread   (slot_spread),
    .slot_noisi    (slot_noisi),
    .slot_err      (slot_err),
    .now_q         (now_q),
    .issue_due_q   (issue_due_q),
    .skip_due_q    (skip_due_q),
    .step_eligible (step_eligible),
    .step_fit      (step_fit),
    .tap_clash     (tap_clash),
    .step_part_q   (step_part_q),
    .step_last_q   (step_last_q),
    .step_spread_q (step_spread_q),
    .step_noisi_q  (step_noisi_q)
  );

  // ===========================================================================
  // Window offset and move
  // ===========================================================================
  vz_win_place u_place (
    .clk             (clk),
    .rst_n           (rst_n),
    .place_sample    (at_decide),
    .place_points    (at_move),
    .place_guard     (in_run && (state_q == ST_GUARD)),
    .place_target    (in_run && (state_q == ST_TARGET)),
    .place_limit     (in_run && (state_q == ST_LIMIT)),
    .place_offset    (in_run && (state_q == ST_OFFSET)),
    .place_raise     (at_apply),
    .place_sum       (in_run && (state_q == ST_MOVE_SUM)),
    .prev_clear      (lock_start),
    .prev_load       (at_strobe),
    .reg_win_backoff (reg_win_backoff),
    .half_b          (frame_b[5:1]),
    .frame_l_ext     (frame_l_ext),
    .frame_grid      (frame_grid),
    .spread          (spread_q),
    .noisi           (noisi_q),
    .end_err         (end_err_q),
    .margin_set      (lock_start),
    .decided         (slot_used),
    .jump            (epoch_now),
    .sched_move      (sched_move_q),
    .step_move       (step_move_q),
    .place_space     (in_run && (state_q == ST_SPACE)),
    .place_check     (in_run && (state_q == ST_RAISE)),
    .win_clear       (lock_start),
    .win_done        (at_strobe && (demod_now || train_q) && !blocked_q),
    .win_start       (win_start_q),
    .n_gap           (n_gap_q),
    .raise_q         (raise_q),
    .blocked_q       (blocked_q),
    .offset_q        (offset_q),
    .move_field      (move_field)
  );

  // ===========================================================================
  // Schedule state machine
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      found_pre_q      <= {TIME_W{1'b0}};
      seq_q            <= {SEQ_W{1'b0}};
      frame_tag_q      <= {TAG_W{1'b0}};
      frame_cfg_q      <= {CFG_W{1'b0}};
      apply_seen_q     <= 1'b0;
      late_seen_q      <= 1'b0;
      go_delay_q       <= 2'b00;
      go_seen_q        <= 1'b0;
      sym_len_q        <= {SYM_W{1'b0}};
      widen_q          <= 9'd0;
      two_b_q          <= 7'd0;
      l_plus_2b_q      <= 12'd0;
      first_lead_q     <= 10'd0;
      skip_offset_q    <= 13'd0;
      train_room_q     <= 1'b0;
      skip_time_q      <= {TIME_W{1'b0}};
      compare_wait_q   <= 2'd0;
      sched_move_q     <= 2'b00;
      first_rgn_q      <= 1'b0;
      rgn_before_q     <= 13'd0;
      rgn_after_q      <= 13'd0;
      train_q          <= 1'b0;
      n_minus_2b_q     <= 13'd0;
      n_gap_q          <= 14'd0;
      tap_end_q        <= {TIME_W{1'b0}};
      have_rgn_q       <= 1'b0;
      iss_valid        <= 1'b0;
      iss_seq          <= {SEQ_W{1'b0}};
      iss_desc         <= {DESC_W{1'b0}};
      iss_w            <= {OFS_W{1'b0}};
      iss_demod        <= 1'b0;
      iss_window       <= 1'b0;
      iss_first        <= 1'b0;
      iss_mv           <= 2'b00;
      iss_wstart       <= {TIME_W{1'b0}};
      iss_len          <= {NLEN_W{1'b0}};
      bnd_push         <= 1'b0;
      bnd_time         <= {TIME_W{1'b0}};
      dcw_valid        <= 1'b0;
      dcw_sched        <= {TIME_W{1'b0}};
      dcw_start        <= {TIME_W{1'b0}};
      dcw_ncode        <= 3'd0;
      dcw_pre          <= 1'b0;
      win_rgn_valid    <= 1'b0;
      win_rgn_start    <= {TIME_W{1'b0}};
      win_rgn_end      <= {TIME_W{1'b0}};
      win_rgn_sched    <= {TIME_W{1'b0}};
      win_rgn_first    <= 1'b0;
      win_rgn_desc     <= {DESC_W{1'b0}};
      win_frame_valid  <= 1'b0;
      win_frame_start  <= 1'b0;
    end else begin
      iss_valid       <= 1'b0;
      bnd_push        <= 1'b0;
      dcw_valid       <= 1'b0;
      win_rgn_valid   <= 1'b0;
      win_frame_valid <= 1'b0;
      win_frame_start <= 1'b0;

      if (acq_found)
        found_pre_q <= acq_pre_time;

      // application points seen since the last frame start
      go_delay_q <= {go_delay_q[0], seq_frame_go};
      if (go_delay_q[1])
        go_seen_q <= 1'b1;
      if (seq_lock && seq_apply) begin
        apply_seen_q <= 1'b1;
        late_seen_q  <= late_seen_q | seq_apply_late;
      end

      if (compare_wait_q != 2'd0)
        compare_wait_q <= compare_wait_q - 1'b1;

      have_rgn_q <= have_rgn_next;

      if (!seq_lock && !seq_lock_acq) begin
        state_q <= ST_IDLE;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (seq_lock_acq) begin
              frame_cfg_q     <= reg_act_cfg;
              frame_tag_q     <= reg_act_tag;
              apply_seen_q    <= 1'b0;
              late_seen_q     <= 1'b0;
              go_seen_q       <= 1'b0;
              win_frame_start <= 1'b1;
              state_q         <= ST_SIZES;
            end
          end

          // sizes of the frame configuration
          ST_SIZES: begin
            sym_len_q <= {{(SYM_W-13){1'b0}}, frame_n} + {{(SYM_W-11){1'b0}}, frame_l};
            widen_q   <= frame_n[12:4];
            two_b_q   <= {frame_b, 1'b0};
            state_q   <= ST_OFFSETS;
          end

          // A first region may be strobed after its start, as long as the
          // group start + N has not reached the correlator taps.
          ST_OFFSETS: begin
            l_plus_2b_q   <= {1'b0, frame_l} + {5'd0, two_b_q};
            first_lead_q  <= {1'b0, widen_q} + ISSUE_LEAD[9:0];
            skip_offset_q <= frame_n - {4'd0, widen_q} - {6'd0, two_b_q} - FIRST_MARGIN[12:0];
            train_room_q  <= ({2'd0, widen_q} + {4'd0, two_b_q}) < frame_l;
            n_minus_2b_q  <= frame_n - {6'd0, two_b_q};
            n_gap_q       <= {1'b0, frame_n} + WIN_GAP[13:0];
            state_q       <= ST_TIMES;
          end

          ST_TIMES: begin
            skip_time_q    <= sched_q + {{(TIME_W-13){1'b0}}, skip_offset_q};
            compare_wait_q <= 2'd3;
            state_q        <= ST_COMPARE;
          end

          ST_COMPARE: begin
            if (compare_wait_q == 2'd0) begin
              if (step_take) begin
                state_q <= ST_TIMES;
              end else if (step_defer) begin
                state_q <= ST_COMPARE;
              end else if (order_skip) begin
                win_frame_start <= skip_report;
                state_q         <= ST_ADVANCE;
              end else if (scan_q && (preamble_now || skip_due_q)) begin
                state_q <= ST_ADVANCE;
              end else if (issue_due_q) begin
                state_q <= ST_DECIDE;
              end
            end
          end

          ST_ADVANCE: begin
            if (sym_idx_q == frame_k) begin
              state_q <= ST_HOLD_TIME;
            end else begin
              state_q <= ST_TIMES;
            end
          end

          // The report of a preamble waits for the first estimate when the step
          // is due at this preamble, so that the application point moves with
          // the step and the preamble is issued ahead of its region.
          ST_HOLD_TIME: begin
            compare_wait_q <= 2'd3;
            state_q        <= ST_HOLD;
          end

          ST_HOLD: begin
            if (compare_wait_q == 2'd0 &&
                (step_eligible || !hold_wait || issue_due_q))
              state_q <= ST_REPORT;
          end

          ST_REPORT: begin
            win_frame_valid <= 1'b1;
            state_q         <= ST_FRAME_WAIT;
          end

          // wait until the sequencer has passed this frame's application point
          ST_FRAME_WAIT: begin
            if (go_seen_q)
              state_q <= ST_FRAME_TAKE;
          end

          // A frame entered while scanning loses its preamble, so it is
          // reported at once. Otherwise the report waits for the preamble.
          ST_FRAME_TAKE: begin
            frame_cfg_q     <= reg_act_cfg;
            frame_tag_q     <= reg_act_tag;
            apply_seen_q    <= 1'b0;
            late_seen_q     <= 1'b0;
            go_seen_q       <= 1'b0;
            win_frame_start <= scan_q;
            state_q         <= ST_SIZES;
          end

          // decisions of earlier estimates, demodulation at the preamble
          ST_DECIDE: begin
            sched_move_q  <= (slot_ok && !epoch_now) ? slot_mv : 2'b00;
            first_rgn_q   <= first_now;
            state_q <= ST_MOVE;
          end

          // window offset in vz_win_place
          ST_MOVE:   state_q <= ST_GUARD;
          ST_GUARD:  state_q <= ST_TARGET;
          ST_TARGET: state_q <= ST_LIMIT;
          ST_LIMIT:  state_q <= ST_OFFSET;

          ST_OFFSET: begin
            rgn_before_q <= {6'd0, two_b_q} + (first_rgn_q ? {4'd0, widen_q} : 13'd0);
            rgn_after_q  <= {1'b0, l_plus_2b_q} + (first_rgn_q ? {4'd0, widen_q} : 13'd0);
            state_q      <= ST_REGION;
          end

          ST_REGION: begin
            win_rgn_start    <= sched_q - {{(TIME_W-13){1'b0}}, rgn_before_q};
            win_rgn_end      <= sched_q + {{(TIME_W-13){1'b0}}, rgn_after_q};
            state_q          <= ST_SPACE;
          end

          // least window spacing in vz_win_place
          ST_SPACE: state_q <= ST_RAISE;
          ST_RAISE: state_q <= ST_APPLY;

          ST_APPLY: state_q <= ST_MOVE_SUM;

          // Data symbols of a frame that is not demodulated are windowed for
          // the channel estimator alone when their window start is still
          // ahead: the first region, the symbols placed from the complete
          // step, and with a long prefix those before any step part. The
          // prefix condition keeps the next window, which can take the step,
          // at least N + 8 groups away.
          ST_MOVE_SUM: begin
            bnd_time <= win_start_q + {{(TIME_W-13){1'b0}}, frame_n};
            train_q  <= !frame_demod_q && !preamble_now && !start_lead[TIME_W-1] && !blocked_q &&
                        (first_rgn_q || step_complete_q || (train_room_q && !step_done));
            state_q  <= ST_STROBE;
          end

          ST_STROBE: begin
            win_rgn_valid <= 1'b1;
            win_rgn_sched <= sched_q;
            win_rgn_first <= first_rgn_q;
            win_rgn_desc  <= desc_now;
            iss_valid     <= 1'b1;
            iss_seq       <= seq_q;
            iss_desc      <= desc_now;
            iss_w         <= offset_q;
            iss_demod     <= demod_now && !blocked_q;
            iss_window    <= (demod_now || train_q) && !blocked_q;
            tap_end_q     <= win_rgn_end + {{(TIME_W-13){1'b0}}, frame_n};

            iss_first     <= first_rgn_q;
            iss_mv        <= sched_move_q;
            iss_wstart    <= win_start_q;
            iss_len       <= frame_n[NLEN_W-1:0];
            seq_q         <= seq_q + 1'b1;
            dcw_valid     <= (demod_now || train_q) && !blocked_q && step_complete_q;
            dcw_sched     <= sched_q;
            dcw_start     <= win_start_q;
            dcw_ncode     <= frame_ncode;
            dcw_pre       <= preamble_now;
            if (strobe_report)
              win_frame_start <= 1'b1;
            state_q       <= ST_EPOCH_M;
          end

          // bound of the symbol, M of the epoch in vz_win_dec
          ST_EPOCH_M: begin
            bnd_push <= 1'b1;
            state_q  <= ST_ADVANCE;
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
