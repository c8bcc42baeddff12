// =============================================================================
// vz_cordic_sva.sv : bound checks for the pipelined CORDIC
// =============================================================================

module vz_cordic_sva #(
  parameter LATENCY = 18
) (
  input wire clk,
  input wire rst_n,
  input wire in_valid,
  input wire out_valid
);

  localparam WARM_W = $clog2(LATENCY + 1);

  // cycles since reset, saturating at the pipeline depth
  reg [WARM_W-1:0] warm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      warm <= {WARM_W{1'b0}};
    else if (warm != LATENCY[WARM_W-1:0])
      warm <= warm + 1'b1;
  end

  // fixed latency, nothing created or lost
  a_latency: assert property (@(posedge clk) disable iff (!rst_n)
    (warm == LATENCY[WARM_W-1:0]) |-> (out_valid == $past(in_valid, LATENCY)));

  // nothing leaves before the first input has crossed the pipeline
  a_quiet_after_reset: assert property (@(posedge clk) disable iff (!rst_n)
    (warm != LATENCY[WARM_W-1:0]) |-> !out_valid);

endmodule

bind vz_cordic vz_cordic_sva #(
  .LATENCY   (STAGES + 2)
) u_vz_cordic_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_valid  (in_valid),
  .out_valid (out_valid)
);
