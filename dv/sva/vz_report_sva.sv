// =============================================================================
// vz_report_sva.sv : bound checks for the report assembler
// =============================================================================

module vz_report_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        rp_tvalid,
  input wire        rp_tready,
  input wire [63:0] rp_tdata,
  input wire        rp_tuser,
  input wire        rp_tlast,
  input wire        rp_quiet,
  input wire        reg_srst_req,
  input wire        win_rpt_valid,
  input wire        early_full,
  input wire        fft_start,
  input wire        sat_full,
  input wire        running,
  input wire [1:0]  beat
);

  // AXI4-Stream: a presented beat stays, unchanged, until taken
  a_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tready) |=> rp_tvalid);
  a_data_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tready) |=> ($stable(rp_tdata) && $stable(rp_tuser) && $stable(rp_tlast)));

  // nothing presented in reset or once quiet
  a_reset_silent: assert property (@(posedge clk)
    !rst_n |=> !rp_tvalid);
  a_quiet_silent: assert property (@(posedge clk) disable iff (!rst_n)
    rp_quiet |-> !rp_tvalid);
  a_quiet_holds: assert property (@(posedge clk) disable iff (!rst_n)
    rp_quiet |=> rp_quiet);
  a_quiet_requested: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_quiet && !$past(rp_quiet)) |-> $past(reg_srst_req));

  // close-out beat ends the packet; normal packets are three beats
  a_abort_last: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && rp_tuser) |-> (rp_tlast && rp_tdata == 64'd0));
  a_last_third: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tuser && rp_tlast) |-> (beat == 2'd0));
  a_beat_range: assert property (@(posedge clk) disable iff (!rst_n)
    beat != 2'd3);

  // the early-half FIFO is sized for every symbol in flight
  a_early_room: assert property (@(posedge clk) disable iff (!rst_n)
    (win_rpt_valid && running) |-> !early_full);
  a_sat_room: assert property (@(posedge clk) disable iff (!rst_n)
    (fft_start && running) |-> !sat_full);

endmodule

bind vz_report vz_report_sva u_vz_report_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .rp_tvalid     (rp_tvalid),
  .rp_tready     (rp_tready),
  .rp_tdata      (rp_tdata),
  .rp_tuser      (rp_tuser[RPU_ABORT_BIT]),
  .rp_tlast      (rp_tlast),
  .rp_quiet      (rp_quiet),
  .reg_srst_req  (reg_srst_req),
  .win_rpt_valid (win_rpt_valid),
  .early_full    (early_full),
  .fft_start     (fft_valid & fft_sos),
  .sat_full      (sat_full),
  .running       (running),
  .beat          (beat)
);
