// =============================================================================
// vz_tb_ready.sv : TREADY pattern from a seeded LFSR and stall bursts
// =============================================================================

module vz_tb_ready (
  input  wire        clk,
  input  wire        load,
  input  wire [31:0] seed,
  input  wire [1:0]  mode,
  input  wire [15:0] chance,
  input  wire [31:0] stall_len,
  input  wire [31:0] stall_period,
  input  wire        restart,
  input  wire        force_low,
  output wire        tready
);

  localparam [1:0] MODE_ALWAYS = 2'd0;
  localparam [1:0] MODE_RANDOM = 2'd1;
  localparam [1:0] MODE_BURST  = 2'd2;
  localparam [1:0] MODE_BOTH   = 2'd3;

  reg  [31:0] lfsr;
  reg  [31:0] count;
  wire        random_ready;
  wire        burst_ready;
  reg         ready;

  initial begin
    lfsr  = 32'h1;
    count = 32'd0;
  end

  // Galois LFSR, taps 32 22 2 1
  always @(posedge clk) begin
    if (load) begin
      lfsr  <= (seed == 32'd0) ? 32'h1 : seed;
      count <= 32'd0;
    end else begin
      lfsr  <= lfsr[0] ? ((lfsr >> 1) ^ 32'h8020_0003) : (lfsr >> 1);
      count <= (restart || count + 1 >= stall_period) ? 32'd0 : count + 1;
    end
  end

  assign random_ready = (lfsr[15:0] < chance);
  assign burst_ready  = (count >= stall_len);

  always @(*) begin
    case (mode)
      MODE_ALWAYS: ready = 1'b1;
      MODE_RANDOM: ready = random_ready;
      MODE_BURST:  ready = burst_ready;
      MODE_BOTH:   ready = random_ready && burst_ready;
      default:     ready = 1'b1;
    endcase
  end

  assign tready = ready && !force_low;

endmodule
