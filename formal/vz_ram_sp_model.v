// =============================================================================
// vz_ram_sp_model.v : one-port RAM contract for proofs
// =============================================================================

// Stands in for vz_ram_sp in the proofs. A read returns the word in the next
// cycle and rd_data holds it until the next read, as both forms of the wrapper
// do. Only DEPTH words exist, so a proof does not carry the unused rows of a
// macro tile.
module vz_ram_sp #(
  parameter DEPTH  = 1024,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              rst_n,
  input  wire              en,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] addr,
  input  wire [WIDTH-1:0]  wr_data,
  output wire [WIDTH-1:0]  rd_data
);

`ifdef VZ_FORMAL_RAM_ROWS
  // A bounded proof that never gets past the first rows after a reset can
  // keep only those rows. Any access beyond them fails the proof.
  localparam ROWS   = `VZ_FORMAL_RAM_ROWS;
`else
  localparam ROWS   = DEPTH;
`endif
  localparam ROW_W  = (ROWS > 1) ? $clog2(ROWS) : 1;

  reg [WIDTH-1:0] mem [0:ROWS-1];
  reg [WIDTH-1:0] rd_data_q;
  wire [ROW_W-1:0] row = addr[ROW_W-1:0];

`ifdef VZ_FORMAL_RAM_ROWS
  always @(posedge clk) begin
    if (en) begin
      a_ram_rows: assert (addr < ROWS);
    end
  end
`endif

`ifdef VZ_FORMAL_FREE_RAM
  // Every read returns an arbitrary word, for proofs that must hold whatever
  // the buffer contents are.
  always @(posedge clk) begin
    if (en && !wr_en)
      rd_data_q <= {WIDTH{1'bx}};
  end
`else
  always @(posedge clk) begin
    if (en) begin
      if (wr_en)
        mem[row] <= wr_data;
      else
        rd_data_q <= mem[row];
    end
  end
`endif

  assign rd_data = rd_data_q;

endmodule
