// =============================================================================
// vz_ram_dp.v : one-read one-write register-file wrapper
// =============================================================================

module vz_ram_dp #(
  parameter DEPTH  = 16,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] wr_addr,
  input  wire [WIDTH-1:0]  wr_data,
  input  wire              rd_en,
  input  wire [ADDR_W-1:0] rd_addr,
  output reg  [WIDTH-1:0]  rd_data
);

  // Read and write of one address in one cycle return the old word
  reg [WIDTH-1:0] mem [0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en)
      mem[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en)
      rd_data <= mem[rd_addr];
  end

endmodule
