// =============================================================================
// vz_fft_delay_rf.v : FFT stage delay line in a register file
// =============================================================================

`include "vz_ports.vh"

module vz_fft_delay_rf #(
  parameter NUM_ANT    = 4,
  parameter LOG2_DELAY = 0,
  parameter DATA_W     = 18
) (
  input  wire              clk,
  input  wire              rst_n,

  // read, one item per token, data on the next cycle
  input  wire              rd_tok,
  output wire              rd_valid,
  output wire              rd_sos,
  output wire [2:0]        rd_ncode,
  output wire              rd_sat,
  output wire [DATA_W-1:0] rd_re,
  output wire [DATA_W-1:0] rd_im,

  // write-back, in token order
  input  wire              wr_en,
  input  wire              wr_valid,
  input  wire              wr_sos,
  input  wire [2:0]        wr_ncode,
  input  wire              wr_sat,
  input  wire [DATA_W-1:0] wr_re,
  input  wire [DATA_W-1:0] wr_im
);

  localparam DEPTH      = NUM_ANT << LOG2_DELAY;
  localparam ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // line word fields
  localparam WORD_IM    = 0;
  localparam WORD_RE    = WORD_IM + DATA_W;
  localparam WORD_SAT   = WORD_RE + DATA_W;
  localparam WORD_NCODE = WORD_SAT + 1;
  localparam WORD_SOS   = WORD_NCODE + 3;
  localparam WORD_VALID = WORD_SOS + 1;
  localparam WORD_W     = WORD_VALID + 1;

  reg  [ADDR_W-1:0] rd_ptr;
  reg  [ADDR_W-1:0] wr_ptr;
  reg               filled;
  reg               live_q;
  wire [WORD_W-1:0] rd_word;
  wire [WORD_W-1:0] wr_word;

  // pointers
  // Entries are never cleared, so every read issued before the first wrap
  // of the read pointer is returned as a bubble.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {ADDR_W{1'b0}};
      wr_ptr <= {ADDR_W{1'b0}};
      filled <= 1'b0;
      live_q <= 1'b0;
    end else begin
      if (rd_tok) begin
        rd_ptr <= rd_ptr + 1'b1;
        live_q <= filled;
        if (rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1)
          filled <= 1'b1;
      end
      if (wr_en)
        wr_ptr <= wr_ptr + 1'b1;
    end
  end

  // storage
  assign wr_word = {wr_valid, wr_sos, wr_ncode, wr_sat, wr_re, wr_im};

  vz_ram_dp #(
    .DEPTH   (DEPTH),
    .WIDTH   (WORD_W)
  ) u_ram (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (wr_en),
    .wr_addr (wr_ptr),
    .wr_data (wr_word),
    .rd_en   (rd_tok),
    .rd_addr (rd_ptr),
    .rd_data (rd_word)
  );

  // read fields
  assign rd_valid = live_q & rd_word[WORD_VALID];
  assign rd_sos   = live_q & rd_word[WORD_SOS];
  assign rd_ncode = rd_word[WORD_NCODE +: 3];
  assign rd_sat   = rd_word[WORD_SAT];
  assign rd_re    = rd_word[WORD_RE +: DATA_W];
  assign rd_im    = rd_word[WORD_IM +: DATA_W];

endmodule
