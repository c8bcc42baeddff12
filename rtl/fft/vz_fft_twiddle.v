// =============================================================================
// vz_fft_twiddle.v : radix-2^2 twiddle multiplier between stage pairs
// =============================================================================

`include "vz_ports.vh"

module vz_fft_twiddle #(
  parameter LOG2_DELAY = 2,
  parameter DATA_W     = 18
) (
  input  wire              clk,
  input  wire              rst_n,

  input  wire              in_tok,
  input  wire [1:0]        in_slot,
  input  wire              in_valid,
  input  wire              in_sos,
  input  wire [2:0]        in_ncode,
  input  wire              in_sat,
  input  wire [DATA_W-1:0] in_re,
  input  wire [DATA_W-1:0] in_im,

  output reg               out_tok,
  output reg  [1:0]        out_slot,
  output reg               out_valid,
  output reg               out_sos,
  output reg  [2:0]        out_ncode,
  output reg               out_sat,
  output reg  [DATA_W-1:0] out_re,
  output reg  [DATA_W-1:0] out_im
);

  localparam POS_W   = LOG2_DELAY + 2;
  localparam EXP_W   = 12;
  localparam TW_W    = 18;
  localparam TW_FRAC = 16;
  localparam PROD_W  = DATA_W + TW_W;
  localparam ACC_W   = PROD_W + 1;
  localparam RND_W   = ACC_W - TW_FRAC;
  localparam DELAY   = 5;

  // control word beside the data delay
  localparam CTRL_NCODE = 0;
  localparam CTRL_SOS   = CTRL_NCODE + 3;
  localparam CTRL_VALID = CTRL_SOS + 1;
  localparam CTRL_SLOT  = CTRL_VALID + 1;
  localparam CTRL_TOK   = CTRL_SLOT + 2;
  localparam CTRL_W     = CTRL_TOK + 1;

  localparam [9:0] OCTANT  = 10'd512;

  // ---------------------------------------------------------------------------
  // Position in the symbol
  // ---------------------------------------------------------------------------
  reg  [POS_W-1:0] pos_q;
  wire [POS_W-1:0] pos_now;

  assign pos_now = (in_slot != 2'd0) ? pos_q :
                   in_sos            ? {POS_W{1'b0}} :
                                       pos_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      pos_q <= {POS_W{1'b0}};
    else if (in_tok & in_valid)
      pos_q <= pos_now;
  end

  // ---------------------------------------------------------------------------
  // Item delay beside the twiddle lookup
  // ---------------------------------------------------------------------------
  reg  [CTRL_W-1:0] ctrl_d [0:DELAY+1];
  reg  [2*DATA_W-1:0] data_d [0:DELAY-1];
  wire [CTRL_W-1:0] ctrl_in;

  assign ctrl_in = {in_tok, in_slot, in_valid & in_tok, in_sos & in_tok, in_ncode};

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k <= DELAY + 1; k = k + 1)
        ctrl_d[k] <= {CTRL_W{1'b0}};
    end else begin
      ctrl_d[0] <= ctrl_in;
      for (k = 1; k <= DELAY + 1; k = k + 1)
        ctrl_d[k] <= ctrl_d[k-1];
    end
  end

  reg sat_d [0:DELAY+1];

  always @(posedge clk) begin
    data_d[0] <= {in_re, in_im};
    sat_d[0]  <= in_sat;
    for (k = 1; k < DELAY; k = k + 1)
      data_d[k] <= data_d[k-1];
    for (k = 1; k <= DELAY + 1; k = k + 1)
      sat_d[k] <= sat_d[k-1];
  end

  // ---------------------------------------------------------------------------
  // t1: position
  // ---------------------------------------------------------------------------
  reg [POS_W-1:0] pos_t1;

  always @(posedge clk)
    pos_t1 <= pos_now;

  // ---------------------------------------------------------------------------
  // t2: exponent over W_4096
  // ---------------------------------------------------------------------------
  // Quarters 0 to 3 of a block of 4D take m times 0, 2, 1 and 3.
  wire [LOG2_DELAY-1:0] m_t1;
  wire [1:0]            quarter_t1;
  wire [POS_W-1:0]      m_ext;
  wire [POS_W-1:0]      exp_t1;
  // Only the low EXP_W bits of the scaled exponent are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXP_W+POS_W-1:0] exp_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [EXP_W-1:0]      exp_t2;

  assign m_t1       = pos_t1[LOG2_DELAY-1:0];
  assign quarter_t1 = pos_t1[POS_W-1 -: 2];
  assign m_ext      = {2'b00, m_t1};
  assign exp_t1     = (quarter_t1 == 2'd0) ? {POS_W{1'b0}} :
                      (quarter_t1 == 2'd1) ? {m_ext[POS_W-2:0], 1'b0} :
                      (quarter_t1 == 2'd2) ? m_ext :
                                             m_ext + {m_ext[POS_W-2:0], 1'b0};

  assign exp_wide = {{EXP_W{1'b0}}, exp_t1} << (EXP_W - POS_W);

  always @(posedge clk)
    exp_t2 <= exp_wide[EXP_W-1:0];

  // ---------------------------------------------------------------------------
  // t3: fold into the first octant
  // ---------------------------------------------------------------------------
  wire [9:0]  rem_t2;
  wire        swap_t2;
  wire [9:0]  mirror_t2;
  reg  [9:0]  addr_t3;
  reg         swap_t3;
  reg  [1:0]  quad_t3;

  assign rem_t2    = exp_t2[9:0];
  assign swap_t2   = rem_t2 > OCTANT;
  assign mirror_t2 = {10{1'b0}} - rem_t2;

  always @(posedge clk) begin
    addr_t3 <= swap_t2 ? mirror_t2 : rem_t2;
    swap_t3 <= swap_t2;
    quad_t3 <= exp_t2[EXP_W-1 -: 2];
  end

  // ---------------------------------------------------------------------------
  // t4: table lookup
  // ---------------------------------------------------------------------------
  wire [TW_W-1:0] rom_cos;
  wire [TW_W-1:0] rom_sin;
  reg  [TW_W-1:0] cos_t4;
  reg  [TW_W-1:0] sin_t4;
  reg  [1:0]      quad_t4;

  vz_fft_twiddle_rom u_rom (
    .addr      (addr_t3),
    .cos_value (rom_cos),
    .sin_value (rom_sin)
  );

  always @(posedge clk) begin
    cos_t4  <= swap_t3 ? rom_sin : rom_cos;
    sin_t4  <= swap_t3 ? rom_cos : rom_sin;
    quad_t4 <= quad_t3;
  end

  // ---------------------------------------------------------------------------
  // t5: quadrant, W = cos - j sin
  // ---------------------------------------------------------------------------
  reg signed [TW_W-1:0] w_re_t5;
  reg signed [TW_W-1:0] w_im_t5;

  always @(posedge clk) begin
    case (quad_t4)
      2'd0: begin
        w_re_t5 <= cos_t4;
        w_im_t5 <= -sin_t4;
      end
      2'd1: begin
        w_re_t5 <= -sin_t4;
        w_im_t5 <= -cos_t4;
      end
      2'd2: begin
        w_re_t5 <= -cos_t4;
        w_im_t5 <= sin_t4;
      end
      default: begin
        w_re_t5 <= sin_t4;
        w_im_t5 <= cos_t4;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // m1: partial products
  // ---------------------------------------------------------------------------
  wire signed [DATA_W-1:0] v_re;
  wire signed [DATA_W-1:0] v_im;
  reg  signed [PROD_W-1:0] rr_m1;
  reg  signed [PROD_W-1:0] ii_m1;
  reg  signed [PROD_W-1:0] ri_m1;
  reg  signed [PROD_W-1:0] ir_m1;

  assign v_re = data_d[DELAY-1][2*DATA_W-1 -: DATA_W];
  assign v_im = data_d[DELAY-1][DATA_W-1:0];

  always @(posedge clk) begin
    rr_m1 <= v_re * w_re_t5;
    ii_m1 <= v_im * w_im_t5;
    ri_m1 <= v_re * w_im_t5;
    ir_m1 <= v_im * w_re_t5;
  end

  // ---------------------------------------------------------------------------
  // m2: sums
  // ---------------------------------------------------------------------------
  reg signed [ACC_W-1:0] re_m2;
  reg signed [ACC_W-1:0] im_m2;

  always @(posedge clk) begin
    re_m2 <= {rr_m1[PROD_W-1], rr_m1} - {ii_m1[PROD_W-1], ii_m1};
    im_m2 <= {ri_m1[PROD_W-1], ri_m1} + {ir_m1[PROD_W-1], ir_m1};
  end

  // ---------------------------------------------------------------------------
  // m3: round half up, saturate
  // ---------------------------------------------------------------------------
  wire [RND_W-1:0]  re_rnd;
  wire [RND_W-1:0]  im_rnd;
  wire              re_ovf;
  wire              im_ovf;
  wire [DATA_W-1:0] re_sat;
  wire [DATA_W-1:0] im_sat;

  assign re_rnd = re_m2[ACC_W-1:TW_FRAC] + {{(RND_W-1){1'b0}}, re_m2[TW_FRAC-1]};
  assign im_rnd = im_m2[ACC_W-1:TW_FRAC] + {{(RND_W-1){1'b0}}, im_m2[TW_FRAC-1]};
  assign re_ovf = (re_rnd[RND_W-1:DATA_W-1] != {(RND_W-DATA_W+1){re_rnd[RND_W-1]}});
  assign im_ovf = (im_rnd[RND_W-1:DATA_W-1] != {(RND_W-DATA_W+1){im_rnd[RND_W-1]}});
  assign re_sat = !re_ovf ? re_rnd[DATA_W-1:0] :
                  re_rnd[RND_W-1] ? {1'b1, {(DATA_W-1){1'b0}}} : {1'b0, {(DATA_W-1){1'b1}}};
  assign im_sat = !im_ovf ? im_rnd[DATA_W-1:0] :
                  im_rnd[RND_W-1] ? {1'b1, {(DATA_W-1){1'b0}}} : {1'b0, {(DATA_W-1){1'b1}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tok   <= 1'b0;
      out_slot  <= 2'd0;
      out_valid <= 1'b0;
      out_sos   <= 1'b0;
    end else begin
      out_tok   <= ctrl_d[DELAY+1][CTRL_TOK];
      out_slot  <= ctrl_d[DELAY+1][CTRL_SLOT +: 2];
      out_valid <= ctrl_d[DELAY+1][CTRL_VALID];
      out_sos   <= ctrl_d[DELAY+1][CTRL_SOS];
    end
  end

  always @(posedge clk) begin
    out_ncode <= ctrl_d[DELAY+1][CTRL_NCODE +: 3];
    out_sat   <= sat_d[DELAY+1] | re_ovf | im_ovf;
    out_re    <= re_sat;
    out_im    <= im_sat;
  end

endmodule
