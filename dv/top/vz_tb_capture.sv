// =============================================================================
// vz_tb_capture.sv : writes AXI4-Stream transfers to a text file
// =============================================================================

module vz_tb_capture #(
  parameter DATA_W = 64,
  parameter USER_W = 48,
  parameter FILE   = "capture.txt"
) (
  input  wire              clk,
  input  wire [31:0]       cycle,
  input  wire [15:0]       epoch,
  input  wire              flush,
  input  wire              tvalid,
  input  wire              tready,
  input  wire [DATA_W-1:0] tdata,
  input  wire [USER_W-1:0] tuser,
  input  wire              tlast
);

  integer file;

  initial file = $fopen(FILE, "w");

  // one line per transfer: epoch, cycle, TDATA, TUSER, TLAST
  always @(posedge clk) begin
    if (tvalid && tready) begin
      $fwrite(file, "%0d %0d %h %h %0d\n", epoch, cycle, tdata, tuser, tlast);
    end
    if (flush) begin
      $fflush(file);
    end
  end

endmodule
