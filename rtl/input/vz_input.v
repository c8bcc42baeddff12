// =============================================================================
// vz_input.v : input stage with alignment, DC removal, power and NCO
// =============================================================================

`include "vz_ports.vh"

/* verilator lint_off UNUSEDPARAM */
module vz_input #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,

    input wire [             NUM_ANT-1:0] adc_valid,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_i,
    input wire [NUM_ANT*`VZ_SAMPLE_W-1:0] adc_q,

    input wire [NUM_ANT-1:0] reg_ant_en,
    input wire [        3:0] reg_dc_shift,
    input wire [        2:0] reg_act_ncode,
    input wire [        3:0] reg_pwr_len,
    input wire [       15:0] reg_lop_level,
    input wire [        3:0] reg_cfo_shift,

    input wire                 seq_search_start,
    input wire                 seq_lock,
    input wire                 win_sym_bound,
    input wire                 acq_found,
    input wire [`VZ_NCO_W-1:0] acq_cfo_inc,
    input wire                 sbc_est_valid,
    input wire                 sbc_est_cfo_ok,
    input wire [`VZ_NCO_W-1:0] sbc_est_cfo_inc,
    input wire [`VZ_TIME_W-1:0] sbc_est_start,
    input wire                  win_dcw_valid,
    input wire [`VZ_TIME_W-1:0] win_dcw_sched,
    input wire [`VZ_TIME_W-1:0] win_dcw_start,
    input wire [           2:0] win_dcw_ncode,
    input wire                  win_dcw_pre,

    output wire                         in_td_valid,
    output wire [                  1:0] in_td_slot,
    output wire [     `VZ_SAMPLE_W-1:0] in_td_i,
    output wire [     `VZ_SAMPLE_W-1:0] in_td_q,
    output wire [       `VZ_TIME_W-1:0] in_td_time,
    output wire [          NUM_ANT-1:0] in_ant_en,
    output wire [        `VZ_NCO_W-1:0] in_nco_inc,
    output wire [NUM_ANT*`VZ_PWR_W-1:0] in_pwr,
    output wire                         in_pwr_valid,
    output wire [          NUM_ANT-1:0] in_ovf,
    output wire [          NUM_ANT-1:0] in_clip,
    output wire                         in_lop,
    output wire                         in_dc_hold
);

  // The shared include holds constants for every unit, and LOG2_NMAX is only
  // part of the common parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAIR_W = 2 * SAMPLE_W;
  localparam ANT_W = (NUM_ANT > 1) ? $clog2(NUM_ANT) : 1;
  localparam WIN_W = 15;
  localparam HOLD_W = LOG2_NMAX + DC_HOLD_LOG2 + 1;
  localparam HOLD_MIN_LOG2 = LOG2_NMIN + DC_HOLD_LOG2;
  localparam ANGLE_W = 16;

  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_THREE = 3;
  localparam [HOLD_W-1:0] HOLD_LOCK_EXTRA = 8;

  localparam [SLOT_W-1:0] SLOT_LAST = {SLOT_W{1'b1}};

  integer               a;

  // ===========================================================================
  // Frame slot and antenna enable
  // ===========================================================================
  reg     [ SLOT_W-1:0] slot_q;
  reg                   en_init_q;
  reg     [NUM_ANT-1:0] ant_en_q;
  wire                  en_load;
  wire    [NUM_ANT-1:0] en_now;

  // The enable is taken in the first cycle after reset and at search start,
  // and a sample arriving in that cycle already sees the new value.
  assign en_load = en_init_q | seq_search_start;
  assign en_now  = en_load ? reg_ant_en : ant_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q    <= {SLOT_W{1'b0}};
      en_init_q <= 1'b1;
      ant_en_q  <= {NUM_ANT{1'b0}};
    end else begin
      slot_q    <= slot_q + 1'b1;
      en_init_q <= 1'b0;
      if (en_load) ant_en_q <= reg_ant_en;
    end
  end

  // ===========================================================================
  // Alignment FIFOs
  // ===========================================================================
  wire [NUM_ANT*PAIR_W-1:0] fifo_head;
  wire                      release_grp;

  vz_input_align #(
      .NUM_ANT(NUM_ANT)
  ) u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid  (adc_valid),
      .adc_i      (adc_i),
      .adc_q      (adc_q),
      .slot       (slot_q),
      .en_load    (en_load),
      .en_now     (en_now),
      .ant_en     (ant_en_q),
      .release_grp(release_grp),
      .head       (fifo_head),
      .ovf        (in_ovf)
  );

  // ===========================================================================
  // NCO increment control
  // ===========================================================================
  reg  [ NCO_W-1:0] inc_q;
  reg  [ NCO_W-1:0] coarse_q;
  reg  [ NCO_W-1:0] integ_q;
  reg  [ NCO_W-1:0] est_q;
  reg               est_valid_q;
  reg               est_gate_q;
  reg               load_wait_q;
  reg               load_done_q;
  reg  [TIME_W-1:0] load_time_q;
  reg  [ NCO_W-1:0] phase_q;
  reg  [TIME_W-1:0] time_q;
  wire              bound_take;
  wire              lock_load;
  wire              release_now;
  wire [TIME_W-1:0] est_age;
  wire              est_fresh;
  wire              est_open;

  assign bound_take  = win_sym_bound & seq_lock;
  assign lock_load   = bound_take & load_wait_q & ~acq_found;
  assign release_now = release_grp & (slot_q == SLOT_LAST);

  // An estimate counts only when the first group of its region was released
  // after the boundary that loaded this lock's coarse value. Once one passes,
  // later regions start later, so the gate stays open until the next lock.
  assign est_age   = sbc_est_start - load_time_q;
  assign est_fresh = load_done_q & ~est_age[TIME_W-1];
  assign est_open  = est_gate_q | est_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q       <= {NCO_W{1'b0}};
      coarse_q    <= {NCO_W{1'b0}};
      integ_q     <= {NCO_W{1'b0}};
      est_q       <= {NCO_W{1'b0}};
      est_valid_q <= 1'b0;
      est_gate_q  <= 1'b0;
      load_wait_q <= 1'b0;
      load_done_q <= 1'b0;
      load_time_q <= {TIME_W{1'b0}};
    end else begin
      // loop estimate, scaled by the loop gain
      est_valid_q <= sbc_est_valid & sbc_est_cfo_ok & seq_lock & est_open;
      est_q       <= $signed(sbc_est_cfo_inc) >>> reg_cfo_shift;

      // The new coarse value adds the increment the preamble was measured
      // with, because the measurement sees the derotated samples.
      if (acq_found) begin
        coarse_q <= acq_cfo_inc + inc_q;
        integ_q  <= {NCO_W{1'b0}};
      end else if (est_valid_q) begin
        integ_q <= integ_q + est_q;
      end

      // increment epoch of the lock
      if (acq_found | seq_search_start) begin
        est_gate_q  <= 1'b0;
        load_wait_q <= acq_found;
        load_done_q <= 1'b0;
      end else begin
        if (sbc_est_valid & est_fresh) est_gate_q <= 1'b1;
        if (lock_load) begin
          load_wait_q <= 1'b0;
          load_done_q <= 1'b1;
          load_time_q <= time_q + {{(TIME_W - 1) {1'b0}}, release_now};
        end
      end

      if (bound_take) inc_q <= coarse_q + integ_q;
    end
  end

  // ===========================================================================
  // Group release
  // ===========================================================================
  reg  [SAMPLE_W-1:0] hold_i      [0:NUM_ANT-1];
  reg  [SAMPLE_W-1:0] hold_q      [0:NUM_ANT-1];
  reg                 hold_valid;
  reg  [ NUM_ANT-1:0] hold_en;
  reg  [ ANGLE_W-1:0] hold_angle;
  reg                 hold_first;
  reg                 hold_last;
  reg                 hold_apply;
  reg  [         3:0] hold_len;
  wire                rel_apply;
  reg  [   WIN_W-1:0] win_cnt_q;
  reg  [         3:0] win_len_q;
  wire [         3:0] win_len_now;
  wire [   WIN_W-1:0] win_mask;
  wire                win_last;

  assign win_len_now = (win_cnt_q == {WIN_W{1'b0}}) ? reg_pwr_len : win_len_q;
  assign win_mask    = ~({WIN_W{1'b1}} << win_len_now);
  assign win_last    = (win_cnt_q == win_mask);

  always @(posedge clk) begin
    if (release_grp) begin
      for (a = 0; a < NUM_ANT; a = a + 1) begin
        hold_i[a] <= ant_en_q[a] ? fifo_head[a*PAIR_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
        hold_q[a] <= ant_en_q[a] ? fifo_head[a*PAIR_W+SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
      end
      hold_en    <= ant_en_q;
      hold_angle <= phase_q[NCO_W-1-:ANGLE_W];
      hold_first <= (win_cnt_q == {WIN_W{1'b0}});
      hold_last  <= win_last;
      hold_apply <= rel_apply;
      hold_len   <= win_len_now;
    end
  end

  // The phase runs backwards so that its top bits are the derotation angle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      time_q     <= {TIME_W{1'b0}};
      phase_q    <= {NCO_W{1'b0}};
      win_cnt_q  <= {WIN_W{1'b0}};
      win_len_q  <= 4'd0;
    end else if (slot_q == SLOT_LAST) begin
      hold_valid <= release_grp;
      if (release_grp) begin
        time_q    <= time_q + 1'b1;
        phase_q   <= phase_q - inc_q;
        win_cnt_q <= win_last ? {WIN_W{1'b0}} : win_cnt_q + 1'b1;
        if (win_cnt_q == {WIN_W{1'b0}}) win_len_q <= reg_pwr_len;
      end
    end
  end

  // ===========================================================================
  // DC hold
  // ===========================================================================
  // The hold counts released groups after reset and after every change of the
  // shift, the N code or the antennas, and acquisition finds no preamble while
  // it runs. A loss of lock leaves N/2 + 8 groups, so that the first search
  // sums take no sample read at a locked gear.
  reg  [       3:0] dc_hold_shift_q;
  reg  [       2:0] dc_hold_ncode_q;
  reg               dc_hold_lock_q;
  reg  [HOLD_W-1:0] dc_hold_count_q;
  wire              dc_hold_cfg;
  wire              dc_hold_ant;
  wire              dc_hold_event;
  wire              dc_hold_fall;
  wire [HOLD_W-1:0] dc_hold_groups;
  wire [HOLD_W-1:0] dc_hold_short;
  wire              dc_hold_on;

  assign dc_hold_cfg    = (reg_dc_shift != dc_hold_shift_q) | (reg_act_ncode != dc_hold_ncode_q);
  assign dc_hold_ant    = seq_search_start & (reg_ant_en != ant_en_q);
  assign dc_hold_event  = dc_hold_cfg | dc_hold_ant;
  assign dc_hold_fall   = dc_hold_lock_q & ~seq_lock;
  assign dc_hold_groups = HOLD_ONE << (HOLD_MIN_LOG2 + reg_act_ncode);
  assign dc_hold_short  = (HOLD_THREE << (HOLD_MIN_LOG2 - 2 + reg_act_ncode)) - HOLD_LOCK_EXTRA;
  assign dc_hold_on     = (dc_hold_count_q < dc_hold_groups);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_hold_shift_q <= 4'd0;
      dc_hold_ncode_q <= 3'd0;
      dc_hold_lock_q  <= 1'b0;
      dc_hold_count_q <= {HOLD_W{1'b0}};
    end else begin
      dc_hold_shift_q <= reg_dc_shift;
      dc_hold_ncode_q <= reg_act_ncode;
      dc_hold_lock_q  <= seq_lock;
      if (dc_hold_event) dc_hold_count_q <= {HOLD_W{1'b0}};
      else if (dc_hold_fall) begin
        if (dc_hold_count_q > dc_hold_short) dc_hold_count_q <= dc_hold_short;
      end else if (release_grp && dc_hold_on) dc_hold_count_q <= dc_hold_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // S0: slot select
  // ===========================================================================
  reg                 s0_valid;
  reg  [  SLOT_W-1:0] s0_slot;
  reg  [SAMPLE_W-1:0] s0_i;
  reg  [SAMPLE_W-1:0] s0_q;
  reg                 s0_en;
  reg  [ ANGLE_W-1:0] s0_angle;
  reg                 s0_first;
  reg                 s0_last;
  reg                 s0_apply;
  reg  [         3:0] s0_len;
  wire                slot_used;

  assign slot_used = ({1'b0, slot_q} < NUM_ANT[SLOT_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_slot  <= {SLOT_W{1'b0}};
    end else begin
      s0_valid <= hold_valid & slot_used;
      s0_slot  <= slot_q;
    end
  end

  always @(posedge clk) begin
    s0_i     <= slot_used ? hold_i[slot_q[ANT_W-1:0]] : {SAMPLE_W{1'b0}};
    s0_q     <= slot_used ? hold_q[slot_q[ANT_W-1:0]] : {SAMPLE_W{1'b0}};
    s0_en    <= hold_en[slot_q[ANT_W-1:0]];
    s0_angle <= hold_angle;
    s0_first <= hold_first;
    s0_last  <= hold_last;
    s0_apply <= hold_apply;
    s0_len   <= hold_len;
  end

  // ===========================================================================
  // DC removal
  // ===========================================================================
  wire                dc_valid;
  wire [  SLOT_W-1:0] dc_slot;
  wire [SAMPLE_W-1:0] dc_i;
  wire [SAMPLE_W-1:0] dc_q;
  wire [ ANGLE_W-1:0] dc_angle;
  wire                dc_first;
  wire                dc_last;
  wire [         3:0] dc_len;
  wire                win_mode;
  wire [NUM_ANT*34-1:0] upd_i;
  wire [NUM_ANT*34-1:0] upd_q;
  wire [NUM_ANT*37-1:0] acc_i;
  wire [NUM_ANT*37-1:0] acc_q;

  vz_input_dc #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_dc (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_dc_shift (reg_dc_shift),
      .reg_act_ncode(reg_act_ncode),
      .seq_lock     (seq_lock),
      .win_mode     (win_mode),
      .upd_i        (upd_i),
      .upd_q        (upd_q),
      .in_valid     (s0_valid),
      .in_slot      (s0_slot),
      .in_i         (s0_i),
      .in_q         (s0_q),
      .in_en        (s0_en),
      .in_angle     (s0_angle),
      .in_first     (s0_first),
      .in_last      (s0_last),
      .in_len       (s0_len),
      .in_apply     (s0_apply),
      .out_valid    (dc_valid),
      .out_slot     (dc_slot),
      .out_i        (dc_i),
      .out_q        (dc_q),
      .out_angle    (dc_angle),
      .out_first    (dc_first),
      .out_last     (dc_last),
      .out_len      (dc_len),
      .clip         (in_clip),
      .acc_i        (acc_i),
      .acc_q        (acc_q)
  );

  // ===========================================================================
  // DC measurement over the windows
  // ===========================================================================
  vz_input_dcwin #(
      .NUM_ANT  (NUM_ANT),
      .LOG2_NMAX(LOG2_NMAX)
  ) u_dcwin (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_dc_shift(reg_dc_shift),
      .seq_lock    (seq_lock),
      .ant_en      (ant_en_q),
      .ev_valid    (win_dcw_valid),
      .ev_sched    (win_dcw_sched),
      .ev_start    (win_dcw_start),
      .ev_ncode    (win_dcw_ncode),
      .ev_pre      (win_dcw_pre),
      .rel_valid   (release_now),
      .rel_time    (time_q),
      .rel_phase   (phase_q),
      .rel_inc     (inc_q),
      .rel_apply   (rel_apply),
      .acc_i       (acc_i),
      .acc_q       (acc_q),
      .clip        (in_clip),
      .td_valid    (in_td_valid),
      .td_slot     (in_td_slot),
      .td_i        (in_td_i),
      .td_q        (in_td_q),
      .td_time     (in_td_time),
      .win_mode    (win_mode),
      .upd_i       (upd_i),
      .upd_q       (upd_q)
  );

  // ===========================================================================
  // Power and loss of power
  // ===========================================================================
  vz_input_power #(
      .NUM_ANT(NUM_ANT)
  ) u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .ant_en       (ant_en_q),
      .reg_lop_level(reg_lop_level),
      .in_valid     (dc_valid),
      .in_slot      (dc_slot),
      .in_i         (dc_i),
      .in_q         (dc_q),
      .in_first     (dc_first),
      .in_last      (dc_last),
      .in_len       (dc_len),
      .pwr          (in_pwr),
      .pwr_valid    (in_pwr_valid),
      .lop          (in_lop)
  );

  // ===========================================================================
  // Derotation
  // ===========================================================================
  vz_input_derot u_derot (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot_q),
      .in_valid(dc_valid),
      .in_i    (dc_i),
      .in_q    (dc_q),
      .in_angle(dc_angle),
      .td_valid(in_td_valid),
      .td_slot (in_td_slot),
      .td_i    (in_td_i),
      .td_q    (in_td_q),
      .td_time (in_td_time)
  );

  assign in_ant_en  = ant_en_q;
  assign in_nco_inc = inc_q;
  assign in_dc_hold = dc_hold_on;

endmodule
