// =============================================================================
// vz_tb_player.sv : plays per-cycle front-end words from hex files
// =============================================================================

module vz_tb_player #(
  parameter NUM_ANT = 4,
  parameter CHUNK   = 262144
) (
  input  wire                    clk,
  input  wire                    start,
  input  wire [31:0]             cycles,
  output reg                     busy,
  output reg  [31:0]             position,
  output wire [NUM_ANT-1:0]      adc_valid,
  output wire [NUM_ANT*16-1:0]   adc_i,
  output wire [NUM_ANT*16-1:0]   adc_q
);

  localparam WORD_W = NUM_ANT * 33;

  // Word layout, least significant first: I of every antenna, Q of every
  // antenna, then one valid bit per antenna.
  reg [WORD_W-1:0] words [0:CHUNK-1];
  reg [WORD_W-1:0] word;
  integer          index;
  integer          chunk;
  string           name;

  assign adc_i     = word[NUM_ANT*16-1:0];
  assign adc_q     = word[NUM_ANT*32-1:NUM_ANT*16];
  assign adc_valid = busy ? word[WORD_W-1:NUM_ANT*32] : {NUM_ANT{1'b0}};

  initial begin
    busy     = 1'b0;
    position = 32'd0;
    word     = {WORD_W{1'b0}};
    index    = 0;
    chunk    = 0;
  end

  // Chunk files are reloaded in the cycle that needs them, so a long run
  // plays without a gap from a bounded memory. The chunk counters are
  // blocking because the file name is built from them in the same cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (start) begin
      chunk    = 0;
      index    = 0;
      position <= 32'd0;
      name     = $sformatf("player_%0d.hex", chunk);
      $readmemh(name, words);
      busy     <= (cycles != 32'd0);
      word     <= words[0];
    end else if (busy) begin
      if (position + 1 >= cycles) begin
        busy <= 1'b0;
        word <= {WORD_W{1'b0}};
      end else begin
        index = index + 1;
        if (index == CHUNK) begin
          chunk = chunk + 1;
          index = 0;
          name  = $sformatf("player_%0d.hex", chunk);
          $readmemh(name, words);
        end
        word <= words[index];
      end
      position <= position + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
