// =============================================================================
// vz_sbc_hist.v : correlator history and moving average
// =============================================================================

`include "vz_ports.vh"

// NUM_ANT is unused here and kept for a uniform parameter list
/* verilator lint_off UNUSEDPARAM */
module vz_sbc_hist #(
    parameter NUM_ANT   = 4,
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire                    tri_valid,
    input wire [            39:0] tri_cr,
    input wire [            39:0] tri_ci,
    input wire [            39:0] tri_p1,
    input wire [            39:0] tri_p2,
    input wire                    tri_first,
    input wire                    tri_last,
    input wire [   LOG2_NMAX-3:0] tri_pos,
    input wire [`VZ_OFFSET_W-1:0] tri_off,

    input wire                 ctx_start,
    input wire                 ctx_use_hist,
    input wire                 ctx_hist_clear,
    input wire [          4:0] ctx_avg,
    input wire [LOG2_NMAX-3:0] ctx_npos,

    output reg                    sum_valid,
    output reg [            43:0] sum_cr,
    output reg [            43:0] sum_ci,
    output reg [            43:0] sum_p1,
    output reg [            43:0] sum_p2,
    output reg [            43:0] cur_cr,
    output reg [            43:0] cur_ci,
    output reg [            43:0] cur_p2,
    output reg                    sum_first,
    output reg                    sum_last,
    output reg [`VZ_OFFSET_W-1:0] sum_off,

    output wire [4:0] hist_count
);
  /* verilator lint_on UNUSEDPARAM */

  // Shared include files hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = LOG2_NMAX - 2;
  localparam TRI_W = 40;
  localparam MAN_W = 16;
  localparam EXP_W = 5;
  localparam SUM_W = 44;
  localparam LO_W = 22;
  localparam HI_W = SUM_W - LO_W;
  localparam CNT_W = 5;
  localparam SIDE_W = 2 + POS_W + OFFSET_W;
  localparam FLAG_W = 2 + OFFSET_W;
  localparam HWORD_W = 4 * MAN_W + EXP_W;
  localparam SWORD_W = 4 * SUM_W;
  localparam J_MAX = (1 << LOG2_NMAX) / 16 + 7;
  localparam HDEPTH = 16 * J_MAX;
  localparam HADDR_W = $clog2(HDEPTH);
  localparam SADDR_W = $clog2(J_MAX);

  localparam [HADDR_W:0] HDEPTH_P = HDEPTH;
  localparam [CNT_W-1:0] CNT_MAX = 5'd16;

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  wire              n_valid;
  wire [ MAN_W-1:0] n_cr;
  wire [ MAN_W-1:0] n_ci;
  wire [ MAN_W-1:0] n_p1;
  wire [ MAN_W-1:0] n_p2;
  wire [ EXP_W-1:0] n_exp;
  reg  [SIDE_W-1:0] n_side_d1;
  reg  [SIDE_W-1:0] n_side;

  vz_sbc_norm #(
      .IN_W (TRI_W),
      .OUT_W(MAN_W),
      .EXP_W(EXP_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tri_valid),
      .in_a     (tri_cr),
      .in_b     (tri_ci),
      .in_c     (tri_p1),
      .in_d     (tri_p2),
      .out_valid(n_valid),
      .out_a    (n_cr),
      .out_b    (n_ci),
      .out_c    (n_p1),
      .out_d    (n_p2),
      .out_exp  (n_exp)
  );

  always @(posedge clk) begin
    n_side_d1 <= {tri_first, tri_last, tri_pos, tri_off};
    n_side    <= n_side_d1;
  end

  // ---------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------
  reg [  CNT_W-1:0] count;
  reg [HADDR_W-1:0] wr_base;
  reg [HADDR_W-1:0] rd_base;

  function [HADDR_W-1:0] ring_add;
    input [HADDR_W-1:0] base;
    input [POS_W-1:0] step;
    reg [HADDR_W:0] sum;
    begin
      sum = {1'b0, base} + {{(HADDR_W + 1 - POS_W) {1'b0}}, step};
      if (sum >= HDEPTH_P) sum = sum - HDEPTH_P;
      ring_add = sum[HADDR_W-1:0];
    end
  endfunction

  function [SUM_W-1:0] expand;
    input [MAN_W-1:0] mant;
    input [EXP_W-1:0] shift;
    begin
      expand = {{(SUM_W - MAN_W) {mant[MAN_W-1]}}, mant} << shift;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: expand and address
  // ---------------------------------------------------------------------------
  reg                h1_valid;
  reg                h1_last;
  reg  [ SIDE_W-1:0] h1_side;
  // positions of a region that uses the history stay below J_MAX
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  POS_W-1:0] h1_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [HADDR_W-1:0] h1_wr_addr;
  reg  [HADDR_W-1:0] h1_rd_addr;
  reg  [HWORD_W-1:0] h1_word;
  reg  [  SUM_W-1:0] h1_cr;
  reg  [  SUM_W-1:0] h1_ci;
  reg  [  SUM_W-1:0] h1_p1;
  reg  [  SUM_W-1:0] h1_p2;
  reg                h1_use_sum;
  reg                h1_use_old;

  wire [  POS_W-1:0] n_pos;
  wire               n_last;

  assign n_pos  = n_side[OFFSET_W+:POS_W];
  assign n_last = n_side[OFFSET_W+POS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) h1_valid <= 1'b0;
    else h1_valid <= n_valid;
  end

  always @(posedge clk) begin
    h1_side    <= n_side;
    h1_last    <= n_last;
    h1_pos     <= n_pos;
    h1_wr_addr <= ring_add(wr_base, n_pos);
    h1_rd_addr <= ring_add(rd_base, n_pos);
    h1_word    <= {n_exp, n_p2, n_p1, n_ci, n_cr};
    h1_cr      <= expand(n_cr, n_exp);
    h1_ci      <= expand(n_ci, n_exp);
    h1_p1      <= expand(n_p1, n_exp);
    h1_p2      <= expand(n_p2, n_exp);
    h1_use_sum <= (count != {CNT_W{1'b0}});
    h1_use_old <= (count >= ctx_avg);
  end

  // ---------------------------------------------------------------------------
  // History and sum RAMs
  // ---------------------------------------------------------------------------
  // Stage 2 reads both RAMs, stage 3 writes the new entry into the history and
  // the running sum is written back while it leaves stage 5.
  reg                h2_valid;
  reg                h3_valid;
  reg                h4_valid;

  reg  [HADDR_W-1:0] h2_wr_addr;
  reg  [HWORD_W-1:0] h2_word;
  reg  [SADDR_W-1:0] h2_sum_addr;
  reg  [SADDR_W-1:0] h3_sum_addr;
  reg  [SADDR_W-1:0] h4_sum_addr;
  reg  [SADDR_W-1:0] sum_addr;

  wire               hist_ram_en;
  wire               hist_ram_we;
  wire [HADDR_W-1:0] hist_ram_addr;
  wire [HWORD_W-1:0] hist_ram_rd;
  wire               sum_ram_en;
  wire               sum_ram_we;
  wire [SADDR_W-1:0] sum_ram_addr;
  wire [SWORD_W-1:0] sum_ram_rd;

  assign hist_ram_en = ctx_use_hist && (h1_valid || h2_valid);
  assign hist_ram_we = h2_valid;
  assign hist_ram_addr = h2_valid ? h2_wr_addr : h1_rd_addr;
  assign sum_ram_en = ctx_use_hist && (h1_valid || sum_valid);
  assign sum_ram_we = sum_valid;
  assign sum_ram_addr = sum_valid ? sum_addr : h1_pos[SADDR_W-1:0];

  vz_ram_sp #(
      .DEPTH(HDEPTH),
      .WIDTH(HWORD_W)
  ) u_hist_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (hist_ram_en),
      .wr_en  (hist_ram_we),
      .addr   (hist_ram_addr),
      .wr_data(h2_word),
      .rd_data(hist_ram_rd)
  );

  vz_ram_sp #(
      .DEPTH(J_MAX),
      .WIDTH(SWORD_W)
  ) u_sum_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (sum_ram_en),
      .wr_en  (sum_ram_we),
      .addr   (sum_ram_addr),
      .wr_data({sum_p2, sum_p1, sum_ci, sum_cr}),
      .rd_data(sum_ram_rd)
  );

  reg              h2_last;
  reg [SIDE_W-1:0] h2_side;
  reg [ SUM_W-1:0] h2_cr;
  reg [ SUM_W-1:0] h2_ci;
  reg [ SUM_W-1:0] h2_p1;
  reg [ SUM_W-1:0] h2_p2;
  reg              h2_use_sum;
  reg              h2_use_old;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_valid <= 1'b0;
      h3_valid <= 1'b0;
      h4_valid <= 1'b0;
    end else begin
      h2_valid <= h1_valid;
      h3_valid <= h2_valid;
      h4_valid <= h3_valid;
    end
  end

  always @(posedge clk) begin
    h2_last     <= h1_last;
    h2_side     <= h1_side;
    h2_wr_addr  <= h1_wr_addr;
    h2_word     <= h1_word;
    h2_sum_addr <= h1_pos[SADDR_W-1:0];
    h2_cr       <= h1_cr;
    h2_ci       <= h1_ci;
    h2_p1       <= h1_p1;
    h2_p2       <= h1_p2;
    h2_use_sum  <= h1_use_sum && ctx_use_hist;
    h2_use_old  <= h1_use_old && ctx_use_hist;
  end

  // ---------------------------------------------------------------------------
  // Running-sum update over three stages
  // ---------------------------------------------------------------------------
  // S = S_old + new - old is formed in low and high halves, the carry and the
  // borrow of the low half passed on, because one 44-bit add per stage does
  // not meet the clock of the full build.
  function [LO_W:0] add_lo;
    input [LO_W-1:0] a;
    input [LO_W-1:0] b;
    begin
      add_lo = {1'b0, a} + {1'b0, b};
    end
  endfunction

  function [LO_W:0] sub_lo;
    input [LO_W-1:0] a;
    input [LO_W-1:0] b;
    begin
      sub_lo = {1'b0, a} - {1'b0, b};
    end
  endfunction

  function [SUM_W-1:0] join_hi;
    input [HI_W-1:0] sum_hi;
    input [HI_W-1:0] old_hi;
    input [LO_W:0] lo;
    begin
      join_hi = {sum_hi - old_hi - {{(HI_W - 1) {1'b0}}, lo[LO_W]}, lo[LO_W-1:0]};
    end
  endfunction

  wire [SUM_W-1:0] old_sum_cr;
  wire [SUM_W-1:0] old_sum_ci;
  wire [SUM_W-1:0] old_sum_p1;
  wire [SUM_W-1:0] old_sum_p2;
  wire [EXP_W-1:0] old_exp;

  assign {old_sum_p2, old_sum_p1, old_sum_ci, old_sum_cr} = h2_use_sum ? sum_ram_rd : {SWORD_W{1'b0}};
  assign old_exp = hist_ram_rd[4*MAN_W+:EXP_W];

  // ---------------------------------------------------------------------------
  // Stage 3: low halves of S_old + new, expand the old entry
  // ---------------------------------------------------------------------------
  reg              h3_last;
  // the position field has been used for the addresses by now
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SIDE_W-1:0] h3_side;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [    LO_W:0] h3_lo_cr;
  reg [    LO_W:0] h3_lo_ci;
  reg [    LO_W:0] h3_lo_p1;
  reg [    LO_W:0] h3_lo_p2;
  reg [  HI_W-1:0] h3_sum_hi_cr;
  reg [  HI_W-1:0] h3_sum_hi_ci;
  reg [  HI_W-1:0] h3_sum_hi_p1;
  reg [  HI_W-1:0] h3_sum_hi_p2;
  reg [  HI_W-1:0] h3_new_hi_cr;
  reg [  HI_W-1:0] h3_new_hi_ci;
  reg [  HI_W-1:0] h3_new_hi_p1;
  reg [  HI_W-1:0] h3_new_hi_p2;
  reg [ SUM_W-1:0] h3_new_cr;
  reg [ SUM_W-1:0] h3_new_ci;
  reg [ SUM_W-1:0] h3_new_p2;
  reg [ SUM_W-1:0] h3_old_cr;
  reg [ SUM_W-1:0] h3_old_ci;
  reg [ SUM_W-1:0] h3_old_p1;
  reg [ SUM_W-1:0] h3_old_p2;

  always @(posedge clk) begin
    h3_last      <= h2_last;
    h3_side      <= h2_side;
    h3_sum_addr  <= h2_sum_addr;
    h3_lo_cr     <= add_lo(old_sum_cr[LO_W-1:0], h2_cr[LO_W-1:0]);
    h3_lo_ci     <= add_lo(old_sum_ci[LO_W-1:0], h2_ci[LO_W-1:0]);
    h3_lo_p1     <= add_lo(old_sum_p1[LO_W-1:0], h2_p1[LO_W-1:0]);
    h3_lo_p2     <= add_lo(old_sum_p2[LO_W-1:0], h2_p2[LO_W-1:0]);
    h3_sum_hi_cr <= old_sum_cr[SUM_W-1:LO_W];
    h3_sum_hi_ci <= old_sum_ci[SUM_W-1:LO_W];
    h3_sum_hi_p1 <= old_sum_p1[SUM_W-1:LO_W];
    h3_sum_hi_p2 <= old_sum_p2[SUM_W-1:LO_W];
    h3_new_hi_cr <= h2_cr[SUM_W-1:LO_W];
    h3_new_hi_ci <= h2_ci[SUM_W-1:LO_W];
    h3_new_hi_p1 <= h2_p1[SUM_W-1:LO_W];
    h3_new_hi_p2 <= h2_p2[SUM_W-1:LO_W];
    h3_new_cr    <= h2_cr;
    h3_new_ci    <= h2_ci;
    h3_new_p2    <= h2_p2;
    if (h2_use_old) begin
      h3_old_cr <= expand(hist_ram_rd[0*MAN_W+:MAN_W], old_exp);
      h3_old_ci <= expand(hist_ram_rd[1*MAN_W+:MAN_W], old_exp);
      h3_old_p1 <= expand(hist_ram_rd[2*MAN_W+:MAN_W], old_exp);
      h3_old_p2 <= expand(hist_ram_rd[3*MAN_W+:MAN_W], old_exp);
    end else begin
      h3_old_cr <= {SUM_W{1'b0}};
      h3_old_ci <= {SUM_W{1'b0}};
      h3_old_p1 <= {SUM_W{1'b0}};
      h3_old_p2 <= {SUM_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: low halves less old, high halves of S_old + new
  // ---------------------------------------------------------------------------
  reg [    LO_W:0] h4_lo_cr;
  reg [    LO_W:0] h4_lo_ci;
  reg [    LO_W:0] h4_lo_p1;
  reg [    LO_W:0] h4_lo_p2;
  reg [  HI_W-1:0] h4_hi_cr;
  reg [  HI_W-1:0] h4_hi_ci;
  reg [  HI_W-1:0] h4_hi_p1;
  reg [  HI_W-1:0] h4_hi_p2;
  reg [  HI_W-1:0] h4_old_hi_cr;
  reg [  HI_W-1:0] h4_old_hi_ci;
  reg [  HI_W-1:0] h4_old_hi_p1;
  reg [  HI_W-1:0] h4_old_hi_p2;
  reg [ SUM_W-1:0] h4_new_cr;
  reg [ SUM_W-1:0] h4_new_ci;
  reg [ SUM_W-1:0] h4_new_p2;
  reg [FLAG_W-1:0] h4_flags;

  always @(posedge clk) begin
    h4_sum_addr  <= h3_sum_addr;
    h4_flags     <= {h3_side[SIDE_W-1-:2], h3_side[OFFSET_W-1:0]};
    h4_lo_cr     <= sub_lo(h3_lo_cr[LO_W-1:0], h3_old_cr[LO_W-1:0]);
    h4_lo_ci     <= sub_lo(h3_lo_ci[LO_W-1:0], h3_old_ci[LO_W-1:0]);
    h4_lo_p1     <= sub_lo(h3_lo_p1[LO_W-1:0], h3_old_p1[LO_W-1:0]);
    h4_lo_p2     <= sub_lo(h3_lo_p2[LO_W-1:0], h3_old_p2[LO_W-1:0]);
    h4_hi_cr     <= h3_sum_hi_cr + h3_new_hi_cr + {{(HI_W - 1) {1'b0}}, h3_lo_cr[LO_W]};
    h4_hi_ci     <= h3_sum_hi_ci + h3_new_hi_ci + {{(HI_W - 1) {1'b0}}, h3_lo_ci[LO_W]};
    h4_hi_p1     <= h3_sum_hi_p1 + h3_new_hi_p1 + {{(HI_W - 1) {1'b0}}, h3_lo_p1[LO_W]};
    h4_hi_p2     <= h3_sum_hi_p2 + h3_new_hi_p2 + {{(HI_W - 1) {1'b0}}, h3_lo_p2[LO_W]};
    h4_old_hi_cr <= h3_old_cr[SUM_W-1:LO_W];
    h4_old_hi_ci <= h3_old_ci[SUM_W-1:LO_W];
    h4_old_hi_p1 <= h3_old_p1[SUM_W-1:LO_W];
    h4_old_hi_p2 <= h3_old_p2[SUM_W-1:LO_W];
    h4_new_cr    <= h3_new_cr;
    h4_new_ci    <= h3_new_ci;
    h4_new_p2    <= h3_new_p2;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: high halves less old
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= h4_valid;
  end

  always @(posedge clk) begin
    sum_addr                       <= h4_sum_addr;
    sum_cr                         <= join_hi(h4_hi_cr, h4_old_hi_cr, h4_lo_cr);
    sum_ci                         <= join_hi(h4_hi_ci, h4_old_hi_ci, h4_lo_ci);
    sum_p1                         <= join_hi(h4_hi_p1, h4_old_hi_p1, h4_lo_p1);
    sum_p2                         <= join_hi(h4_hi_p2, h4_old_hi_p2, h4_lo_p2);
    cur_cr                         <= h4_new_cr;
    cur_ci                         <= h4_new_ci;
    cur_p2                         <= h4_new_p2;
    {sum_first, sum_last, sum_off} <= h4_flags;
  end

  // ---------------------------------------------------------------------------
  // Ring update
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   <= {CNT_W{1'b0}};
      wr_base <= {HADDR_W{1'b0}};
      rd_base <= {HADDR_W{1'b0}};
    end else if (ctx_start && ctx_hist_clear) begin
      count   <= {CNT_W{1'b0}};
      wr_base <= {HADDR_W{1'b0}};
      rd_base <= {HADDR_W{1'b0}};
    end else if (h3_valid && h3_last && ctx_use_hist) begin
      if (count != CNT_MAX) count <= count + 1'b1;
      wr_base <= ring_add(wr_base, ctx_npos);
      if (count >= ctx_avg) rd_base <= ring_add(rd_base, ctx_npos);
    end
  end

  assign hist_count = count;

endmodule
