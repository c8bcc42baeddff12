// =============================================================================
// vz_chest_align.v : estimate RAM and alignment of stored values
// =============================================================================

`include "vz_ports.vh"

module vz_chest_align #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                          clk,
  input  wire                          rst_n,

  // item after P1
  input  wire                          valid_p1,
  input  wire signed [`VZ_SC_W-1:0]    k_p1,
  input  wire [1:0]                    ant_p1,
  input  wire [1:0]                    phase_p1,
  input  wire                          grid_p1,
  input  wire                          k_zero_p1,
  input  wire                          seed_p1,
  input  wire                          sym_pre,
  input  wire [1:0]                    sym_log2g,

  // alignment set from the tracker
  input  wire                          trk_est,
  input  wire [95:0]                   trk_dr,
  input  wire [95:0]                   trk_dp,
  input  wire [14:0]                   trk_db,
  input  wire [95:0]                   trk_xinit,
  input  wire                          trk_xload,

  // grid word to store
  input  wire                          word_wr,
  input  wire [LOG2_NMAX-2:0]          word_addr,
  input  wire [NUM_ANT*32-1:0]         word_data,

  // aligned estimate at P7
  output reg  [15:0]                   aligned_i_p7,
  output reg  [15:0]                   aligned_q_p7
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam RAM_DEPTH = 1 << (LOG2_NMAX - 1);
  localparam RAM_AW    = LOG2_NMAX - 1;
  localparam WORD_W    = NUM_ANT * 32;

  // ===========================================================================
  // Estimate RAM
  // ===========================================================================
  reg                  wr_pend;
  wire                 rd_req  = valid_p1 & grid_p1 & ~k_zero_p1 & (ant_p1 == 2'd0) & trk_est
                                 & (~sym_pre | seed_p1);
  reg  [RAM_AW-1:0]    wr_addr;
  reg  [WORD_W-1:0]    wr_word;
  wire                 wr_go   = wr_pend & ~rd_req;
  // the bits above the RAM address are the sign of a grid index and not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SC_W-1:0] rd_grid = k_p1 >>> sym_log2g;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAM_AW-1:0]    rd_addr = rd_grid[RAM_AW-1:0];
  wire [WORD_W-1:0]    ram_q;

  vz_ram_sp #(
    .DEPTH   (RAM_DEPTH),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (rd_req | wr_go),
    .wr_en   (wr_go),
    .addr    (wr_go ? wr_addr : rd_addr),
    .wr_data (wr_word),
    .rd_data (ram_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_pend <= 1'b0;
    else if (word_wr) wr_pend <= 1'b1;
    else if (wr_go) wr_pend <= 1'b0;
  end

  always @(posedge clk) begin
    if (word_wr) begin
      wr_word <= word_data;
      wr_addr <= word_addr;
    end
  end

  // ===========================================================================
  // Phase ramp g*dR of every grid phase
  // ===========================================================================
  reg  [31:0] ramp0;
  reg  [31:0] ramp1;
  reg  [31:0] ramp2;
  wire        grid_adv = valid_p1 & grid_p1 & (ant_p1 == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp0 <= 32'd0;
      ramp1 <= 32'd0;
      ramp2 <= 32'd0;
    end else if (trk_xload) begin
      ramp0 <= trk_xinit[31:0];
      ramp1 <= trk_xinit[63:32];
      ramp2 <= trk_xinit[95:64];
    end else if (grid_adv) begin
      ramp0 <= ramp0 + (trk_dr[31:0] << sym_log2g);
      ramp1 <= ramp1 + (trk_dr[63:32] << sym_log2g);
      ramp2 <= ramp2 + (trk_dr[95:64] << sym_log2g);
    end
  end

  // ===========================================================================
  // P2 : phase of the grid point, RAM word
  // ===========================================================================
  // the phase keeps eleven bits for the rounded table index
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [31:0]        theta_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [4:0]         bexp_diff_p1;
  reg                valid_p2;
  reg                grid_p2;
  reg  [1:0]         ant_p2;
  reg  [10:0]        theta_p2;
  reg  signed [4:0]  bexp_diff_p2;

  always @(*) begin
    case (phase_p1)
      2'd0:    theta_p1 = trk_dp[31:0] + ramp0;
      2'd1:    theta_p1 = trk_dp[63:32] + ramp1;
      default: theta_p1 = trk_dp[95:64] + ramp2;
    endcase
    case (phase_p1)
      2'd0:    bexp_diff_p1 = trk_db[4:0];
      2'd1:    bexp_diff_p1 = trk_db[9:5];
      default: bexp_diff_p1 = trk_db[14:10];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_p2 <= 1'b0;
    else valid_p2 <= valid_p1;
  end

  always @(posedge clk) begin
    grid_p2 <= grid_p1;
    ant_p2  <= ant_p1;
    if (grid_adv) begin
      theta_p2     <= theta_p1[31:21];
      bexp_diff_p2 <= $signed(bexp_diff_p1);
    end
  end

  // ===========================================================================
  // P3 : cosine and sine, stored value of this antenna
  // ===========================================================================
  // An antenna index past NUM_ANT reads zero rather than past the word end
  function [31:0] ant_word;
    input [WORD_W-1:0] word;
    input [1:0]        ant;
    integer            a;
    begin
      ant_word = 32'd0;
      for (a = 0; a < NUM_ANT; a = a + 1)
        if (ant == a[1:0]) ant_word = word[a*32+:32];
    end
  endfunction

  wire [9:0]  phase10     = theta_p2[10:1] + {9'd0, theta_p2[0]};
  wire [9:0]  phase10_cos = phase10 + 10'd256;
  wire [16:0] sin_mag;
  wire [16:0] cos_mag;
  wire [31:0] stored_p2   = ant_word(ram_q, ant_p2);
  wire        grid_adv_p2 = valid_p2 & grid_p2 & (ant_p2 == 2'd0);

  vz_chest_sinrom u_sin (
    .addr (phase10[8] ? (9'd256 - {1'b0, phase10[7:0]}) : {1'b0, phase10[7:0]}),
    .data (sin_mag)
  );

  vz_chest_sinrom u_cos (
    .addr (phase10_cos[8] ? (9'd256 - {1'b0, phase10_cos[7:0]}) : {1'b0, phase10_cos[7:0]}),
    .data (cos_mag)
  );

  reg  signed [17:0] cos_p3;
  reg  signed [17:0] sin_p3;
  reg  signed [15:0] stored_i_p3;
  reg  signed [15:0] stored_q_p3;
  reg  signed [4:0]  bexp_diff_p3;

  always @(posedge clk) begin
    stored_i_p3  <= stored_p2[15:0];
    stored_q_p3  <= stored_p2[31:16];
    bexp_diff_p3 <= bexp_diff_p2;
    if (grid_adv_p2) begin
      sin_p3 <= phase10[9] ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
      cos_p3 <= phase10_cos[9] ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});
    end
  end

  // ===========================================================================
  // P4 to P6 : rotation and block-exponent shift
  // ===========================================================================
  reg  signed [33:0] prod_ic_p4;
  reg  signed [33:0] prod_qs_p4;
  reg  signed [33:0] prod_is_p4;
  reg  signed [33:0] prod_qc_p4;
  reg  signed [4:0]  bexp_diff_p4;
  reg  signed [34:0] re_p5;
  reg  signed [34:0] im_p5;
  reg  [4:0]         shift_p5;
  reg  signed [34:0] re_p6;
  reg  signed [34:0] im_p6;

  always @(posedge clk) begin
    prod_ic_p4   <= stored_i_p3 * cos_p3;
    prod_qs_p4   <= stored_q_p3 * sin_p3;
    prod_is_p4   <= stored_i_p3 * sin_p3;
    prod_qc_p4   <= stored_q_p3 * cos_p3;
    bexp_diff_p4 <= bexp_diff_p3;

    re_p5    <= {prod_ic_p4[33], prod_ic_p4} - {prod_qs_p4[33], prod_qs_p4};
    im_p5    <= {prod_is_p4[33], prod_is_p4} + {prod_qc_p4[33], prod_qc_p4};
    shift_p5 <= 5'd15 - bexp_diff_p4;

    // shifted one bit short of the full amount, rounded at P7
    re_p6    <= re_p5 >>> shift_p5;
    im_p6    <= im_p5 >>> shift_p5;
  end

  // ===========================================================================
  // P7 : aligned estimate
  // ===========================================================================
  function [15:0] sat16;
    input signed [35:0] x;
    begin
      if (x > 36'sd32767) sat16 = 16'h7FFF;
      else if (x < -36'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  always @(posedge clk) begin
    aligned_i_p7 <= sat16((re_p6 + 35'sd1) >>> 1);
    aligned_q_p7 <= sat16((im_p6 + 35'sd1) >>> 1);
  end

endmodule
