// =============================================================================
// vz_input_dcwin.v : DC measurement over the FFT windows in lock
// =============================================================================

`include "vz_ports.vh"

module vz_input_dcwin #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire [        3:0] reg_dc_shift,
    input wire               seq_lock,
    input wire [NUM_ANT-1:0] ant_en,

    // window events from window control
    input wire                  ev_valid,
    input wire [`VZ_TIME_W-1:0] ev_sched,
    input wire [`VZ_TIME_W-1:0] ev_start,
    input wire [           2:0] ev_ncode,
    input wire                  ev_pre,

    // group release with the NCO state it takes
    input  wire                  rel_valid,
    input  wire [`VZ_TIME_W-1:0] rel_time,
    input  wire [ `VZ_NCO_W-1:0] rel_phase,
    input  wire [ `VZ_NCO_W-1:0] rel_inc,
    output wire                  rel_apply,

    // integrators and clip pulses of the removal
    input wire [NUM_ANT*37-1:0] acc_i,
    input wire [NUM_ANT*37-1:0] acc_q,
    input wire [   NUM_ANT-1:0] clip,

    // TD bus
    input wire                    td_valid,
    input wire [             1:0] td_slot,
    input wire [`VZ_SAMPLE_W-1:0] td_i,
    input wire [`VZ_SAMPLE_W-1:0] td_q,
    input wire [  `VZ_TIME_W-1:0] td_time,

    output wire                  win_mode,
    output wire [NUM_ANT*34-1:0] upd_i,
    output wire [NUM_ANT*34-1:0] upd_q
);

  // only the shared widths are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam ANT_W    = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam SUM_W    = SAMPLE_W + LOG2_NMAX;
  localparam CNT_W    = LOG2_NMAX + 1;
  localparam ACC_W    = 37;
  localparam ACC_FRAC = 19;
  localparam D_W      = 18;
  localparam ROT_W    = 26;
  localparam ANGLE_W  = 16;
  localparam U_W      = 34;
  localparam GAIN_W   = 19;
  localparam MAG_W    = 18;
  localparam V_W      = 24;
  localparam WT_W     = 35;
  localparam MU_W     = 17;
  localparam MA_W     = 35;
  localparam MB_W     = 20;
  localparam MP_W     = MA_W + MB_W;
  localparam E10_W    = 12;

  localparam [3:0]        MODE_SHIFT = 4'd12;
  localparam [NCO_W-1:0]  DATA_LIMIT = 32'd640;
  localparam [MAG_W-1:0]  GAIN_SMALL = 18'd2487;
  localparam [TIME_W-1:0] EARLY      = 4 * NUM_ANT + 12;
  localparam [MU_W-1:0]   MU_ONE     = 17'd65536;
  localparam integer      LAST_ANT   = NUM_ANT - 1;
  localparam [SLOT_W-1:0] SLOT_LAST  = LAST_ANT[SLOT_W-1:0];
  localparam [ANT_W-1:0]  ANT_LAST   = LAST_ANT[ANT_W-1:0];
  localparam [ANT_W:0]    ANT_COUNT  = NUM_ANT[ANT_W:0];

  localparam [1:0] AP_NONE = 2'd0;
  localparam [1:0] AP_SET  = 2'd1;
  localparam [1:0] AP_DONE = 2'd2;

  localparam [3:0] ST_IDLE   = 4'd0;
  localparam [3:0] ST_G_ADDR = 4'd1;
  localparam [3:0] ST_G_MUL  = 4'd2;
  localparam [3:0] ST_G_WAIT = 4'd3;
  localparam [3:0] ST_G_MAG  = 4'd4;
  localparam [3:0] ST_G_ADDW = 4'd5;
  localparam [3:0] ST_G_WT   = 4'd6;
  localparam [3:0] ST_M_TOP  = 4'd7;
  localparam [3:0] ST_M_ADDR = 4'd8;
  localparam [3:0] ST_M_MUL  = 4'd9;
  localparam [3:0] ST_M_WAIT = 4'd10;
  localparam [3:0] ST_M_RES  = 4'd11;
  localparam [3:0] ST_HALF   = 4'd12;
  localparam [3:0] ST_FORM   = 4'd13;

  integer a;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function [12:0] len_of;
    input [2:0] code;
    begin
      len_of = 13'd256 << code;
    end
  endfunction

  function [5:0] top_one;
    input [WT_W-1:0] value;
    integer i;
    begin
      top_one = 6'd0;
      for (i = 0; i < WT_W; i = i + 1) if (value[i]) top_one = i[5:0];
    end
  endfunction

  // saturation to the update width
  function [U_W-1:0] sat_u;
    input [MP_W-1:0] value;
    begin
      if (value[MP_W-1:U_W-1] != {(MP_W - U_W + 1) {value[MP_W-1]}})
        sat_u = value[MP_W-1] ? {1'b1, {(U_W - 1) {1'b0}}} : {1'b0, {(U_W - 1) {1'b1}}};
      else sat_u = value[U_W-1:0];
    end
  endfunction

  // later of two time-base values
  function [TIME_W-1:0] later;
    input [TIME_W-1:0] first;
    input [TIME_W-1:0] second;
    reg [TIME_W-1:0] diff;
    begin
      diff  = first - second;
      later = diff[TIME_W-1] ? second : first;
    end
  endfunction

  // ===========================================================================
  // Mode and restart
  // ===========================================================================
  // The state is cleared in every cycle out of window mode, so a loss of
  // lock or a shift below 12 drops every window in flight and every update
  // not yet applied.
  reg  mode_q;
  reg  lock_q;
  reg  zero_q;
  wire mode  = seq_lock && (reg_dc_shift >= MODE_SHIFT);
  wire clear = !mode;
  wire entry = mode && !mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
      lock_q <= 1'b0;
      zero_q <= 1'b1;
    end else begin
      mode_q <= mode;
      lock_q <= seq_lock;
      zero_q <= (reg_dc_shift == 4'd0);
    end
  end

  // ===========================================================================
  // Window queue and apply points
  // ===========================================================================
  reg              cur_valid;
  reg [TIME_W-1:0] cur_start;
  reg [2:0]        cur_ncode;
  reg              cur_pre;
  reg [1:0]        cur_idx;
  reg              nxt_valid;
  reg [TIME_W-1:0] nxt_start;
  reg [2:0]        nxt_ncode;
  reg              nxt_pre;
  reg [1:0]        nxt_idx;

  reg [1:0]        ev_idx;
  reg              have1;
  reg              have2;
  reg [TIME_W-1:0] prev_end;
  reg [1:0]        ap_state [0:3];
  reg [TIME_W-1:0] ap_at    [0:3];

  reg              hld_valid;
  reg [1:0]        hld_idx;
  reg              upd_wait;
  reg [1:0]        upd_idx;

  wire [12:0] cur_len = len_of(cur_ncode);
  wire [12:0] ev_len  = len_of(ev_ncode);
  wire        advance;

  // Event j gives the early point of window j-1 and the late point of
  // window j-2. A window is early only when no update of an older window
  // is still waiting, so two updates never meet at one group.
  wire [1:0]        idx_m1    = ev_idx - 2'd1;
  wire [1:0]        idx_m2    = ev_idx - 2'd2;
  wire [TIME_W-1:0] early_at  = later(ev_sched, prev_end + EARLY);
  wire [TIME_W-1:0] late_at   = later(ev_sched, prev_end);
  wire [TIME_W-1:0] early_gap = ev_start - early_at - 1'b1;
  wire              waiting   = (upd_wait && upd_idx != idx_m1) || (hld_valid && hld_idx != idx_m1);
  wire              early_ok  = !early_gap[TIME_W-1] && !waiting;
  wire              ev_take   = ev_valid && mode;

  // The point is kept one group early, so that the group at the point is
  // the first to read the new estimate.
  wire [TIME_W-1:0] apply_diff = rel_time - ap_at[upd_idx];
  wire              apply_now  = mode && rel_valid && upd_wait && (ap_state[upd_idx] == AP_SET) &&
                                 !apply_diff[TIME_W-1];

  assign rel_apply = apply_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_start <= {TIME_W{1'b0}};
      cur_ncode <= 3'd0;
      cur_pre   <= 1'b0;
      cur_idx   <= 2'd0;
      nxt_valid <= 1'b0;
      nxt_start <= {TIME_W{1'b0}};
      nxt_ncode <= 3'd0;
      nxt_pre   <= 1'b0;
      nxt_idx   <= 2'd0;
      ev_idx    <= 2'd0;
      have1     <= 1'b0;
      have2     <= 1'b0;
      prev_end  <= {TIME_W{1'b0}};
      for (a = 0; a < 4; a = a + 1) begin
        ap_state[a] <= AP_NONE;
        ap_at[a]    <= {TIME_W{1'b0}};
      end
    end else if (clear) begin
      cur_valid <= 1'b0;
      nxt_valid <= 1'b0;
      ev_idx    <= 2'd0;
      have1     <= 1'b0;
      have2     <= 1'b0;
      for (a = 0; a < 4; a = a + 1) ap_state[a] <= AP_NONE;
    end else begin
      // two windows: the one summed and the next
      if (advance) begin
        cur_valid <= nxt_valid || ev_take;
        cur_start <= nxt_valid ? nxt_start : ev_start;
        cur_ncode <= nxt_valid ? nxt_ncode : ev_ncode;
        cur_pre   <= nxt_valid ? nxt_pre : ev_pre;
        cur_idx   <= nxt_valid ? nxt_idx : ev_idx;
        nxt_valid <= nxt_valid && ev_take;
      end else if (ev_take && !cur_valid) begin
        cur_valid <= 1'b1;
        cur_start <= ev_start;
        cur_ncode <= ev_ncode;
        cur_pre   <= ev_pre;
        cur_idx   <= ev_idx;
      end else if (ev_take) begin
        nxt_valid <= 1'b1;
      end
      if (ev_take) begin
        nxt_start <= ev_start;
        nxt_ncode <= ev_ncode;
        nxt_pre   <= ev_pre;
        nxt_idx   <= ev_idx;
      end

      if (ev_take) begin
        ev_idx           <= ev_idx + 1'b1;
        have1            <= 1'b1;
        have2            <= have1;
        prev_end         <= ev_start + {{(TIME_W - 13) {1'b0}}, ev_len};
        ap_state[ev_idx] <= AP_NONE;
        if (have1) begin
          ap_state[idx_m1] <= early_ok ? AP_SET : AP_NONE;
          ap_at[idx_m1]    <= early_at - 1'b1;
        end
        if (have2 && ap_state[idx_m2] == AP_NONE) begin
          ap_state[idx_m2] <= AP_SET;
          ap_at[idx_m2]    <= late_at - 1'b1;
        end
      end
      if (apply_now) ap_state[upd_idx] <= AP_DONE;
    end
  end

  // ===========================================================================
  // Captures at release
  // ===========================================================================
  // The increment, the centre angles and the rounded estimates are taken at
  // the release of fixed groups of the window, and the weight at the release
  // of its last group.
  wire [TIME_W-1:0] rel_off = rel_time - cur_start;
  wire              rel_in  = mode && rel_valid && cur_valid && (rel_off[TIME_W-1:13] == 0);
  wire [12:0]       quarter = {2'b00, cur_len[12:2]};
  wire [12:0]       off_c1  = cur_pre ? quarter : {1'b0, cur_len[12:1]};
  wire              hit_c1  = rel_in && (rel_off[12:0] == off_c1);
  wire              hit_c2  = rel_in && cur_pre && (rel_off[12:0] == cur_len - quarter);
  wire              hit_c3  = rel_in && (rel_off[12:0] == cur_len - 13'd1);

  wire [NCO_W-1:0] inc_abs = rel_inc[NCO_W-1] ? -rel_inc : rel_inc;
  // only the top bits of the centre phase are the angle
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCO_W-1:0] centre  = rel_phase + {rel_inc[NCO_W-1], rel_inc[NCO_W-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCO_W-1:0] e_data  = inc_abs >> (5'd14 - {2'b00, cur_ncode});
  wire [NCO_W-1:0] e_pre   = inc_abs >> (5'd15 - {2'b00, cur_ncode});
  wire [NCO_W-1:0] e_sel   = cur_pre ? e_pre : e_data;

  reg  [ANGLE_W-1:0]      psi_one;
  reg  [ANGLE_W-1:0]      psi_two;
  reg  [E10_W-1:0]        e10_q;
  reg                     far_q;
  reg                     rule_q;
  reg                     fresh_q;
  reg                     gain_req;
  reg                     gain_ok;
  reg  signed [GAIN_W-1:0] gain_q;
  reg  [V_W-1:0]          v_q;
  reg  [MU_W-1:0]         mu_q;
  reg                     mu_req;
  reg                     first_q;
  reg                     meas_q;
  reg  [D_W-1:0]          d_i [0:NUM_ANT-1];
  reg  [D_W-1:0]          d_q [0:NUM_ANT-1];

  // Wt decays at every release and takes v at the last group of a measured
  // window. The first window after a restart gets mu = 1.
  reg  [WT_W-1:0] wt;
  reg             wt_empty;
  reg  [2:0]      wt_ncode;
  reg  [WT_W-1:0] wt_snap;
  wire [4:0]      wt_shift = {1'b0, reg_dc_shift} + {2'b00, wt_ncode};
  wire [WT_W-1:0] wt_decay = wt - (wt >> wt_shift);
  wire            weigh    = hit_c3 && rule_q && gain_ok && !gain_req;
  wire [WT_W:0]   wt_sum   = {1'b0, wt_decay} + {{(WT_W - V_W + 1) {1'b0}}, v_q};
  wire [WT_W-1:0] wt_next  = wt_empty ? {{(WT_W - V_W) {1'b0}}, v_q} :
                             wt_sum[WT_W] ? {WT_W{1'b1}} : wt_sum[WT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q  <= 1'b0;
      wt       <= {WT_W{1'b0}};
      wt_empty <= 1'b1;
      wt_ncode <= 3'd0;
      wt_snap  <= {WT_W{1'b0}};
      first_q  <= 1'b0;
      meas_q   <= 1'b0;
      rule_q   <= 1'b0;
      far_q    <= 1'b0;
      e10_q    <= {E10_W{1'b0}};
      psi_one  <= {ANGLE_W{1'b0}};
      psi_two  <= {ANGLE_W{1'b0}};
    end else if (clear) begin
      wt       <= {WT_W{1'b0}};
      wt_empty <= 1'b1;
      wt_ncode <= 3'd0;
      meas_q   <= 1'b0;
      rule_q   <= 1'b0;
    end else begin
      // Data windows above the limit count only before the first preamble
      // after lock, or after a restart from cleared integrators.
      if (entry) fresh_q <= !lock_q || zero_q;
      else if (weigh && cur_pre) fresh_q <= 1'b0;

      if (rel_valid) wt <= weigh ? wt_next : wt_decay;
      if (weigh) begin
        wt_empty <= 1'b0;
        wt_ncode <= cur_ncode;
        wt_snap  <= wt_next;
        first_q  <= wt_empty;
      end

      if (hit_c1) begin
        psi_one <= centre[NCO_W-1-:ANGLE_W];
        far_q   <= (e_sel[NCO_W-1:E10_W] != 0);
        e10_q   <= e_sel[E10_W-1:0];
        rule_q  <= cur_pre || (e_data < DATA_LIMIT) || fresh_q;
      end
      if (hit_c2) psi_two <= centre[NCO_W-1-:ANGLE_W];

      if (hit_c1) meas_q <= 1'b0;
      else if (weigh) meas_q <= 1'b1;
    end
  end

  // integer estimate as read in lock, the integrator rounded
  function [D_W-1:0] rounded;
    input [ACC_W-1:0] value;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ACC_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum     = value + (37'd1 << (ACC_FRAC - 1));
      rounded = sum[ACC_W-1:ACC_FRAC];
    end
  endfunction

  always @(posedge clk) begin
    if (hit_c1) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        d_i[a] <= rounded(acc_i[a*ACC_W+:ACC_W]);
        d_q[a] <= rounded(acc_q[a*ACC_W+:ACC_W]);
      end
    end
  end

  // ===========================================================================
  // Window sums on the TD bus
  // ===========================================================================
  // The clip pulse of a sample leads its TD slot by 21 cycles.
  reg  [20:0]       clip_line;
  wire [TIME_W-1:0] td_off   = td_time - cur_start;
  wire              td_near  = (td_off[TIME_W-1:13] == 0);
  wire              td_in    = mode && td_valid && cur_valid && td_near && (td_off[12:0] < cur_len);
  wire [12:0]       half     = {1'b0, cur_len[12:1]};
  wire              td_last  = (td_slot == SLOT_LAST);
  wire              meas_ok  = rule_q && gain_ok && !gain_req;
  wire [TIME_W-1:0] td_past  = td_off - {{(TIME_W - 13) {1'b0}}, cur_len} - 32'd2;
  wire              stale    = mode && td_valid && cur_valid && !td_off[TIME_W-1] && !td_past[TIME_W-1];

  reg                w0_valid;
  reg  [SLOT_W-1:0]  w0_slot;
  reg  [SAMPLE_W-1:0] w0_i;
  reg  [SAMPLE_W-1:0] w0_q;
  reg                w0_clip;
  reg                w0_first;
  reg                w0_start;
  reg                w0_half;
  reg                w0_end;
  reg                w1_half;
  reg                w1_end;

  reg  [SUM_W-1:0]   live_i [0:NUM_ANT-1];
  reg  [SUM_W-1:0]   live_q [0:NUM_ANT-1];
  reg  [CNT_W-1:0]   live_n [0:NUM_ANT-1];
  reg  [SUM_W-1:0]   hold_i [0:NUM_ANT-1];
  reg  [SUM_W-1:0]   hold_q [0:NUM_ANT-1];
  reg  [NUM_ANT-1:0] skip;
  wire [CNT_W-1:0]   clip_limit = {{(CNT_W - 10) {1'b0}}, cur_len[12:3]};

  assign advance = w1_end || (stale && !w0_end && !w1_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_line <= 21'd0;
      w0_valid  <= 1'b0;
      w0_half   <= 1'b0;
      w0_end    <= 1'b0;
      w1_half   <= 1'b0;
      w1_end    <= 1'b0;
    end else begin
      clip_line <= {clip_line[19:0], |clip};
      w0_valid  <= td_in;
      w0_half   <= td_in && td_last && cur_pre && (td_off[12:0] == half - 13'd1) && meas_ok;
      w0_end    <= td_in && td_last && (td_off[12:0] == cur_len - 13'd1);
      w1_half   <= mode && w0_half;
      w1_end    <= mode && w0_end;
    end
  end

  always @(posedge clk) begin
    w0_slot  <= td_slot;
    w0_i     <= td_i;
    w0_q     <= td_q;
    w0_clip  <= clip_line[20];
    w0_start <= (td_off[12:0] == 13'd0);
    w0_first <= (td_off[12:0] == 13'd0) || (cur_pre && td_off[12:0] == half);
  end

  always @(posedge clk) begin
    for (a = 0; a < NUM_ANT; a = a + 1) begin
      if (w0_valid && w0_slot == a[SLOT_W-1:0]) begin
        live_i[a] <= (w0_first ? {SUM_W{1'b0}} : live_i[a]) +
                     {{(SUM_W - SAMPLE_W) {w0_i[SAMPLE_W-1]}}, w0_i};
        live_q[a] <= (w0_first ? {SUM_W{1'b0}} : live_q[a]) +
                     {{(SUM_W - SAMPLE_W) {w0_q[SAMPLE_W-1]}}, w0_q};
        live_n[a] <= (w0_start ? {CNT_W{1'b0}} : live_n[a]) + {{(CNT_W - 1) {1'b0}}, w0_clip};
      end
    end

    // the sums leave for the hold bank before the next window's first sample
    if (w1_half || (w1_end && meas_q)) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        hold_i[a] <= live_i[a];
        hold_q[a] <= live_q[a];
      end
    end
    if (w1_end && meas_q) begin
      for (a = 0; a < NUM_ANT; a = a + 1)
        skip[a] <= !ant_en[a] || (live_n[a] > clip_limit);
    end
  end

  // ===========================================================================
  // Tables, multiplier and rotator
  // ===========================================================================
  reg  [ 7:0] gain_addr;
  reg  [ 5:0] weight_addr;
  reg  [ 5:0] recip_addr;
  wire [15:0] gain_value;
  wire [22:0] weight_value;
  wire [16:0] recip_value;

  vz_input_dcrom u_rom (
      .gain_addr   (gain_addr),
      .weight_addr (weight_addr),
      .recip_addr  (recip_addr),
      .gain_value  (gain_value),
      .weight_value(weight_value),
      .recip_value (recip_value)
  );

  // The multiplier sits alone between its operand and product registers.
  reg signed [MA_W-1:0] mul_a;
  reg signed [MB_W-1:0] mul_b;
  reg signed [MP_W-1:0] mul_p;

  always @(posedge clk) mul_p <= mul_a * mul_b;

  reg                rot_start;
  reg  [  ROT_W-1:0] rot_x;
  reg  [  ROT_W-1:0] rot_y;
  reg  [ANGLE_W-1:0] rot_angle;
  wire               rot_busy;
  wire               rot_done;
  wire [  ROT_W-1:0] rot_out_x;
  wire [  ROT_W-1:0] rot_out_y;

  vz_input_dcrot #(
      .IN_W   (ROT_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (14)
  ) u_rot (
      .clk     (clk),
      .rst_n   (rst_n),
      .abort   (clear),
      .start   (rot_start),
      .in_x    (rot_x),
      .in_y    (rot_y),
      .in_angle(rot_angle),
      .busy    (rot_busy),
      .done    (rot_done),
      .out_x   (rot_out_x),
      .out_y   (rot_out_y)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  reg  [3:0]       state;
  reg              half_req;
  reg              hld_pre;
  reg  [2:0]       hld_ncode;
  reg  [ANT_W:0]   rot_issue;
  reg  [ANT_W-1:0] done_ant;
  reg  [ANT_W-1:0] tail_ant;
  reg  [7:0]       tail;
  reg  [5:0]       top_q;
  reg  [MAG_W-1:0] mag_q;
  reg              small_q;
  reg              none_q;
  reg              neg_q;

  reg  [ROT_W-1:0] p_i [0:NUM_ANT-1];
  reg  [ROT_W-1:0] p_q [0:NUM_ANT-1];
  reg  [U_W-1:0]   u_i [0:NUM_ANT-1];
  reg  [U_W-1:0]   u_q [0:NUM_ANT-1];

  reg  signed [ROT_W:0] r0_q;
  reg  signed [U_W-1:0] big_i;
  reg  signed [U_W-1:0] big_q;
  reg  signed [U_W-1:0] rem_i;
  reg  signed [U_W-1:0] rem_q;
  reg  signed [U_W-1:0] x_i;
  reg  signed [U_W-1:0] x_q;

  wire [9:0] frac     = e10_q[9:0];
  wire [9:0] frac_neg = 10'd1023 - frac;
  wire [1:0] whole    = e10_q[11:10];
  wire [7:0] index;

  // distance to the nearest integer, in steps of 1/512
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] frac_min = (frac < frac_neg) ? frac : frac_neg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign index = frac_min[8:1];

  wire in_rot   = (state == ST_HALF) || (state == ST_FORM);
  wire issue_ok = in_rot && (rot_issue < ANT_COUNT) && !rot_busy && !rot_start;
  wire form_go  = hld_valid && !upd_wait && !gain_req && !mu_req && !half_req;

  // The rotator takes the sum shifted by n, which fits its width.
  wire [ANT_W-1:0]        issue_ant = rot_issue[ANT_W-1:0];
  wire [2:0]              issue_n   = (state == ST_HALF) ? cur_ncode : hld_ncode;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sel_i     = $signed(hold_i[issue_ant]) >>> issue_n;
  wire signed [SUM_W-1:0] sel_q     = $signed(hold_q[issue_ant]) >>> issue_n;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0]      psi_use   = (state == ST_FORM && hld_pre) ? psi_two : psi_one;

  // A' - d of the antenna whose rotation is done, 15 fraction bits kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W:0] rem_wide_i =
      $signed({acc_i[done_ant*ACC_W+ACC_W-1], acc_i[done_ant*ACC_W+:ACC_W]}) -
      $signed({d_i[done_ant][D_W-1], d_i[done_ant], {ACC_FRAC{1'b0}}});
  wire signed [ACC_W:0] rem_wide_q =
      $signed({acc_q[done_ant*ACC_W+ACC_W-1], acc_q[done_ant*ACC_W+:ACC_W]}) -
      $signed({d_q[done_ant][D_W-1], d_q[done_ant], {ACC_FRAC{1'b0}}});
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [ROT_W:0] r0_i_now = $signed({rot_out_x[ROT_W-1], rot_out_x}) +
                                   (hld_pre ? $signed({p_i[done_ant][ROT_W-1], p_i[done_ant]}) : 27'sd0);
  wire signed [ROT_W:0] r0_q_now = $signed({rot_out_y[ROT_W-1], rot_out_y}) +
                                   (hld_pre ? $signed({p_q[done_ant][ROT_W-1], p_q[done_ant]}) : 27'sd0);

  wire signed [MP_W-1:0] big_wide = mul_p >>> 5;
  // the update fits its width because mu is at most 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MP_W-1:0] upd_wide = mul_p >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [U_W:0]    x_wide_i = {big_i[U_W-1], big_i} - {rem_i[U_W-1], rem_i};
  wire signed [U_W:0]    x_wide_q = {big_q[U_W-1], big_q} - {rem_q[U_W-1], rem_q};

  wire [MP_W-1:0]  mu_wide = mul_p >>> top_q;
  wire [MAG_W-1:0] mag_now = small_q ? GAIN_SMALL : mul_p[27:10];

  function [U_W-1:0] sat_x;
    input [U_W:0] value;
    begin
      if (value[U_W] != value[U_W-1])
        sat_x = value[U_W] ? {1'b1, {(U_W - 1) {1'b0}}} : {1'b0, {(U_W - 1) {1'b1}}};
      else sat_x = value[U_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      gain_req  <= 1'b0;
      gain_ok   <= 1'b0;
      mu_req    <= 1'b0;
      half_req  <= 1'b0;
      hld_valid <= 1'b0;
      hld_idx   <= 2'd0;
      hld_pre   <= 1'b0;
      hld_ncode <= 3'd0;
      upd_wait  <= 1'b0;
      upd_idx   <= 2'd0;
      rot_start <= 1'b0;
      rot_issue <= {(ANT_W + 1) {1'b0}};
      done_ant  <= {ANT_W{1'b0}};
      tail_ant  <= {ANT_W{1'b0}};
      tail      <= 8'd0;
      mu_q      <= {MU_W{1'b0}};
    end else if (clear) begin
      state     <= ST_IDLE;
      gain_req  <= 1'b0;
      gain_ok   <= 1'b0;
      mu_req    <= 1'b0;
      half_req  <= 1'b0;
      hld_valid <= 1'b0;
      upd_wait  <= 1'b0;
      rot_start <= 1'b0;
      tail      <= 8'd0;
    end else begin
      // requests
      if (hit_c1) begin
        gain_req <= 1'b1;
        gain_ok  <= 1'b0;
      end
      if (weigh) mu_req <= 1'b1;
      if (w1_half) half_req <= 1'b1;
      if (w1_end && meas_q) begin
        hld_valid <= 1'b1;
        hld_idx   <= cur_idx;
        hld_pre   <= cur_pre;
        hld_ncode <= cur_ncode;
      end
      if (apply_now) upd_wait <= 1'b0;

      // rotations, one every 16 cycles
      rot_start <= issue_ok;
      if (issue_ok) rot_issue <= rot_issue + 1'b1;
      if (rot_done) done_ant <= done_ant + 1'b1;
      tail <= {tail[6:0], rot_done && state == ST_FORM};
      if (rot_done) tail_ant <= done_ant;

      case (state)
        ST_IDLE: begin
          rot_issue <= {(ANT_W + 1) {1'b0}};
          done_ant  <= {ANT_W{1'b0}};
          if (gain_req) state <= ST_G_ADDR;
          else if (mu_req) state <= ST_M_TOP;
          else if (half_req) state <= ST_HALF;
          else if (form_go) state <= ST_FORM;
        end

        // gain 1/(K h) and weight v = 1/G^2 from |eps|
        ST_G_ADDR: begin
          gain_addr <= index;
          small_q   <= (index < 8'd32);
          none_q    <= far_q || ((index < 8'd32) && (whole != 2'd0 || frac[9]));
          neg_q     <= whole[0];
          state     <= ST_G_MUL;
        end
        ST_G_MUL: state <= ST_G_WAIT;
        ST_G_WAIT: state <= ST_G_MAG;
        ST_G_MAG: begin
          mag_q  <= mag_now;
          gain_q <= (neg_q && !small_q) ? -$signed({1'b0, mag_now}) : $signed({1'b0, mag_now});
          top_q  <= top_one({{(WT_W - MAG_W) {1'b0}}, mag_now});
          state  <= ST_G_ADDW;
        end
        ST_G_ADDW: begin
          weight_addr <= mag_q[top_q-1-:6];
          state       <= ST_G_WT;
        end
        ST_G_WT: begin
          v_q      <= (top_q < 6'd12) ? {weight_value, 1'b0} << 1 : {1'b0, weight_value} >> ((top_q - 6'd12) << 1);
          gain_ok  <= !none_q;
          gain_req <= 1'b0;
          state    <= ST_IDLE;
        end

        // gain mu = v / Wt
        ST_M_TOP: begin
          top_q <= top_one(wt_snap);
          state <= ST_M_ADDR;
        end
        ST_M_ADDR: begin
          recip_addr <= wt_snap[top_q-1-:6];
          state      <= ST_M_MUL;
        end
        ST_M_MUL: state <= ST_M_WAIT;
        ST_M_WAIT: state <= ST_M_RES;
        ST_M_RES: begin
          mu_q   <= (first_q || mu_wide > {{(MP_W - MU_W) {1'b0}}, MU_ONE}) ? MU_ONE : mu_wide[MU_W-1:0];
          mu_req <= 1'b0;
          state  <= ST_IDLE;
        end

        // first preamble half turned by -psi1, kept until the window end
        ST_HALF: begin
          if (rot_done) begin
            p_i[done_ant] <= rot_out_x;
            p_q[done_ant] <= rot_out_y;
            if (done_ant == ANT_LAST) begin
              half_req <= 1'b0;
              state    <= ST_IDLE;
            end
          end
        end

        ST_FORM: begin
          if (tail[7] && tail_ant == ANT_LAST) begin
            hld_valid <= 1'b0;
            upd_wait  <= 1'b1;
            upd_idx   <= hld_idx;
            state     <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Operands and update tail
  // ---------------------------------------------------------------------------
  // One multiplication per cycle. The tail of an antenna takes eight cycles
  // from its rotation and ends before the next rotation does.
  always @(posedge clk) begin
    if (issue_ok) begin
      rot_x     <= sel_i[ROT_W-1:0];
      rot_y     <= sel_q[ROT_W-1:0];
      rot_angle <= -psi_use;
    end

    if (state == ST_G_MUL) begin
      mul_a <= {{(MA_W - E10_W) {1'b0}}, e10_q};
      mul_b <= {{(MB_W - 16) {1'b0}}, gain_value};
    end else if (state == ST_M_MUL) begin
      mul_a <= {{(MA_W - V_W) {1'b0}}, v_q};
      mul_b <= {{(MB_W - 17) {1'b0}}, recip_value};
    end else if (rot_done && state == ST_FORM) begin
      mul_a <= {{(MA_W - ROT_W - 1) {r0_i_now[ROT_W]}}, r0_i_now};
      mul_b <= {gain_q[GAIN_W-1], gain_q};
    end else if (tail[0]) begin
      mul_a <= {{(MA_W - ROT_W - 1) {r0_q[ROT_W]}}, r0_q};
      mul_b <= {gain_q[GAIN_W-1], gain_q};
    end else if (tail[3]) begin
      mul_a <= {x_i[U_W-1], x_i};
      mul_b <= {{(MB_W - MU_W) {1'b0}}, mu_q};
    end else if (tail[4]) begin
      mul_a <= {x_q[U_W-1], x_q};
      mul_b <= {{(MB_W - MU_W) {1'b0}}, mu_q};
    end

    if (rot_done && state == ST_FORM) begin
      r0_q  <= r0_q_now;
      rem_i <= rem_wide_i[ACC_W:4];
      rem_q <= rem_wide_q[ACC_W:4];
    end
    if (tail[1]) big_i <= sat_u(big_wide);
    if (tail[2]) begin
      big_q <= sat_u(big_wide);
      x_i   <= sat_x(x_wide_i);
    end
    if (tail[3]) x_q <= sat_x(x_wide_q);
    if (tail[5]) u_i[tail_ant] <= skip[tail_ant] ? {U_W{1'b0}} : upd_wide[U_W-1:0];
    if (tail[6]) u_q[tail_ant] <= skip[tail_ant] ? {U_W{1'b0}} : upd_wide[U_W-1:0];
  end

  genvar g;
  generate
    for (g = 0; g < NUM_ANT; g = g + 1) begin : g_out
      assign upd_i[g*U_W+:U_W] = u_i[g];
      assign upd_q[g*U_W+:U_W] = u_q[g];
    end
  endgenerate

  assign win_mode = mode;

endmodule
