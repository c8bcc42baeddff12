// =============================================================================
// tb_fft.sv : FFT harness with file player and capture
// =============================================================================

`include "vz_ports.vh"

module tb_fft #(
  parameter NUM_ANT    = 4,
  parameter LOG2_NMAX  = 12,
  parameter MAX_FRAMES = 1 << 18,
  parameter MAX_SYMS   = 1 << 12,
  parameter LONG       = 0
) ();

`include "vz_defs.vh"
`include "vz_desc.vh"

  localparam PLAYER_W  = 5 + 32 * NUM_ANT;
  localparam ABORT_BIT = DESC_FLAG_LSB + FLAG_ABORT;

  // ---------------------------------------------------------------------------
  // Clock and test control
  // ---------------------------------------------------------------------------
  reg         clk;
  reg         start;
  reg  [31:0] n_frames;
  reg         done;
  reg  [31:0] cycle;

  initial begin
    clk      = 1'b0;
    start    = 1'b0;
    n_frames = 32'd0;
  end

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus player, one word per four-cycle frame
  // ---------------------------------------------------------------------------
  // word[0] push, word[1] valid, word[2] start of symbol, word[3] reset held
  // for the frame, word[4] FLAG_ABORT forced on win_desc, then {I, Q} of each
  // antenna from word[5] up. win_desc holds the descriptor of the last window
  // start until the next one, as window control drives it. The unit is held in
  // reset while no stimulus plays.
  reg [PLAYER_W-1:0] stim  [0:MAX_FRAMES-1];
  reg [DESC_W-1:0]  descs [0:MAX_SYMS-1];
  reg               running;
  reg  [31:0]       frame;
  reg  [1:0]        phase;
  reg  [31:0]       sym_index;
  reg  [31:0]       sym_held;
  reg  [PLAYER_W-1:0] word;
  integer           fd;

  wire                     rst_n;
  wire                     win_push;
  wire                     win_valid;
  wire                     win_sos;
  wire [1:0]               win_slot;
  wire [`VZ_SAMPLE_W-1:0]  win_i;
  wire [`VZ_SAMPLE_W-1:0]  win_q;
  wire [DESC_W-1:0]        win_desc;
  wire [31:0]              sample;

  always @(posedge start) begin
    $readmemh("stim.hex", stim);
    $readmemh("desc.hex", descs);
    fd = $fopen("capture.txt", "w");
  end

  always @(posedge clk) begin
    if (start & ~running & ~done) begin
      running   <= 1'b1;
      frame     <= 32'd0;
      phase     <= 2'd0;
      sym_index <= 32'd0;
      sym_held  <= 32'd0;
      cycle     <= 32'd0;
    end else if (running) begin
      cycle <= cycle + 1;
      phase <= phase + 2'd1;
      if (phase == 2'd3) begin
        if (frame + 1 >= n_frames) begin
          running <= 1'b0;
          done    <= 1'b1;
          $fclose(fd);
        end
        frame <= frame + 1;
      end
      if (win_push & win_valid & win_sos) begin
        sym_index <= sym_index + 1;
        sym_held  <= sym_index;
      end
    end
    if (!start)
      done <= 1'b0;
  end

  initial begin
    running = 1'b0;
    done    = 1'b0;
    frame   = 32'd0;
    phase   = 2'd0;
    cycle   = 32'd0;
    sym_index = 32'd0;
    sym_held  = 32'd0;
  end

  always @(*) word = stim[frame];

  assign rst_n     = running & ~word[3];
  assign win_push  = running & word[0] & (phase < NUM_ANT);
  assign win_valid = word[1];
  assign win_sos   = word[2] & (phase == 2'd0);
  assign win_slot  = phase;
  assign sample    = word[5 + 32 * phase[$clog2(NUM_ANT)-1:0] +: 32];
  assign win_i     = sample[31:16];
  assign win_q     = sample[15:0];
  assign win_desc  = (win_sos ? descs[sym_index] : descs[sym_held]) |
                     ({{(DESC_W-1){1'b0}}, word[4]} << ABORT_BIT);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  wire                     fft_valid;
  wire                     fft_sos;
  wire                     fft_eos;
  wire [`VZ_SC_W-1:0]      fft_sc;
  wire [1:0]               fft_ant;
  wire [`VZ_SAMPLE_W-1:0]  fft_i;
  wire [`VZ_SAMPLE_W-1:0]  fft_q;
  wire [DESC_W-1:0]        fft_desc;
  wire                     fft_sat;

  vz_fft #(
    .NUM_ANT    (NUM_ANT),
    .LOG2_NMAX  (LOG2_NMAX)
  ) u_fft (
    .clk        (clk),
    .rst_n      (rst_n),
    .win_push   (win_push),
    .win_valid  (win_valid),
    .win_sos    (win_sos),
    .win_slot   (win_slot),
    .win_i      (win_i),
    .win_q      (win_q),
    .win_desc   (win_desc),
    .fft_valid  (fft_valid),
    .fft_sos    (fft_sos),
    .fft_eos    (fft_eos),
    .fft_sc     (fft_sc),
    .fft_ant    (fft_ant),
    .fft_i      (fft_i),
    .fft_q      (fft_q),
    .fft_desc   (fft_desc),
    .fft_sat    (fft_sat)
  );

  // ---------------------------------------------------------------------------
  // Deepest descriptor FIFO level of the run
  // ---------------------------------------------------------------------------
  reg [7:0] desc_level_max;

  always @(posedge clk) begin
    if (start & ~running & ~done)
      desc_level_max <= 8'd0;
    else if (rst_n && u_fft.desc_count > desc_level_max)
      desc_level_max <= u_fft.desc_count;
  end

  // ---------------------------------------------------------------------------
  // Capture: one line per item, descriptor on the first
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (running & rst_n) begin
      if (fft_valid)
        $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %h\n", cycle, fft_sos, fft_eos,
                $signed(fft_sc), fft_ant, $signed(fft_i), $signed(fft_q), fft_sat,
                fft_sos ? fft_desc : {DESC_W{1'b0}});
      else if (fft_sat | fft_sos | fft_eos)
        $fwrite(fd, "X %0d %0d %0d %0d\n", cycle, fft_sos, fft_eos, fft_sat);
    end
  end

endmodule
