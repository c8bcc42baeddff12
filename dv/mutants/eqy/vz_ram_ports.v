// =============================================================================
// vz_ram_ports.v : RAM wrappers as port-level black boxes for proofs
// =============================================================================

// The proofs replace the RAM wrappers with these modules. Each one hands its
// enables, and its address and write data only while enabled, to a black box
// whose read data is a free input. Two designs that drive the same masked
// ports see the same read data, so a proof that compares the masked ports
// never depends on an address or a data word that no RAM would use.

(* blackbox *)
module vz_ram_sp_core #(
  parameter ADDR_W = 1,
  parameter WIDTH  = 1
) (
  input  wire              clk,
  input  wire              en,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] addr,
  input  wire [WIDTH-1:0]  wr_data,
  output wire [WIDTH-1:0]  rd_data
);
endmodule

(* blackbox *)
module vz_ram_dp_core #(
  parameter ADDR_W = 1,
  parameter WIDTH  = 1
) (
  input  wire              clk,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] wr_addr,
  input  wire [WIDTH-1:0]  wr_data,
  input  wire              rd_en,
  input  wire [ADDR_W-1:0] rd_addr,
  output wire [WIDTH-1:0]  rd_data
);
endmodule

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

  wire             wr_now = en & wr_en;

  vz_ram_sp_core #(
    .ADDR_W  (ADDR_W),
    .WIDTH   (WIDTH)
  ) u_core (
    .clk     (clk),
    .en      (en),
    .wr_en   (wr_now),
    .addr    (en ? addr : {ADDR_W{1'b0}}),
    .wr_data (wr_now ? wr_data : {WIDTH{1'b0}}),
    .rd_data (rd_data)
  );

endmodule

module vz_ram_dp #(
  parameter DEPTH  = 16,
  parameter WIDTH  = 32,
  parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  wire              clk,
  input  wire              rst_n,
  input  wire              wr_en,
  input  wire [ADDR_W-1:0] wr_addr,
  input  wire [WIDTH-1:0]  wr_data,
  input  wire              rd_en,
  input  wire [ADDR_W-1:0] rd_addr,
  output wire [WIDTH-1:0]  rd_data
);

  vz_ram_dp_core #(
    .ADDR_W  (ADDR_W),
    .WIDTH   (WIDTH)
  ) u_core (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_en ? wr_addr : {ADDR_W{1'b0}}),
    .wr_data (wr_en ? wr_data : {WIDTH{1'b0}}),
    .rd_en   (rd_en),
    .rd_addr (rd_en ? rd_addr : {ADDR_W{1'b0}}),
    .rd_data (rd_data)
  );

endmodule
