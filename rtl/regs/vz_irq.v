// =============================================================================
// vz_irq.v : sticky event status and interrupt line
// =============================================================================

`include "vz_ports.vh"

module vz_irq (
  input  wire        clk,
  input  wire        rst_n,
  input  wire [15:0] ev_vec,
  input  wire [15:0] irq_enable,
  input  wire [15:0] irq_w1c,
  output wire [15:0] irq_status,
  output wire        irq
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_events.vh"
/* verilator lint_on UNUSEDPARAM */

  reg [EV_W-1:0] status_q;
  reg            irq_q;

  // A clear and a set of one bit in the same cycle leave the bit set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {EV_W{1'b0}};
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~irq_w1c) | ev_vec;
      irq_q    <= |(status_q & irq_enable);
    end
  end

  assign irq_status = status_q;
  assign irq        = irq_q;

endmodule
