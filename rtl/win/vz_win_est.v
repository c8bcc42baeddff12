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
  output reg  [`VZ_SEQ_W-1:0]        dec_epoch,
  output reg                         step_wr,
  output reg  [`VZ_OFFSET_W-1:0]     step_val,
  output reg  [`VZ_SEQ_W-1:0]        step_min,
  output reg  [`VZ_OFFSET_W-1:0]     step_spread,
  output reg                         retry,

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

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_E1   = 4'd1;
  localparam [3:0] ST_E2   = 4'd2;
  localparam [3:0] ST_E3   = 4'd3;
  localparam [3:0] ST_E4   = 4'd4;
  localparam [3:0] ST_E5   = 4'd5;
  localparam [3:0] ST_E6   = 4'd6;
  localparam [3:0] ST_E7   = 4'd7;
  localparam [3:0] ST_E8   = 4'd8;
  localparam [3:0] ST_F0   = 4'd9;
  localparam [3:0] ST_F1   = 4'd10;
  localparam [3:0] ST_F2   = 4'd11;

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
    .wr_en   (iss_valid),
    .wr_addr (iss_seq[4:0]),
    .wr_data (iss_mv),
    .rd_en   (mv_rd_en),
    .rd_addr (mv_rd_addr),
    .rd_data (mv_rd_data)
  );

  wire [DESC_W-1:0] rec_desc  = rec_rd_data[DESC_W-1:0];
  wire [OFS_W-1:0]  rec_w     = rec_rd_data[DESC_W +: OFS_W];
  wire              rec_demod = rec_rd_data[DESC_W + OFS_W];
  wire              rec_first = rec_rd_data[DESC_W + OFS_W + 1];
  wire [SEQ_W-1:0]  rec_seq   = rec_desc[DESC_SEQ_LSB +: SEQ_W];
  wire [OFS_W-1:0]  rec_l     = {{(OFS_W-LCODE_W-3){1'b0}}, rec_desc[DESC_L_LSB +: LCODE_W], 3'b000};

  // ===========================================================================
  // Evaluation registers
  // ===========================================================================
  reg  [3:0]         state_q;
  reg                lock_q;
  reg  [SEQ_W-1:0]   e_seq_q;
  reg  [OFS_W-1:0]   e_isi_q;
  reg  [OFS_W-1:0]   e_end_q;
  reg                e_noisi_q;
  reg  [DESC_W-1:0]  r_desc_q;
  reg  [OFS_W-1:0]   r_w_q;
  reg  [OFS_W-1:0]   r_l_q;
  reg                r_demod_q;
  reg                r_first_q;
  reg                r_ok_q;
  reg  [1:0]         mv_s_q;
  reg  [1:0]         mv_old_q;
  reg  [OFS_W-1:0]   err_q;
  reg  [OFS_W-1:0]   isi_end_q;
  reg  [OFS_W-1:0]   spread_q;
  reg  [SEQ_W-1:0]   u_q;
  reg                usable_q;
  reg                fill_q;
  reg                first_case_q;
  reg  [X_W-1:0]     me_q;
  reg  [X_W-1:0]     mh_q;
  reg  [W_W-1:0]     w_sum_q;
  reg  [W_W-1:0]     w_new_q;
  reg  [D_W-1:0]     d_sum_q;
  reg  [D_W-1:0]     d_new_q;
  reg  [X_W-1:0]     x_q;
  reg  [1:0]         mv_last_q;
  reg  [2:0]         flush_cnt_q;
  reg  [1:0]         flush_idx_q;
  reg  [1:0]         last_iss_q;
  reg                cancel_valid_q;
  reg  [SEQ_W-1:0]   cancel_seq_q;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================
  wire [4:0]       m_minus1  = epoch_m - 1'b1;
  wire [W_W-1:0]   mv_s_ext  = {{(W_W-1){mv_s_q[1]}}, mv_s_q[0]};
  wire [W_W-1:0]   mv_o_ext  = {{(W_W-1){mv_old_q[1]}}, mv_old_q[0]};
  wire [D_W-1:0]   m_mv_last = (mv_last_q == 2'b01) ? {{(D_W-5){1'b0}}, epoch_m} :
                               (mv_last_q == 2'b11) ? (~{{(D_W-5){1'b0}}, epoch_m} + 1'b1) :
                               {D_W{1'b0}};
  wire signed [OFS_W+5:0] me_w = $signed(err_q) * $signed({1'b0, epoch_m});
  wire        [12:0]      mh_w = reg_win_hyst * epoch_m;
  wire [X_W-1:0]   d_ext     = {{(X_W-D_W){d_new_q[D_W-1]}}, d_new_q};
  wire [X_W-1:0]   x_plus_h  = x_q + mh_q;
  wire [X_W-1:0]   h_minus_x = mh_q - x_q;
  wire             move_up   = h_minus_x[X_W-1];
  wire             move_down = x_plus_h[X_W-1];
  wire [1:0]       decision  = move_up ? 2'b01 : (move_down ? 2'b11 : 2'b00);

  // the rings are indexed by the low sequence bits
  wire             unused_ok = &{1'b0, iss_seq[SEQ_W-1:5]};
  wire [SEQ_W-1:0] u_w       = e_seq_q - epoch_seq;

  // ===========================================================================
  // State machine
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      lock_q         <= 1'b0;
      rec_valid_q    <= 4'b0000;
      rec_rd_en      <= 1'b0;
      rec_rd_addr    <= 2'd0;
      mv_rd_en       <= 1'b0;
      mv_rd_addr     <= 5'd0;
      e_seq_q        <= {SEQ_W{1'b0}};
      e_isi_q        <= {OFS_W{1'b0}};
      e_end_q        <= {OFS_W{1'b0}};
      e_noisi_q      <= 1'b0;
      r_desc_q       <= {DESC_W{1'b0}};
      r_w_q          <= {OFS_W{1'b0}};
      r_l_q          <= {OFS_W{1'b0}};
      r_demod_q      <= 1'b0;
      r_first_q      <= 1'b0;
      r_ok_q         <= 1'b0;
      mv_s_q         <= 2'b00;
      mv_old_q       <= 2'b00;
      err_q          <= {OFS_W{1'b0}};
      isi_end_q      <= {OFS_W{1'b0}};
      spread_q       <= {OFS_W{1'b0}};
      u_q            <= {SEQ_W{1'b0}};
      usable_q       <= 1'b0;
      fill_q         <= 1'b0;
      first_case_q   <= 1'b0;
      me_q           <= {X_W{1'b0}};
      mh_q           <= {X_W{1'b0}};
      w_sum_q        <= {W_W{1'b0}};
      w_new_q        <= {W_W{1'b0}};
      d_sum_q        <= {D_W{1'b0}};
      d_new_q        <= {D_W{1'b0}};
      x_q            <= {X_W{1'b0}};
      mv_last_q      <= 2'b00;
      flush_cnt_q    <= 3'd0;
      flush_idx_q    <= 2'd0;
      last_iss_q     <= 2'd0;
      cancel_valid_q <= 1'b0;
      cancel_seq_q   <= {SEQ_W{1'b0}};
      dec_wr         <= 1'b0;
      dec_seq        <= {SEQ_W{1'b0}};
      dec_mv         <= 2'b00;
      dec_upd        <= 1'b0;
      dec_spread     <= {OFS_W{1'b0}};
      dec_noisi      <= 1'b0;
      dec_epoch      <= {SEQ_W{1'b0}};
      step_wr        <= 1'b0;
      step_val       <= {OFS_W{1'b0}};
      step_min       <= {SEQ_W{1'b0}};
      step_spread    <= {OFS_W{1'b0}};
      retry          <= 1'b0;
      win_rpt_valid  <= 1'b0;
      win_rpt_desc   <= {DESC_W{1'b0}};
      win_rpt_timing <= {OFS_W{1'b0}};
      win_rpt_spread <= {OFS_W{1'b0}};
      win_rpt_demod  <= 1'b0;
    end else begin
      lock_q        <= seq_lock;
      rec_rd_en     <= 1'b0;
      mv_rd_en      <= 1'b0;
      dec_wr        <= 1'b0;
      step_wr       <= 1'b0;
      retry         <= 1'b0;
      win_rpt_valid <= 1'b0;

      if (iss_valid) begin
        rec_valid_q[iss_seq[1:0]] <= 1'b1;
        last_iss_q                <= iss_seq[1:0];
      end

      // Loss of lock closes every open record with an aborted report. The
      // window not yet started never reaches the FFT, so it reports no SNR.
      if (lock_q && !seq_lock) begin
        // oldest record first, so that reports stay in sequence order
        state_q        <= ST_F0;
        flush_cnt_q    <= 3'd0;
        flush_idx_q    <= last_iss_q + 1'b1;
        cancel_valid_q <= fwd_pend_valid;
        cancel_seq_q   <= fwd_pend_seq;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (sbc_est_valid && seq_lock) begin
              e_seq_q     <= sbc_est_seq;
              e_isi_q     <= sbc_est_isi;
              e_end_q     <= sbc_est_end;
              e_noisi_q   <= sbc_est_noisi;
              rec_rd_en   <= 1'b1;
              rec_rd_addr <= sbc_est_seq[1:0];
              mv_rd_en    <= 1'b1;
              mv_rd_addr  <= sbc_est_seq[4:0];
              state_q     <= ST_E1;
            end
          end

          ST_E1: begin
            state_q <= ST_E2;
          end

          // record, own move and the move leaving the average
          ST_E2: begin
            r_desc_q   <= rec_desc;
            r_w_q      <= rec_w;
            r_l_q      <= rec_l;
            r_demod_q  <= rec_demod;
            r_first_q  <= rec_first;
            r_ok_q     <= rec_valid_q[e_seq_q[1:0]] && (rec_seq == e_seq_q);
            mv_s_q     <= mv_rd_data;
            mv_rd_en   <= 1'b1;
            mv_rd_addr <= (u_w == {{(SEQ_W-5){1'b0}}, m_minus1}) ? epoch_seq[4:0] :
                          (e_seq_q[4:0] - epoch_m);
            err_q      <= e_end_q - rec_l;
            isi_end_q  <= e_isi_q - e_end_q;
            u_q        <= u_w;
            dec_epoch  <= epoch_seq;
            state_q    <= ST_E3;
          end

          ST_E3: begin
            state_q <= ST_E4;
          end

          ST_E4: begin
            mv_old_q     <= mv_rd_data;
            spread_q     <= isi_end_q + r_l_q;
            usable_q     <= step_done && !u_q[SEQ_W-1] && (u_q >= {{(SEQ_W-5){1'b0}}, m_minus1});
            fill_q       <= (u_q == {{(SEQ_W-5){1'b0}}, m_minus1});
            first_case_q <= r_first_q && !step_done;
            me_q         <= {{(X_W-OFS_W-6){me_w[OFS_W+5]}}, me_w};
            mh_q         <= {{(X_W-13){1'b0}}, mh_w};
            state_q      <= ST_E5;
          end

          // Correction for moves made inside the averaging span. At the fill
          // the only move inside is that of the epoch's first symbol, nonzero
          // when a new M started the epoch after the move was applied.
          ST_E5: begin
            w_new_q <= fill_q ? mv_o_ext : (w_sum_q + mv_s_ext - mv_o_ext);
            state_q <= ST_E6;
          end

          ST_E6: begin
            d_new_q <= fill_q ? {D_W{1'b0}} :
                       (d_sum_q + m_mv_last - {{(D_W-W_W){w_new_q[W_W-1]}}, w_new_q});
            state_q <= ST_E7;
          end

          ST_E7: begin
            x_q     <= me_q - d_ext;
            state_q <= ST_E8;
          end

          // decision, lock step and report
          ST_E8: begin
            if (r_ok_q) begin
              rec_valid_q[e_seq_q[1:0]] <= 1'b0;
              win_rpt_valid  <= 1'b1;
              win_rpt_desc   <= r_desc_q | ({{(DESC_W-1){1'b0}}, e_noisi_q} << (DESC_FLAG_LSB + FLAG_NOISI));
              win_rpt_timing <= r_w_q;
              win_rpt_spread <= e_noisi_q ? r_l_q : spread_q;
              win_rpt_demod  <= r_demod_q;
              if (first_case_q) begin
                step_min <= e_seq_q + {{(SEQ_W-2){1'b0}}, 2'd2};
                if (e_noisi_q) begin
                  retry <= 1'b1;
                end else begin
                  step_wr     <= 1'b1;
                  step_val    <= err_q;
                  step_spread <= spread_q;
                end
              end
              if (usable_q) begin
                dec_wr     <= 1'b1;
                dec_seq    <= e_seq_q + {{(SEQ_W-2){1'b0}}, 2'd2};
                dec_mv     <= e_noisi_q ? 2'b00 : decision;
                dec_upd    <= 1'b1;
                dec_spread <= spread_q;
                dec_noisi  <= e_noisi_q;
                w_sum_q    <= w_new_q;
                d_sum_q    <= d_new_q;
                mv_last_q  <= e_noisi_q ? 2'b00 : decision;
              end else begin
                mv_last_q  <= 2'b00;
              end
            end
            state_q <= ST_IDLE;
          end

          // flush after loss of lock
          ST_F0: begin
            if (flush_cnt_q[2]) begin
              state_q <= ST_IDLE;
            end else begin
              rec_rd_en   <= 1'b1;
              rec_rd_addr <= flush_idx_q;
              state_q     <= ST_F1;
            end
          end

          ST_F1: begin
            state_q <= ST_F2;
          end

          ST_F2: begin
            if (rec_valid_q[flush_idx_q]) begin
              rec_valid_q[flush_idx_q] <= 1'b0;
              win_rpt_valid  <= 1'b1;
              win_rpt_desc   <= rec_desc | ({{(DESC_W-1){1'b0}}, 1'b1} << (DESC_FLAG_LSB + FLAG_ABORT));
              win_rpt_timing <= rec_w;
              win_rpt_spread <= {OFS_W{1'b0}};
              win_rpt_demod  <= rec_demod && !(cancel_valid_q && cancel_seq_q == rec_seq);
            end
            flush_idx_q <= flush_idx_q + 1'b1;
            flush_cnt_q <= flush_cnt_q + 1'b1;
            state_q     <= ST_F0;
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
