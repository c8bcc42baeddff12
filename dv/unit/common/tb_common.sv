// =============================================================================
// tb_common.sv : harness for the FIFO, RAM and reset wrappers
// =============================================================================

module tb_common #(
  parameter FIFO_DEPTH = 8,
  parameter RAM_DEPTH  = 64,
  parameter WIDTH      = 12
) (
  input  wire                         clk,
  input  wire                         rst_n,

  input  wire                         fifo_wr_en,
  input  wire [WIDTH-1:0]             fifo_wr_data,
  output wire                         fifo_full,
  input  wire                         fifo_rd_en,
  output wire [WIDTH-1:0]             fifo_rd_data,
  output wire                         fifo_empty,
  output wire [$clog2(FIFO_DEPTH):0]  fifo_count,

  input  wire                         sp_en,
  input  wire                         sp_wr_en,
  input  wire [$clog2(RAM_DEPTH)-1:0] sp_addr,
  input  wire [WIDTH-1:0]             sp_wr_data,
  output wire [WIDTH-1:0]             sp_rd_data,

  input  wire                         dp_wr_en,
  input  wire [$clog2(RAM_DEPTH)-1:0] dp_wr_addr,
  input  wire [WIDTH-1:0]             dp_wr_data,
  input  wire                         dp_rd_en,
  input  wire [$clog2(RAM_DEPTH)-1:0] dp_rd_addr,
  output wire [WIDTH-1:0]             dp_rd_data,

  input  wire                         rs_in_n,
  output wire                         rs_out_n
);

  vz_fifo #(
    .DEPTH   (FIFO_DEPTH),
    .WIDTH   (WIDTH)
  ) u_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (fifo_wr_en),
    .wr_data (fifo_wr_data),
    .full    (fifo_full),
    .rd_en   (fifo_rd_en),
    .rd_data (fifo_rd_data),
    .empty   (fifo_empty),
    .count   (fifo_count)
  );

  vz_ram_sp #(
    .DEPTH   (RAM_DEPTH),
    .WIDTH   (WIDTH)
  ) u_ram_sp (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (sp_en),
    .wr_en   (sp_wr_en),
    .addr    (sp_addr),
    .wr_data (sp_wr_data),
    .rd_data (sp_rd_data)
  );

  vz_ram_dp #(
    .DEPTH   (RAM_DEPTH),
    .WIDTH   (WIDTH)
  ) u_ram_dp (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (dp_wr_en),
    .wr_addr (dp_wr_addr),
    .wr_data (dp_wr_data),
    .rd_en   (dp_rd_en),
    .rd_addr (dp_rd_addr),
    .rd_data (dp_rd_data)
  );

  vz_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_in_n  (rs_in_n),
    .rst_out_n (rs_out_n)
  );

endmodule
