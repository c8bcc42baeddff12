// =============================================================================
// vz_chest_seed.v : rate seeds from tracking-only symbols
// =============================================================================

`include "vz_ports.vh"

module vz_chest_seed (
  input  wire                     clk,
  input  wire                     rst_n,

  // symbol start
  input  wire                     est_sos_p0,
  // only the sequence, symbol, size, flag and exponent fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`VZ_DESC_W-1:0]    est_desc_p0,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [1:0]               sos_stagger,
  input  wire [31:0]              sos_move,

  // symbol kind and seed of the current preamble
  output reg                      sym_train,
  output reg                      seed,
  output reg  [1:0]               seed_stagger,
  output reg  [31:0]              seed_moves,
  output reg  [5:0]               seed_bexp,

  // finisher steps
  input  wire                     fin_busy,
  input  wire [5:0]               fin_step,

  // slope error and seed sums of the preamble
  input  wire [31:0]              e_r,
  input  wire [47:0]              sts_z0_re,
  input  wire [47:0]              sts_z0_im,
  input  wire [39:0]              sts_z1_re,
  input  wire [39:0]              sts_z1_im,

  // slope-free seed vector through the shared CORDIC
  output wire                     seed_load,
  output wire [23:0]              seed_x,
  output wire [23:0]              seed_y,
  input  wire [23:0]              ang_seed,

  // rate seeds
  output reg  [31:0]              seed_rate,
  output reg                      seed_kept,
  output wire [31:0]              phase_rate
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
  wire [SEQ_W-1:0]       d_seq   = est_desc_p0[DESC_SEQ_LSB+:SEQ_W];
  wire [NCODE_W-1:0]     d_ncode = est_desc_p0[DESC_N_LSB+:NCODE_W];
  wire [DCODE_W-1:0]     d_dcode = est_desc_p0[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0]    d_sym   = est_desc_p0[DESC_SYM_LSB+:SYMIDX_W];
  wire [KDATA_W-1:0]     d_kdata = est_desc_p0[DESC_K_LSB+:KDATA_W];
  wire [DESC_BEXP_W-1:0] d_bexp  = est_desc_p0[DESC_BEXP_LSB+:DESC_BEXP_W];
  wire                   d_abort = est_desc_p0[DESC_FLAG_LSB+FLAG_ABORT];
  wire                   d_train = est_desc_p0[DESC_FLAG_LSB+FLAG_TRAIN];
  wire                   d_pre   = (d_sym == {SYMIDX_W{1'b0}});

  // Symbols to the next preamble, K + 1 - j. Only 1, 2 and 4 divide by a
  // shift, so another distance records nothing.
  wire [SYMIDX_W-1:0]    distance       = d_kdata + 8'd1 - d_sym;
  wire                   distance_ok    = (distance == 8'd1) | (distance == 8'd2)
                                          | (distance == 8'd4);
  wire [1:0]             distance_shift = distance[2] ? 2'd2 : (distance[1] ? 2'd1 : 2'd0);
  wire [SEQ_W-1:0]       seq_target     = d_seq + {{(SEQ_W-3){1'b0}}, distance[2:0]};

  // ===========================================================================
  // Record of the last tracking-only symbol
  // ===========================================================================
  reg                    train_valid;
  reg  [1:0]             train_stagger;
  reg  [NCODE_W-1:0]     train_ncode;
  reg  [DCODE_W-1:0]     train_dcode;
  reg  [5:0]             train_bexp;
  reg  [1:0]             train_shift;
  reg  [31:0]            train_moves;
  reg  [SEQ_W-1:0]       train_target;
  reg  [SEQ_W-1:0]       train_expect;
  reg  [1:0]             seed_shift;

  wire                   seq_next = (d_seq == train_expect);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_train     <= 1'b0;
      seed          <= 1'b0;
      seed_stagger  <= 2'd0;
      seed_moves    <= 32'd0;
      seed_bexp     <= 6'd0;
      seed_shift    <= 2'd0;
      train_valid   <= 1'b0;
      train_stagger <= 2'd0;
      train_ncode   <= {NCODE_W{1'b0}};
      train_dcode   <= {DCODE_W{1'b0}};
      train_bexp    <= 6'd0;
      train_shift   <= 2'd0;
      train_moves   <= 32'd0;
      train_target  <= {SEQ_W{1'b0}};
      train_expect  <= {SEQ_W{1'b0}};
    end else if (est_sos_p0) begin
      sym_train <= d_train & ~d_pre;
      seed      <= 1'b0;
      // A symbol issued without a window leaves a gap in the sequence
      // numbers, and its move is missing from the move sum. The record is
      // therefore voided at the first symbol that does not carry the next
      // number, and only the preamble exactly d numbers on may seed.
      if (d_pre) begin
        seed         <= ~d_abort & train_valid & seq_next & (d_seq == train_target)
                        & (d_ncode == train_ncode) & (d_dcode == train_dcode);
        seed_stagger <= train_stagger;
        seed_moves   <= train_moves + sos_move;
        seed_bexp    <= train_bexp;
        seed_shift   <= train_shift;
        train_valid  <= 1'b0;
      end else if (d_train & ~d_abort) begin
        train_valid   <= distance_ok;
        train_stagger <= sos_stagger;
        train_ncode   <= d_ncode;
        train_dcode   <= d_dcode;
        train_bexp    <= d_bexp;
        train_shift   <= distance_shift;
        train_moves   <= 32'd0;
        train_target  <= seq_target;
        train_expect  <= d_seq + {{(SEQ_W-1){1'b0}}, 1'b1};
      end else begin
        train_valid  <= train_valid & seq_next;
        train_moves  <= train_moves + sos_move;
        train_expect <= train_expect + {{(SEQ_W-1){1'b0}}, 1'b1};
      end
    end
  end

  // ===========================================================================
  // Slope-rate seed
  // ===========================================================================
  localparam [5:0] STEP_RATE  = 6'd31;
  localparam [5:0] STEP_KEEP  = 6'd32;
  localparam [5:0] STEP_SUM   = 6'd33;
  localparam [5:0] STEP_VEC   = 6'd34;
  localparam [5:0] STEP_NORM  = 6'd35;
  localparam [5:0] STEP_LOAD  = 6'd36;
  localparam       SEED_LOG2  = 16;
  localparam signed [17:0] TWO_PI_Q13 = 18'sd51472;

  wire step_rate = fin_busy & (fin_step == STEP_RATE);
  wire step_keep = fin_busy & (fin_step == STEP_KEEP);
  wire step_sum  = fin_busy & (fin_step == STEP_SUM);
  wire step_vec  = fin_busy & (fin_step == STEP_VEC);
  wire step_norm = fin_busy & (fin_step == STEP_NORM);

  always @(posedge clk) begin
    if (step_rate) seed_rate <= $signed(e_r) >>> seed_shift;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_kept <= 1'b0;
    else if (step_keep)
      seed_kept <= (seed_rate[31:SEED_LOG2] == {(32 - SEED_LOG2){1'b0}})
                   | (seed_rate[31:SEED_LOG2] == {(32 - SEED_LOG2){1'b1}});
  end

  // ===========================================================================
  // Slope removal, steps 31 to 34
  // ===========================================================================
  // A kept seed has |e_r| < 2^18, so its low 19 bits are the whole value and
  // the scaled slope c fits 19 bits. Other values are never taken.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [35:0] c_full = $signed(e_r[18:0]) * TWO_PI_Q13;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  signed [18:0] slope_c;
  reg  signed [38:0] prod_re_hi;
  reg  signed [39:0] prod_re_lo;
  reg  signed [38:0] prod_im_hi;
  reg  signed [39:0] prod_im_lo;
  reg  signed [59:0] corr_re;
  reg  signed [59:0] corr_im;
  reg  signed [63:0] vec_re;
  reg  signed [63:0] vec_im;

  always @(posedge clk) begin
    if (step_rate) slope_c <= c_full[34:16];
    if (step_keep) begin
      prod_re_hi <= slope_c * $signed(sts_z1_im[39:20]);
      prod_re_lo <= slope_c * $signed({1'b0, sts_z1_im[19:0]});
      prod_im_hi <= slope_c * $signed(sts_z1_re[39:20]);
      prod_im_lo <= slope_c * $signed({1'b0, sts_z1_re[19:0]});
    end
    if (step_sum) begin
      corr_re <= $signed({prod_re_hi[38], prod_re_hi, 20'd0}) + $signed({{20{prod_re_lo[39]}}, prod_re_lo});
      corr_im <= $signed({prod_im_hi[38], prod_im_hi, 20'd0}) + $signed({{20{prod_im_lo[39]}}, prod_im_lo});
    end
    if (step_vec) begin
      vec_re <= $signed({{3{sts_z0_re[47]}}, sts_z0_re, 13'd0}) + $signed({{4{corr_re[59]}}, corr_re});
      vec_im <= $signed({{3{sts_z0_im[47]}}, sts_z0_im, 13'd0}) - $signed({{4{corr_im[59]}}, corr_im});
    end
  end

  // ===========================================================================
  // Normalization, steps 35 and 36
  // ===========================================================================
  function [5:0] norm_shift;
    input [63:0] re;
    input [63:0] im;
    reg   [63:0] ones;
    reg   [6:0]  bl;
    // the bit length stays below 64, so the top bit of the excess is 0
    /* verilator lint_off UNUSEDSIGNAL */
    reg   [6:0]  over;
    /* verilator lint_on UNUSEDSIGNAL */
    integer      b;
    begin
      ones = (re ^ {64{re[63]}}) | (im ^ {64{im[63]}});
      bl   = 7'd0;
      for (b = 0; b < 64; b = b + 1)
        if (ones[b]) bl = b[6:0] + 7'd1;
      over       = bl - 7'd21;
      norm_shift = (bl > 7'd21) ? over[5:0] : 6'd0;
    end
  endfunction

  reg  [5:0]  vec_shift;
  reg         vec_zero;

  always @(posedge clk) begin
    if (step_norm) begin
      vec_shift <= norm_shift(vec_re, vec_im);
      vec_zero  <= (vec_re == 64'sd0) & (vec_im == 64'sd0);
    end
  end

  // the shifted parts lie below 2^21
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [63:0] norm_re = vec_re >>> vec_shift;
  wire signed [63:0] norm_im = vec_im >>> vec_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seed_load = fin_busy & (fin_step == STEP_LOAD);
  assign seed_x    = norm_re[23:0];
  assign seed_y    = norm_im[23:0];

  // ===========================================================================
  // Common-phase rate seed
  // ===========================================================================
  wire signed [31:0] phase_err   = {ang_seed, 8'd0};
  wire signed [31:0] phase_shift = phase_err >>> seed_shift;

  assign phase_rate = vec_zero ? 32'd0 : phase_shift;

endmodule
