// =============================================================================
// vz_acq_sva.sv : bound checks for the acquisition
// =============================================================================

module vz_acq_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        seq_search,
  input wire        acq_found,
  input wire        acq_chk_valid,
  input wire [11:0] fill_q,
  input wire [11:0] half_n
);

  // found only in search, never two results back to back
  a_found_search: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_found |-> $past(seq_search));
  a_found_pulse: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_found |=> !acq_found);
  a_chk_track: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    acq_chk_valid |-> !$past(seq_search));

  // fill never passes N/2
  a_fill_bound: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    fill_q <= half_n);

endmodule

module vz_acq_sums_sva (
  input wire clk,
  input wire rst_n,
  input wire a3_valid,
  input wire a3_clear
);

  // a clear only starts a group
  a_clear_valid: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    a3_clear |-> a3_valid);

endmodule

module vz_acq_cfo_sva (
  input wire       clk,
  input wire       rst_n,
  input wire [4:0] busy_q,
  input wire       launch
);

  // one run in flight through the CORDIC
  a_launch_idle: assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    launch |-> busy_q == 5'd0);

endmodule

bind vz_acq vz_acq_sva u_vz_acq_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .seq_search    (seq_search),
  .acq_found     (acq_found),
  .acq_chk_valid (acq_chk_valid),
  .fill_q        ({{(12 - LOG2_NMAX) {1'b0}}, fill_q}),
  .half_n        ({{(12 - LOG2_NMAX) {1'b0}}, half_n})
);

bind vz_acq_sums vz_acq_sums_sva u_vz_acq_sums_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .a3_valid      (a3_valid),
  .a3_clear      (a3_clear)
);

bind vz_acq_cfo vz_acq_cfo_sva u_vz_acq_cfo_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .busy_q        (busy_q),
  .launch        (launch)
);
