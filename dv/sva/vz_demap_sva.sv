// =============================================================================
// vz_demap_sva.sv : bound checks for the demapper
// =============================================================================

`include "vz_ports.vh"

module vz_demap_sva #(
  parameter LATENCY = 17
) (
  input wire                    clk,
  input wire                    rst_n,
  input wire                    mrc_valid,
  input wire                    mrc_sos,
  input wire                    mrc_eos,
  input wire                    sos_busy,
  input wire                    dm_valid,
  input wire                    dm_sos,
  input wire                    dm_eos,
  input wire [63:0]             dm_data,
  input wire [`VZ_DESC_W-1:0]   dm_desc
);

`include "vz_defs.vh"
`include "vz_desc.vh"
`include "vz_stream.vh"

  // cycles since reset, saturating at the pipeline depth
  reg [4:0] warm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      warm <= 5'd0;
    else if (warm != LATENCY[4:0])
      warm <= warm + 5'd1;
  end

  // markers only on valid items
  a_in_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (mrc_sos || mrc_eos) |-> mrc_valid);
  a_out_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (dm_sos || dm_eos) |-> dm_valid);

  // one symbol context register: no SOS while another is in flight
  a_one_sos: assert property (@(posedge clk) disable iff (!rst_n)
    (mrc_valid && mrc_sos) |-> !sos_busy);

  // fixed latency, nothing created or lost
  a_latency: assert property (@(posedge clk) disable iff (!rst_n)
    (warm == LATENCY[4:0]) |-> (dm_valid == $past(mrc_valid, LATENCY)));
  a_latency_sos: assert property (@(posedge clk) disable iff (!rst_n)
    (warm == LATENCY[4:0]) |-> (dm_sos == $past(mrc_valid && mrc_sos, LATENCY)));

  // unused positions stay zero in both layouts
  a_zero_pad: assert property (@(posedge clk) disable iff (!rst_n)
    dm_valid |-> (dm_data[62:60] == 3'd0));

  // symbol mode carries the exponent of the symbol's own descriptor
  a_sym_exp: assert property (@(posedge clk) disable iff (!rst_n)
    (dm_valid && dm_data[SBD_MODE_BIT]) |->
    (dm_data[SBD_GEXP_LSB +: DESC_BEXP_W] == dm_desc[DESC_BEXP_LSB +: DESC_BEXP_W]));

endmodule

bind vz_demap vz_demap_sva u_vz_demap_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .mrc_valid (mrc_valid),
  .mrc_sos   (mrc_sos),
  .mrc_eos   (mrc_eos),
  .sos_busy  (sos_s1 | sos_d[2] | sos_d[3] | sos_d[4] | sos_d[5] | sos_d[6] |
              sos_d[7] | sos_d[8] | sos_d[9] | sos_d[10] | sos_d[11] | sos_d[12] |
              sos_d[13] | sos_d[14] | sos_d[15] | sos_d[16]),
  .dm_valid  (dm_valid),
  .dm_sos    (dm_sos),
  .dm_eos    (dm_eos),
  .dm_data   (dm_data),
  .dm_desc   (dm_desc)
);
