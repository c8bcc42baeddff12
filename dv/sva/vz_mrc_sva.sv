// =============================================================================
// vz_mrc_sva.sv : bound checks for the combiner
// =============================================================================

module vz_mrc_sva (
  input wire       clk,
  input wire       rst_n,
  input wire       ce_valid,
  input wire       ce_sos,
  input wire       ce_eos,
  input wire       mrc_valid,
  input wire       mrc_sos,
  input wire       mrc_eos,
  input wire [7:0] mrc_sym,
  input wire       held,
  input wire       v_m5,
  input wire       eos_m5
);

  // markers only on valid items
  a_in_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (ce_sos || ce_eos) |-> ce_valid);
  a_out_marks: assert property (@(posedge clk) disable iff (!rst_n)
    (mrc_sos || mrc_eos) |-> mrc_valid);

  // at most one combined subcarrier every second cycle
  a_rate: assert property (@(posedge clk) disable iff (!rst_n)
    mrc_valid |=> !mrc_valid);

  // only data symbols are forwarded
  a_data_only: assert property (@(posedge clk) disable iff (!rst_n)
    mrc_valid |-> (mrc_sym != 8'd0));

  // the held subcarrier leaves with the symbol end
  a_flush: assert property (@(posedge clk) disable iff (!rst_n)
    (v_m5 && eos_m5) |=> !held);

endmodule

bind vz_mrc vz_mrc_sva u_vz_mrc_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .ce_valid  (ce_valid),
  .ce_sos    (ce_sos),
  .ce_eos    (ce_eos),
  .mrc_valid (mrc_valid),
  .mrc_sos   (mrc_sos),
  .mrc_eos   (mrc_eos),
  .mrc_sym   (mrc_desc[39:32]),
  .held      (held),
  .v_m5      (v_m5b),
  .eos_m5    (eos_m5b)
);
