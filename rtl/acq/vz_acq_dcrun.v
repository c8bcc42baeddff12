// =============================================================================
// vz_acq_dcrun.v : DC run test of a search run
// =============================================================================

module vz_acq_dcrun (
    input wire clk,
    input wire rst_n,
    input wire restart,

    input wire               metric_valid,
    input wire               metric_above,
    input wire               run_first,
    input wire        [11:0] metric_dc_man,
    input wire signed [ 6:0] metric_dc_exp,
    input wire        [15:0] metric_num,
    input wire signed [ 7:0] metric_p_exp,

    output wire run_dc
);

  localparam X_W = 12;
  localparam XE_W = 7;
  localparam Y_W = 16;
  localparam YE_W = 8;
  localparam Q_W = 2 * X_W;
  localparam R_W = Y_W + 4;  // 9·ym
  localparam D_W = 10;

  // ===========================================================================
  // D1: largest X and Y of the run
  // ===========================================================================
  // Both mantissas carry their leading one, so a larger exponent is a larger
  // value and a zero mantissa is the smallest.
  function greater;
    input [Y_W-1:0] new_man;
    input [YE_W-1:0] new_exp;
    input [Y_W-1:0] held_man;
    input [YE_W-1:0] held_exp;
    begin
      if (new_man == {Y_W{1'b0}}) greater = 1'b0;
      else if (held_man == {Y_W{1'b0}}) greater = 1'b1;
      else if (new_exp != held_exp) greater = ($signed(new_exp) > $signed(held_exp));
      else greater = (new_man > held_man);
    end
  endfunction

  reg  [  X_W-1:0] x_man_q;
  reg  [ XE_W-1:0] x_exp_q;
  reg  [  Y_W-1:0] y_man_q;
  reg  [ YE_W-1:0] y_exp_q;
  wire             take;
  wire             x_greater;
  wire             y_greater;

  assign take = metric_valid & metric_above;
  assign x_greater = greater(
      {metric_dc_man, 4'b0000}, {metric_dc_exp[XE_W-1], metric_dc_exp},
      {x_man_q, 4'b0000}, {x_exp_q[XE_W-1], x_exp_q}
  );
  assign y_greater = greater(metric_num, metric_p_exp, y_man_q, y_exp_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_man_q <= {X_W{1'b0}};
      x_exp_q <= {XE_W{1'b0}};
      y_man_q <= {Y_W{1'b0}};
      y_exp_q <= {YE_W{1'b0}};
    end else if (restart) begin
      x_man_q <= {X_W{1'b0}};
      x_exp_q <= {XE_W{1'b0}};
      y_man_q <= {Y_W{1'b0}};
      y_exp_q <= {YE_W{1'b0}};
    end else if (take) begin
      if (run_first || x_greater) begin
        x_man_q <= metric_dc_man;
        x_exp_q <= metric_dc_exp;
      end
      if (run_first || y_greater) begin
        y_man_q <= metric_num;
        y_exp_q <= metric_p_exp;
      end
    end
  end

  // ===========================================================================
  // D2: xm², 9·ym and the exponent difference
  // ===========================================================================
  reg  [Q_W-1:0] d2_square;
  reg  [R_W-1:0] d2_nine;
  reg  [D_W-1:0] d2_diff;
  reg            d2_nonzero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_square  <= {Q_W{1'b0}};
      d2_nine    <= {R_W{1'b0}};
      d2_diff    <= {D_W{1'b0}};
      d2_nonzero <= 1'b0;
    end else begin
      d2_square  <= x_man_q * x_man_q;
      d2_nine    <= {1'b0, y_man_q, 3'b000} + {4'b0000, y_man_q};
      d2_diff    <= {{(D_W - XE_W - 1) {x_exp_q[XE_W-1]}}, x_exp_q, 1'b0} + 10'd8 -
          {{(D_W - YE_W) {y_exp_q[YE_W-1]}}, y_exp_q};
      d2_nonzero <= (|x_man_q) & (|y_man_q);
    end
  end

  // ===========================================================================
  // D3: 256·Xmax² >= 9·Ymax
  // ===========================================================================
  // With xm² in [2^22, 2^24) and 9·ym in [9·2^15, 9·2^16) only d of -3 to -5
  // needs the mantissas. Above it the run carries DC, below it never.
  reg             run_dc_q;
  wire            diff_high;
  wire            diff_mid;
  wire [Q_W:0]    nine_aligned;

  assign diff_high    = ~d2_diff[D_W-1] | (d2_diff >= 10'h3FE);
  assign diff_mid     = (d2_diff >= 10'h3FB) & (d2_diff <= 10'h3FD);
  assign nine_aligned = (d2_diff == 10'h3FD) ? {2'b00, d2_nine, 3'b000} :
                        (d2_diff == 10'h3FC) ? {1'b0, d2_nine, 4'b0000} :
                        {d2_nine, 5'b00000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_dc_q <= 1'b0;
    else run_dc_q <= d2_nonzero & (diff_high | (diff_mid & ({1'b0, d2_square} >= nine_aligned)));
  end

  assign run_dc = run_dc_q;

endmodule
