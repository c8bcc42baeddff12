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
  output reg                           est_sos_p0,
  output reg  [`VZ_DESC_W-1:0]         est_desc_p0,

  // alignment set from the tracker
  input  wire                          trk_est,
  input  wire                          trk_upd,
  input  wire [95:0]                   trk_dr,
  input  wire [95:0]                   trk_dp,
  input  wire [14:0]                   trk_db,
  input  wire [95:0]                   trk_xinit,
  input  wire                          trk_xload,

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
  output reg  [1:0]                    est_ant_p7,
  output reg  [15:0]                   est_li_p7,
  output reg  [15:0]                   est_lq_p7,
  output reg  [15:0]                   est_hi_p7,
  output reg  [15:0]                   est_hq_p7
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam RAM_DEPTH = 1 << (LOG2_NMAX - 1);
  localparam RAM_AW    = LOG2_NMAX - 1;
  localparam WORD_W    = NUM_ANT * 32;
  localparam ANT_LAST  = NUM_ANT - 1;

  // ===========================================================================
  // Symbol fields
  // ===========================================================================
  wire [NCODE_W-1:0]  in_ncode = fft_desc[DESC_N_LSB+:NCODE_W];
  wire [DCODE_W-1:0]  in_dcode = fft_desc[DESC_D_LSB+:DCODE_W];
  wire [SYMIDX_W-1:0] in_sym   = fft_desc[DESC_SYM_LSB+:SYMIDX_W];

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

  reg                  sym_pre;
  reg  [1:0]           sym_s;
  reg  [NCODE_W-1:0]   sym_n;
  reg  [1:0]           sym_lg;
  reg                  sym_in;

  wire [NCODE_W-1:0]   cur_n  = fft_sos ? in_ncode : sym_n;
  wire [1:0]           cur_lg = fft_sos ? (in_dcode + 2'd1) : sym_lg;
  wire                 cur_pre = fft_sos ? (in_sym == {SYMIDX_W{1'b0}}) : sym_pre;
  wire [1:0]           cur_s  = fft_sos ? stagger(in_sym) : sym_s;
  wire                 take   = fft_valid & (fft_sos | sym_in);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_pre <= 1'b0;
      sym_s   <= 2'd0;
      sym_n   <= {NCODE_W{1'b0}};
      sym_lg  <= 2'd1;
      sym_in  <= 1'b0;
    end else if (fft_valid) begin
      if (fft_sos) begin
        sym_pre <= cur_pre;
        sym_s   <= cur_s;
        sym_n   <= in_ncode;
        sym_lg  <= in_dcode + 2'd1;
      end
      if (fft_eos) sym_in <= 1'b0;
      else if (fft_sos) sym_in <= 1'b1;
    end
  end

  // ===========================================================================
  // Item counters
  // ===========================================================================
  reg  signed [SC_W-1:0] cnt_k;
  reg  [1:0]             cnt_a;
  reg  [2:0]             cnt_f;
  reg  [1:0]             cnt_ph;
  reg  [10:0]            cnt_lfsr;

  wire signed [SC_W-1:0] half_n  = $signed({{(SC_W-1){1'b0}}, 1'b1} << ({1'b0, cur_n} + 4'd7));
  wire signed [SC_W-1:0] item_k  = fft_sos ? -half_n : cnt_k;
  wire [1:0]             item_a  = fft_sos ? 2'd0 : cnt_a;
  wire [2:0]             item_f  = fft_sos ? 3'd0 : cnt_f;
  wire [1:0]             item_ph = fft_sos ? start_phase(in_ncode[0], in_dcode[0]) : cnt_ph;
  wire [10:0]            item_lf = fft_sos ? 11'h7FF : cnt_lfsr;
  wire                   item_c  = item_lf[10] ^ item_lf[8];
  wire                   last_a  = (item_a == ANT_LAST[1:0]);
  wire [2:0]             g_mask  = (3'd1 << cur_lg) - 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_k    <= {SC_W{1'b0}};
      cnt_a    <= 2'd0;
      cnt_f    <= 3'd0;
      cnt_ph   <= 2'd0;
      cnt_lfsr <= 11'h7FF;
    end else if (take) begin
      if (last_a) begin
        cnt_a    <= 2'd0;
        cnt_k    <= item_k + 1'b1;
        cnt_f    <= (item_f + 3'd1) & g_mask;
        cnt_lfsr <= {item_lf[9:0], item_c};
        if (item_f == g_mask) cnt_ph <= (item_ph == 2'd2) ? 2'd0 : item_ph + 2'd1;
        else cnt_ph <= item_ph;
      end else begin
        cnt_a    <= item_a + 2'd1;
        cnt_k    <= item_k;
        cnt_f    <= item_f;
        cnt_ph   <= item_ph;
        cnt_lfsr <= item_lf;
      end
    end
  end

  // ===========================================================================
  // P0 : registered item
  // ===========================================================================
  reg                    v_p0;
  reg                    sos_p0;
  reg                    eos_p0;
  reg  signed [SC_W-1:0] k_p0;
  reg  [1:0]             a_p0;
  reg  [2:0]             f_p0;
  reg  [1:0]             ph_p0;
  reg                    c_p0;
  reg  [15:0]            ri_p0;
  reg  [15:0]            rq_p0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_p0       <= 1'b0;
      est_sos_p0 <= 1'b0;
    end else begin
      v_p0       <= take;
      est_sos_p0 <= fft_valid & fft_sos;
    end
  end

  always @(posedge clk) begin
    sos_p0 <= fft_sos;
    eos_p0 <= fft_eos;
    k_p0   <= item_k;
    a_p0   <= item_a;
    f_p0   <= item_f;
    ph_p0  <= item_ph;
    c_p0   <= item_c;
    ri_p0  <= fft_i;
    rq_p0  <= fft_q;
    if (fft_valid & fft_sos) est_desc_p0 <= fft_desc;
  end

  // ===========================================================================
  // P1 : item kind, reference product, grid flags
  // ===========================================================================
  wire signed [SC_W-1:0] ku   = $signed({{(SC_W-4){1'b0}}, 4'd13} << (sym_n + 3'd3));
  wire                   inb  = (k_p0 >= -ku) && (k_p0 <= ku);
  wire                   kz   = (k_p0 == {SC_W{1'b0}});
  wire                   used = inb & ~kz;
  wire                   grid = inb & (f_p0 == 3'd0);
  wire                   pil  = used & (f_p0 == 3'd0) & (ph_p0 == sym_s);

  function [15:0] neg_sat;
    input [15:0] x;
    begin
      neg_sat = (x == 16'h8000) ? 16'h7FFF : (~x + 16'd1);
    end
  endfunction

  reg                    v_p1;
  reg                    sos_p1;
  reg                    eos_p1;
  reg  signed [SC_W-1:0] k_p1;
  reg  [1:0]             a_p1;
  reg  [2:0]             f_p1;
  reg  [1:0]             ph_p1;
  reg  [KIND_W-1:0]      kind_p1;
  reg                    grid_p1;
  reg                    pil_p1;
  reg                    odd_p1;
  reg                    pop_p1;
  reg                    end_p1;
  reg                    dc0_p1;
  reg                    dc1_p1;
  reg                    kz_p1;
  reg  [15:0]            ri_p1;
  reg  [15:0]            rq_p1;
  reg  [15:0]            li_p1;
  reg  [15:0]            lq_p1;

  wire signed [SC_W-1:0] gsp   = $signed({{(SC_W-1){1'b0}}, 1'b1} << sym_lg);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_p1 <= 1'b0;
    else v_p1 <= v_p0;
  end

  always @(posedge clk) begin
    sos_p1  <= sos_p0;
    eos_p1  <= eos_p0;
    k_p1    <= k_p0;
    a_p1    <= a_p0;
    f_p1    <= f_p0;
    ph_p1   <= ph_p0;
    grid_p1 <= grid;
    pil_p1  <= pil & ~sym_pre;
    odd_p1  <= used & k_p0[0] & sym_pre;
    kz_p1   <= kz;
    end_p1  <= (a_p0 == 2'd0) & (k_p0 == ku + {{(SC_W-3){1'b0}}, 3'd4});
    pop_p1  <= (a_p0 == 2'd0) & ((grid & (k_p0 != -ku)) | (k_p0 == ku + 1'b1));
    dc0_p1  <= (k_p0 > 0) & (k_p0 < gsp);
    dc1_p1  <= (k_p0 < 0) & (k_p0 >= -gsp);
    if (sym_pre) kind_p1 <= (used & ~k_p0[0]) ? KIND_PRE : KIND_GUARD;
    else if (pil) kind_p1 <= KIND_PILOT;
    else kind_p1 <= used ? KIND_DATA : KIND_GUARD;
    ri_p1   <= ri_p0;
    rq_p1   <= rq_p0;
    li_p1   <= c_p0 ? neg_sat(ri_p0) : ri_p0;
    lq_p1   <= c_p0 ? neg_sat(rq_p0) : rq_p0;
  end

  // ===========================================================================
  // Estimate RAM and phase accumulators
  // ===========================================================================
  wire                 rd_req = v_p1 & grid_p1 & ~kz_p1 & (a_p1 == 2'd0) & trk_est & ~sym_pre;
  reg                  wr_pend;
  reg  [RAM_AW-1:0]    wr_addr;
  reg  [WORD_W-1:0]    wr_word;
  wire                 wr_go  = wr_pend & ~rd_req;
  // the bits above the RAM address are the sign of a grid index and not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SC_W-1:0] rd_kg  = k_p1 >>> sym_lg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAM_AW-1:0]    rd_addr = rd_kg[RAM_AW-1:0];
  wire [WORD_W-1:0]    ram_q;

  vz_ram_sp #(
    .DEPTH   (RAM_DEPTH),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .en      (rd_req | wr_go),
    .wr_en   (wr_go),
    .addr    (wr_go ? wr_addr : rd_addr),
    .wr_data (wr_word),
    .rd_data (ram_q)
  );

  // g*dR for every phase at the current grid point
  reg  [31:0] xacc0;
  reg  [31:0] xacc1;
  reg  [31:0] xacc2;
  wire        grid_adv  = v_p1 & grid_p1 & (a_p1 == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xacc0 <= 32'd0;
      xacc1 <= 32'd0;
      xacc2 <= 32'd0;
    end else if (trk_xload) begin
      xacc0 <= trk_xinit[31:0];
      xacc1 <= trk_xinit[63:32];
      xacc2 <= trk_xinit[95:64];
    end else if (grid_adv) begin
      xacc0 <= xacc0 + (trk_dr[31:0] << sym_lg);
      xacc1 <= xacc1 + (trk_dr[63:32] << sym_lg);
      xacc2 <= xacc2 + (trk_dr[95:64] << sym_lg);
    end
  end

  // ===========================================================================
  // P2 : phase of the grid point, RAM word
  // ===========================================================================
  reg                    v_p2;
  reg                    sos_p2;
  reg                    eos_p2;
  reg  signed [SC_W-1:0] k_p2;
  reg  [1:0]             a_p2;
  reg  [2:0]             f_p2;
  reg  [KIND_W-1:0]      kind_p2;
  reg                    grid_p2;
  reg                    pil_p2;
  reg                    odd_p2;
  reg                    pop_p2;
  reg                    end_p2;
  reg                    dc0_p2;
  reg                    dc1_p2;
  reg                    kz_p2;
  reg  [15:0]            ri_p2;
  reg  [15:0]            rq_p2;
  reg  [15:0]            li_p2;
  reg  [15:0]            lq_p2;
  reg  [10:0]            theta_p2;
  reg  signed [4:0]      db_p2;

  // the phase keeps eleven bits for the rounded table index
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [31:0] theta_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [4:0]  db_p1;

  always @(*) begin
    case (ph_p1)
      2'd0:    theta_p1 = trk_dp[31:0] + xacc0;
      2'd1:    theta_p1 = trk_dp[63:32] + xacc1;
      default: theta_p1 = trk_dp[95:64] + xacc2;
    endcase
    case (ph_p1)
      2'd0:    db_p1 = trk_db[4:0];
      2'd1:    db_p1 = trk_db[9:5];
      default: db_p1 = trk_db[14:10];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_p2 <= 1'b0;
    else v_p2 <= v_p1;
  end

  always @(posedge clk) begin
    sos_p2  <= sos_p1;
    eos_p2  <= eos_p1;
    k_p2    <= k_p1;
    a_p2    <= a_p1;
    f_p2    <= f_p1;
    kind_p2 <= kind_p1;
    grid_p2 <= grid_p1;
    pil_p2  <= pil_p1;
    odd_p2  <= odd_p1;
    pop_p2  <= pop_p1;
    end_p2  <= end_p1;
    dc0_p2  <= dc0_p1;
    dc1_p2  <= dc1_p1;
    kz_p2   <= kz_p1;
    ri_p2   <= ri_p1;
    rq_p2   <= rq_p1;
    li_p2   <= li_p1;
    lq_p2   <= lq_p1;
    if (grid_adv) begin
      theta_p2 <= theta_p1[31:21];
      db_p2    <= $signed(db_p1);
    end
  end

  // ===========================================================================
  // P3 : cosine and sine, stored value of this antenna
  // ===========================================================================
  wire [9:0]  ph10     = theta_p2[10:1] + {9'd0, theta_p2[0]};
  wire [9:0]  ph10_cos = ph10 + 10'd256;
  wire [16:0] sin_mag;
  wire [16:0] cos_mag;

  vz_chest_sinrom u_sin (
    .addr (ph10[8] ? (9'd256 - {1'b0, ph10[7:0]}) : {1'b0, ph10[7:0]}),
    .data (sin_mag)
  );

  vz_chest_sinrom u_cos (
    .addr (ph10_cos[8] ? (9'd256 - {1'b0, ph10_cos[7:0]}) : {1'b0, ph10_cos[7:0]}),
    .data (cos_mag)
  );

  reg                    v_p3;
  reg                    sos_p3;
  reg                    eos_p3;
  reg  signed [SC_W-1:0] k_p3;
  reg  [1:0]             a_p3;
  reg  [2:0]             f_p3;
  reg  [KIND_W-1:0]      kind_p3;
  reg                    grid_p3;
  reg                    pil_p3;
  reg                    odd_p3;
  reg                    pop_p3;
  reg                    end_p3;
  reg                    dc0_p3;
  reg                    dc1_p3;
  reg                    kz_p3;
  reg  [15:0]            ri_p3;
  reg  [15:0]            rq_p3;
  reg  [15:0]            li_p3;
  reg  [15:0]            lq_p3;
  reg  signed [17:0]     cos_p3;
  reg  signed [17:0]     sin_p3;
  reg  signed [15:0]     wi_p3;
  reg  signed [15:0]     wq_p3;
  reg  signed [4:0]      db_p3;

  wire grid_adv_p2 = v_p2 & grid_p2 & (a_p2 == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_p3 <= 1'b0;
    else v_p3 <= v_p2;
  end

  always @(posedge clk) begin
    sos_p3  <= sos_p2;
    eos_p3  <= eos_p2;
    k_p3    <= k_p2;
    a_p3    <= a_p2;
    f_p3    <= f_p2;
    kind_p3 <= kind_p2;
    grid_p3 <= grid_p2;
    pil_p3  <= pil_p2;
    odd_p3  <= odd_p2;
    pop_p3  <= pop_p2;
    end_p3  <= end_p2;
    dc0_p3  <= dc0_p2;
    dc1_p3  <= dc1_p2;
    kz_p3   <= kz_p2;
    ri_p3   <= ri_p2;
    rq_p3   <= rq_p2;
    li_p3   <= li_p2;
    lq_p3   <= lq_p2;
    wi_p3   <= ram_q[a_p2*32+:16];
    wq_p3   <= ram_q[a_p2*32+16+:16];
    db_p3   <= db_p2;
    if (grid_adv_p2) begin
      sin_p3 <= ph10[9] ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
      cos_p3 <= ph10_cos[9] ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});
    end
  end

  // ===========================================================================
  // P4 to P6 : rotation and block-exponent shift
  // ===========================================================================
  reg  [4:0]             v_pipe;
  reg  signed [33:0]     m_ic_p4;
  reg  signed [33:0]     m_qs_p4;
  reg  signed [33:0]     m_is_p4;
  reg  signed [33:0]     m_qc_p4;
  reg  signed [4:0]      db_p4;
  reg  signed [34:0]     re_p5;
  reg  signed [34:0]     im_p5;
  reg  [4:0]             sh_p5;
  reg  signed [34:0]     re_p6;
  reg  signed [34:0]     im_p6;

  always @(posedge clk) begin
    m_ic_p4 <= wi_p3 * cos_p3;
    m_qs_p4 <= wq_p3 * sin_p3;
    m_is_p4 <= wi_p3 * sin_p3;
    m_qc_p4 <= wq_p3 * cos_p3;
    db_p4   <= db_p3;

    re_p5   <= {m_ic_p4[33], m_ic_p4} - {m_qs_p4[33], m_qs_p4};
    im_p5   <= {m_is_p4[33], m_is_p4} + {m_qc_p4[33], m_qc_p4};
    sh_p5   <= 5'd15 - db_p4;

    // shifted one bit short of the full amount, rounded at P7
    re_p6   <= re_p5 >>> sh_p5;
    im_p6   <= im_p5 >>> sh_p5;
  end

  function [15:0] sat16;
    input signed [35:0] x;
    begin
      if (x > 36'sd32767) sat16 = 16'h7FFF;
      else if (x < -36'sd32768) sat16 = 16'h8000;
      else sat16 = x[15:0];
    end
  endfunction

  // sideband delay from P3 to P7
  localparam SB_W = 1 + 1 + SC_W + 2 + 3 + KIND_W + 9 + 64;
  reg  [SB_W-1:0] sb_p4;
  reg  [SB_W-1:0] sb_p5;
  reg  [SB_W-1:0] sb_p6;
  reg  [SB_W-1:0] sb_p7;
  wire [SB_W-1:0] sb_p3 = {sos_p3, eos_p3, k_p3, a_p3, f_p3, kind_p3, grid_p3, pil_p3,
                           odd_p3, pop_p3, dc0_p3, dc1_p3, kz_p3, end_p3, 1'b0,
                           ri_p3, rq_p3, li_p3, lq_p3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_pipe <= 5'd0;
    else v_pipe <= {v_pipe[3:0], v_p3};
  end

  always @(posedge clk) begin
    sb_p4 <= sb_p3;
    sb_p5 <= sb_p4;
    sb_p6 <= sb_p5;
    sb_p7 <= sb_p6;
  end

  wire                   sos_p7  = sb_p7[SB_W-1];
  wire [1:0]             a_p7    = sb_p7[SB_W-3-SC_W-:2];
  wire [KIND_W-1:0]      kind_p7 = sb_p7[SB_W-8-SC_W-:KIND_W];
  // flags also carry pop, subcarrier-0 and spare bits used only after P8
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0]             fl_p7   = sb_p7[64+:9];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0]            li_p7   = sb_p7[16+:16];
  wire [15:0]            lq_p7   = sb_p7[0+:16];
  wire                   pil_p7  = fl_p7[7];
  wire                   odd_p7  = fl_p7[6];
  wire                   kz_p7   = fl_p7[2];

  // ===========================================================================
  // P7 : aligned estimate
  // ===========================================================================
  reg  [15:0] al_i_p7;
  reg  [15:0] al_q_p7;

  always @(posedge clk) begin
    al_i_p7 <= sat16((re_p6 + 35'sd1) >>> 1);
    al_q_p7 <= sat16((im_p6 + 35'sd1) >>> 1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_valid_p7 <= 1'b0;
    else est_valid_p7 <= v_pipe[2];
  end

  // statistics tap registered alongside P7
  always @(*) begin
    est_sos_p7    = sos_p7;
    est_end_p7    = fl_p7[1];
    est_pre_p7    = sym_pre;
    est_stat_p7   = (pil_p7 | (kind_p7 == KIND_PRE)) & trk_upd;
    est_odd_p7    = odd_p7 & trk_upd;
    est_dcmark_p7 = kz_p7 & (a_p7 == 2'd0) & (sym_pre | (sym_s == 2'd0));
    est_ant_p7    = a_p7;
    est_li_p7     = li_p7;
    est_lq_p7     = lq_p7;
    est_hi_p7     = al_i_p7;
    est_hq_p7     = al_q_p7;
  end

  // ===========================================================================
  // P8 : time-filter increment
  // ===========================================================================
  wire signed [16:0] err_i = $signed({li_p7[15], li_p7}) - $signed({al_i_p7[15], al_i_p7});
  wire signed [16:0] err_q = $signed({lq_p7[15], lq_p7}) - $signed({al_q_p7[15], al_q_p7});
  wire signed [16:0] tf_rnd = (reg_ce_tf_shift == 3'd0) ? 17'sd0
                              : $signed(17'd1 << (reg_ce_tf_shift - 3'd1));

  reg  signed [17:0]     inc_i_p8;
  reg  signed [17:0]     inc_q_p8;
  reg  [15:0]            al_i_p8;
  reg  [15:0]            al_q_p8;
  reg  [SB_W-1:0]        sb_p8;

  always @(posedge clk) begin
    inc_i_p8 <= ($signed({err_i[16], err_i}) + $signed({tf_rnd[16], tf_rnd})) >>> reg_ce_tf_shift;
    inc_q_p8 <= ($signed({err_q[16], err_q}) + $signed({tf_rnd[16], tf_rnd})) >>> reg_ce_tf_shift;
    al_i_p8  <= al_i_p7;
    al_q_p8  <= al_q_p7;
    sb_p8    <= sb_p7;
  end

  // ===========================================================================
  // P9 : grid value and item out
  // ===========================================================================
  wire                   v_p8    = v_pipe[4];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0]             fl_p8   = sb_p8[64+:9];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0]             a_p8    = sb_p8[SB_W-3-SC_W-:2];
  wire signed [SC_W-1:0] k_p8    = sb_p8[SB_W-3-:SC_W];
  wire [15:0]            li_p8   = sb_p8[16+:16];
  wire [15:0]            lq_p8   = sb_p8[0+:16];
  wire                   grid_p8 = fl_p8[8];
  wire                   pil_p8  = fl_p8[7];

  wire signed [35:0] sum_i = $signed({{20{al_i_p8[15]}}, al_i_p8}) + $signed({{18{inc_i_p8[17]}}, inc_i_p8});
  wire signed [35:0] sum_q = $signed({{20{al_q_p8[15]}}, al_q_p8}) + $signed({{18{inc_q_p8[17]}}, inc_q_p8});
  wire [15:0] new_i = sat16(sum_i);
  wire [15:0] new_q = sat16(sum_q);
  reg  [15:0] val_i;
  reg  [15:0] val_q;

  always @(*) begin
    if (!trk_est) begin
      val_i = 16'd0;
      val_q = 16'd0;
    end else if (sym_pre) begin
      val_i = li_p8;
      val_q = lq_p8;
    end else if (pil_p8) begin
      val_i = new_i;
      val_q = new_q;
    end else begin
      val_i = al_i_p8;
      val_q = al_q_p8;
    end
  end

  // the oldest word slot shifts out unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [WORD_W-1:0] word_acc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] word_next = {val_q, val_i, word_acc[WORD_W-1:32]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SC_W-1:0] wr_kg = k_p8 >>> sym_lg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              word_done = v_p8 & grid_p8 & (a_p8 == ANT_LAST[1:0]);
  wire              word_wr   = word_done & trk_est & ~fl_p8[2] & (sym_pre | (pil_p8 & trk_upd));

  always @(posedge clk) begin
    if (v_p8 & grid_p8) word_acc <= word_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_gw_valid <= 1'b0;
      wr_pend      <= 1'b0;
    end else begin
      est_gw_valid <= word_done;
      if (word_wr) wr_pend <= 1'b1;
      else if (wr_go) wr_pend <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (word_done) est_gw_data <= word_next;
    if (word_wr) begin
      wr_word <= word_next;
      wr_addr <= wr_kg[RAM_AW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_valid_p9 <= 1'b0;
    else est_valid_p9 <= v_p8;
  end

  always @(posedge clk) begin
    est_sos_p9  <= sb_p8[SB_W-1];
    est_eos_p9  <= sb_p8[SB_W-2];
    est_k_p9    <= k_p8;
    est_ant_p9  <= a_p8;
    est_f_p9    <= sb_p8[SB_W-5-SC_W-:3];
    est_kind_p9 <= sb_p8[SB_W-8-SC_W-:KIND_W];
    est_lg_p9   <= sym_lg;
    est_pop_p9  <= fl_p8[5];
    est_dc0_p9  <= fl_p8[4];
    est_dc1_p9  <= fl_p8[3];
    est_ri_p9   <= sb_p8[48+:16];
    est_rq_p9   <= sb_p8[32+:16];
  end

endmodule
