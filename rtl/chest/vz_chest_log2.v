// =============================================================================
// vz_chest_log2.v : pipelined base-2 logarithm in Q.10
// =============================================================================

module vz_chest_log2 (
  input  wire        clk,
  input  wire [47:0] in_x,
  output reg  [19:0] out_l2
);

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  function [5:0] msb_pos;
    input [47:0] x;
    integer i;
    begin
      msb_pos = 6'd0;
      for (i = 0; i < 48; i = i + 1)
        if (x[i]) msb_pos = i[5:0];
    end
  endfunction

  reg  [47:0] x_a;
  reg  [5:0]  m_a;
  reg         zero_a;

  always @(posedge clk) begin
    x_a    <= in_x;
    m_a    <= msb_pos(in_x);
    zero_a <= (in_x == 48'd0);
  end

  // ---------------------------------------------------------------------------
  // Fraction index below the leading one
  // ---------------------------------------------------------------------------
  // only the six bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] x_norm = x_a << (6'd47 - m_a);
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [5:0]  idx_b;
  reg  [5:0]  m_b;
  reg         zero_b;

  always @(posedge clk) begin
    idx_b  <= x_norm[46:41];
    m_b    <= m_a;
    zero_b <= zero_a;
  end

  // ---------------------------------------------------------------------------
  // Integer part and table
  // ---------------------------------------------------------------------------
  wire [9:0] frac;

  vz_chest_logrom u_rom (
    .addr (idx_b),
    .data (frac)
  );

  always @(posedge clk) begin
    out_l2 <= zero_b ? 20'd0 : {4'd0, m_b, frac};
  end

endmodule
