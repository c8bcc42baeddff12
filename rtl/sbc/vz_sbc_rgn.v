// =============================================================================
// vz_sbc_rgn.v : correlator region queue and position sequencer
// =============================================================================

`include "vz_ports.vh"

module vz_sbc_rgn #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire                  in_td_valid,
    input wire [           1:0] in_td_slot,
    input wire [`VZ_TIME_W-1:0] in_td_time,
    input wire                  dl_valid,
    input wire [           1:0] dl_slot,
    input wire [`VZ_TIME_W-1:0] dl_time,

    input wire                 seq_lock,
    input wire                 acq_ref_valid,
    input wire [4*NUM_ANT-1:0] acq_ref_shift,
    // only the N field of the configuration and a few descriptor fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VZ_CFG_W-1:0] reg_act_cfg,
    input wire [         15:0] reg_sbc_thresh,
    input wire                 reg_sbc_mode,
    input wire [          4:0] reg_sbc_avg,

    input wire                  win_rgn_valid,
    input wire [`VZ_TIME_W-1:0] win_rgn_start,
    input wire [`VZ_TIME_W-1:0] win_rgn_end,
    input wire [`VZ_TIME_W-1:0] win_rgn_sched,
    input wire                  win_rgn_first,
    input wire [`VZ_DESC_W-1:0] win_rgn_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire [2:0] tap_ncode,
    output wire [2:0] proc_ncode,

    output reg                    grp_acc,
    output reg                    grp_clear,
    output reg                    grp_half_end,
    output reg                    grp_emit,
    output reg                    grp_pos_first,
    output reg                    grp_pos_last,
    output reg [   LOG2_NMAX-3:0] grp_pos,
    output reg [`VZ_OFFSET_W-1:0] grp_off,

    output reg                 ctx_start,
    output reg [         15:0] ctx_thresh,
    output reg                 ctx_mode,
    output reg [          4:0] ctx_avg,
    output reg                 ctx_use_hist,
    output reg                 ctx_hist_clear,
    output reg [LOG2_NMAX-3:0] ctx_npos,
    output reg [          2:0] ctx_ncode,
    output reg [          7:0] ctx_lcode,
    output reg [          1:0] ctx_bcode,
    output reg [`VZ_SEQ_W-1:0] ctx_seq,
    output reg [`VZ_TAG_W-1:0] ctx_tag,

    output reg [`VZ_TIME_W-1:0] ctx_rgn_start,
    output reg [ 4*NUM_ANT-1:0] ctx_shift,

    output wire       rgn_active,
    output wire [2:0] rgn_count,
    output wire       rgn_drop,
    output wire       rgn_pop_unstarted
);

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  `include "vz_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QPTR_W = 3;
  localparam [QPTR_W-1:0] QDEPTH = 3'd4;
  localparam LEN_W = LOG2_NMAX;
  localparam POS_W = LOG2_NMAX - 2;
  localparam HALF_W = 5;
  localparam AVG_W = 5;
  localparam KEY_W = NCODE_W + LCODE_W + BCODE_W + AVG_W + OFFSET_W + LEN_W;
  localparam [POS_W-1:0] J_MAX = (1 << LOG2_NMAX) / 16 + 7;
  localparam [AVG_W-1:0] AVG_MAX = 5'd16;

  // ---------------------------------------------------------------------------
  // Descriptor intake
  // ---------------------------------------------------------------------------
  reg                in_valid;
  reg  [ TIME_W-1:0] in_start;
  reg  [ TIME_W-1:0] in_end;
  reg  [ TIME_W-1:0] in_sched;
  reg                in_first;
  reg  [  SEQ_W-1:0] in_seq;
  reg  [  TAG_W-1:0] in_tag;
  reg  [NCODE_W-1:0] in_ncode;
  reg  [LCODE_W-1:0] in_lcode;
  reg  [BCODE_W-1:0] in_bcode;
  reg  [       15:0] in_thresh;
  reg                in_mode;
  reg  [  AVG_W-1:0] in_avg;

  wire [  AVG_W-1:0] avg_clamped;

  assign avg_clamped = (reg_sbc_avg == {AVG_W{1'b0}}) ? 5'd1 :
                       (reg_sbc_avg > AVG_MAX)        ? AVG_MAX : reg_sbc_avg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= win_rgn_valid;
  end

  always @(posedge clk) begin
    in_start <= win_rgn_start;
    in_end   <= win_rgn_end;
    in_sched <= win_rgn_sched;
    in_first <= win_rgn_first;
    in_seq   <= win_rgn_desc[DESC_SEQ_LSB+:SEQ_W];
    in_tag   <= win_rgn_desc[DESC_TAG_LSB+:TAG_W];
    in_ncode <= win_rgn_desc[DESC_N_LSB+:NCODE_W];
    in_lcode <= win_rgn_desc[DESC_L_LSB+:LCODE_W];
    in_bcode <= win_rgn_desc[DESC_B_LSB+:BCODE_W];
  end

  // Threshold, mode and M are taken with the strobe, the moment window
  // control samples M, and travel with the region.
  always @(posedge clk) begin
    if (win_rgn_valid) begin
      in_thresh <= reg_sbc_thresh;
      in_mode   <= reg_sbc_mode;
      in_avg    <= avg_clamped;
    end
  end

  wire [TIME_W-1:0] in_len_full;
  // offsets of a legal region fit OFFSET_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] in_off_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TIME_W-1:0] in_cstart;
  wire [ LEN_W-1:0] in_len;
  wire [ POS_W-1:0] in_halves;
  wire              in_ok;

  assign in_len_full = in_end - in_start;
  assign in_off_full = in_start - in_sched;
  assign in_cstart = in_start + ({{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + in_ncode));
  assign in_len = in_len_full[LEN_W-1:0];
  assign in_halves = in_len[LEN_W-1:2] >> in_bcode;
  assign in_ok = (in_len_full[TIME_W-1:LEN_W] == {(TIME_W - LEN_W) {1'b0}}) && (in_halves >= 2);

  // ---------------------------------------------------------------------------
  // Region queue
  // ---------------------------------------------------------------------------
  reg  [  TIME_W-1:0] q_start     [0:3];
  reg  [  TIME_W-1:0] q_cstart    [0:3];
  reg  [   LEN_W-1:0] q_len       [0:3];
  reg  [OFFSET_W-1:0] q_off       [0:3];
  reg  [   POS_W-1:0] q_halves    [0:3];
  reg                 q_first     [0:3];
  reg  [   SEQ_W-1:0] q_seq       [0:3];
  reg  [   TAG_W-1:0] q_tag       [0:3];
  reg  [ NCODE_W-1:0] q_ncode     [0:3];
  reg  [ LCODE_W-1:0] q_lcode     [0:3];
  reg  [ BCODE_W-1:0] q_bcode     [0:3];
  reg  [        15:0] q_thresh    [0:3];
  reg                 q_mode      [0:3];
  reg  [   AVG_W-1:0] q_avg       [0:3];

  reg  [  QPTR_W-1:0] wr_ptr;
  reg  [  QPTR_W-1:0] start_ptr;
  reg  [  QPTR_W-1:0] rd_ptr;
  wire [  QPTR_W-1:0] q_used;
  wire                q_full;
  wire                q_push;
  wire [         1:0] wr_idx;
  wire [         1:0] start_index;
  wire [         1:0] rd_idx;

  assign q_used      = wr_ptr - rd_ptr;
  assign q_full      = (q_used == QDEPTH);
  assign q_push      = in_valid && in_ok && !q_full;
  assign wr_idx      = wr_ptr[1:0];
  assign start_index = start_ptr[1:0];
  assign rd_idx      = rd_ptr[1:0];

  always @(posedge clk) begin
    if (q_push) begin
      q_start[wr_idx]  <= in_start;
      q_cstart[wr_idx] <= in_cstart;
      q_len[wr_idx]    <= in_len;
      q_off[wr_idx]    <= in_off_full[OFFSET_W-1:0];
      q_halves[wr_idx] <= in_halves;
      q_first[wr_idx]  <= in_first;
      q_seq[wr_idx]    <= in_seq;
      q_tag[wr_idx]    <= in_tag;
      q_ncode[wr_idx]  <= in_ncode;
      q_lcode[wr_idx]  <= in_lcode;
      q_bcode[wr_idx]  <= in_bcode;
      q_thresh[wr_idx] <= in_thresh;
      q_mode[wr_idx]   <= in_mode;
      q_avg[wr_idx]    <= in_avg;
    end
  end

  // ---------------------------------------------------------------------------
  // Region starts on the input side (tap lag)
  // ---------------------------------------------------------------------------
  // The start test and the search value are registered in slot 0 and the lag
  // is selected from them in slot 1, where the delay line first reads it.
  // This keeps the input time off a register that also takes seq_lock and
  // reg_act_cfg, whose hold buffers after layout landed on the long path.
  reg               lock_q;
  reg               fall_q;
  reg               grp_q;
  reg               hit_q;
  reg [NCODE_W-1:0] act_n_q;
  reg [NCODE_W-1:0] hit_n_q;
  reg [NCODE_W-1:0] tap_n_q;
  wire              lock_fall;
  wire              in_grp;
  wire [TIME_W-1:0] start_diff;
  wire              start_hit;

  assign lock_fall  = lock_q && !seq_lock;
  assign in_grp     = in_td_valid && (in_td_slot == 2'd0);
  assign start_diff = in_td_time - q_start[start_index];
  assign start_hit  = grp_q && hit_q && !fall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q  <= 1'b0;
      fall_q  <= 1'b0;
      grp_q   <= 1'b0;
      hit_q   <= 1'b0;
      act_n_q <= CFG_DEF_N;
      tap_n_q <= CFG_DEF_N;
    end else begin
      lock_q  <= seq_lock;
      fall_q  <= lock_fall;
      grp_q   <= in_grp;
      hit_q   <= (start_ptr != wr_ptr) && !start_diff[TIME_W-1];
      act_n_q <= reg_act_cfg[CFG_N_LSB+:NCODE_W];
      tap_n_q <= tap_ncode;
    end
  end

  always @(posedge clk) begin
    hit_n_q <= q_ncode[start_index];
  end

  assign tap_ncode = !lock_q ? act_n_q : start_hit ? hit_n_q : tap_n_q;

  assign proc_ncode = (rd_ptr != wr_ptr) ? q_ncode[rd_idx] : tap_ncode;

  // ---------------------------------------------------------------------------
  // Correlation on the tap side
  // ---------------------------------------------------------------------------
  reg                 active;
  reg  [   LEN_W-1:0] grp_count;
  reg  [  HALF_W-1:0] half_count;
  reg  [   POS_W-1:0] half_index;
  reg  [OFFSET_W-1:0] pos_off;
  reg  [   LEN_W-1:0] act_len;
  reg  [   POS_W-1:0] act_halves;
  reg  [ BCODE_W-1:0] act_bcode;

  wire                dl_grp;
  wire                head_valid;
  wire [  TIME_W-1:0] head_diff;
  wire                head_hit;
  wire                head_late;
  wire                start_now;
  wire                drop_now;
  wire                end_now;
  wire [  HALF_W-1:0] half_len;
  wire [  HALF_W-1:0] half_last;
  wire                acc_now;
  wire                half_end_now;

  assign dl_grp       = dl_valid && (dl_slot == 2'd0);
  assign head_valid   = (rd_ptr != wr_ptr);
  assign head_diff    = dl_time - q_cstart[rd_idx];
  assign head_hit     = (head_diff == {TIME_W{1'b0}});
  assign head_late    = !head_diff[TIME_W-1] && !head_hit;
  assign start_now    = dl_grp && !active && head_valid && head_hit && !lock_fall;
  assign drop_now     = dl_grp && !active && head_valid && head_late && !lock_fall;
  assign end_now      = dl_grp && active && (grp_count == act_len - 1'b1) && !lock_fall;

  assign half_len     = 5'd4 << act_bcode;
  assign half_last    = half_len - 1'b1;
  assign acc_now      = (half_index < act_halves);
  assign half_end_now = acc_now && (half_count == half_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {QPTR_W{1'b0}};
      start_ptr <= {QPTR_W{1'b0}};
      rd_ptr <= {QPTR_W{1'b0}};
      active <= 1'b0;
    end else if (lock_fall) begin
      start_ptr <= wr_ptr + {2'b00, q_push};
      rd_ptr <= wr_ptr + {2'b00, q_push};
      wr_ptr <= wr_ptr + {2'b00, q_push};
      active <= 1'b0;
    end else begin
      if (q_push) wr_ptr <= wr_ptr + 1'b1;
      if (start_hit) start_ptr <= start_ptr + 1'b1;
      if (drop_now || end_now) rd_ptr <= rd_ptr + 1'b1;
      if (start_now || end_now) active <= start_now;
    end
  end

  // A region starts only while none is active, so the start and the count
  // of an active region never meet and share one select per register
  wire                count_now  = start_now || (dl_grp && active);
  wire                half_wrap  = (half_count == half_last);
  wire                pos_step   = half_end_now && (half_index != {POS_W{1'b0}});

  always @(posedge clk) begin
    if (count_now) begin
      grp_count  <= start_now ? {{(LEN_W-1){1'b0}}, 1'b1} : grp_count + 1'b1;
      half_count <= start_now ? {{(HALF_W-1){1'b0}}, 1'b1}
                  : half_wrap ? {HALF_W{1'b0}} : half_count + 1'b1;
      half_index <= start_now ? {POS_W{1'b0}}
                  : half_wrap ? half_index + 1'b1 : half_index;
      pos_off    <= start_now ? q_off[rd_idx]
                  : pos_step  ? pos_off + {{(OFFSET_W - HALF_W) {1'b0}}, half_len} : pos_off;
    end

    if (start_now) begin
      act_len    <= q_len[rd_idx];
      act_halves <= q_halves[rd_idx];
      act_bcode  <= q_bcode[rd_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Group flags
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_acc    <= 1'b0;
      grp_clear    <= 1'b0;
      grp_half_end   <= 1'b0;
      grp_emit   <= 1'b0;
      grp_pos_first <= 1'b0;
      grp_pos_last  <= 1'b0;
    end else if (dl_grp) begin
      grp_acc    <= start_now || (active && !lock_fall && acc_now);
      grp_clear    <= start_now || (active && (half_count == {HALF_W{1'b0}}));
      grp_half_end   <= active && !lock_fall && half_end_now;
      grp_emit   <= active && !lock_fall && half_end_now && (half_index != {POS_W{1'b0}});
      grp_pos_first <= (half_index == {{(POS_W-1){1'b0}}, 1'b1});
      grp_pos_last  <= (half_index == act_halves - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (dl_grp) begin
      grp_pos <= half_index - 1'b1;
      grp_off <= pos_off;
    end
  end

  // ---------------------------------------------------------------------------
  // Region context and history key
  // ---------------------------------------------------------------------------
  reg              key_valid;
  reg  [KEY_W-1:0] key;
  wire [POS_W-1:0] head_npos;
  wire             head_use_hist;
  wire [KEY_W-1:0] head_key;

  assign head_npos = q_halves[rd_idx] - 1'b1;
  assign head_use_hist = !q_first[rd_idx] && (head_npos <= J_MAX);
  // Antenna shift vector of the reference. It is taken with the reference,
  // so a region correlates with the vector strobed in or before the cycle of
  // its start. A new vector keeps the history, because weights move no
  // position.
  reg  [4*NUM_ANT-1:0] shift_q;
  wire [4*NUM_ANT-1:0] shift_now;

  assign shift_now = acq_ref_valid ? acq_ref_shift : shift_q;

  // The bank reads the region's vector from reset on, before any region
  // starts, so it is reset like the held one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_q <= {(4 * NUM_ANT) {1'b0}};
    else if (acq_ref_valid) shift_q <= acq_ref_shift;
    else if (lock_fall) shift_q <= {(4 * NUM_ANT) {1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_shift <= {(4 * NUM_ANT) {1'b0}};
    else if (start_now) ctx_shift <= shift_now;
  end

  assign head_key = {
    q_ncode[rd_idx], q_lcode[rd_idx], q_bcode[rd_idx], q_avg[rd_idx], q_off[rd_idx], q_len[rd_idx]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
      ctx_start <= 1'b0;
    end else begin
      ctx_start <= start_now;
      if (lock_fall || start_now) key_valid <= start_now && head_use_hist;
    end
  end

  always @(posedge clk) begin
    if (start_now) begin
      key            <= head_key;
      ctx_thresh     <= q_thresh[rd_idx];
      ctx_mode       <= q_mode[rd_idx];
      ctx_avg        <= q_avg[rd_idx];
      ctx_use_hist   <= head_use_hist;
      ctx_hist_clear <= !head_use_hist || !key_valid || (key != head_key);
      ctx_npos       <= head_npos;
      ctx_ncode      <= q_ncode[rd_idx];
      ctx_lcode      <= q_lcode[rd_idx];
      ctx_bcode      <= q_bcode[rd_idx];
      ctx_seq        <= q_seq[rd_idx];
      ctx_tag        <= q_tag[rd_idx];
      ctx_rgn_start <= q_start[rd_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Checker view
  // ---------------------------------------------------------------------------
  assign rgn_active        = active;
  assign rgn_count         = q_used;
  assign rgn_drop          = drop_now;
  assign rgn_pop_unstarted = (drop_now || end_now) && (start_ptr == rd_ptr);

endmodule
