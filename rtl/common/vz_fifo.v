// =============================================================================
// vz_fifo.v : synchronous show-ahead FIFO
// =============================================================================

module vz_fifo #(
  parameter DEPTH  = 16,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              rst_n,
  input  wire              wr_en,
  input  wire [WIDTH-1:0]  wr_data,
  output wire              full,
  input  wire              rd_en,
  output wire [WIDTH-1:0]  rd_data,
  output wire              empty,
  output reg  [ADDR_W:0]   count
);

  reg  [WIDTH-1:0]  mem [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr;
  reg  [ADDR_W-1:0] rd_ptr;
  wire              push;
  wire              pop;

  assign full  = (count == DEPTH[ADDR_W:0]);
  assign empty = (count == {(ADDR_W+1){1'b0}});
  assign push  = wr_en & ~full;
  assign pop   = rd_en & ~empty;

  // storage
  always @(posedge clk) begin
    if (push)
      mem[wr_ptr] <= wr_data;
  end

  assign rd_data = mem[rd_ptr];

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count  <= {(ADDR_W+1){1'b0}};
    end else begin
      if (push)
        wr_ptr <= (wr_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
      if (pop)
        rd_ptr <= (rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;
      count <= count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
    end
  end

endmodule
