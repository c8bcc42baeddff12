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
  input  wire [`VZ_SEQ_W-1:0]        dec_epoch,
  input  wire                        step_wr,
  input  wire [`VZ_OFFSET_W-1:0]     step_val,
  input  wire [`VZ_SEQ_W-1:0]        step_min,
  input  wire [`VZ_OFFSET_W-1:0]     step_spread,
  input  wire                        step_noisi,

  // schedule
  input  wire [`VZ_SEQ_W-1:0]        seq,
  input  wire [`VZ_SEQ_W-1:0]        epoch_seq,
  input  wire                        clear_all,
  input  wire                        clear_used,
  input  wire                        clear_other,
  input  wire                        clear_next,
  input  wire                        step_take,
  input  wire                        step_defer,

  // decision for the symbol at the cursor
  output wire                        slot_ok,
  output wire                        slot_upd,
  output wire [1:0]                  slot_mv,
  output wire [`VZ_OFFSET_W-1:0]     slot_spread,
  output wire                        slot_noisi,

  // lock step
  output wire                        step_eligible,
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

  // pending step
  reg              step_pend_q;
  reg  [OFS_W-1:0] step_val_q;
  reg  [SEQ_W-1:0] step_min_q;
  reg  [OFS_W-1:0] step_rest_q;
  reg              step_ready_q;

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
    end else begin
      if (dec_wr && dec_epoch == epoch_seq) begin
        slot_valid_q[dec_seq[0]]  <= 1'b1;
        slot_seq_q[dec_seq[0]]    <= dec_seq;
        slot_mv_q[dec_seq[0]]     <= dec_mv;
        slot_upd_q[dec_seq[0]]    <= dec_upd;
        slot_spread_q[dec_seq[0]] <= dec_spread;
        slot_noisi_q[dec_seq[0]]  <= dec_noisi;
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

endmodule
