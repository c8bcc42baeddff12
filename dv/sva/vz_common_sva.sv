// =============================================================================
// vz_common_sva.sv : bound checks for the FIFO and RAM wrappers
// =============================================================================

module vz_fifo_sva #(
  parameter DEPTH  = 16,
  parameter ADDR_W = 4
) (
  input wire            clk,
  input wire            rst_n,
  input wire            wr_en,
  input wire            rd_en,
  input wire            full,
  input wire            empty,
  input wire [ADDR_W:0] count
);

  // occupancy bounds
  a_count_range: assert property (@(posedge clk) disable iff (!rst_n)
    count <= DEPTH);

  // no push into a full FIFO and no pop from an empty one
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_en && full));
  a_no_underflow: assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_en && empty));

  // count moves by the net transfer
  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_en && !full && !(rd_en && !empty)) |=> count == $past(count) + 1);

endmodule

bind vz_fifo vz_fifo_sva #(
  .DEPTH  (DEPTH),
  .ADDR_W (ADDR_W)
) u_vz_fifo_sva (
  .clk    (clk),
  .rst_n  (rst_n),
  .wr_en  (wr_en),
  .rd_en  (rd_en),
  .full   (full),
  .empty  (empty),
  .count  (count)
);
