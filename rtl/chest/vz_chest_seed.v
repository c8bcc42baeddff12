// =============================================================================
// vz_chest_seed.v : slope-rate seed from tracking-only symbols
// =============================================================================

`include "vz_ports.vh"

module vz_chest_seed (
  input  wire                     clk,
  input  wire                     rst_n,

  // symbol start
  input  wire                     est_sos_p0,
  // only the symbol, size, flag and exponent fields are used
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
  output reg  [1:0]               seed_shift
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================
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
    end else if (est_sos_p0) begin
      sym_train <= d_train & ~d_pre;
      seed      <= 1'b0;
      if (d_pre) begin
        seed         <= ~d_abort & train_valid & (d_ncode == train_ncode) & (d_dcode == train_dcode);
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
      end else begin
        train_moves <= train_moves + sos_move;
      end
    end
  end

endmodule
