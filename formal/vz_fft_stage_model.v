// =============================================================================
// vz_fft_stage_model.v : butterfly stage control delay for proofs
// =============================================================================

// Stands in for vz_fft_stage in the descriptor path proof. The control
// fields leave STAGE_LAT cycles after they enter, token for token, and the
// data outputs are free. The real stage also moves the items of a symbol by
// its delay in groups, which the descriptor path does not depend on.
module vz_fft_stage #(
  // Same parameter list as the stage, most of it unused here
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_ANT    = 4,
  parameter LOG2_DELAY = 0,
  parameter DATA_W     = 18,
  parameter RAM_BITS   = 4096
  /* verilator lint_on UNUSEDPARAM */
) (
  input  wire              clk,
  input  wire              rst_n,

  input  wire              in_tok,
  input  wire [1:0]        in_slot,
  input  wire              in_valid,
  input  wire              in_sos,
  input  wire [2:0]        in_ncode,
  input  wire              in_sat,
  // Data is not carried
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [DATA_W-1:0] in_re,
  input  wire [DATA_W-1:0] in_im,
  /* verilator lint_on UNUSEDSIGNAL */

  output wire              out_tok,
  output wire [1:0]        out_slot,
  output wire              out_valid,
  output wire              out_sos,
  output wire [2:0]        out_ncode,
  output wire              out_sat,
  output wire [DATA_W-1:0] out_re,
  output wire [DATA_W-1:0] out_im
);

  localparam STAGE_LAT = 3;
  localparam CTRL_W    = 9;

  reg [CTRL_W-1:0] ctrl_d [0:STAGE_LAT-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < STAGE_LAT; k = k + 1)
        ctrl_d[k] <= {CTRL_W{1'b0}};
    end else begin
      ctrl_d[0] <= {in_tok, in_slot, in_tok & in_valid, in_tok & in_sos, in_ncode, in_sat};
      for (k = 1; k < STAGE_LAT; k = k + 1)
        ctrl_d[k] <= ctrl_d[k-1];
    end
  end

  assign {out_tok, out_slot, out_valid, out_sos, out_ncode, out_sat} = ctrl_d[STAGE_LAT-1];
  assign out_re = {DATA_W{1'bx}};
  assign out_im = {DATA_W{1'bx}};

endmodule
