// =============================================================================
// vz_win_fwd.v : window forwarding to the FFT and symbol bounds
// =============================================================================

`include "vz_ports.vh"

module vz_win_fwd #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                        clk,
  input  wire                        rst_n,

  // time-domain bus
  input  wire                        in_td_valid,
  input  wire [1:0]                  in_td_slot,
  input  wire [`VZ_SAMPLE_W-1:0]     in_td_i,
  input  wire [`VZ_SAMPLE_W-1:0]     in_td_q,
  input  wire [`VZ_TIME_W-1:0]       in_td_time,

  input  wire                        seq_lock,

  // window to forward
  input  wire                        ld_valid,
  input  wire [`VZ_TIME_W-1:0]       ld_start,
  input  wire [LOG2_NMAX:0]          ld_len,
  input  wire [`VZ_DESC_W-1:0]       ld_desc,

  // symbol bound times
  input  wire                        bnd_push,
  input  wire [`VZ_TIME_W-1:0]       bnd_time,

  // window not yet started
  output reg                         pend_valid,
  output wire [`VZ_SEQ_W-1:0]        pend_seq,

  // FFT input
  output reg                         win_push,
  output reg                         win_valid,
  output reg                         win_sos,
  output reg  [1:0]                  win_slot,
  output reg  [`VZ_SAMPLE_W-1:0]     win_i,
  output reg  [`VZ_SAMPLE_W-1:0]     win_q,
  output reg  [`VZ_DESC_W-1:0]       win_desc,
  output reg                         win_sym_bound
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam LEN_W = LOG2_NMAX + 1;

  localparam [1:0] MODE_BUBBLE = 2'd0;
  localparam [1:0] MODE_DATA   = 2'd1;
  localparam [1:0] MODE_HOLD   = 2'd2;
  localparam [1:0] MODE_ZERO   = 2'd3;

  // ===========================================================================
  // Bound queue
  // ===========================================================================
  wire              bound_empty;
  wire              bound_full;
  wire [TIME_W-1:0] bound_head;
  wire [1:0]        bound_count;
  wire              bound_pop;

  vz_fifo #(
    .DEPTH   (2),
    .WIDTH   (TIME_W)
  ) u_bound (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (bnd_push),
    .wr_data (bnd_time),
    .full    (bound_full),
    .rd_en   (bound_pop),
    .rd_data (bound_head),
    .empty   (bound_empty),
    .count   (bound_count)
  );

  // ===========================================================================
  // Input stage
  // ===========================================================================
  reg  [LOG2_NMAX:0] pend_len_q;
  reg  [TIME_W-1:0]  pend_start_q;
  reg  [DESC_W-1:0]  pend_desc_q;
  reg                td_valid_q;
  reg  [1:0]         td_slot_q;
  reg  [SAMPLE_W-1:0] td_i_q;
  reg  [SAMPLE_W-1:0] td_q_q;
  reg                start_hit_q;
  reg                bound_hit_q;
  reg                bound_ready_q;
  reg                load_idle_q;

  wire [TIME_W-1:0] start_diff = in_td_time - pend_start_q;
  wire [TIME_W-1:0] bound_diff = in_td_time - bound_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_valid_q    <= 1'b0;
      td_slot_q     <= 2'd0;
      td_i_q        <= {SAMPLE_W{1'b0}};
      td_q_q        <= {SAMPLE_W{1'b0}};
      start_hit_q   <= 1'b0;
      bound_hit_q   <= 1'b0;
      bound_ready_q <= 1'b0;
      load_idle_q   <= 1'b0;
    end else begin
      td_valid_q    <= in_td_valid;
      td_slot_q     <= in_td_slot;
      td_i_q        <= in_td_i;
      td_q_q        <= in_td_q;
      start_hit_q   <= ~start_diff[TIME_W-1];
      bound_hit_q   <= ~bound_diff[TIME_W-1];
      bound_ready_q <= !bound_empty;
      load_idle_q   <= !ld_valid;
    end
  end

  // ===========================================================================
  // Window state
  // ===========================================================================
  reg                active_q;
  reg                abort_q;
  reg  [LEN_W-1:0]   remain_q;
  reg  [DESC_W-1:0]  cur_desc_q;
  reg  [1:0]         mode_q;
  reg                lock_q;

  wire frame_first = (td_slot_q == 2'd0);
  wire lock_fall   = lock_q && !seq_lock;
  // start_hit_q is stale in the cycle after a load
  wire start       = frame_first && !active_q && pend_valid && seq_lock && td_valid_q &&
                     start_hit_q && load_idle_q;

  reg  [1:0] mode_now;
  always @(*) begin
    if (!frame_first)
      mode_now = mode_q;
    else if (active_q && abort_q)
      mode_now = MODE_ZERO;
    else if (active_q)
      mode_now = td_valid_q ? MODE_DATA : MODE_HOLD;
    else if (start)
      mode_now = MODE_DATA;
    else
      mode_now = MODE_BUBBLE;
  end

  wire group_now = frame_first && ((mode_now == MODE_ZERO) || (mode_now == MODE_DATA));
  wire used_slot = ({30'd0, td_slot_q} < NUM_ANT);

  // the comparison is only valid when the head was present a cycle earlier
  assign bound_pop = !bound_empty &&
                     ((frame_first && td_valid_q && bound_hit_q && bound_ready_q) || !seq_lock);
  assign pend_seq  = pend_desc_q[DESC_SEQ_LSB +: SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q        <= 1'b0;
      pend_valid    <= 1'b0;
      pend_len_q    <= {LEN_W{1'b0}};
      pend_start_q  <= {TIME_W{1'b0}};
      pend_desc_q   <= {DESC_W{1'b0}};
      active_q      <= 1'b0;
      abort_q       <= 1'b0;
      remain_q      <= {LEN_W{1'b0}};
      cur_desc_q    <= {DESC_W{1'b0}};
      mode_q        <= MODE_BUBBLE;
      win_push      <= 1'b0;
      win_valid     <= 1'b0;
      win_sos       <= 1'b0;
      win_slot      <= 2'd0;
      win_i         <= {SAMPLE_W{1'b0}};
      win_q         <= {SAMPLE_W{1'b0}};
      win_desc      <= {DESC_W{1'b0}};
      win_sym_bound <= 1'b0;
    end else begin
      lock_q <= seq_lock;
      mode_q <= mode_now;

      // pending window
      if (ld_valid) begin
        pend_valid   <= 1'b1;
        pend_start_q <= ld_start;
        pend_len_q   <= ld_len;
        pend_desc_q  <= ld_desc;
      end else if (start || !seq_lock) begin
        pend_valid <= 1'b0;
      end

      // open window
      if (start) begin
        active_q   <= 1'b1;
        cur_desc_q <= pend_desc_q;
        remain_q   <= pend_len_q - 1'b1;
      end else if (group_now) begin
        remain_q <= remain_q - 1'b1;
        if (remain_q == {{(LEN_W-1){1'b0}}, 1'b1}) begin
          active_q <= 1'b0;
          abort_q  <= 1'b0;
        end
      end

      // A window open at loss of lock is completed with zero groups so that
      // the FFT is not left holding a partial symbol.
      if (lock_fall && active_q) begin
        abort_q <= 1'b1;
        cur_desc_q[DESC_FLAG_LSB + FLAG_ABORT] <= 1'b1;
      end

      // FFT push
      win_slot <= td_slot_q;
      win_sos  <= start;
      if (start)
        win_desc <= pend_desc_q;
      else
        win_desc <= cur_desc_q;
      case (mode_now)
        MODE_DATA: begin
          win_push  <= td_valid_q;
          win_valid <= td_valid_q;
          win_i     <= td_i_q;
          win_q     <= td_q_q;
        end
        MODE_ZERO: begin
          win_push  <= used_slot;
          win_valid <= used_slot;
          win_i     <= {SAMPLE_W{1'b0}};
          win_q     <= {SAMPLE_W{1'b0}};
        end
        MODE_HOLD: begin
          win_push  <= 1'b0;
          win_valid <= 1'b0;
          win_i     <= {SAMPLE_W{1'b0}};
          win_q     <= {SAMPLE_W{1'b0}};
        end
        default: begin
          win_push  <= used_slot;
          win_valid <= 1'b0;
          win_i     <= {SAMPLE_W{1'b0}};
          win_q     <= {SAMPLE_W{1'b0}};
        end
      endcase

      win_sym_bound <= bound_pop && seq_lock;
    end
  end

  wire unused_ok = &{1'b0, bound_full, bound_count};

endmodule
