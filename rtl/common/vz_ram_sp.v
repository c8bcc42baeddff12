// =============================================================================
// vz_ram_sp.v : one-port RAM wrapper
// =============================================================================

module vz_ram_sp #(
  parameter DEPTH  = 1024,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              en,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] addr,
  input  wire [WIDTH-1:0]  wr_data,
  output reg  [WIDTH-1:0]  rd_data
);

  // A write cycle leaves rd_data unchanged
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (wr_en)
        mem[addr] <= wr_data;
      else
        rd_data <= mem[addr];
    end
  end

endmodule
