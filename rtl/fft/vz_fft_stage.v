// =============================================================================
// vz_fft_stage.v : single-path delay feedback butterfly stage
// =============================================================================

`include "vz_ports.vh"

module vz_fft_stage #(
  parameter NUM_ANT    = 4,
  parameter LOG2_DELAY = 0,
  parameter DATA_W     = 18,
  parameter RAM_BITS   = 4096,
  parameter KEEP_CODE  = 0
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

  localparam POS_W      = LOG2_DELAY + 2;
  localparam RAW_W      = DATA_W + 1;
  localparam GROUP_BITS = (NUM_ANT * (2 * DATA_W + 1) + 5) << LOG2_DELAY;
  localparam USE_SP     = (GROUP_BITS > RAM_BITS) ? 1 : 0;
  localparam RADIX4     = (LOG2_DELAY % 2 == 0) ? 1 : 0;

  // ---------------------------------------------------------------------------
  // Position in the symbol
  // ---------------------------------------------------------------------------
  // A stage larger than the symbol never sees position bit LOG2_DELAY set,
  // so it passes every item through its line unchanged.
  reg  [POS_W-1:0] pos_q;
  wire [POS_W-1:0] pos_now;
  wire             bf_now;
  wire             rot_now;

  assign pos_now = (in_slot != 2'd0) ? pos_q :
                   in_sos            ? {POS_W{1'b0}} :
                                       pos_q + 1'b1;
  assign bf_now  = in_tok & in_valid & pos_now[LOG2_DELAY];
  assign rot_now = (RADIX4 == 1) & pos_now[POS_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      pos_q <= {POS_W{1'b0}};
    else if (in_tok & in_valid)
      pos_q <= pos_now;
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  wire              line_valid;
  wire              line_sos;
  wire [2:0]        line_ncode;
  wire              line_sat;
  wire [DATA_W-1:0] line_re;
  wire [DATA_W-1:0] line_im;
  reg               wb_en;
  // The register-file line keeps its own write order and ignores the slot
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [1:0]        wb_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  reg               wb_valid;
  reg               wb_sos;
  reg  [2:0]        wb_ncode;
  reg               wb_sat;
  reg  [DATA_W-1:0] wb_re;
  reg  [DATA_W-1:0] wb_im;

  generate
    if (USE_SP == 1) begin : g_sp
      vz_fft_delay_sp #(
        .NUM_ANT    (NUM_ANT),
        .LOG2_DELAY (LOG2_DELAY),
        .DATA_W     (DATA_W)
      ) u_line (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd_tok     (in_tok),
        .rd_slot    (in_slot),
        .rd_valid   (line_valid),
        .rd_sos     (line_sos),
        .rd_ncode   (line_ncode),
        .rd_sat     (line_sat),
        .rd_re      (line_re),
        .rd_im      (line_im),
        .wr_en      (wb_en),
        .wr_slot    (wb_slot),
        .wr_valid   (wb_valid),
        .wr_sos     (wb_sos),
        .wr_ncode   (wb_ncode),
        .wr_sat     (wb_sat),
        .wr_re      (wb_re),
        .wr_im      (wb_im)
      );
    end else begin : g_rf
      vz_fft_delay_rf #(
        .NUM_ANT    (NUM_ANT),
        .LOG2_DELAY (LOG2_DELAY),
        .DATA_W     (DATA_W)
      ) u_line (
        .clk        (clk),
        .rst_n      (rst_n),
        .rd_tok     (in_tok),
        .rd_valid   (line_valid),
        .rd_sos     (line_sos),
        .rd_ncode   (line_ncode),
        .rd_sat     (line_sat),
        .rd_re      (line_re),
        .rd_im      (line_im),
        .wr_en      (wb_en),
        .wr_valid   (wb_valid),
        .wr_sos     (wb_sos),
        .wr_ncode   (wb_ncode),
        .wr_sat     (wb_sat),
        .wr_re      (wb_re),
        .wr_im      (wb_im)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // s1: new item beside the line output
  // ---------------------------------------------------------------------------
  reg               tok_s1;
  reg  [1:0]        slot_s1;
  reg               bf_s1;
  reg               rot_s1;
  reg               valid_s1;
  reg               sos_s1;
  reg  [2:0]        ncode_s1;
  reg               sat_s1;
  reg  [DATA_W-1:0] re_s1;
  reg  [DATA_W-1:0] im_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s1   <= 1'b0;
      slot_s1  <= 2'd0;
      bf_s1    <= 1'b0;
      rot_s1   <= 1'b0;
      valid_s1 <= 1'b0;
      sos_s1   <= 1'b0;
    end else begin
      tok_s1   <= in_tok;
      slot_s1  <= in_slot;
      bf_s1    <= bf_now;
      rot_s1   <= rot_now;
      valid_s1 <= in_tok & in_valid;
      sos_s1   <= in_tok & in_sos;
    end
  end

  always @(posedge clk) begin
    ncode_s1 <= in_ncode;
    sat_s1   <= in_sat;
    re_s1    <= in_re;
    im_s1    <= in_im;
  end

  // ---------------------------------------------------------------------------
  // s2: butterfly, or pass as doubled values
  // ---------------------------------------------------------------------------
  // In the upper half of a radix-2^2 block the new item is taken times -j.
  // A passed value is doubled so that s3 rounds every path the same way.
  wire [DATA_W-1:0] b_re;
  wire [DATA_W-1:0] b_im;
  wire              b_im_neg;
  wire [RAW_W-1:0]  a_re_x;
  wire [RAW_W-1:0]  a_im_x;
  wire [RAW_W-1:0]  b_re_x;
  wire [RAW_W-1:0]  b_im_x;
  wire [RAW_W-1:0]  sum_re;
  wire [RAW_W-1:0]  sum_im;
  wire [RAW_W-1:0]  dif_re;
  wire [RAW_W-1:0]  dif_im;

  assign b_re     = rot_s1 ? im_s1 : re_s1;
  assign b_im     = rot_s1 ? re_s1 : im_s1;
  assign b_im_neg = rot_s1;
  assign a_re_x   = {line_re[DATA_W-1], line_re};
  assign a_im_x   = {line_im[DATA_W-1], line_im};
  assign b_re_x   = {b_re[DATA_W-1], b_re};
  assign b_im_x   = {b_im[DATA_W-1], b_im};

  assign sum_re = a_re_x + b_re_x;
  assign sum_im = b_im_neg ? a_im_x - b_im_x : a_im_x + b_im_x;
  assign dif_re = a_re_x - b_re_x;
  assign dif_im = b_im_neg ? a_im_x + b_im_x : a_im_x - b_im_x;

  reg               tok_s2;
  reg  [1:0]        slot_s2;
  reg               out_valid_s2;
  reg               out_sos_s2;
  reg  [2:0]        out_ncode_s2;
  reg               out_sat_s2;
  reg  [RAW_W-1:0]  out_re_s2;
  reg  [RAW_W-1:0]  out_im_s2;
  reg               wb_valid_s2;
  reg               wb_sos_s2;
  reg  [2:0]        wb_ncode_s2;
  reg               wb_sat_s2;
  reg  [RAW_W-1:0]  wb_re_s2;
  reg  [RAW_W-1:0]  wb_im_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s2       <= 1'b0;
      slot_s2      <= 2'd0;
      out_valid_s2 <= 1'b0;
      out_sos_s2   <= 1'b0;
      wb_valid_s2  <= 1'b0;
      wb_sos_s2    <= 1'b0;
    end else begin
      tok_s2       <= tok_s1;
      slot_s2      <= slot_s1;
      out_valid_s2 <= tok_s1 & line_valid;
      out_sos_s2   <= tok_s1 & line_sos;
      wb_valid_s2  <= valid_s1;
      wb_sos_s2    <= sos_s1;
    end
  end

  always @(posedge clk) begin
    out_ncode_s2 <= line_ncode;
    wb_ncode_s2  <= ncode_s1;
    out_sat_s2   <= bf_s1 ? (line_sat | sat_s1) : line_sat;
    wb_sat_s2    <= bf_s1 ? (line_sat | sat_s1) : sat_s1;
    out_re_s2    <= bf_s1 ? sum_re : {line_re, 1'b0};
    out_im_s2    <= bf_s1 ? sum_im : {line_im, 1'b0};
    wb_re_s2     <= bf_s1 ? dif_re : {re_s1, 1'b0};
    wb_im_s2     <= bf_s1 ? dif_im : {im_s1, 1'b0};
  end

  // ---------------------------------------------------------------------------
  // s3: halve with rounding, saturate
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] out_re_rnd;
  wire [DATA_W-1:0] out_im_rnd;
  wire [DATA_W-1:0] wb_re_rnd;
  wire [DATA_W-1:0] wb_im_rnd;
  wire              out_re_ovf;
  wire              out_im_ovf;
  wire              wb_re_ovf;
  wire              wb_im_ovf;

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_out_re (
    .raw      (out_re_s2),
    .result   (out_re_rnd),
    .overflow (out_re_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_out_im (
    .raw      (out_im_s2),
    .result   (out_im_rnd),
    .overflow (out_im_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_wb_re (
    .raw      (wb_re_s2),
    .result   (wb_re_rnd),
    .overflow (wb_re_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_wb_im (
    .raw      (wb_im_s2),
    .result   (wb_im_rnd),
    .overflow (wb_im_ovf)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tok   <= 1'b0;
      out_slot  <= 2'd0;
      out_valid <= 1'b0;
      out_sos   <= 1'b0;
      wb_en     <= 1'b0;
      wb_slot   <= 2'd0;
      wb_valid  <= 1'b0;
      wb_sos    <= 1'b0;
    end else begin
      out_tok   <= tok_s2;
      out_slot  <= slot_s2;
      out_valid <= out_valid_s2;
      out_sos   <= out_sos_s2;
      wb_en     <= tok_s2;
      wb_slot   <= slot_s2;
      wb_valid  <= wb_valid_s2;
      wb_sos    <= wb_sos_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Full sums on request
  // ---------------------------------------------------------------------------
  // With KEEP_CODE set, the N code field of an item carries a keep count, and
  // a butterfly whose count exceeds LOG2_DELAY keeps its sum and difference
  // unhalved. The default leaves every stage halving, as the FFT needs.
  wire [DATA_W-1:0] out_re_res;
  wire [DATA_W-1:0] out_im_res;
  wire [DATA_W-1:0] wb_re_res;
  wire [DATA_W-1:0] wb_im_res;
  wire              out_ovf;
  wire              wb_ovf;

  generate
    if (KEEP_CODE == 1) begin : g_keep
      localparam [DATA_W-1:0] MAX_POS = {1'b0, {(DATA_W-1){1'b1}}};
      localparam [DATA_W-1:0] MAX_NEG = {1'b1, {(DATA_W-1){1'b0}}};

      reg               keep_s2;
      wire              out_re_full_ovf;
      wire              out_im_full_ovf;
      wire              wb_re_full_ovf;
      wire              wb_im_full_ovf;
      wire [DATA_W-1:0] out_re_full;
      wire [DATA_W-1:0] out_im_full;
      wire [DATA_W-1:0] wb_re_full;
      wire [DATA_W-1:0] wb_im_full;

      always @(posedge clk)
        keep_s2 <= bf_s1 & ({29'd0, ncode_s1} > LOG2_DELAY);

      // saturate the unhalved sums
      assign out_re_full_ovf = out_re_s2[RAW_W-1] != out_re_s2[DATA_W-1];
      assign out_im_full_ovf = out_im_s2[RAW_W-1] != out_im_s2[DATA_W-1];
      assign wb_re_full_ovf  = wb_re_s2[RAW_W-1] != wb_re_s2[DATA_W-1];
      assign wb_im_full_ovf  = wb_im_s2[RAW_W-1] != wb_im_s2[DATA_W-1];

      assign out_re_full = !out_re_full_ovf   ? out_re_s2[DATA_W-1:0] :
                           out_re_s2[RAW_W-1] ? MAX_NEG : MAX_POS;
      assign out_im_full = !out_im_full_ovf   ? out_im_s2[DATA_W-1:0] :
                           out_im_s2[RAW_W-1] ? MAX_NEG : MAX_POS;
      assign wb_re_full  = !wb_re_full_ovf    ? wb_re_s2[DATA_W-1:0] :
                           wb_re_s2[RAW_W-1]  ? MAX_NEG : MAX_POS;
      assign wb_im_full  = !wb_im_full_ovf    ? wb_im_s2[DATA_W-1:0] :
                           wb_im_s2[RAW_W-1]  ? MAX_NEG : MAX_POS;

      assign out_re_res = keep_s2 ? out_re_full : out_re_rnd;
      assign out_im_res = keep_s2 ? out_im_full : out_im_rnd;
      assign wb_re_res  = keep_s2 ? wb_re_full  : wb_re_rnd;
      assign wb_im_res  = keep_s2 ? wb_im_full  : wb_im_rnd;
      assign out_ovf    = keep_s2 ? (out_re_full_ovf | out_im_full_ovf) :
                                    (out_re_ovf | out_im_ovf);
      assign wb_ovf     = keep_s2 ? (wb_re_full_ovf | wb_im_full_ovf) :
                                    (wb_re_ovf | wb_im_ovf);
    end else begin : g_halve
      assign out_re_res = out_re_rnd;
      assign out_im_res = out_im_rnd;
      assign wb_re_res  = wb_re_rnd;
      assign wb_im_res  = wb_im_rnd;
      assign out_ovf    = out_re_ovf | out_im_ovf;
      assign wb_ovf     = wb_re_ovf | wb_im_ovf;
    end
  endgenerate

  always @(posedge clk) begin
    out_ncode <= out_ncode_s2;
    out_sat   <= out_sat_s2 | out_ovf;
    out_re    <= out_re_res;
    out_im    <= out_im_res;
    wb_ncode  <= wb_ncode_s2;
    wb_sat    <= wb_sat_s2 | wb_ovf;
    wb_re     <= wb_re_res;
    wb_im     <= wb_im_res;
  end

endmodule
