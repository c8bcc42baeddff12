// =============================================================================
// vz_chest_est.v : item framing, estimate alignment and pilot update
// =============================================================================

`include "vz_ports.vh"

module vz_chest_est #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // frequency-domain input
  input  wire                          fft_valid,
  input  wire                          fft_sos,
  input  wire                          fft_eos,
  input  wire [`VZ_SAMPLE_W-1:0]       fft_i,
  input  wire [`VZ_SAMPLE_W-1:0]       fft_q,
  input  wire [`VZ_DESC_W-1:0]         fft_desc,
  input  wire [2:0]                    reg_ce_tf_shift,

  // symbol start towards the tracker
  output wire                          est_sos_p0,
  output wire [`VZ_DESC_W-1:0]         est_desc_p0,

  // alignment set from the tracker
  input  wire                          trk_est,
  input  wire                          trk_upd,
  input  wire [95:0]                   trk_dr,
  input  wire [95:0]                   trk_dp,
  input  wire [14:0]                   trk_db,
  input  wire [95:0]                   trk_xinit,
  input  wire                          trk_xload,
  input  wire                          trk_seed,
  input  wire [1:0]                    trk_seed_stagger,

  // item stream after the update
  output reg                           est_valid_p9,
  output reg                           est_sos_p9,
  output reg                           est_eos_p9,
  output reg  [`VZ_SC_W-1:0]           est_k_p9,
  output reg  [1:0]                    est_ant_p9,
  output reg  [`VZ_KIND_W-1:0]         est_kind_p9,
  output reg  [2:0]                    est_f_p9,
  output reg  [1:0]                    est_lg_p9,
  output reg                           est_pop_p9,
  output reg                           est_dc0_p9,
  output reg                           est_dc1_p9,
  output reg  [`VZ_SAMPLE_W-1:0]       est_ri_p9,
  output reg  [`VZ_SAMPLE_W-1:0]       est_rq_p9,

  // grid word of every grid point in the band
  output reg                           est_gw_valid,
  output reg  [NUM_ANT*32-1:0]         est_gw_data,

  // statistics tap
  output reg                           est_valid_p7,
  output reg                           est_sos_p7,
  output reg                           est_end_p7,
  output reg                           est_pre_p7,
  output reg                           est_stat_p7,
  output reg                           est_odd_p7,
  output reg                           est_dcmark_p7,
  output reg                           est_seed_p7,
  output reg                           est_lagmark_p7,
  output reg  [1:0]                    est_ant_p7,
  output reg  [`VZ_SC_W-1:0]           est_k_p7,
  output reg  [15:0]                   est_li_p7,
  output reg  [15:0]                   est_lq_p7,
  output reg  [15:0]                   est_hi_p7,
  output reg  [15:0]                   est_hq_p7
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam RAM_AW   = LOG2_NMAX - 1;
  localparam WORD_W   = NUM_ANT * 32;
  localparam ANT_LAST = NUM_ANT - 1;
  localparam SIDE_W   = 2 + SC_W + 2 + 3 + KIND_W + 9 + 64;

  // ===========================================================================
  // P0 and P1 : framing
  // ===========================================================================
  wire                   sym_pre;
  wire                   sym_train;
  wire                   sym_train_store;
  wire [1:0]             sym_stagger;
  wire [1:0]             sym_log2g;
  wire                   valid_p1;
  wire                   sos_p1;
  wire                   eos_p1;
  wire signed [SC_W-1:0] k_p1;
  wire [1:0]             ant_p1;
  wire [2:0]             offset_p1;
  wire [1:0]             phase_p1;
  wire [KIND_W-1:0]      kind_p1;
  wire                   grid_p1;
  wire                   pilot_p1;
  wire                   odd_p1;
  wire                   pop_p1;
  wire                   end_p1;
  wire                   dc0_p1;
  wire                   dc1_p1;
  wire                   k_zero_p1;
  wire [15:0]            ri_p1;
  wire [15:0]            rq_p1;
  wire [15:0]            ls_i_p1;
  wire [15:0]            ls_q_p1;

  vz_chest_frame #(
    .NUM_ANT         (NUM_ANT)
  ) u_frame (
    .clk             (clk),
    .rst_n           (rst_n),
    .fft_valid       (fft_valid),
    .fft_sos         (fft_sos),
    .fft_eos         (fft_eos),
    .fft_i           (fft_i),
    .fft_q           (fft_q),
    .fft_desc        (fft_desc),
    .est_sos_p0      (est_sos_p0),
    .est_desc_p0     (est_desc_p0),
    .sym_pre         (sym_pre),
    .sym_train       (sym_train),
    .sym_train_store (sym_train_store),
    .sym_stagger     (sym_stagger),
    .sym_log2g       (sym_log2g),
    .valid_p1        (valid_p1),
    .sos_p1          (sos_p1),
    .eos_p1          (eos_p1),
    .k_p1            (k_p1),
    .ant_p1          (ant_p1),
    .offset_p1       (offset_p1),
    .phase_p1        (phase_p1),
    .kind_p1         (kind_p1),
    .grid_p1         (grid_p1),
    .pilot_p1        (pilot_p1),
    .odd_p1          (odd_p1),
    .pop_p1          (pop_p1),
    .end_p1          (end_p1),
    .dc0_p1          (dc0_p1),
    .dc1_p1          (dc1_p1),
    .k_zero_p1       (k_zero_p1),
    .ri_p1           (ri_p1),
    .rq_p1           (rq_p1),
    .ls_i_p1         (ls_i_p1),
    .ls_q_p1         (ls_q_p1)
  );

  // ===========================================================================
  // P2 to P7 : stored value aligned to this symbol
  // ===========================================================================
  // A preamble reads the pilots a tracking-only symbol left at the grid
  // points of that symbol's stagger phase
  wire              seed_p1 = sym_pre & trk_seed & grid_p1 & ~k_zero_p1
                              & (phase_p1 == trk_seed_stagger);
  wire [15:0]       aligned_i_p7;
  wire [15:0]       aligned_q_p7;
  wire              word_wr;
  wire [WORD_W-1:0] word_next;
  // the bits above the RAM address are the sign of a grid index and not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SC_W-1:0] word_grid;
  /* verilator lint_on UNUSEDSIGNAL */

  vz_chest_align #(
    .NUM_ANT      (NUM_ANT),
    .LOG2_NMAX    (LOG2_NMAX)
  ) u_align (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_p1     (valid_p1),
    .k_p1         (k_p1),
    .ant_p1       (ant_p1),
    .phase_p1     (phase_p1),
    .grid_p1      (grid_p1),
    .k_zero_p1    (k_zero_p1),
    .seed_p1      (seed_p1),
    .sym_pre      (sym_pre),
    .sym_log2g    (sym_log2g),
    .trk_est      (trk_est),
    .trk_dr       (trk_dr),
    .trk_dp       (trk_dp),
    .trk_db       (trk_db),
    .trk_xinit    (trk_xinit),
    .trk_xload    (trk_xload),
    .word_wr      (word_wr),
    .word_addr    (word_grid[RAM_AW-1:0]),
    .word_data    (word_next),
    .aligned_i_p7 (aligned_i_p7),
    .aligned_q_p7 (aligned_q_p7)
  );

  // ===========================================================================
  // Sideband from P1 to P8
  // ===========================================================================
  reg  [6:0]             valid_pipe;
  reg  [SIDE_W-1:0]      side [2:8];
  wire [SIDE_W-1:0]      side_p1 = {sos_p1, eos_p1, k_p1, ant_p1, offset_p1, kind_p1,
                                    grid_p1, pilot_p1, odd_p1, pop_p1, dc0_p1, dc1_p1,
                                    k_zero_p1, end_p1, seed_p1, ri_p1, rq_p1, ls_i_p1, ls_q_p1};
  integer                st;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= 7'd0;
    else valid_pipe <= {valid_pipe[5:0], valid_p1};
  end

  always @(posedge clk) begin
    side[2] <= side_p1;
    for (st = 3; st <= 8; st = st + 1) side[st] <= side[st-1];
  end

  // ===========================================================================
  // P7 : statistics tap
  // ===========================================================================
  // the tap uses only part of the sideband
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   sos_p7;
  wire                   eos_p7;
  wire signed [SC_W-1:0] k_p7;
  wire [1:0]             ant_p7;
  wire [2:0]             offset_p7;
  wire [KIND_W-1:0]      kind_p7;
  wire                   grid_p7;
  wire                   pilot_p7;
  wire                   odd_p7;
  wire                   pop_p7;
  wire                   dc0_p7;
  wire                   dc1_p7;
  wire                   k_zero_p7;
  wire                   end_p7;
  wire                   seed_p7;
  wire [15:0]            ri_p7;
  wire [15:0]            rq_p7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0]            ls_i_p7;
  wire [15:0]            ls_q_p7;

  assign {sos_p7, eos_p7, k_p7, ant_p7, offset_p7, kind_p7, grid_p7, pilot_p7, odd_p7,
          pop_p7, dc0_p7, dc1_p7, k_zero_p7, end_p7, seed_p7, ri_p7, rq_p7, ls_i_p7,
          ls_q_p7} = side[7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_valid_p7 <= 1'b0;
    else est_valid_p7 <= valid_pipe[4];
  end

  always @(*) begin
    est_sos_p7     = sos_p7;
    est_end_p7     = end_p7;
    est_pre_p7     = sym_pre;
    est_stat_p7    = (pilot_p7 | (kind_p7 == KIND_PRE)) & trk_upd;
    est_odd_p7     = odd_p7 & trk_upd;
    est_dcmark_p7  = k_zero_p7 & (ant_p7 == 2'd0) & (sym_pre | (sym_stagger == 2'd0));
    est_seed_p7    = seed_p7;
    // the lag buffer skips subcarrier 0 where its grid phase is the pilot phase
    est_lagmark_p7 = k_zero_p7 & (ant_p7 == 2'd0)
                     & (sym_pre ? (trk_seed & (trk_seed_stagger == 2'd0)) : (sym_stagger == 2'd0));
    est_ant_p7     = ant_p7;
    est_k_p7       = k_p7;
    est_li_p7      = ls_i_p7;
    est_lq_p7      = ls_q_p7;
    est_hi_p7      = aligned_i_p7;
    est_hq_p7      = aligned_q_p7;
  end

  // ===========================================================================
  // P8 : time-filter increment
  // ===========================================================================
  wire signed [16:0] err_i   = $signed({ls_i_p7[15], ls_i_p7}) - $signed({aligned_i_p7[15], aligned_i_p7});
  wire signed [16:0] err_q   = $signed({ls_q_p7[15], ls_q_p7}) - $signed({aligned_q_p7[15], aligned_q_p7});
  wire signed [16:0] tf_half = (reg_ce_tf_shift == 3'd0) ? 17'sd0
                               : $signed(17'd1 << (reg_ce_tf_shift - 3'd1));

  reg  signed [17:0] increment_i_p8;
  reg  signed [17:0] increment_q_p8;
  reg  [15:0]        aligned_i_p8;
  reg  [15:0]        aligned_q_p8;

  always @(posedge clk) begin
    increment_i_p8 <= ($signed({err_i[16], err_i}) + $signed({tf_half[16], tf_half})) >>> reg_ce_tf_shift;
    increment_q_p8 <= ($signed({err_q[16], err_q}) + $signed({tf_half[16], tf_half})) >>> reg_ce_tf_shift;
    aligned_i_p8   <= aligned_i_p7;
    aligned_q_p8   <= aligned_q_p7;
  end

  // ===========================================================================
  // P9 : grid value and item out
  // ===========================================================================
  wire                   valid_p8 = valid_pipe[6];
  wire                   sos_p8;
  wire                   eos_p8;
  wire signed [SC_W-1:0] k_p8;
  wire [1:0]             ant_p8;
  wire [2:0]             offset_p8;
  wire [KIND_W-1:0]      kind_p8;
  wire                   grid_p8;
  wire                   pilot_p8;
  wire                   pop_p8;
  wire                   dc0_p8;
  wire                   dc1_p8;
  wire                   k_zero_p8;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   odd_p8;
  wire                   end_p8;
  wire                   seed_p8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0]            ri_p8;
  wire [15:0]            rq_p8;
  wire [15:0]            ls_i_p8;
  wire [15:0]            ls_q_p8;

  assign {sos_p8, eos_p8, k_p8, ant_p8, offset_p8, kind_p8, grid_p8, pilot_p8, odd_p8,
          pop_p8, dc0_p8, dc1_p8, k_zero_p8, end_p8, seed_p8, ri_p8, rq_p8, ls_i_p8,
          ls_q_p8} = side[8];

  function [15:0] sat16;
    input signed [35:0] x;
    begin
      if (x > 36'sd32767) sat16 = 16'h7FFF;
      else if (x < -36'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  wire signed [35:0] sum_i   = $signed({{20{aligned_i_p8[15]}}, aligned_i_p8})
                               + $signed({{18{increment_i_p8[17]}}, increment_i_p8});
  wire signed [35:0] sum_q   = $signed({{20{aligned_q_p8[15]}}, aligned_q_p8})
                               + $signed({{18{increment_q_p8[17]}}, increment_q_p8});
  wire [15:0]        update_i = sat16(sum_i);
  wire [15:0]        update_q = sat16(sum_q);
  reg  [15:0]        grid_i;
  reg  [15:0]        grid_q;

  always @(*) begin
    if (sym_train) begin
      grid_i = ls_i_p8;
      grid_q = ls_q_p8;
    end else if (!trk_est) begin
      grid_i = 16'd0;
      grid_q = 16'd0;
    end else if (sym_pre) begin
      grid_i = ls_i_p8;
      grid_q = ls_q_p8;
    end else if (pilot_p8) begin
      grid_i = update_i;
      grid_q = update_q;
    end else begin
      grid_i = aligned_i_p8;
      grid_q = aligned_q_p8;
    end
  end

  // the oldest word slot shifts out unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [WORD_W-1:0] word_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              word_done = valid_p8 & grid_p8 & (ant_p8 == ANT_LAST[1:0]);

  assign word_next = {grid_q, grid_i, word_shift[WORD_W-1:32]};
  assign word_grid = k_p8 >>> sym_log2g;
  assign word_wr   = word_done & ~k_zero_p8
                     & ((trk_est & (sym_pre | (pilot_p8 & trk_upd))) | (sym_train_store & pilot_p8));

  always @(posedge clk) begin
    if (valid_p8 & grid_p8) word_shift <= word_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_gw_valid <= 1'b0;
    else est_gw_valid <= word_done & ~sym_train;
  end

  always @(posedge clk) begin
    if (word_done) est_gw_data <= word_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_valid_p9 <= 1'b0;
    else est_valid_p9 <= valid_p8 & ~sym_train;
  end

  always @(posedge clk) begin
    est_sos_p9  <= sos_p8;
    est_eos_p9  <= eos_p8;
    est_k_p9    <= k_p8;
    est_ant_p9  <= ant_p8;
    est_f_p9    <= offset_p8;
    est_kind_p9 <= kind_p8;
    est_lg_p9   <= sym_log2g;
    est_pop_p9  <= pop_p8;
    est_dc0_p9  <= dc0_p8;
    est_dc1_p9  <= dc1_p8;
    est_ri_p9   <= ri_p8;
    est_rq_p9   <= rq_p8;
  end

endmodule
