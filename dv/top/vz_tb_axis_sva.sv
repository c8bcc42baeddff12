// =============================================================================
// vz_tb_axis_sva.sv : AXI4-Stream master protocol checks
// =============================================================================

module vz_tb_axis_sva #(
  parameter DATA_W = 64,
  parameter USER_W = 48
) (
  input wire              clk,
  input wire              rst_n,
  input wire              tvalid,
  input wire              tready,
  input wire [DATA_W-1:0] tdata,
  input wire [USER_W-1:0] tuser,
  input wire              tlast
);

  // no transfer offered while the port is in reset
  a_idle_in_reset: assert property (@(posedge clk)
    !rst_n |-> !tvalid);

  // an offered beat stays, unchanged, until it is taken
  a_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> tvalid);
  a_data_held: assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast));

  // no unknown value on an offered beat
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> !$isunknown({tdata, tuser, tlast}));
  a_valid_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(tvalid));

endmodule
