// =============================================================================
// vz_chest_frame.v : item count, kind and reference product
// =============================================================================

`include "vz_ports.vh"

module vz_chest_frame #(
  parameter NUM_ANT = 4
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

  // symbol start
  output reg                           est_sos_p0,
  output reg  [`VZ_DESC_W-1:0]         est_desc_p0,

  // symbol state
  output reg                           sym_pre,
  output reg                           sym_train,
  output reg                           sym_train_store,
  output reg  [1:0]                    sym_stagger,
  output reg  [1:0]                    sym_log2g,

  // item after P1
  output reg                           valid_p1,
  output reg                           sos_p1,
  output reg                           eos_p1,
  output reg  signed [`VZ_SC_W-1:0]    k_p1,
  output reg  [1:0]                    ant_p1,
  output reg  [2:0]                    offset_p1,
  output reg  [1:0]                    phase_p1,
  output reg  [`VZ_KIND_W-1:0]         kind_p1,
  output reg                           grid_p1,
  output reg                           pilot_p1,
  output reg                           odd_p1,
  output reg                           pop_p1,
  output reg                           end_p1,
  output reg                           dc0_p1,
  output reg                           dc1_p1,
  output reg                           k_zero_p1,
  output reg  [15:0]                   ri_p1,
  output reg  [15:0]                   rq_p1,
  output reg  [15:0]                   ls_i_p1,
  output reg  [15:0]                   ls_q_p1
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam ANT_LAST = NUM_ANT - 1;

  // ===========================================================================
  // Symbol fields
  // ===========================================================================
  wire [NCODE_W-1:0]  in_ncode = fft_desc[DESC_N_LSB+:NCODE_W];
  wire [DCODE_W-1:0]  in_dcode = fft_desc[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0] in_sym   = fft_desc[DESC_SYM_LSB+:SYMIDX_W];
  wire                in_train = fft_desc[DESC_FLAG_LSB+FLAG_TRAIN] & (in_sym != {SYMIDX_W{1'b0}});
  wire                in_abort = fft_desc[DESC_FLAG_LSB+FLAG_ABORT];

  // (sym - 1) mod 3 without a divider
  function [1:0] stagger;
    input [SYMIDX_W-1:0] sym;
    reg   [SYMIDX_W-1:0] v;
    reg   [3:0]          s1;
    reg   [2:0]          s2;
    begin
      v  = sym - 1'b1;
      s1 = {2'b00, v[1:0]} + {2'b00, v[3:2]} + {2'b00, v[5:4]} + {2'b00, v[7:6]};
      s2 = {1'b0, s1[1:0]} + {1'b0, s1[3:2]};
      case (s2)
        3'd0, 3'd3, 3'd6: stagger = 2'd0;
        3'd1, 3'd4:       stagger = 2'd1;
        default:          stagger = 2'd2;
      endcase
    end
  endfunction

  // grid phase of -N/2: (-(N/2)/G) mod 3, N/2 and G powers of two
  function [1:0] start_phase;
    input ncode_lsb;
    input dcode_lsb;
    begin
      // log2(N/(2G)) is odd exactly when ncode and dcode differ in parity
      start_phase = (ncode_lsb ^ dcode_lsb) ? 2'd1 : 2'd2;
    end
  endfunction

  reg  [NCODE_W-1:0]   sym_ncode;
  reg                  in_symbol;

  wire [NCODE_W-1:0]   cur_ncode   = fft_sos ? in_ncode : sym_ncode;
  wire [1:0]           cur_log2g   = fft_sos ? (in_dcode + 2'd1) : sym_log2g;
  wire                 cur_pre     = fft_sos ? (in_sym == {SYMIDX_W{1'b0}}) : sym_pre;
  wire [1:0]           cur_stagger = fft_sos ? stagger(in_sym) : sym_stagger;
  wire                 take        = fft_valid & (fft_sos | in_symbol);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_pre         <= 1'b0;
      sym_train       <= 1'b0;
      sym_train_store <= 1'b0;
      sym_stagger     <= 2'd0;
      sym_ncode       <= {NCODE_W{1'b0}};
      sym_log2g       <= 2'd1;
      in_symbol       <= 1'b0;
    end else if (fft_valid) begin
      if (fft_sos) begin
        sym_pre         <= cur_pre;
        sym_train       <= in_train;
        sym_train_store <= in_train & ~in_abort;
        sym_stagger     <= cur_stagger;
        sym_ncode       <= in_ncode;
        sym_log2g       <= in_dcode + 2'd1;
      end
      if (fft_eos) in_symbol <= 1'b0;
      else if (fft_sos) in_symbol <= 1'b1;
    end
  end

  // ===========================================================================
  // Item counters
  // ===========================================================================
  reg  signed [SC_W-1:0] count_k;
  reg  [1:0]             count_ant;
  reg  [2:0]             count_offset;
  reg  [1:0]             count_phase;
  reg  [10:0]            count_lfsr;

  wire signed [SC_W-1:0] half_n      = $signed({{(SC_W-1){1'b0}}, 1'b1} << ({1'b0, cur_ncode} + 4'd7));
  wire signed [SC_W-1:0] item_k      = fft_sos ? -half_n : count_k;
  wire [1:0]             item_ant    = fft_sos ? 2'd0 : count_ant;
  wire [2:0]             item_offset = fft_sos ? 3'd0 : count_offset;
  wire [1:0]             item_phase  = fft_sos ? start_phase(in_ncode[0], in_dcode[0]) : count_phase;
  wire [10:0]            item_lfsr   = fft_sos ? 11'h7FF : count_lfsr;
  wire                   item_flip   = item_lfsr[10] ^ item_lfsr[8];
  wire                   last_ant    = (item_ant == ANT_LAST[1:0]);
  wire [2:0]             offset_mask = (3'd1 << cur_log2g) - 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_k      <= {SC_W{1'b0}};
      count_ant    <= 2'd0;
      count_offset <= 3'd0;
      count_phase  <= 2'd0;
      count_lfsr   <= 11'h7FF;
    end else if (take) begin
      if (last_ant) begin
        count_ant    <= 2'd0;
        count_k      <= item_k + 1'b1;
        count_offset <= (item_offset + 3'd1) & offset_mask;
        count_lfsr   <= {item_lfsr[9:0], item_flip};
        if (item_offset == offset_mask) count_phase <= (item_phase == 2'd2) ? 2'd0 : item_phase + 2'd1;
        else count_phase <= item_phase;
      end else begin
        count_ant    <= item_ant + 2'd1;
        count_k      <= item_k;
        count_offset <= item_offset;
        count_phase  <= item_phase;
        count_lfsr   <= item_lfsr;
      end
    end
  end

  // ===========================================================================
  // P0 : registered item
  // ===========================================================================
  reg                    valid_p0;
  reg                    sos_p0;
  reg                    eos_p0;
  reg  signed [SC_W-1:0] k_p0;
  reg  [1:0]             ant_p0;
  reg  [2:0]             offset_p0;
  reg  [1:0]             phase_p0;
  reg                    flip_p0;
  reg  [15:0]            ri_p0;
  reg  [15:0]            rq_p0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0   <= 1'b0;
      est_sos_p0 <= 1'b0;
    end else begin
      valid_p0   <= take;
      est_sos_p0 <= fft_valid & fft_sos;
    end
  end

  always @(posedge clk) begin
    sos_p0    <= fft_sos;
    eos_p0    <= fft_eos;
    k_p0      <= item_k;
    ant_p0    <= item_ant;
    offset_p0 <= item_offset;
    phase_p0  <= item_phase;
    flip_p0   <= item_flip;
    ri_p0     <= fft_i;
    rq_p0     <= fft_q;
    if (fft_valid & fft_sos) est_desc_p0 <= fft_desc;
  end

  // ===========================================================================
  // P1 : item kind, reference product, grid flags
  // ===========================================================================
  wire signed [SC_W-1:0] k_edge    = $signed({{(SC_W-4){1'b0}}, 4'd13} << (sym_ncode + 3'd3));
  wire signed [SC_W-1:0] grid_step = $signed({{(SC_W-1){1'b0}}, 1'b1} << sym_log2g);
  wire                   in_band   = (k_p0 >= -k_edge) && (k_p0 <= k_edge);
  wire                   k_zero    = (k_p0 == {SC_W{1'b0}});
  wire                   used      = in_band & ~k_zero;
  wire                   grid      = in_band & (offset_p0 == 3'd0);
  wire                   pilot     = used & (offset_p0 == 3'd0) & (phase_p0 == sym_stagger);

  function [15:0] neg_sat;
    input [15:0] x;
    begin
      neg_sat = (x == 16'h8000) ? 16'h7FFF : (~x + 16'd1);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_p1 <= 1'b0;
    else valid_p1 <= valid_p0;
  end

  always @(posedge clk) begin
    sos_p1    <= sos_p0;
    eos_p1    <= eos_p0;
    k_p1      <= k_p0;
    ant_p1    <= ant_p0;
    offset_p1 <= offset_p0;
    phase_p1  <= phase_p0;
    grid_p1   <= grid;
    pilot_p1  <= pilot & ~sym_pre;
    odd_p1    <= used & k_p0[0] & sym_pre;
    k_zero_p1 <= k_zero;
    end_p1    <= (ant_p0 == 2'd0) & (k_p0 == k_edge + {{(SC_W-3){1'b0}}, 3'd4});
    pop_p1    <= (ant_p0 == 2'd0) & ((grid & (k_p0 != -k_edge)) | (k_p0 == k_edge + 1'b1));
    dc0_p1    <= (k_p0 > 0) & (k_p0 < grid_step);
    dc1_p1    <= (k_p0 < 0) & (k_p0 >= -grid_step);
    if (sym_pre) kind_p1 <= (used & ~k_p0[0]) ? KIND_PRE : KIND_GUARD;
    else if (pilot) kind_p1 <= KIND_PILOT;
    else kind_p1 <= used ? KIND_DATA : KIND_GUARD;
    ri_p1     <= ri_p0;
    rq_p1     <= rq_p0;
    ls_i_p1   <= flip_p0 ? neg_sat(ri_p0) : ri_p0;
    ls_q_p1   <= flip_p0 ? neg_sat(rq_p0) : rq_p0;
  end

endmodule
