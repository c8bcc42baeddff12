// =============================================================================
// vz_win_dec.v : pending decisions and lock step of the schedule
// =============================================================================

`include "vz_ports.vh"

module vz_win_dec (
  input  wire                        clk,
  input  wire                        rst_n,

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

  // schedule
  input  wire [`VZ_SEQ_W-1:0]        seq,
  input  wire [4:0]                  reg_sbc_avg,
  input  wire                        epoch_decide,
  input  wire                        epoch_take,
  input  wire [`VZ_SEQ_W-1:0]        iss_seq,
  input  wire                        clear_all,
  input  wire                        clear_used,
  input  wire                        clear_other,
  input  wire                        step_take,
  input  wire                        step_defer,

  // time base and issue times
  input  wire                        in_td_valid,
  input  wire [1:0]                  in_td_slot,
  input  wire [`VZ_TIME_W-1:0]       in_td_time,
  input  wire [`VZ_TIME_W-1:0]       issue_time,
  input  wire [`VZ_TIME_W-1:0]       skip_time,

  // issue time and correlation order of a part
  input  wire [`VZ_TIME_W-1:0]       sched,
  input  wire                        hold,
  input  wire [6:0]                  lead,
  input  wire [12:0]                 n_minus_2b,
  input  wire [`VZ_TIME_W-1:0]       tap_end,
  input  wire                        have_rgn,

  // time base and due issue or skip
  output reg  [`VZ_TIME_W-1:0]       now_q,
  output reg                         issue_due_q,
  output reg                         skip_due_q,

  // epoch of the averaging span
  output reg  [`VZ_SEQ_W-1:0]        epoch_seq,
  output reg  [4:0]                  epoch_m,

  // decision for the symbol at the cursor
  output wire                        slot_ok,
  output wire                        slot_upd,
  output wire [1:0]                  slot_mv,
  output wire [`VZ_OFFSET_W-1:0]     slot_spread,
  output wire                        slot_noisi,
  output wire [`VZ_OFFSET_W-1:0]     slot_err,

  // lock step
  output wire                        step_eligible,
  output wire                        step_fit,
  output wire                        tap_clash,
  output reg  [`VZ_OFFSET_W-1:0]     step_part_q,
  output reg                         step_last_q,
  output reg  [`VZ_OFFSET_W-1:0]     step_spread_q,
  output reg                         step_noisi_q
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam OFS_W    = `VZ_OFFSET_W;
  localparam STEP_MAX = 256;

  // one slot per sequence parity
  reg  [1:0]       slot_valid_q;
  reg  [SEQ_W-1:0] slot_seq_q    [0:1];
  reg  [1:0]       slot_mv_q     [0:1];
  reg  [1:0]       slot_upd_q;
  reg  [OFS_W-1:0] slot_spread_q [0:1];
  reg  [1:0]       slot_noisi_q;
  reg  [OFS_W-1:0] slot_err_q    [0:1];

  // pending step
  reg              step_pend_q;
  reg  [OFS_W-1:0] step_val_q;
  reg  [SEQ_W-1:0] step_min_q;
  reg  [OFS_W-1:0] step_rest_q;

  // issue and correlation slack of the symbol at the cursor
  reg  [TIME_W-1:0] step_lead_q;
  reg  [9:0]        step_slack_q;
  reg  [TIME_W-1:0] tap_lead_q;
  reg  [9:0]        tap_slack_q;
  reg              step_ready_q;

  // ===========================================================================
  // Time base and issue comparisons
  // ===========================================================================
  wire [TIME_W-1:0] issue_diff = now_q - issue_time;
  wire [TIME_W-1:0] skip_diff  = now_q - skip_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q       <= {TIME_W{1'b0}};
      issue_due_q <= 1'b0;
      skip_due_q  <= 1'b0;
    end else begin
      if (in_td_valid && in_td_slot == 2'd0)
        now_q <= in_td_time;
      issue_due_q <= ~issue_diff[TIME_W-1];
      skip_due_q  <= ~skip_diff[TIME_W-1] && (skip_diff != {TIME_W{1'b0}});
    end
  end

  // ===========================================================================
  // Epochs
  // ===========================================================================
  // M is taken with the region strobe, in the cycle the correlator takes it. A
  // new M starts the epoch at the symbol just issued, whose schedule move is
  // already applied and stays.
  wire [4:0] m_limited  = (reg_sbc_avg == 5'd0) ? 5'd1 :
                          (reg_sbc_avg > 5'd16) ? 5'd16 : reg_sbc_avg;
  wire       clear_next = epoch_take && (m_limited != epoch_m);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_seq <= {SEQ_W{1'b0}};
      epoch_m   <= 5'd1;
    end else begin
      if (epoch_decide || clear_next)
        epoch_seq <= epoch_decide ? seq : iss_seq;
      if (epoch_take)
        epoch_m <= m_limited;
    end
  end

  // ===========================================================================
  // Cursor lookup
  // ===========================================================================
  wire             slot_now      = seq[0];
  wire [SEQ_W-1:0] step_distance = seq - step_min_q;

  assign slot_ok       = slot_valid_q[slot_now] && (slot_seq_q[slot_now] == seq);
  assign slot_upd      = slot_upd_q[slot_now];
  assign slot_mv       = slot_mv_q[slot_now];
  assign slot_spread   = slot_spread_q[slot_now];
  assign slot_noisi    = slot_noisi_q[slot_now];
  assign slot_err      = slot_err_q[slot_now];
  assign step_eligible = step_pend_q && step_ready_q && !step_distance[SEQ_W-1];

  // ===========================================================================
  // Decision slots
  // ===========================================================================
  // A decision made before the current epoch began is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q     <= 2'b00;
      slot_seq_q[0]    <= {SEQ_W{1'b0}};
      slot_seq_q[1]    <= {SEQ_W{1'b0}};
      slot_mv_q[0]     <= 2'b00;
      slot_mv_q[1]     <= 2'b00;
      slot_upd_q       <= 2'b00;
      slot_spread_q[0] <= {OFS_W{1'b0}};
      slot_spread_q[1] <= {OFS_W{1'b0}};
      slot_noisi_q     <= 2'b00;
      slot_err_q[0]    <= {OFS_W{1'b0}};
      slot_err_q[1]    <= {OFS_W{1'b0}};
    end else begin
      if (dec_wr && dec_epoch == epoch_seq) begin
        slot_valid_q[dec_seq[0]]  <= 1'b1;
        slot_seq_q[dec_seq[0]]    <= dec_seq;
        slot_mv_q[dec_seq[0]]     <= dec_mv;
        slot_upd_q[dec_seq[0]]    <= dec_upd;
        slot_spread_q[dec_seq[0]] <= dec_spread;
        slot_noisi_q[dec_seq[0]]  <= dec_noisi;
        slot_err_q[dec_seq[0]]    <= dec_err;
      end

      if (clear_all) begin
        slot_valid_q <= 2'b00;
      end else begin
        if (clear_used)
          slot_valid_q[slot_now] <= 1'b0;
        if (clear_other)
          slot_valid_q[~slot_now] <= 1'b0;
        if (clear_next)
          slot_valid_q[slot_now] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lock step parts
  // ===========================================================================
  // A step beyond STEP_MAX is taken in parts on consecutive symbols. The part
  // is registered, so a step is not taken in the cycle after step_val_q changed.
  wire [OFS_W-1:0] step_max_pos  = STEP_MAX[OFS_W-1:0];
  wire [OFS_W-1:0] step_max_neg  = {OFS_W{1'b0}} - STEP_MAX[OFS_W-1:0];
  wire [OFS_W-1:0] step_over_pos = step_max_pos - step_val_q;
  wire [OFS_W-1:0] step_over_neg = step_val_q - step_max_neg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pend_q   <= 1'b0;
      step_val_q    <= {OFS_W{1'b0}};
      step_min_q    <= {SEQ_W{1'b0}};
      step_spread_q <= {OFS_W{1'b0}};
      step_noisi_q  <= 1'b0;
      step_part_q   <= {OFS_W{1'b0}};
      step_rest_q   <= {OFS_W{1'b0}};
      step_last_q   <= 1'b0;
      step_ready_q  <= 1'b0;
    end else begin
      if (step_wr) begin
        step_pend_q   <= 1'b1;
        step_val_q    <= step_val;
        step_min_q    <= step_min;
        step_spread_q <= step_spread;
        step_noisi_q  <= step_noisi;
      end

      // the rest goes to the next symbol
      if (clear_all) begin
        step_pend_q <= 1'b0;
      end else if (step_take) begin
        step_pend_q <= !step_last_q;
        step_val_q  <= step_rest_q;
        step_min_q  <= seq + 1'b1;
      end else if (step_defer) begin
        step_min_q <= seq + 1'b1;
      end

      step_part_q  <= step_over_pos[OFS_W-1] ? step_max_pos :
                      step_over_neg[OFS_W-1] ? step_max_neg : step_val_q;
      step_rest_q  <= step_over_pos[OFS_W-1] ? step_val_q - step_max_pos :
                      step_over_neg[OFS_W-1] ? step_val_q - step_max_neg : {OFS_W{1'b0}};
      step_last_q  <= !step_over_pos[OFS_W-1] && !step_over_neg[OFS_W-1];
      step_ready_q <= !step_wr && !step_take;
    end
  end

  // ===========================================================================
  // Issue time of a step part
  // ===========================================================================
  // A part is taken only by a symbol whose issue time (sched - lead), moved by
  // the part, has not passed, so that its region and window stay ahead of the
  // time base. A preamble held for the step checks its report time instead.
  // The slack is clamped to 10 bits, because a part is at most STEP_MAX either
  // way, which keeps the check against the part short.
  wire [TIME_W-1:0] step_slack  = step_lead_q - now_q;
  wire              slack_high  = !step_slack[TIME_W-1] && (|step_slack[TIME_W-2:9]);
  wire              slack_low   = step_slack[TIME_W-1] && !(&step_slack[TIME_W-2:9]);
  wire [10:0]       part_ext    = {{2{step_part_q[OFS_W-1]}}, step_part_q[8:0]};
  wire [10:0]       step_room   = {step_slack_q[9], step_slack_q} + part_ext;
  wire              part_low    = step_part_q[OFS_W-1] && !(&step_part_q[OFS_W-2:7]);

  // A region starts its correlation (start + N) no earlier than the previous
  // region's correlation ends (end + N of that region).
  wire [TIME_W-1:0] tap_slack   = tap_lead_q - tap_end;
  wire              tap_high    = !tap_slack[TIME_W-1] && (|tap_slack[TIME_W-2:9]);
  wire              tap_low     = tap_slack[TIME_W-1] && !(&tap_slack[TIME_W-2:9]);
  wire [10:0]       tap_room    = {tap_slack_q[9], tap_slack_q} + part_ext;
  assign            tap_clash   = have_rgn && tap_slack_q[9];

  // At the held report N and B of the preamble are not known yet, and a part
  // of at least -128 keeps the order for every N and B.
  assign            step_fit    = !step_room[10] &&
                                  (hold ? !part_low : (!have_rgn || !tap_room[10]));
  wire              unused_ok   = &{1'b0, step_room[9:0], tap_room[9:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_lead_q  <= {TIME_W{1'b0}};
      step_slack_q <= 10'd0;
      tap_lead_q   <= {TIME_W{1'b0}};
      tap_slack_q  <= 10'd0;
    end else begin
      step_lead_q  <= sched - {{(TIME_W-7){1'b0}}, lead};
      step_slack_q <= slack_high ? 10'h1FF :
                      slack_low  ? 10'h200 : step_slack[9:0];
      tap_lead_q   <= sched + {{(TIME_W-13){1'b0}}, n_minus_2b};
      tap_slack_q  <= tap_high ? 10'h1FF :
                      tap_low  ? 10'h200 : tap_slack[9:0];
    end
  end

endmodule
