// =============================================================================
// vz_acq_plateau.v : plateau run length and CFO sum
// =============================================================================

`include "vz_ports.vh"

module vz_acq_plateau #(
    parameter LOG2_NMAX = 12
) (
    input wire clk,
    input wire rst_n,

    input wire        seq_search,
    input wire        seq_search_start,
    input wire [ 2:0] ncode,
    input wire [11:0] reg_acq_plateau,

    input wire                         metric_valid,
    input wire                         metric_above,
    input wire                         metric_full,
    input wire        [`VZ_TIME_W-1:0] metric_time,
    input wire signed [          17:0] metric_re,
    input wire signed [          17:0] metric_im,

    output wire                         run_first,
    output wire                         run_take_out,
    output wire                         run_long,
    output wire                         run_done,
    output wire        [`VZ_TIME_W-1:0] run_start,
    output wire        [`VZ_TIME_W-1:0] run_end,
    output wire signed [          31:0] run_re,
    output wire signed [          31:0] run_im
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vz_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PM_W = 18;  // normalized P mantissa, signed
  localparam RUN_W = LOG2_NMAX + 2;
  localparam CSUM_W = 32;  // CFO sum over a run
  localparam FILL_W = 4;
  localparam [FILL_W-1:0] FILL_SEEN = 8;

  reg         [ RUN_W-1:0] run_length_q;
  reg         [TIME_W-1:0] run_start_q;
  reg         [TIME_W-1:0] run_end_q;
  reg signed  [CSUM_W-1:0] run_re_q;
  reg signed  [CSUM_W-1:0] run_im_q;
  reg                      fire_q;
  reg                      armed_q;
  reg         [FILL_W-1:0] fill_count_q;
  wire        [ RUN_W-1:0] run_max;
  wire        [ RUN_W-1:0] hold;
  wire        [ RUN_W-1:0] run_next;
  wire                     run_ok;
  wire                     run_take;
  wire signed [CSUM_W-1:0] metric_re_wide;
  wire signed [CSUM_W-1:0] metric_im_wide;

  assign run_max = {{(RUN_W - 1) {1'b0}}, 1'b1} << (LOG2_NMIN + 1 + ncode);
  assign hold           = (reg_acq_plateau == 12'd0) ? {{(RUN_W - 1) {1'b0}}, 1'b1} :
                          {{(RUN_W - 12) {1'b0}}, reg_acq_plateau};
  assign run_next = (run_length_q > run_max) ? run_length_q : run_length_q + 1'b1;
  assign run_ok = (run_length_q >= hold) & (run_length_q <= run_max);
  assign run_take = metric_above & armed_q;
  assign metric_re_wide = {{(CSUM_W - PM_W) {metric_re[PM_W-1]}}, metric_re};
  assign metric_im_wide = {{(CSUM_W - PM_W) {metric_im[PM_W-1]}}, metric_im};

  // A run longer than 2N groups is no preamble and is never reported. After
  // a restart a run waits for a full metric below the threshold, because the
  // first full metric can lie on the falling flank of a cut preamble. Up to
  // four older groups are still in the sums and the metric when the restart
  // is requested, so the arming first counts eight results of restarted sums.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_length_q <= {RUN_W{1'b0}};
      run_start_q  <= {TIME_W{1'b0}};
      run_end_q    <= {TIME_W{1'b0}};
      run_re_q     <= {CSUM_W{1'b0}};
      run_im_q     <= {CSUM_W{1'b0}};
      fire_q       <= 1'b0;
      armed_q      <= 1'b0;
      fill_count_q <= {FILL_W{1'b0}};
    end else begin
      fire_q <= 1'b0;
      if (metric_valid) begin
        if (run_take) begin
          if (run_length_q == {RUN_W{1'b0}}) begin
            run_start_q <= metric_time;
            run_re_q    <= metric_re_wide;
            run_im_q    <= metric_im_wide;
          end else if (run_length_q <= run_max) begin
            run_re_q <= run_re_q + metric_re_wide;
            run_im_q <= run_im_q + metric_im_wide;
          end
          run_length_q <= run_next;
          run_end_q    <= metric_time;
        end else begin
          fire_q       <= run_ok & seq_search & ~seq_search_start;
          run_length_q <= {RUN_W{1'b0}};
          if (!metric_full && fill_count_q != FILL_SEEN) fill_count_q <= fill_count_q + 1'b1;
          if (metric_full && !metric_above && fill_count_q == FILL_SEEN) armed_q <= 1'b1;
        end
      end
      if (seq_search_start) begin
        run_length_q <= {RUN_W{1'b0}};
        armed_q      <= 1'b0;
        fill_count_q <= {FILL_W{1'b0}};
      end
    end
  end

  assign run_first = (run_length_q == {RUN_W{1'b0}});
  assign run_take_out = run_take;
  assign run_long  = (run_next >= hold);
  assign run_done  = fire_q;
  assign run_start = run_start_q;
  assign run_end   = run_end_q;
  assign run_re    = run_re_q;
  assign run_im    = run_im_q;

endmodule
