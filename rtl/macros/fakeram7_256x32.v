// =============================================================================
// fakeram7_256x32.v : simulation model of the 256 x 32 one-port macro
// =============================================================================

// Read data is valid only in the cycle after a read; any other cycle leaves it
// unknown, as the macro gives no hold guarantee.
module fakeram7_256x32 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [7:0] addr_in,
  input  wire [31:0] wd_in,
  output reg  [31:0] rd_out
);

  reg [31:0] mem [0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {32{1'bx}};
    end else if (ce_in) begin
      rd_out       <= mem[addr_in];
    end else begin
      rd_out       <= {32{1'bx}};
    end
  end

endmodule
