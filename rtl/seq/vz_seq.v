// =============================================================================
// vz_seq.v : lock state, frame count and configuration application
// =============================================================================

`include "vz_ports.vh"

// LOG2_NMAX is kept so that every receive-path unit takes the same parameters
/* verilator lint_off UNUSEDPARAM */
module vz_seq #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
/* verilator lint_on UNUSEDPARAM */
  input  wire                        clk,
  input  wire                        rst_n,

  // ---------------------------------------------------------------------------
  // Time base and input errors
  // ---------------------------------------------------------------------------
  input  wire                        in_td_valid,
  input  wire [1:0]                  in_td_slot,
  input  wire [`VZ_TIME_W-1:0]       in_td_time,
  input  wire [NUM_ANT-1:0]          in_ovf,
  input  wire                        in_lop,

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  input  wire                        reg_rx_enable,
  input  wire [3:0]                  reg_lol_count,
  input  wire [`VZ_CFG_W-1:0]        reg_act_cfg,
  input  wire [`VZ_TAG_W-1:0]        reg_act_tag,
  input  wire                        reg_pend_valid,
  input  wire [`VZ_CFG_W-1:0]        reg_pend_cfg,
  input  wire [`VZ_FRAME_W-1:0]      reg_pend_frame,
  input  wire                        reg_pend_now,

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  input  wire                        acq_found,
  input  wire [`VZ_TIME_W-1:0]       acq_pre_time,
  input  wire                        acq_chk_valid,
  input  wire                        acq_chk_ok,

  // ---------------------------------------------------------------------------
  // Window control frame schedule
  // ---------------------------------------------------------------------------
  input  wire                        win_frame_valid,
  input  wire [`VZ_TIME_W-1:0]       win_frame_pre,
  input  wire                        win_frame_start,
  input  wire                        win_frame_demod,

  // ---------------------------------------------------------------------------
  // State and events
  // ---------------------------------------------------------------------------
  output wire                        seq_search,
  output reg                         seq_search_start,
  output wire                        seq_lock,
  output wire                        seq_demod,
  output wire                        seq_apply,
  output wire                        seq_apply_late,
  output wire [`VZ_TAG_W-1:0]        seq_tag,
  output wire [`VZ_FRAME_W-1:0]      seq_frame,
  output reg                         seq_frame_go,
  output reg                         seq_lock_acq,
  output reg                         seq_lock_lost,
  output reg                         seq_pre_miss,
  output reg                         seq_frame_skip
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam APP_LEAD     = 80;
  localparam HOLD_W       = 4;
  localparam APPLY_HOLD   = 3;
  localparam APP_HOLD     = 8;
  localparam FLYWHEEL_DELAY = 5;
  localparam FOUND_HOLD   = 4;
  localparam SYM_W        = 14;
  localparam FLEN_W       = 24;

  localparam [2:0] ST_IDLE         = 3'd0;
  localparam [2:0] ST_SEARCH       = 3'd1;
  localparam [2:0] ST_LOCK_DIFF    = 3'd2;
  localparam [2:0] ST_LOCK_ABS     = 3'd3;
  localparam [2:0] ST_LOCK_SAME    = 3'd4;
  localparam [2:0] ST_LOCK_DECLARE = 3'd5;
  localparam [2:0] ST_TRACK        = 3'd6;

  // ===========================================================================
  // Time base
  // ===========================================================================
  reg  [TIME_W-1:0]  now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      now_q <= {TIME_W{1'b0}};
    else if (in_td_valid && in_td_slot == 2'd0)
      now_q <= in_td_time;
  end

  // ===========================================================================
  // Frame length of the active configuration
  // ===========================================================================
  wire [NCODE_W-1:0] act_ncode = reg_act_cfg[CFG_N_LSB +: NCODE_W];
  wire [LCODE_W-1:0] act_lcode = reg_act_cfg[CFG_L_LSB +: LCODE_W];
  wire [KDATA_W-1:0] act_k     = reg_act_cfg[CFG_K_LSB +: KDATA_W];
  reg  [SYM_W-1:0]   sym_len_q;
  reg  [KDATA_W:0]   sym_cnt_q;
  reg  [FLEN_W-1:0]  frame_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_len_q   <= {SYM_W{1'b0}};
      sym_cnt_q   <= {(KDATA_W+1){1'b0}};
      frame_len_q <= {FLEN_W{1'b0}};
    end else begin
      sym_len_q   <= ({{(SYM_W-1){1'b0}}, 1'b1} << (act_ncode + LOG2_NMIN)) +
                     {{(SYM_W-LCODE_W-3){1'b0}}, act_lcode, 3'b000};
      sym_cnt_q   <= {1'b0, act_k} + 1'b1;
      frame_len_q <= sym_cnt_q * sym_len_q;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  reg  [2:0]         state_q;
  reg                alive_q;
  reg                enable_q;
  reg  [FRAME_W-1:0] frame_q;
  reg  [FRAME_W-1:0] frame_next_q;
  reg                flywheel_valid_q;
  reg                next_win_q;
  reg  [TIME_W-1:0]  next_pre_q;
  reg  [TIME_W-1:0]  last_pre_q;
  reg  [TIME_W-1:0]  app_time_q;
  reg                due_q;
  reg  [HOLD_W-1:0]  app_hold_q;
  reg  [HOLD_W-1:0]  apply_hold_q;
  reg  [HOLD_W-1:0]  flywheel_wait_q;
  reg  [HOLD_W-1:0]  found_hold_q;
  reg  [3:0]         miss_q;
  reg  [TIME_W-1:0]  found_pre_q;
  reg  [TIME_W-1:0]  found_diff_q;
  reg  [TIME_W-1:0]  found_dist_q;
  reg                same_frame_q;
  reg                demod_q;

  wire searching = (state_q == ST_SEARCH);
  wire tracking  = (state_q == ST_TRACK);

  // ===========================================================================
  // Application point
  // ===========================================================================
  wire [TIME_W-1:0] now_minus_app = now_q - app_time_q;
  wire              app_armed     = (app_hold_q == {HOLD_W{1'b0}}) &&
                                    ((tracking && next_win_q) || (searching && flywheel_valid_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_time_q <= {TIME_W{1'b0}};
      due_q      <= 1'b0;
    end else begin
      app_time_q <= next_pre_q - APP_LEAD[TIME_W-1:0];
      due_q      <= ~now_minus_app[TIME_W-1];
    end
  end

  wire fire = due_q && app_armed;

  // pending commit, compared against the next frame and the current one
  wire [FRAME_W-1:0] dist_next    = reg_pend_frame - frame_next_q;
  wire [FRAME_W-1:0] dist_cur     = reg_pend_frame - frame_q;
  // alive_q keeps the combinational apply low in reset and in its first cycle
  wire               pend_ready   = reg_pend_valid && alive_q && (apply_hold_q == {HOLD_W{1'b0}});
  wire               next_due     = dist_next[FRAME_W-1] || (dist_next == {FRAME_W{1'b0}});
  wire               next_late    = dist_next[FRAME_W-1];
  wire               cur_passed   = dist_cur[FRAME_W-1] || (dist_cur == {FRAME_W{1'b0}});

  // at an application point
  wire apply_point = fire && pend_ready && (reg_pend_now || next_due);
  wire late_point  = !reg_pend_now && next_late;

  // at once while searching or idle
  wire apply_once  = !fire && pend_ready &&
                     ((state_q == ST_IDLE) ||
                      (searching && (!flywheel_valid_q || reg_pend_now || cur_passed)));
  wire late_once   = searching && flywheel_valid_q && !reg_pend_now;

  // The register block copies pending to active on this pulse, so it must see
  // the same pending word that was compared here.
  assign seq_apply      = apply_point || apply_once;
  assign seq_apply_late = (apply_point && late_point) || (apply_once && late_once);
  assign seq_tag        = seq_apply ? reg_act_tag + 1'b1 : reg_act_tag;

  // ===========================================================================
  // Loss of lock
  // ===========================================================================
  wire [3:0] lol_limit = (reg_lol_count == 4'd0) ? 4'd1 : reg_lol_count;
  wire       chk_miss  = tracking && acq_chk_valid && !acq_chk_ok;
  wire       miss_out  = chk_miss && (miss_q + 1'b1 >= lol_limit);
  wire       lose_lock = tracking && (miss_out || (|in_ovf) || in_lop);

  // ===========================================================================
  // Lock frame number
  // ===========================================================================
  wire [TIME_W-1:0] half_len  = {{(TIME_W-FLEN_W+1){1'b0}}, frame_len_q[FLEN_W-1:1]};

  // ===========================================================================
  // State machine
  // ===========================================================================
  wire enable_rise = reg_rx_enable && !enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      alive_q          <= 1'b0;
      enable_q         <= 1'b0;
      frame_q          <= {FRAME_W{1'b0}};
      frame_next_q     <= {{(FRAME_W-1){1'b0}}, 1'b1};
      next_win_q       <= 1'b0;
      next_pre_q       <= {TIME_W{1'b0}};
      last_pre_q       <= {TIME_W{1'b0}};
      app_hold_q       <= {HOLD_W{1'b0}};
      apply_hold_q     <= {HOLD_W{1'b0}};
      flywheel_wait_q  <= {HOLD_W{1'b0}};
      found_hold_q     <= {HOLD_W{1'b0}};
      miss_q           <= 4'd0;
      found_pre_q      <= {TIME_W{1'b0}};
      found_diff_q     <= {TIME_W{1'b0}};
      found_dist_q     <= {TIME_W{1'b0}};
      same_frame_q     <= 1'b0;
      seq_search_start <= 1'b0;
      demod_q          <= 1'b0;
      seq_frame_go     <= 1'b0;
      seq_lock_acq     <= 1'b0;
      seq_lock_lost    <= 1'b0;
      seq_pre_miss     <= 1'b0;
      seq_frame_skip   <= 1'b0;
    end else begin
      alive_q          <= 1'b1;
      enable_q         <= reg_rx_enable;
      seq_search_start <= 1'b0;
      seq_frame_go     <= 1'b0;
      seq_lock_acq     <= 1'b0;
      seq_lock_lost    <= 1'b0;
      seq_pre_miss     <= chk_miss;
      seq_frame_skip   <= tracking && win_frame_start && !win_frame_demod;

      // hold-off counters
      if (app_hold_q != {HOLD_W{1'b0}})
        app_hold_q <= app_hold_q - 1'b1;
      if (apply_hold_q != {HOLD_W{1'b0}})
        apply_hold_q <= apply_hold_q - 1'b1;
      if (found_hold_q != {HOLD_W{1'b0}})
        found_hold_q <= found_hold_q - 1'b1;
      if (seq_apply)
        apply_hold_q <= APPLY_HOLD[HOLD_W-1:0];

      // frame count and flywheel
      if (fire) begin
        frame_q         <= frame_next_q;
        frame_next_q    <= frame_next_q + 1'b1;
        last_pre_q      <= next_pre_q;
        next_win_q      <= 1'b0;
        app_hold_q      <= APP_HOLD[HOLD_W-1:0];
        flywheel_wait_q <= FLYWHEEL_DELAY[HOLD_W-1:0];
        seq_frame_go    <= tracking;
      end else if (flywheel_wait_q != {HOLD_W{1'b0}}) begin
        flywheel_wait_q <= flywheel_wait_q - 1'b1;
        if (flywheel_wait_q == {{(HOLD_W-1){1'b0}}, 1'b1} && !next_win_q)
          next_pre_q <= next_pre_q + {{(TIME_W-FLEN_W){1'b0}}, frame_len_q};
      end

      // schedule report from window control
      if (tracking && win_frame_valid) begin
        next_pre_q <= win_frame_pre;
        next_win_q <= 1'b1;
        app_hold_q <= 4'd3;
      end

      // frame demodulation state
      if (!tracking)
        demod_q <= 1'b0;
      else if (win_frame_start)
        demod_q <= win_frame_demod;

      // preamble check
      if (tracking && acq_chk_valid)
        miss_q <= acq_chk_ok ? 4'd0 : miss_q + 1'b1;

      case (state_q)
        ST_IDLE: begin
          if (enable_rise) begin
            state_q          <= ST_SEARCH;
            seq_search_start <= 1'b1;
            found_hold_q     <= FOUND_HOLD[HOLD_W-1:0];
          end
        end

        ST_SEARCH: begin
          if (!reg_rx_enable) begin
            state_q          <= ST_IDLE;
          end else if (seq_apply || (|in_ovf)) begin
            seq_search_start <= 1'b1;
            found_hold_q     <= FOUND_HOLD[HOLD_W-1:0];
          end else if (acq_found && found_hold_q == {HOLD_W{1'b0}}) begin
            state_q     <= ST_LOCK_DIFF;
            found_pre_q <= acq_pre_time;
          end
        end

        // decide whether the found preamble continues the flywheel frame
        ST_LOCK_DIFF: begin
          found_diff_q <= found_pre_q - last_pre_q;
          state_q      <= ST_LOCK_ABS;
        end

        ST_LOCK_ABS: begin
          found_dist_q <= found_diff_q[TIME_W-1] ? (~found_diff_q + 1'b1) : found_diff_q;
          state_q      <= ST_LOCK_SAME;
        end

        ST_LOCK_SAME: begin
          same_frame_q <= flywheel_valid_q && (found_dist_q < half_len);
          state_q      <= ST_LOCK_DECLARE;
        end

        ST_LOCK_DECLARE: begin
          state_q          <= ST_TRACK;
          seq_lock_acq     <= 1'b1;
          miss_q           <= 4'd0;
          next_win_q       <= 1'b0;
          flywheel_wait_q  <= {HOLD_W{1'b0}};
          last_pre_q       <= found_pre_q;
          next_pre_q       <= found_pre_q + {{(TIME_W-FLEN_W){1'b0}}, frame_len_q};
          if (!same_frame_q) begin
            frame_q      <= frame_next_q;
            frame_next_q <= frame_next_q + 1'b1;
          end
        end

        ST_TRACK: begin
          if (!reg_rx_enable) begin
            state_q          <= ST_IDLE;
            seq_lock_lost    <= 1'b1;
          end else if (lose_lock) begin
            state_q          <= ST_SEARCH;
            seq_lock_lost    <= 1'b1;
            seq_search_start <= 1'b1;
            found_hold_q     <= FOUND_HOLD[HOLD_W-1:0];
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign seq_search = searching || (state_q == ST_LOCK_DIFF) || (state_q == ST_LOCK_ABS) ||
                      (state_q == ST_LOCK_SAME) || (state_q == ST_LOCK_DECLARE);
  assign seq_lock   = tracking;
  assign seq_demod  = tracking && demod_q;
  assign seq_frame  = frame_q;

  // reg_pend_cfg is compared by the register block, not here
  wire unused_ok = &{1'b0, reg_pend_cfg, reg_act_cfg[CFG_B_LSB +: BCODE_W + DCODE_W + MCODE_W]};

  // ===========================================================================
  // Flywheel validity
  // ===========================================================================
  wire flywheel_set   = (state_q == ST_LOCK_DECLARE);
  wire flywheel_clear = !reg_rx_enable && ((state_q == ST_SEARCH) || (state_q == ST_TRACK));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      flywheel_valid_q <= 1'b0;
    else if (flywheel_set || flywheel_clear)
      flywheel_valid_q <= flywheel_set;
  end

endmodule
