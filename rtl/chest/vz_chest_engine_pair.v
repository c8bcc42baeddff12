// =============================================================================
// vz_chest_engine_pair.v : last butterfly stage held in registers
// =============================================================================

`include "vz_ports.vh"

module vz_chest_engine_pair #(
  parameter NUM_ANT = 2,
  parameter DATA_W  = 18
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

  localparam RAW_W  = DATA_W + 1;
  localparam HIST_N = (NUM_ANT > 1) ? NUM_ANT - 1 : 1;

  localparam [DATA_W-1:0] MAX_POS = {1'b0, {(DATA_W-1){1'b1}}};
  localparam [DATA_W-1:0] MAX_NEG = {1'b1, {(DATA_W-1){1'b0}}};

  // ---------------------------------------------------------------------------
  // Position in the pass
  // ---------------------------------------------------------------------------
  reg  [1:0] pos_q;
  wire [1:0] pos_now;
  wire       bf_now;
  wire       rot_now;

  assign pos_now = (in_slot != 2'd0) ? pos_q :
                   in_sos            ? 2'd0  :
                                       pos_q + 2'd1;
  assign bf_now  = in_tok & in_valid & pos_now[0];
  assign rot_now = pos_now[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      pos_q <= 2'd0;
    else if (in_tok & in_valid)
      pos_q <= pos_now;
  end

  // ---------------------------------------------------------------------------
  // Input history, one group deep
  // ---------------------------------------------------------------------------
  // A butterfly partner is always a plain input one group back, so the items
  // are kept as they arrived. Results that leave one group later wait in the
  // result history of s3 instead of a feedback line.
  reg              hist_valid [0:NUM_ANT-1];
  reg              hist_sos   [0:NUM_ANT-1];
  reg [2:0]        hist_ncode [0:NUM_ANT-1];
  reg              hist_sat   [0:NUM_ANT-1];
  reg [DATA_W-1:0] hist_re    [0:NUM_ANT-1];
  reg [DATA_W-1:0] hist_im    [0:NUM_ANT-1];

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_ANT; k = k + 1) begin
        hist_valid[k] <= 1'b0;
        hist_sos[k]   <= 1'b0;
      end
    end else if (in_tok) begin
      hist_valid[0] <= in_valid;
      hist_sos[0]   <= in_sos;
      for (k = 1; k < NUM_ANT; k = k + 1) begin
        hist_valid[k] <= hist_valid[k-1];
        hist_sos[k]   <= hist_sos[k-1];
      end
    end
  end

  always @(posedge clk) begin
    if (in_tok) begin
      hist_ncode[0] <= in_ncode;
      hist_sat[0]   <= in_sat;
      hist_re[0]    <= in_re;
      hist_im[0]    <= in_im;
      for (k = 1; k < NUM_ANT; k = k + 1) begin
        hist_ncode[k] <= hist_ncode[k-1];
        hist_sat[k]   <= hist_sat[k-1];
        hist_re[k]    <= hist_re[k-1];
        hist_im[k]    <= hist_im[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // s1: new item beside the item one group back
  // ---------------------------------------------------------------------------
  reg               tok_s1;
  reg  [1:0]        slot_s1;
  reg               bf_s1;
  reg               rot_s1;
  reg               a_valid_s1;
  reg               a_sos_s1;
  reg  [2:0]        a_ncode_s1;
  reg               a_sat_s1;
  reg  [DATA_W-1:0] a_re_s1;
  reg  [DATA_W-1:0] a_im_s1;
  reg  [2:0]        ncode_s1;
  reg               sat_s1;
  reg  [DATA_W-1:0] re_s1;
  reg  [DATA_W-1:0] im_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s1     <= 1'b0;
      slot_s1    <= 2'd0;
      bf_s1      <= 1'b0;
      rot_s1     <= 1'b0;
      a_valid_s1 <= 1'b0;
      a_sos_s1   <= 1'b0;
    end else begin
      tok_s1     <= in_tok;
      slot_s1    <= in_slot;
      bf_s1      <= bf_now;
      rot_s1     <= rot_now;
      a_valid_s1 <= hist_valid[NUM_ANT-1];
      a_sos_s1   <= hist_sos[NUM_ANT-1];
    end
  end

  always @(posedge clk) begin
    a_ncode_s1 <= hist_ncode[NUM_ANT-1];
    a_sat_s1   <= hist_sat[NUM_ANT-1];
    a_re_s1    <= hist_re[NUM_ANT-1];
    a_im_s1    <= hist_im[NUM_ANT-1];
    ncode_s1   <= in_ncode;
    sat_s1     <= in_sat;
    re_s1      <= in_re;
    im_s1      <= in_im;
  end

  // ---------------------------------------------------------------------------
  // s2: butterfly
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] b_re;
  wire [DATA_W-1:0] b_im;
  wire [RAW_W-1:0]  a_re_x;
  wire [RAW_W-1:0]  a_im_x;
  wire [RAW_W-1:0]  b_re_x;
  wire [RAW_W-1:0]  b_im_x;
  wire [RAW_W-1:0]  sum_re;
  wire [RAW_W-1:0]  sum_im;
  wire [RAW_W-1:0]  dif_re;
  wire [RAW_W-1:0]  dif_im;

  assign b_re   = rot_s1 ? im_s1 : re_s1;
  assign b_im   = rot_s1 ? re_s1 : im_s1;
  assign a_re_x = {a_re_s1[DATA_W-1], a_re_s1};
  assign a_im_x = {a_im_s1[DATA_W-1], a_im_s1};
  assign b_re_x = {b_re[DATA_W-1], b_re};
  assign b_im_x = {b_im[DATA_W-1], b_im};

  assign sum_re = a_re_x + b_re_x;
  assign sum_im = rot_s1 ? a_im_x - b_im_x : a_im_x + b_im_x;
  assign dif_re = a_re_x - b_re_x;
  assign dif_im = rot_s1 ? a_im_x + b_im_x : a_im_x - b_im_x;

  reg               tok_s2;
  reg  [1:0]        slot_s2;
  reg               bf_s2;
  reg               keep_s2;
  reg               out_valid_s2;
  reg               out_sos_s2;
  reg  [2:0]        out_ncode_s2;
  reg               bf_sat_s2;
  reg               wb_sat_s2;
  reg  [RAW_W-1:0]  sum_re_s2;
  reg  [RAW_W-1:0]  sum_im_s2;
  reg  [RAW_W-1:0]  wb_re_s2;
  reg  [RAW_W-1:0]  wb_im_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s2       <= 1'b0;
      slot_s2      <= 2'd0;
      out_valid_s2 <= 1'b0;
      out_sos_s2   <= 1'b0;
    end else begin
      tok_s2       <= tok_s1;
      slot_s2      <= slot_s1;
      out_valid_s2 <= tok_s1 & a_valid_s1;
      out_sos_s2   <= tok_s1 & a_sos_s1;
    end
  end

  always @(posedge clk) begin
    bf_s2        <= bf_s1;
    keep_s2      <= bf_s1 & (ncode_s1 != 3'd0);
    out_ncode_s2 <= a_ncode_s1;
    bf_sat_s2    <= a_sat_s1 | sat_s1;
    wb_sat_s2    <= bf_s1 ? (a_sat_s1 | sat_s1) : sat_s1;
    sum_re_s2    <= sum_re;
    sum_im_s2    <= sum_im;
    wb_re_s2     <= bf_s1 ? dif_re : {re_s1, 1'b0};
    wb_im_s2     <= bf_s1 ? dif_im : {im_s1, 1'b0};
  end

  // ---------------------------------------------------------------------------
  // s3: halve or keep, saturate
  // ---------------------------------------------------------------------------
  wire [DATA_W-1:0] sum_re_half;
  wire [DATA_W-1:0] sum_im_half;
  wire [DATA_W-1:0] wb_re_half;
  wire [DATA_W-1:0] wb_im_half;
  wire              sum_re_half_ovf;
  wire              sum_im_half_ovf;
  wire              wb_re_half_ovf;
  wire              wb_im_half_ovf;

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_sum_re (
    .raw      (sum_re_s2),
    .result   (sum_re_half),
    .overflow (sum_re_half_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_sum_im (
    .raw      (sum_im_s2),
    .result   (sum_im_half),
    .overflow (sum_im_half_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_wb_re (
    .raw      (wb_re_s2),
    .result   (wb_re_half),
    .overflow (wb_re_half_ovf)
  );

  vz_fft_halve #(
    .DATA_W   (DATA_W)
  ) u_halve_wb_im (
    .raw      (wb_im_s2),
    .result   (wb_im_half),
    .overflow (wb_im_half_ovf)
  );

  wire              sum_re_full_ovf;
  wire              sum_im_full_ovf;
  wire              wb_re_full_ovf;
  wire              wb_im_full_ovf;
  wire [DATA_W-1:0] sum_re_full;
  wire [DATA_W-1:0] sum_im_full;
  wire [DATA_W-1:0] wb_re_full;
  wire [DATA_W-1:0] wb_im_full;

  assign sum_re_full_ovf = sum_re_s2[RAW_W-1] != sum_re_s2[DATA_W-1];
  assign sum_im_full_ovf = sum_im_s2[RAW_W-1] != sum_im_s2[DATA_W-1];
  assign wb_re_full_ovf  = wb_re_s2[RAW_W-1] != wb_re_s2[DATA_W-1];
  assign wb_im_full_ovf  = wb_im_s2[RAW_W-1] != wb_im_s2[DATA_W-1];

  assign sum_re_full = !sum_re_full_ovf   ? sum_re_s2[DATA_W-1:0] :
                       sum_re_s2[RAW_W-1] ? MAX_NEG : MAX_POS;
  assign sum_im_full = !sum_im_full_ovf   ? sum_im_s2[DATA_W-1:0] :
                       sum_im_s2[RAW_W-1] ? MAX_NEG : MAX_POS;
  assign wb_re_full  = !wb_re_full_ovf    ? wb_re_s2[DATA_W-1:0] :
                       wb_re_s2[RAW_W-1]  ? MAX_NEG : MAX_POS;
  assign wb_im_full  = !wb_im_full_ovf    ? wb_im_s2[DATA_W-1:0] :
                       wb_im_s2[RAW_W-1]  ? MAX_NEG : MAX_POS;

  wire [DATA_W-1:0] sum_re_res;
  wire [DATA_W-1:0] sum_im_res;
  wire [DATA_W-1:0] wb_re_res;
  wire [DATA_W-1:0] wb_im_res;
  wire              sum_ovf;
  wire              wb_ovf;

  assign sum_re_res = keep_s2 ? sum_re_full : sum_re_half;
  assign sum_im_res = keep_s2 ? sum_im_full : sum_im_half;
  assign wb_re_res  = keep_s2 ? wb_re_full  : wb_re_half;
  assign wb_im_res  = keep_s2 ? wb_im_full  : wb_im_half;
  assign sum_ovf    = keep_s2 ? (sum_re_full_ovf | sum_im_full_ovf) :
                                (sum_re_half_ovf | sum_im_half_ovf);
  assign wb_ovf     = keep_s2 ? (wb_re_full_ovf | wb_im_full_ovf) :
                                (wb_re_half_ovf | wb_im_half_ovf);

  // result history
  reg              res_sat [0:HIST_N];
  reg [DATA_W-1:0] res_re  [0:HIST_N];
  reg [DATA_W-1:0] res_im  [0:HIST_N];

  always @(posedge clk) begin
    if (tok_s2) begin
      res_sat[0] <= wb_sat_s2 | wb_ovf;
      res_re[0]  <= wb_re_res;
      res_im[0]  <= wb_im_res;
      for (k = 1; k <= HIST_N; k = k + 1) begin
        res_sat[k] <= res_sat[k-1];
        res_re[k]  <= res_re[k-1];
        res_im[k]  <= res_im[k-1];
      end
    end
  end

  // output, the stored result of one group back outside butterflies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tok   <= 1'b0;
      out_slot  <= 2'd0;
      out_valid <= 1'b0;
      out_sos   <= 1'b0;
    end else begin
      out_tok   <= tok_s2;
      out_slot  <= slot_s2;
      out_valid <= out_valid_s2;
      out_sos   <= out_sos_s2;
    end
  end

  always @(posedge clk) begin
    out_ncode <= out_ncode_s2;
    out_sat   <= bf_s2 ? (bf_sat_s2 | sum_ovf) : res_sat[HIST_N];
    out_re    <= bf_s2 ? sum_re_res : res_re[HIST_N];
    out_im    <= bf_s2 ? sum_im_res : res_im[HIST_N];
  end

endmodule
