// =============================================================================
// vz_fft_bfp.v : block floating-point normalization and output bus
// =============================================================================

`include "vz_ports.vh"

module vz_fft_bfp #(
  parameter DATA_W = 18
) (
  input  wire                       clk,
  input  wire                       rst_n,

  // items in natural order with the symbol's shift
  input  wire                       in_valid,
  input  wire                       in_sos,
  input  wire                       in_eos,
  input  wire [1:0]                 in_ant,
  input  wire [`VZ_SC_W-1:0]        in_sc,
  input  wire [4:0]                 in_shift,
  input  wire [DATA_W-1:0]          in_re,
  input  wire [DATA_W-1:0]          in_im,
  input  wire [`VZ_DESC_W-1:0]      in_desc,
  input  wire                       in_sat,

  // frequency-domain bus
  output reg                        fft_valid,
  output reg                        fft_sos,
  output reg                        fft_eos,
  output reg  [`VZ_SC_W-1:0]        fft_sc,
  output reg  [1:0]                 fft_ant,
  output reg  [`VZ_SAMPLE_W-1:0]    fft_i,
  output reg  [`VZ_SAMPLE_W-1:0]    fft_q,
  output reg  [`VZ_DESC_W-1:0]      fft_desc,
  output reg                        fft_sat
);

  localparam SC_W   = `VZ_SC_W;
  localparam MANT_W = `VZ_SAMPLE_W;
  localparam WIDE_W = DATA_W + 17;

  // ---------------------------------------------------------------------------
  // o2: shift left by 17 - peak bit length
  // ---------------------------------------------------------------------------
  reg                     valid_o2;
  reg                     sos_o2;
  reg                     eos_o2;
  reg  [1:0]              ant_o2;
  reg  [SC_W-1:0]         sc_o2;
  // Bit 0 lies below the rounding bit and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg  signed [WIDE_W-1:0] re_o2;
  reg  signed [WIDE_W-1:0] im_o2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o2 <= 1'b0;
      sos_o2   <= 1'b0;
      eos_o2   <= 1'b0;
    end else begin
      valid_o2 <= in_valid;
      sos_o2   <= in_sos;
      eos_o2   <= in_eos;
    end
  end

  always @(posedge clk) begin
    ant_o2 <= in_ant;
    sc_o2  <= in_sc;
    re_o2  <= {{(WIDE_W-DATA_W){in_re[DATA_W-1]}}, in_re} << in_shift;
    im_o2  <= {{(WIDE_W-DATA_W){in_im[DATA_W-1]}}, in_im} << in_shift;
  end

  // ---------------------------------------------------------------------------
  // o3: drop two bits with rounding, clamp the positive end
  // ---------------------------------------------------------------------------
  wire [WIDE_W-3:0]  re_rnd;
  wire [WIDE_W-3:0]  im_rnd;
  wire [MANT_W-1:0]  re_mant;
  wire [MANT_W-1:0]  im_mant;

  assign re_rnd  = re_o2[WIDE_W-1:2] + {{(WIDE_W-3){1'b0}}, re_o2[1]};
  assign im_rnd  = im_o2[WIDE_W-1:2] + {{(WIDE_W-3){1'b0}}, im_o2[1]};
  assign re_mant = (!re_rnd[WIDE_W-3] && re_rnd[MANT_W-1]) ? {1'b0, {(MANT_W-1){1'b1}}} :
                                                            re_rnd[MANT_W-1:0];
  assign im_mant = (!im_rnd[WIDE_W-3] && im_rnd[MANT_W-1]) ? {1'b0, {(MANT_W-1){1'b1}}} :
                                                            im_rnd[MANT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid <= 1'b0;
      fft_sos   <= 1'b0;
      fft_eos   <= 1'b0;
      fft_sat   <= 1'b0;
    end else begin
      fft_valid <= valid_o2;
      fft_sos   <= sos_o2;
      fft_eos   <= eos_o2;
      fft_sat   <= sos_o2 & in_sat;
    end
  end

  always @(posedge clk) begin
    fft_ant <= ant_o2;
    fft_sc  <= sc_o2;
    fft_i   <= re_mant;
    fft_q   <= im_mant;
    if (sos_o2)
      fft_desc <= in_desc;
  end

endmodule
