// =============================================================================
// vz_win_est.v : estimate evaluation, schedule decisions and reports
// =============================================================================

`include "vz_ports.vh"

module vz_win_est (
  input  wire                        clk,
  input  wire                        rst_n,

  input  wire                        seq_lock,
  input  wire [7:0]                  reg_win_hyst,

  // correlator estimates
  input  wire                        sbc_est_valid,
  input  wire [`VZ_SEQ_W-1:0]        sbc_est_seq,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_max,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_isi,
  input  wire [`VZ_OFFSET_W-1:0]     sbc_est_end,
  input  wire                        sbc_est_noisi,

  // issued symbols
  input  wire                        iss_valid,
  input  wire [`VZ_SEQ_W-1:0]        iss_seq,
  input  wire [`VZ_DESC_W-1:0]       iss_desc,
  input  wire [`VZ_OFFSET_W-1:0]     iss_w,
  input  wire                        iss_demod,
  input  wire                        iss_first,
  input  wire [1:0]                  iss_mv,

  // schedule state
  input  wire [`VZ_SEQ_W-1:0]        epoch_seq,
  input  wire [4:0]                  epoch_m,
  input  wire                        step_done,

  // window forwarding state at loss of lock
  input  wire                        fwd_pend_valid,
  input  wire [`VZ_SEQ_W-1:0]        fwd_pend_seq,

  // decisions
  output reg                         dec_wr,
  output reg  [`VZ_SEQ_W-1:0]        dec_seq,
  output reg  [1:0]                  dec_mv,
  output reg                         dec_upd,
  output reg  [`VZ_OFFSET_W-1:0]     dec_spread,
  output reg                         dec_noisi,
  output reg  [`VZ_OFFSET_W-1:0]     dec_err,
  output reg  [`VZ_SEQ_W-1:0]        dec_epoch,
  output reg                         step_wr,
  output reg  [`VZ_OFFSET_W-1:0]     step_val,
  output reg  [`VZ_SEQ_W-1:0]        step_min,
  output reg  [`VZ_OFFSET_W-1:0]     step_spread,
  output reg                         step_noisi,
  output reg                         step_skip,

  // report half
  output reg                         win_rpt_valid,
  output reg  [`VZ_DESC_W-1:0]       win_rpt_desc,
  output reg  [`VZ_OFFSET_W-1:0]     win_rpt_timing,
  output reg  [`VZ_OFFSET_W-1:0]     win_rpt_spread,
  output reg                         win_rpt_demod
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam OFS_W   = `VZ_OFFSET_W;
  localparam REC_W   = DESC_W + OFS_W + 2;
  localparam W_W     = 6;
  localparam D_W     = 12;
  localparam X_W     = 24;

  localparam [3:0] ST_IDLE         = 4'd0;
  localparam [3:0] ST_READ         = 4'd1;
  localparam [3:0] ST_RECORD       = 4'd2;
  localparam [3:0] ST_ERROR        = 4'd3;
  localparam [3:0] ST_SPREAD       = 4'd4;
  localparam [3:0] ST_LIMIT        = 4'd5;
  localparam [3:0] ST_SPAN         = 4'd6;
  localparam [3:0] ST_SCALE        = 4'd7;
  localparam [3:0] ST_DECIDE       = 4'd8;
  localparam [3:0] ST_FLUSH_READ   = 4'd9;
  localparam [3:0] ST_FLUSH_WAIT   = 4'd10;
  localparam [3:0] ST_FLUSH_REPORT = 4'd11;

  // ===========================================================================
  // Record ring and move history
  // ===========================================================================
  reg               rec_rd_en;
  reg  [1:0]        rec_rd_addr;
  wire [REC_W-1:0]  rec_rd_data;
  reg  [3:0]        rec_valid_q;
  reg               mv_rd_en;
  reg  [4:0]        mv_rd_addr;
  wire [1:0]        mv_rd_data;

  vz_ram_dp #(
    .DEPTH   (4),
    .WIDTH   (REC_W)
  ) u_rec (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (iss_valid),
    .wr_addr (iss_seq[1:0]),
    .wr_data ({iss_first, iss_demod, iss_w, iss_desc}),
    .rd_en   (rec_rd_en),
    .rd_addr (rec_rd_addr),
    .rd_data (rec_rd_data)
  );

  vz_ram_dp #(
    .DEPTH   (32),
    .WIDTH   (2)
  ) u_moves (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (iss_valid),
    .wr_addr (iss_seq[4:0]),
    .wr_data (iss_mv),
    .rd_en   (mv_rd_en),
    .rd_addr (mv_rd_addr),
    .rd_data (mv_rd_data)
  );

  wire [DESC_W-1:0]  rec_desc  = rec_rd_data[DESC_W-1:0];
  wire [OFS_W-1:0]   rec_w     = rec_rd_data[DESC_W +: OFS_W];
  wire               rec_demod = rec_rd_data[DESC_W + OFS_W];
  wire               rec_first = rec_rd_data[DESC_W + OFS_W + 1];
  wire [SEQ_W-1:0]   rec_seq   = rec_desc[DESC_SEQ_LSB +: SEQ_W];
  wire [OFS_W-1:0]   rec_l     = {{(OFS_W-LCODE_W-3){1'b0}}, rec_desc[DESC_L_LSB +: LCODE_W], 3'b000};
  wire [BCODE_W-1:0] rec_bcode = rec_desc[DESC_B_LSB +: BCODE_W];
  wire [OFS_W-1:0]   rec_b     = {{(OFS_W-6){1'b0}}, 6'd8 << rec_bcode};
  wire [OFS_W-1:0]   rec_half  = {{(OFS_W-5){1'b0}}, 5'd4 << rec_bcode};
  wire [NCODE_W-1:0] rec_ncode = rec_desc[DESC_N_LSB +: NCODE_W];

  // L mod B/2 is nonzero only at B 32 with L an odd multiple of 8
  wire               rec_grid  = (rec_bcode == 2'd2) && rec_l[3];

  // ===========================================================================
  // Evaluation registers
  // ===========================================================================
  reg  [3:0]         state_q;
  reg                lock_q;

  // estimate and its record
  reg  [SEQ_W-1:0]   est_seq_q;
  reg  [OFS_W-1:0]   est_isi_q;
  reg  [OFS_W-1:0]   est_end_q;
  reg  [OFS_W-1:0]   est_max_q;
  reg                est_noisi_q;
  reg                max_late_q;
  reg                stand_in_q;
  reg  [DESC_W-1:0]  held_desc_q;
  reg  [OFS_W-1:0]   held_w_q;
  reg  [OFS_W-1:0]   held_l_q;
  reg                held_demod_q;
  reg                held_first_q;
  reg                held_ok_q;
  reg                grid_q;
  reg  [OFS_W-1:0]   bound_base_q;

  // ISI-free run, prefix-end errors and delay spread
  reg  [OFS_W-1:0]   isi_used_q;
  reg  [OFS_W-1:0]   end_used_q;
  reg  [OFS_W-1:0]   err_q;
  reg  [OFS_W-1:0]   err_move_q;
  reg  [OFS_W-1:0]   bound_q;
  reg                over_q;
  reg                skip_used_q;
  reg  [OFS_W-1:0]   spread_raw_q;
  reg  [OFS_W-1:0]   spread_q;
  reg  [OFS_W-1:0]   stepped_raw_q;
  reg  [OFS_W-1:0]   stepped_q;

  // averaging span and decision
  reg  [1:0]         move_own_q;
  reg  [1:0]         move_out_q;
  reg  [SEQ_W-1:0]   epoch_age_q;
  reg                usable_q;
  reg                fill_q;
  reg                first_step_q;
  reg  [X_W-1:0]     err_scaled_q;
  reg  [X_W-1:0]     hyst_scaled_q;
  reg  [W_W-1:0]     span_w_q;
  reg  [W_W-1:0]     span_w_new_q;
  reg  [D_W-1:0]     span_d_q;
  reg  [D_W-1:0]     span_d_new_q;
  reg  [X_W-1:0]     x_q;
  reg  [1:0]         move_last_q;

  // flush after loss of lock
  reg  [2:0]         flush_count_q;
  reg  [1:0]         flush_index_q;
  reg  [1:0]         last_issued_q;
  reg                cancel_valid_q;
  reg  [SEQ_W-1:0]   cancel_seq_q;
  reg                lost_valid_q;
  reg  [SEQ_W-1:0]   lost_seq_q;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================
  wire [4:0]       m_minus1   = epoch_m - 1'b1;
  wire [W_W-1:0]   move_own_x = {{(W_W-1){move_own_q[1]}}, move_own_q[0]};
  wire [W_W-1:0]   move_out_x = {{(W_W-1){move_out_q[1]}}, move_out_q[0]};
  wire [D_W-1:0]   m_move     = (move_last_q == 2'b01) ? {{(D_W-5){1'b0}}, epoch_m} :
                                (move_last_q == 2'b11) ? (~{{(D_W-5){1'b0}}, epoch_m} + 1'b1) :
                                {D_W{1'b0}};
  wire signed [OFS_W+5:0] err_m_w  = $signed(err_move_q) * $signed({1'b0, epoch_m});
  wire        [12:0]      hyst_m_w = reg_win_hyst * epoch_m;
  wire [X_W-1:0]   span_d_x   = {{(X_W-D_W){span_d_new_q[D_W-1]}}, span_d_new_q};
  wire [X_W-1:0]   x_plus_h   = x_q + hyst_scaled_q;
  wire [X_W-1:0]   h_minus_x  = hyst_scaled_q - x_q;
  wire             move_up    = h_minus_x[X_W-1];
  wire             move_down  = x_plus_h[X_W-1];
  wire [1:0]       decision   = move_up ? 2'b01 : (move_down ? 2'b11 : 2'b00);

  // Only a schedule that is late shifts the ISI end, so the spread is never
  // below the ISI end measured from the schedule.
  wire [OFS_W-1:0] isi_shift   = err_q[OFS_W-1] ? err_q : {OFS_W{1'b0}};
  wire [OFS_W-1:0] l_minus_raw = held_l_q - spread_raw_q;
  wire [OFS_W-1:0] l_minus_stepped = held_l_q - stepped_raw_q;

  // lock step beyond N/32 + 8 + L + 2B either way
  wire [OFS_W-1:0] bound_less_err  = bound_q - err_q;
  wire [OFS_W-1:0] err_plus_bound  = err_q + bound_q;

  // the rings are indexed by the low sequence bits
  wire             unused_ok  = &{1'b0, iss_seq[SEQ_W-1:5]};
  wire [SEQ_W-1:0] epoch_age  = est_seq_q - epoch_seq;

  // A widened first region can pass a lone noise position ahead of the
  // prefix, so its run is dropped when the best subblock starts at or past
  // the run's prefix end.
  wire             stand_in   = est_noisi_q || (rec_first && max_late_q);

  // ===========================================================================
  // Read addresses and report fields
  // ===========================================================================
  // Each register below is loaded from two exclusive states through one
  // select, which keeps the synthesized select free of an unreachable default.
  wire flush_start = lock_q && !seq_lock;
  wire in_state    = !flush_start;
  wire rd_est      = in_state && (state_q == ST_IDLE) && sbc_est_valid && seq_lock;
  wire rd_flush    = in_state && (state_q == ST_FLUSH_READ) && !flush_count_q[2];
  wire rd_span     = in_state && (state_q == ST_RECORD);
  wire rpt_track   = in_state && (state_q == ST_DECIDE) && held_ok_q;
  wire rpt_flush   = in_state && (state_q == ST_FLUSH_REPORT) && rec_valid_q[flush_index_q];

  wire [DESC_W-1:0] rpt_track_desc = held_desc_q |
                                     ({{(DESC_W-1){1'b0}}, est_noisi_q} << (DESC_FLAG_LSB + FLAG_NOISI));
  wire [DESC_W-1:0] rpt_flush_desc = rec_desc |
                                     ({{(DESC_W-1){1'b0}}, 1'b1} << (DESC_FLAG_LSB + FLAG_ABORT));
  wire [4:0]        span_addr      = (epoch_age == {{(SEQ_W-5){1'b0}}, m_minus1}) ? epoch_seq[4:0] :
                                     (est_seq_q[4:0] - epoch_m);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rd_addr    <= 2'd0;
      mv_rd_addr     <= 5'd0;
      win_rpt_desc   <= {DESC_W{1'b0}};
      win_rpt_timing <= {OFS_W{1'b0}};
      win_rpt_spread <= {OFS_W{1'b0}};
      win_rpt_demod  <= 1'b0;
    end else begin
      if (rd_est || rd_flush)
        rec_rd_addr <= rd_est ? sbc_est_seq[1:0] : flush_index_q;

      if (rd_est || rd_span)
        mv_rd_addr <= rd_est ? sbc_est_seq[4:0] : span_addr;

      if (rpt_track || rpt_flush) begin
        win_rpt_desc   <= rpt_track ? rpt_track_desc : rpt_flush_desc;
        win_rpt_timing <= rpt_track ? held_w_q : rec_w;
        win_rpt_spread <= rpt_track ? (est_noisi_q ? held_l_q : spread_q) : {OFS_W{1'b0}};
        win_rpt_demod  <= rpt_track ? held_demod_q :
                                      (rec_demod && !(cancel_valid_q && cancel_seq_q == rec_seq) &&
                                       !(lost_valid_q && lost_seq_q == rec_seq));
      end
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      lock_q         <= 1'b0;
      rec_valid_q    <= 4'b0000;
      rec_rd_en      <= 1'b0;
      mv_rd_en       <= 1'b0;
      est_seq_q      <= {SEQ_W{1'b0}};
      est_isi_q      <= {OFS_W{1'b0}};
      est_end_q      <= {OFS_W{1'b0}};
      est_max_q      <= {OFS_W{1'b0}};
      est_noisi_q    <= 1'b0;
      max_late_q     <= 1'b0;
      stand_in_q     <= 1'b0;
      held_desc_q    <= {DESC_W{1'b0}};
      held_w_q       <= {OFS_W{1'b0}};
      held_l_q       <= {OFS_W{1'b0}};
      held_demod_q   <= 1'b0;
      held_first_q   <= 1'b0;
      held_ok_q      <= 1'b0;
      grid_q         <= 1'b0;
      bound_base_q   <= {OFS_W{1'b0}};
      isi_used_q     <= {OFS_W{1'b0}};
      end_used_q     <= {OFS_W{1'b0}};
      err_q          <= {OFS_W{1'b0}};
      err_move_q     <= {OFS_W{1'b0}};
      bound_q        <= {OFS_W{1'b0}};
      over_q         <= 1'b0;
      skip_used_q    <= 1'b0;
      spread_raw_q   <= {OFS_W{1'b0}};
      spread_q       <= {OFS_W{1'b0}};
      stepped_raw_q  <= {OFS_W{1'b0}};
      stepped_q      <= {OFS_W{1'b0}};
      move_own_q     <= 2'b00;
      move_out_q     <= 2'b00;
      epoch_age_q    <= {SEQ_W{1'b0}};
      usable_q       <= 1'b0;
      fill_q         <= 1'b0;
      first_step_q   <= 1'b0;
      err_scaled_q   <= {X_W{1'b0}};
      hyst_scaled_q  <= {X_W{1'b0}};
      span_w_q       <= {W_W{1'b0}};
      span_w_new_q   <= {W_W{1'b0}};
      span_d_q       <= {D_W{1'b0}};
      span_d_new_q   <= {D_W{1'b0}};
      x_q            <= {X_W{1'b0}};
      move_last_q    <= 2'b00;
      flush_count_q  <= 3'd0;
      flush_index_q  <= 2'd0;
      last_issued_q  <= 2'd0;
      cancel_valid_q <= 1'b0;
      cancel_seq_q   <= {SEQ_W{1'b0}};
      lost_valid_q   <= 1'b0;
      lost_seq_q     <= {SEQ_W{1'b0}};
      dec_wr         <= 1'b0;
      dec_seq        <= {SEQ_W{1'b0}};
      dec_mv         <= 2'b00;
      dec_upd        <= 1'b0;
      dec_spread     <= {OFS_W{1'b0}};
      dec_noisi      <= 1'b0;
      dec_err        <= {OFS_W{1'b0}};
      dec_epoch      <= {SEQ_W{1'b0}};
      step_wr        <= 1'b0;
      step_val       <= {OFS_W{1'b0}};
      step_min       <= {SEQ_W{1'b0}};
      step_spread    <= {OFS_W{1'b0}};
      step_noisi     <= 1'b0;
      step_skip      <= 1'b0;
      win_rpt_valid  <= 1'b0;
    end else begin
      lock_q        <= seq_lock;
      rec_rd_en     <= 1'b0;
      mv_rd_en      <= 1'b0;
      dec_wr        <= 1'b0;
      step_wr       <= 1'b0;
      step_skip     <= 1'b0;
      win_rpt_valid <= 1'b0;

      if (!seq_lock)
        skip_used_q <= 1'b0;

      if (iss_valid) begin
        rec_valid_q[iss_seq[1:0]] <= 1'b1;
        last_issued_q             <= iss_seq[1:0];
      end

      // Loss of lock closes every open record with an aborted report. The
      // window not yet started never reaches the FFT, so it reports no SNR.
      // A symbol issued in the cycle of the fall is the newest record, and
      // its window, loaded in the same cycle, never starts.
      if (lock_q && !seq_lock) begin
        // oldest record first, so that reports stay in sequence order
        state_q        <= ST_FLUSH_READ;
        flush_count_q  <= 3'd0;
        flush_index_q  <= (iss_valid ? iss_seq[1:0] : last_issued_q) + 1'b1;
        cancel_valid_q <= fwd_pend_valid;
        cancel_seq_q   <= fwd_pend_seq;
        lost_valid_q   <= iss_valid;
        lost_seq_q     <= iss_seq;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (sbc_est_valid && seq_lock) begin
              est_seq_q   <= sbc_est_seq;
              est_isi_q   <= sbc_est_isi;
              est_end_q   <= sbc_est_end;
              est_max_q   <= sbc_est_max;
              est_noisi_q <= sbc_est_noisi;
              rec_rd_en   <= 1'b1;
              mv_rd_en    <= 1'b1;
              state_q     <= ST_READ;
            end
          end

          ST_READ: begin
            max_late_q <= ($signed(est_max_q) >= $signed(est_end_q));
            state_q    <= ST_RECORD;
          end

          // Without an ISI-free position the best subblock stands in for the
          // run, its centre as the ISI end and its end as the prefix end.
          ST_RECORD: begin
            held_desc_q   <= rec_desc;
            held_w_q      <= rec_w;
            held_l_q      <= rec_l;
            held_demod_q  <= rec_demod;
            held_first_q  <= rec_first;
            held_ok_q     <= rec_valid_q[est_seq_q[1:0]] && (rec_seq == est_seq_q);
            stand_in_q    <= stand_in;
            isi_used_q    <= stand_in ? (est_max_q + rec_half) : est_isi_q;
            end_used_q    <= stand_in ? (est_max_q + rec_b) : est_end_q;
            grid_q        <= !stand_in && rec_grid;
            bound_base_q  <= {{(OFS_W-8){1'b0}}, 8'd8 << rec_ncode} + {{(OFS_W-4){1'b0}}, 4'd8} +
                             {rec_b[OFS_W-2:0], 1'b0};
            move_own_q    <= mv_rd_data;
            mv_rd_en      <= 1'b1;
            epoch_age_q   <= epoch_age;
            dec_epoch     <= epoch_seq;
            state_q       <= ST_ERROR;
          end

          // The move decision of the ISI-free state takes the prefix end
          // against the last position end at or before L, so an L that is
          // not a multiple of B/2 gets the same dead zone as any other.
          ST_ERROR: begin
            err_q        <= end_used_q - held_l_q;
            err_move_q   <= end_used_q - held_l_q + {{(OFS_W-4){1'b0}}, grid_q, 3'b000};
            bound_q      <= bound_base_q + held_l_q;
            first_step_q <= held_first_q && !step_done;
            state_q      <= ST_SPREAD;
          end

          ST_SPREAD: begin
            move_out_q    <= mv_rd_data;
            spread_raw_q  <= isi_used_q - isi_shift;
            stepped_raw_q <= isi_used_q - err_q;
            over_q        <= bound_less_err[OFS_W-1] || err_plus_bound[OFS_W-1];
            usable_q      <= step_done && !epoch_age_q[SEQ_W-1] &&
                             (epoch_age_q >= {{(SEQ_W-5){1'b0}}, m_minus1});
            fill_q        <= (epoch_age_q == {{(SEQ_W-5){1'b0}}, m_minus1});
            err_scaled_q  <= {{(X_W-OFS_W-6){err_m_w[OFS_W+5]}}, err_m_w};
            hyst_scaled_q <= {{(X_W-13){1'b0}}, hyst_m_w};
            state_q       <= ST_LIMIT;
          end

          // Correction for moves made inside the averaging span. At the fill
          // the only move inside is that of the epoch's first symbol, nonzero
          // when a new M started the epoch after the move was applied.
          ST_LIMIT: begin
            spread_q     <= spread_raw_q[OFS_W-1] ? {OFS_W{1'b0}} :
                            l_minus_raw[OFS_W-1]  ? held_l_q      : spread_raw_q;
            stepped_q    <= stepped_raw_q[OFS_W-1]   ? {OFS_W{1'b0}} :
                            l_minus_stepped[OFS_W-1] ? held_l_q      : stepped_raw_q;
            span_w_new_q <= fill_q ? move_out_x : (span_w_q + move_own_x - move_out_x);
            state_q      <= ST_SPAN;
          end

          ST_SPAN: begin
            span_d_new_q <= fill_q ? {D_W{1'b0}} :
                            (span_d_q + m_move - {{(D_W-W_W){span_w_new_q[W_W-1]}}, span_w_new_q});
            state_q      <= ST_SCALE;
          end

          ST_SCALE: begin
            x_q     <= err_scaled_q - span_d_x;
            state_q <= ST_DECIDE;
          end

          // decision, lock step and report
          ST_DECIDE: begin
            if (held_ok_q) begin
              rec_valid_q[est_seq_q[1:0]] <= 1'b0;
              win_rpt_valid  <= 1'b1;
              // A first estimate far beyond what acquisition can leave is set
              // aside once per lock, and the next data symbol is correlated as
              // a first region again.
              if (first_step_q && over_q && !skip_used_q) begin
                step_skip   <= 1'b1;
                skip_used_q <= 1'b1;
              end else if (first_step_q) begin
                step_wr     <= 1'b1;
                step_val    <= err_q;
                step_min    <= est_seq_q + {{(SEQ_W-2){1'b0}}, 2'd2};
                step_spread <= stepped_q;
                step_noisi  <= stand_in_q;
              end
              if (usable_q) begin
                dec_wr      <= 1'b1;
                dec_seq     <= est_seq_q + {{(SEQ_W-2){1'b0}}, 2'd2};
                dec_mv      <= est_noisi_q ? 2'b00 : decision;
                dec_upd     <= 1'b1;
                dec_spread  <= spread_q;
                dec_noisi   <= est_noisi_q;
                dec_err     <= err_q;
                span_w_q    <= span_w_new_q;
                span_d_q    <= span_d_new_q;
                move_last_q <= est_noisi_q ? 2'b00 : decision;
              end else begin
                move_last_q <= 2'b00;
              end
            end
            state_q <= ST_IDLE;
          end

          // flush after loss of lock
          ST_FLUSH_READ: begin
            if (flush_count_q[2]) begin
              state_q <= ST_IDLE;
            end else begin
              rec_rd_en   <= 1'b1;
              state_q     <= ST_FLUSH_WAIT;
            end
          end

          ST_FLUSH_WAIT: begin
            state_q <= ST_FLUSH_REPORT;
          end

          ST_FLUSH_REPORT: begin
            if (rec_valid_q[flush_index_q]) begin
              rec_valid_q[flush_index_q] <= 1'b0;
              win_rpt_valid  <= 1'b1;
            end
            flush_index_q <= flush_index_q + 1'b1;
            flush_count_q <= flush_count_q + 1'b1;
            state_q       <= ST_FLUSH_READ;
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
