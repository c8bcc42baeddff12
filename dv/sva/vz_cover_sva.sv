// =============================================================================
// vz_cover_sva.sv : cover points of the test plan
// =============================================================================

`include "vz_ports.vh"

module vz_cover_sva (
  input wire                      clk,
  input wire                      rst_n,

  input wire                      rgn_valid,
  // only the configuration, symbol, move and flag fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`VZ_DESC_W-1:0]     rgn_desc,
  input wire                      win_sos,
  input wire                      win_beat,
  input wire [`VZ_DESC_W-1:0]     win_desc,
  input wire                      rpt_valid,
  input wire [`VZ_DESC_W-1:0]     rpt_desc,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [`VZ_OFFSET_W-1:0]   rpt_spread,
  input wire                      rpt_demod,
  input wire                      lock_lost,
  input wire                      ob_drop,
  input wire                      srst_req,
  input wire                      sb_beat,
  input wire                      sb_last
);

  // The shared include files define far more than the checker reads.
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  `include "vz_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Region configuration
  // ---------------------------------------------------------------------------
  wire [NCODE_W-1:0] rgn_n = rgn_desc[DESC_N_LSB +: NCODE_W];
  wire [LCODE_W-1:0] rgn_l = rgn_desc[DESC_L_LSB +: LCODE_W];
  wire [BCODE_W-1:0] rgn_b = rgn_desc[DESC_B_LSB +: BCODE_W];
  wire [DCODE_W-1:0] rgn_d = rgn_desc[DESC_D_LSB +: DCODE_W];
  wire [MCODE_W-1:0] rgn_m = rgn_desc[DESC_M_LSB +: MCODE_W];

  reg                have_rgn;
  reg  [NCODE_W-1:0] last_n;
  reg  [LCODE_W-1:0] last_l;
  reg  [BCODE_W-1:0] last_b;
  reg  [DCODE_W-1:0] last_d;
  reg  [MCODE_W-1:0] last_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_rgn <= 1'b0;
    end else if (rgn_valid) begin
      have_rgn <= 1'b1;
      last_n   <= rgn_n;
      last_l   <= rgn_l;
      last_b   <= rgn_b;
      last_d   <= rgn_d;
      last_m   <= rgn_m;
    end
  end

  // The configuration only changes at a frame boundary, so successive
  // regions that differ mark one.
  wire next_rgn  = rgn_valid && have_rgn;
  wire n_changed = next_rgn && (rgn_n != last_n);
  wire l_changed = next_rgn && (rgn_l != last_l);
  wire b_changed = next_rgn && (rgn_b != last_b);
  wire d_changed = next_rgn && (rgn_d != last_d);
  wire m_changed = next_rgn && (rgn_m != last_m);

  // ---------------------------------------------------------------------------
  // Window moves
  // ---------------------------------------------------------------------------
  // Pilots stagger over three data symbols, phase (j - 1) mod 3. A move at a
  // symbol of phase 1 or 2 lands between stored pilots of one span.
  wire [SYMIDX_W-1:0]    win_sym   = win_desc[DESC_SYM_LSB +: SYMIDX_W];
  wire [DESC_MOVE_W-1:0] win_move  = win_desc[DESC_MOVE_LSB +: DESC_MOVE_W];
  wire                   win_phase = (win_sym != 0) && (((win_sym - 1) % 3) != 0);

  // ---------------------------------------------------------------------------
  // Lock and abort flags
  // ---------------------------------------------------------------------------
  // The first region after lock is never windowed and FLAG_ABORT rises
  // partway through a window, so neither flag is sampled at win_sos.
  wire [DESC_FLAG_W-1:0] rgn_flags = rgn_desc[DESC_FLAG_LSB +: DESC_FLAG_W];
  wire [DESC_FLAG_W-1:0] win_flags = win_desc[DESC_FLAG_LSB +: DESC_FLAG_W];

  // ---------------------------------------------------------------------------
  // Delay spread of the report
  // ---------------------------------------------------------------------------
  wire [DESC_FLAG_W-1:0] rpt_flags   = rpt_desc[DESC_FLAG_LSB +: DESC_FLAG_W];
  wire [LCODE_W-1:0]     rpt_l       = rpt_desc[DESC_L_LSB +: LCODE_W];
  wire [BCODE_W-1:0]     rpt_b       = rpt_desc[DESC_B_LSB +: BCODE_W];
  wire [`VZ_OFFSET_W-1:0] rpt_b_mask = (`VZ_OFFSET_W'd8 << rpt_b) - `VZ_OFFSET_W'd1;
  wire [`VZ_OFFSET_W-1:0] rpt_l_samples = {{(`VZ_OFFSET_W - LCODE_W - 3){1'b0}}, rpt_l, 3'b000};
  wire rpt_measured = rpt_valid && rpt_demod
                      && !rpt_flags[FLAG_NOISI] && !rpt_flags[FLAG_ABORT];

  // ---------------------------------------------------------------------------
  // Soft-bit packet open
  // ---------------------------------------------------------------------------
  reg sb_open;
  reg srst_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_open   <= 1'b0;
      srst_last <= 1'b0;
    end else begin
      srst_last <= srst_req;
      if (sb_beat) begin
        sb_open <= !sb_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_n_256:        cover property (@(posedge clk) rgn_valid && rgn_n == NCODE_256);
  c_n_512:        cover property (@(posedge clk) rgn_valid && rgn_n == NCODE_512);
  c_n_1024:       cover property (@(posedge clk) rgn_valid && rgn_n == NCODE_1K);
  c_n_2048:       cover property (@(posedge clk) rgn_valid && rgn_n == NCODE_2K);
  c_n_4096:       cover property (@(posedge clk) rgn_valid && rgn_n == NCODE_4K);
  c_b_8:          cover property (@(posedge clk) rgn_valid && rgn_b == BCODE_8);
  c_b_16:         cover property (@(posedge clk) rgn_valid && rgn_b == BCODE_16);
  c_b_32:         cover property (@(posedge clk) rgn_valid && rgn_b == BCODE_32);
  c_d_6:          cover property (@(posedge clk) rgn_valid && rgn_d == DCODE_6);
  c_d_12:         cover property (@(posedge clk) rgn_valid && rgn_d == DCODE_12);
  c_d_24:         cover property (@(posedge clk) rgn_valid && rgn_d == DCODE_24);
  c_m_qpsk:       cover property (@(posedge clk) rgn_valid && rgn_m == MCODE_QPSK);
  c_m_16qam:      cover property (@(posedge clk) rgn_valid && rgn_m == MCODE_16Q);
  c_m_64qam:      cover property (@(posedge clk) rgn_valid && rgn_m == MCODE_64Q);
  c_m_256qam:     cover property (@(posedge clk) rgn_valid && rgn_m == MCODE_256Q);
  c_m_1024qam:    cover property (@(posedge clk) rgn_valid && rgn_m == MCODE_1KQ);
  c_change_n:     cover property (@(posedge clk) n_changed);
  c_change_l:     cover property (@(posedge clk) l_changed);
  c_change_b:     cover property (@(posedge clk) b_changed);
  c_change_d:     cover property (@(posedge clk) d_changed);
  c_change_m:     cover property (@(posedge clk) m_changed);
  c_change_n_l:   cover property (@(posedge clk) n_changed && l_changed);
  c_ob_drop:      cover property (@(posedge clk) ob_drop);
  c_srst_packet:  cover property (@(posedge clk) srst_req && !srst_last && sb_open);
  c_lock_lost:    cover property (@(posedge clk) lock_lost);
  c_move_span:    cover property (@(posedge clk) win_sos && win_phase && (win_move != 0));
  c_lock_first:   cover property (@(posedge clk) rgn_valid && rgn_flags[FLAG_LOCK_FIRST]);
  c_abort:        cover property (@(posedge clk) win_beat && win_flags[FLAG_ABORT]);
  c_spread_off_b: cover property (@(posedge clk) rpt_measured && ((rpt_spread & rpt_b_mask) != 0));
  c_spread_eq_l:  cover property (@(posedge clk) rpt_measured && (rpt_spread == rpt_l_samples));

endmodule

bind vz_ofdmrx vz_cover_sva u_vz_cover_sva (
  .clk        (clk),
  .rst_n      (rst_n),
  .rgn_valid  (win_rgn_valid),
  .rgn_desc   (win_rgn_desc),
  .win_sos    (win_push && win_valid && win_sos),
  .win_beat   (win_push && win_valid),
  .win_desc   (win_desc),
  .rpt_valid  (win_rpt_valid),
  .rpt_desc   (win_rpt_desc),
  .rpt_spread (win_rpt_spread),
  .rpt_demod  (win_rpt_demod),
  .lock_lost  (seq_lock_lost),
  .ob_drop    (ob_drop),
  .srst_req   (reg_srst_req),
  .sb_beat    (sb_tvalid && sb_tready),
  .sb_last    (sb_tlast)
);
