// =============================================================================
// vz_win_place.v : window offset and move of an issued symbol
// =============================================================================

`include "vz_ports.vh"

module vz_win_place (
  input  wire                        clk,
  input  wire                        rst_n,

  // pipeline steps of the schedule
  input  wire                        place_sample,
  input  wire                        place_points,
  input  wire                        place_guard,
  input  wire                        place_target,
  input  wire                        place_limit,
  input  wire                        place_offset,
  input  wire                        place_space,
  input  wire                        place_check,
  input  wire                        place_raise,
  input  wire                        place_sum,
  input  wire                        prev_clear,
  input  wire                        prev_load,

  // symbol and frame
  input  wire [9:0]                  reg_win_backoff,
  input  wire [4:0]                  half_b,
  input  wire [`VZ_OFFSET_W-1:0]     frame_l_ext,
  input  wire                        frame_grid,
  input  wire [`VZ_OFFSET_W-1:0]     spread,
  input  wire                        noisi,
  input  wire [`VZ_OFFSET_W-1:0]     end_err,
  input  wire                        margin_set,
  input  wire                        decided,
  input  wire                        jump,
  input  wire [1:0]                  sched_move,
  input  wire [`VZ_OFFSET_W-1:0]     step_move,

  // least window spacing
  input  wire                        win_clear,
  input  wire                        win_done,
  input  wire [`VZ_TIME_W-1:0]       win_start,
  input  wire [13:0]                 n_gap,

  // offset and move
  output reg  [`VZ_OFFSET_W-1:0]     offset_q,
  output wire [11:0]                 move_field,
  output reg  [`VZ_OFFSET_W-1:0]     raise_q,
  output reg                         blocked_q
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam OFS_W = `VZ_OFFSET_W;

  reg  [9:0]       backoff_q;
  reg              margin_q;
  reg              margin_use_q;
  reg  [OFS_W-1:0] move_sum_q;
  reg              offset_jump_q;
  reg  [OFS_W-1:0] backoff_point_q;
  reg  [OFS_W-1:0] margin_point_q;
  reg  [OFS_W-1:0] centre_point_q;
  reg  [OFS_W-1:0] limit_q;
  reg  [OFS_W-1:0] spread_half_q;
  reg  [OFS_W-1:0] spread_mid_q;
  reg  [OFS_W-1:0] guard_q;
  reg  [OFS_W-1:0] target_raw_q;
  reg  [OFS_W-1:0] target_q;
  reg  [OFS_W-1:0] offset_step_q;
  reg  [OFS_W-1:0] sched_move_sum_q;
  reg  [OFS_W-1:0] offset_prev_q;
  reg  [TIME_W-1:0] next_min_q;
  reg               have_win_q;
  reg  [TIME_W-1:0] space_q;

  // ===========================================================================
  // Comparisons
  // ===========================================================================
  // With an ISI-free region the schedule can lie up to L mod B/2 late, so the
  // window stays at or before the last position end at or before L.
  wire [OFS_W-1:0] target_top          = (noisi || !frame_grid) ? frame_l_ext :
                                         frame_l_ext - {{(OFS_W-4){1'b0}}, 4'd8};
  wire [OFS_W-1:0] sched_move_ext      = {{(OFS_W-1){sched_move[1]}}, sched_move[0]};
  wire [OFS_W-1:0] point_minus_guard   = backoff_point_q - guard_q;
  wire [OFS_W-1:0] half_minus_mid      = spread_half_q - spread_mid_q;
  wire [OFS_W-1:0] target_minus_offset = target_q - offset_prev_q;
  wire [OFS_W-1:0] l_minus_target      = target_top - target_raw_q;
  wire [OFS_W-1:0] margin_minus_guard  = margin_point_q - guard_q;
  wire [OFS_W-1:0] limit_minus_target  = limit_q - target_raw_q;

  wire             move_high = !move_sum_q[OFS_W-1] && (|move_sum_q[OFS_W-2:DESC_MOVE_W-1]);
  wire             move_low  = move_sum_q[OFS_W-1] && !(&move_sum_q[OFS_W-2:DESC_MOVE_W-1]);

  assign move_field = move_high ? {1'b0, {(DESC_MOVE_W-1){1'b1}}} :
                      move_low  ? {1'b1, {(DESC_MOVE_W-1){1'b0}}} :
                      move_sum_q[DESC_MOVE_W-1:0];

  wire [OFS_W-1:0] space_clamp    = (|space_q[TIME_W-2:11]) ? {{(OFS_W-11){1'b0}}, 11'h7FF} :
                                                              {{(OFS_W-11){1'b0}}, space_q[10:0]};
  wire             space_need     = have_win_q && !space_q[TIME_W-1] && (space_q != {TIME_W{1'b0}});
  wire [OFS_W-1:0] raised         = offset_q + space_clamp;
  wire [OFS_W-1:0] l_minus_raised = frame_l_ext - raised;
  wire             raise_over     = l_minus_raised[OFS_W-1];

  // No schedule move is taken without an ISI-free region, so there the
  // prefix end is placed at the held prefix-end error.
  wire [OFS_W-1:0] prefix_end     = noisi ? frame_l_ext + end_err : frame_l_ext;


  // ===========================================================================
  // Offset pipeline
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backoff_q        <= 10'd0;
      margin_q         <= 1'b0;
      margin_use_q     <= 1'b0;
      offset_jump_q    <= 1'b0;
      backoff_point_q  <= {OFS_W{1'b0}};
      margin_point_q   <= {OFS_W{1'b0}};
      centre_point_q   <= {OFS_W{1'b0}};
      limit_q          <= {OFS_W{1'b0}};
      spread_half_q    <= {OFS_W{1'b0}};
      spread_mid_q     <= {OFS_W{1'b0}};
      guard_q          <= {OFS_W{1'b0}};
      target_raw_q     <= {OFS_W{1'b0}};
      target_q         <= {OFS_W{1'b0}};
      offset_q         <= {OFS_W{1'b0}};
      offset_prev_q    <= {OFS_W{1'b0}};
      offset_step_q    <= {OFS_W{1'b0}};
      sched_move_sum_q <= {OFS_W{1'b0}};
      move_sum_q       <= {OFS_W{1'b0}};
      next_min_q       <= {TIME_W{1'b0}};
      have_win_q       <= 1'b0;
      space_q          <= {TIME_W{1'b0}};
      raise_q          <= {OFS_W{1'b0}};
      blocked_q        <= 1'b0;
    end else begin
      if (place_sample) begin
        backoff_q     <= reg_win_backoff;
        margin_use_q  <= margin_q && !decided;
        offset_jump_q <= jump;
      end

      // The limit holds from lock until a symbol takes its first decision.
      if (margin_set || (place_sample && decided))
        margin_q <= margin_set;

      if (place_points) begin
        backoff_point_q <= prefix_end - {{(OFS_W-10){1'b0}}, backoff_q};
        margin_point_q  <= frame_l_ext - {{(OFS_W-6){1'b0}}, half_b, 1'b0};
        centre_point_q  <= prefix_end - {{(OFS_W-5){1'b0}}, half_b};
        spread_half_q   <= spread + {{(OFS_W-5){1'b0}}, half_b};
        spread_mid_q    <= {1'b0, spread[OFS_W-1:1]} + {1'b0, frame_l_ext[OFS_W-1:1]};
      end

      // The window keeps B/2 from a measured ISI end, or sits in the middle
      // of an ISI-free run shorter than B. A backoff as long as the prefix
      // would otherwise put it on the ISI end with no margin for timing.
      // Without an ISI-free region the guard is the centre of a subblock of
      // the symbol's own B that ends at the held prefix end. The stored
      // spread is not read there, because it depends on the L and B of the
      // estimate that set it.
      if (place_guard)
        guard_q <= noisi                   ? centre_point_q :
                   half_minus_mid[OFS_W-1] ? spread_half_q  : spread_mid_q;

      // Later of backoff point and guard. Until the first decision the target
      // is also held at the later of L - B and the guard, because the
      // single-estimate prefix end that placed the schedule can be late by
      // up to B.
      if (place_target) begin
        target_raw_q <= point_minus_guard[OFS_W-1] ? guard_q : backoff_point_q;
        limit_q      <= margin_minus_guard[OFS_W-1] ? guard_q : margin_point_q;
      end

      if (place_limit)
        target_q <= target_raw_q[OFS_W-1]                      ? {OFS_W{1'b0}} :
                    (margin_use_q && limit_minus_target[OFS_W-1]) ? limit_q       :
                    l_minus_target[OFS_W-1]                     ? target_top    : target_raw_q;

      // The offset does not step back together with the schedule, so the
      // window starts stay at least N + L - 1 groups apart for the FFT.
      if (place_offset) begin
        if (offset_jump_q || target_minus_offset == {OFS_W{1'b0}})
          offset_q <= target_q;
        else if (target_minus_offset[OFS_W-1] && sched_move == 2'b11)
          offset_q <= offset_prev_q;
        else if (target_minus_offset[OFS_W-1])
          offset_q <= offset_prev_q - 1'b1;
        else
          offset_q <= offset_prev_q + 1'b1;
      end

      // A window that would start closer than N + WIN_GAP to the previous
      // window is moved later in its prefix, or not windowed when that passes
      // L. Only a jump of the offset or a step part gets here.
      if (place_space)
        space_q <= next_min_q - win_start;

      if (place_check) begin
        raise_q   <= (space_need && !raise_over) ? space_clamp : {OFS_W{1'b0}};
        blocked_q <= space_need && raise_over;
      end

      if (win_clear || win_done) begin
        next_min_q <= win_start + {{(TIME_W-14){1'b0}}, n_gap};
        have_win_q <= win_done;
      end

      if (place_raise) begin
        offset_q         <= offset_q + raise_q;
        offset_step_q    <= offset_q + raise_q - offset_prev_q;
        sched_move_sum_q <= step_move + sched_move_ext;
      end

      if (place_sum)
        move_sum_q <= sched_move_sum_q + offset_step_q;

      if (prev_clear || prev_load)
        offset_prev_q <= prev_load ? offset_q : {OFS_W{1'b0}};
    end
  end

endmodule
