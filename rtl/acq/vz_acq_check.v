// =============================================================================
// vz_acq_check.v : preamble check while tracking
// =============================================================================

`include "vz_ports.vh"

module vz_acq_check (
    input wire clk,
    input wire rst_n,

    input wire                  seq_search,
    input wire                  seq_search_start,
    input wire                  pre_rgn,
    input wire [`VZ_TIME_W-1:0] pre_sched,
    input wire [           2:0] pre_ncode,
    input wire [           7:0] pre_lcode,

    input wire                  metric_valid,
    input wire                  metric_above,
    input wire [`VZ_TIME_W-1:0] metric_time,
    input wire                  run_long,

    output wire chk_arm,
    output wire chk_take,
    output wire chk_confirm,
    output wire chk_valid,
    output wire chk_ok,

    output wire                  chk_open,
    output wire [`VZ_TIME_W-1:0] chk_low,
    output wire [`VZ_TIME_W-1:0] chk_high
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHK_SHIFT = ACQ_ERR_SHIFT;

  reg               pending_q;
  reg               seen_q;
  reg  [TIME_W-1:0] low_q;
  reg  [TIME_W-1:0] high_q;
  reg               valid_q;
  reg               result_q;
  reg               load_q;
  reg  [TIME_W-1:0] sched_q;
  reg  [TIME_W-1:0] early_q;
  reg  [TIME_W-1:0] late_q;
  wire [TIME_W-1:0] pre_n;
  wire [TIME_W-1:0] low_diff;
  wire [TIME_W-1:0] high_diff;
  wire              in_window;
  wire              past_window;
  wire              track;
  wire              judge;

  assign pre_n       = {{(TIME_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + pre_ncode);
  assign low_diff    = metric_time - low_q;
  assign high_diff   = high_q - metric_time;
  assign in_window   = ~low_diff[TIME_W-1] & ~high_diff[TIME_W-1];
  assign past_window = high_diff[TIME_W-1];
  assign track       = ~seq_search_start & ~seq_search & ~load_q;
  assign judge       = track & pending_q & metric_valid;

  // window bounds over two cycles after the descriptor
  always @(posedge clk) begin
    if (pre_rgn) begin
      sched_q <= pre_sched;
      early_q <= pre_n - 1'b1 - (pre_n >> CHK_SHIFT);
      late_q  <= pre_n - 1'b1 + {{(TIME_W - LCODE_W - 3) {1'b0}}, pre_lcode, 3'b000} +
                 (pre_n >> CHK_SHIFT);
    end
  end

  // Both flags are written through one expression each, so that synthesis
  // leaves no unreachable select default in the reference.
  wire pending_next;
  wire seen_next;

  assign pending_next = ~(seq_search_start | seq_search) &
                        (load_q | (pending_q & ~(judge & past_window)));
  assign seen_next    = (seq_search_start | seq_search) ? seen_q :
                        load_q ? 1'b0 :
                        (seen_q | (judge & in_window & metric_above & run_long));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q   <= 1'b0;
      pending_q <= 1'b0;
      seen_q   <= 1'b0;
      low_q    <= {TIME_W{1'b0}};
      high_q   <= {TIME_W{1'b0}};
      valid_q  <= 1'b0;
      result_q <= 1'b0;
    end else begin
      load_q    <= pre_rgn & ~seq_search;
      valid_q   <= 1'b0;
      pending_q <= pending_next;
      seen_q    <= seen_next;
      if (!(seq_search_start || seq_search) && load_q) begin
        low_q  <= sched_q + early_q;
        high_q <= sched_q + late_q;
      end
      if (judge && past_window) begin
        valid_q  <= 1'b1;
        result_q <= seen_q;
      end
    end
  end

  // events of the reference window, in the order of the branches above
  assign chk_arm     = load_q & ~seq_search_start & ~seq_search;
  assign chk_take    = judge & in_window & metric_above;
  assign chk_confirm = judge & past_window & seen_q;
  assign chk_valid   = valid_q;
  assign chk_ok      = result_q;
  assign chk_open    = track & pending_q;
  assign chk_low     = low_q;
  assign chk_high    = high_q;

endmodule
