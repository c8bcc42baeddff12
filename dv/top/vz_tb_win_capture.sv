// =============================================================================
// vz_tb_win_capture.sv : writes the FFT input windows to a text file
// =============================================================================

`include "vz_ports.vh"

module vz_tb_win_capture #(
  parameter FILE = "win_capture.txt"
) (
  input  wire                    clk,
  input  wire                    rst_n,
  input  wire                    enable,
  input  wire [15:0]             epoch,
  input  wire                    flush,
  input  wire                    push,
  input  wire                    valid,
  input  wire                    sos,
  input  wire [`VZ_DESC_W-1:0]   desc,
  input  wire [`VZ_SAMPLE_W-1:0] data_i,
  input  wire [`VZ_SAMPLE_W-1:0] data_q
);

  integer                file;
  reg [`VZ_DESC_W-1:0]   last_desc;

  initial file = $fopen(FILE, "w");

  // A descriptor line at every SOS, then one line per sample. Flags raised
  // inside a window (the abort on loss of lock) come as an extra line.
  always @(posedge clk) begin
    if (enable && rst_n && push && valid) begin
      if (sos) begin
        $fwrite(file, "%0d S %h\n", epoch, desc);
      end else if (desc != last_desc) begin
        $fwrite(file, "%0d F %h\n", epoch, desc);
      end
      $fwrite(file, "%0d D %h %h\n", epoch, data_i, data_q);
      last_desc <= desc;
    end
    if (flush) begin
      $fflush(file);
    end
  end

endmodule
