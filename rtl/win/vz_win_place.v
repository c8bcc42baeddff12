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
  input  wire                        place_raise,
  input  wire                        place_sum,
  input  wire                        prev_clear,
  input  wire                        prev_load,

  // symbol and frame
  input  wire [9:0]                  reg_win_backoff,
  input  wire [4:0]                  half_b,
  input  wire [`VZ_OFFSET_W-1:0]     frame_l_ext,
  input  wire [`VZ_OFFSET_W-1:0]     spread,
  input  wire                        noisi,
  input  wire                        margin,
  input  wire                        jump,
  input  wire [1:0]                  sched_move,
  input  wire [`VZ_OFFSET_W-1:0]     step_move,
  input  wire [`VZ_OFFSET_W-1:0]     raise,

  // offset and move
  output reg  [`VZ_OFFSET_W-1:0]     offset_q,
  output reg  [`VZ_OFFSET_W-1:0]     move_sum_q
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
  reg              margin_use_q;
  reg              offset_jump_q;
  reg  [OFS_W-1:0] backoff_point_q;
  reg  [OFS_W-1:0] margin_point_q;
  reg  [OFS_W-1:0] limit_q;
  reg  [OFS_W-1:0] spread_half_q;
  reg  [OFS_W-1:0] spread_mid_q;
  reg  [OFS_W-1:0] guard_q;
  reg  [OFS_W-1:0] target_raw_q;
  reg  [OFS_W-1:0] target_q;
  reg  [OFS_W-1:0] offset_step_q;
  reg  [OFS_W-1:0] sched_move_sum_q;
  reg  [OFS_W-1:0] offset_prev_q;

  // ===========================================================================
  // Comparisons
  // ===========================================================================
  wire [OFS_W-1:0] sched_move_ext      = {{(OFS_W-1){sched_move[1]}}, sched_move[0]};
  wire [OFS_W-1:0] point_minus_guard   = backoff_point_q - guard_q;
  wire [OFS_W-1:0] half_minus_mid      = spread_half_q - spread_mid_q;
  wire [OFS_W-1:0] target_minus_offset = target_q - offset_prev_q;
  wire [OFS_W-1:0] l_minus_target      = frame_l_ext - target_raw_q;
  wire [OFS_W-1:0] margin_minus_guard  = margin_point_q - guard_q;
  wire [OFS_W-1:0] limit_minus_target  = limit_q - target_raw_q;

  // ===========================================================================
  // Offset pipeline
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backoff_q        <= 10'd0;
      margin_use_q     <= 1'b0;
      offset_jump_q    <= 1'b0;
      backoff_point_q  <= {OFS_W{1'b0}};
      margin_point_q   <= {OFS_W{1'b0}};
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
    end else begin
      if (place_sample) begin
        backoff_q     <= reg_win_backoff;
        margin_use_q  <= margin;
        offset_jump_q <= jump;
      end

      if (place_points) begin
        backoff_point_q <= frame_l_ext - {{(OFS_W-10){1'b0}}, backoff_q};
        margin_point_q  <= frame_l_ext - {{(OFS_W-6){1'b0}}, half_b, 1'b0};
        spread_half_q   <= spread + {{(OFS_W-5){1'b0}}, half_b};
        spread_mid_q    <= {1'b0, spread[OFS_W-1:1]} + {1'b0, frame_l_ext[OFS_W-1:1]};
      end

      // The window keeps B/2 from a measured ISI end, or sits in the middle
      // of an ISI-free run shorter than B. A backoff as long as the prefix
      // would otherwise put it on the ISI end with no margin for timing.
      if (place_guard)
        guard_q <= noisi                   ? spread        :
                   half_minus_mid[OFS_W-1] ? spread_half_q : spread_mid_q;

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
                    l_minus_target[OFS_W-1]                     ? frame_l_ext   : target_raw_q;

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

      // raise for the least window spacing, 0 when none is needed
      if (place_raise) begin
        offset_q         <= offset_q + raise;
        offset_step_q    <= offset_q + raise - offset_prev_q;
        sched_move_sum_q <= step_move + sched_move_ext;
      end

      if (place_sum)
        move_sum_q <= sched_move_sum_q + offset_step_q;

      if (prev_clear || prev_load)
        offset_prev_q <= prev_load ? offset_q : {OFS_W{1'b0}};
    end
  end

endmodule
