// =============================================================================
// tb_chest_engine.sv : transform engine harness with cycle player and capture
// =============================================================================

module tb_chest_engine #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12,
  parameter MAX_WORDS = 1 << 18
) ();

  localparam WORD_W  = 44;
  localparam COUNT_W = LOG2_NMAX + 2;

  // player word fields
  localparam VALID     = 0;
  localparam FIRST     = 1;
  localparam ABANDON   = 2;
  localparam RESET     = 3;
  localparam WAIT_IDLE = 4;
  localparam WAIT_SLOT = 5;
  localparam LOG2M_LSB = 6;
  localparam INVERSE   = 10;
  localparam FIXED     = 11;
  localparam I_LSB     = 12;
  localparam Q_LSB     = 28;

  // ---------------------------------------------------------------------------
  // Clock and test control
  // ---------------------------------------------------------------------------
  reg         clk;
  reg         start;
  reg  [31:0] n_words;
  reg         done;
  reg         running;
  reg  [31:0] cycle;
  reg  [31:0] index;
  reg         busy_seen;

  initial begin
    clk     = 1'b0;
    start   = 1'b0;
    n_words = 32'd0;
    done    = 1'b0;
    running = 1'b0;
    cycle   = 32'd0;
    index   = 32'd0;
    busy_seen = 1'b0;
  end

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Player, one word per cycle
  // ---------------------------------------------------------------------------
  // A word with WAIT_IDLE is held until the engine is idle at slot 0, one with
  // WAIT_SLOT until slot 0. Nothing is driven while a word is held.
  reg [WORD_W-1:0] stim [0:MAX_WORDS-1];
  reg [WORD_W-1:0] word;
  integer          fd;

  wire             rst_n;
  wire             hold;
  wire [1:0]       eng_slot;
  wire             eng_busy;
  wire             eng_valid;
  wire             eng_first;
  wire             eng_abandon;

  always @(posedge start) begin
    $readmemh("stim.hex", stim);
    fd = $fopen("capture.txt", "w");
  end

  always @(*) word = stim[index];

  assign hold = running &
                ((word[WAIT_IDLE] & (eng_busy | (eng_slot != 2'd0))) |
                 (word[WAIT_SLOT] & (eng_slot != 2'd0)));

  always @(posedge clk) begin
    if (start & ~running & ~done) begin
      running <= 1'b1;
      index   <= 32'd0;
      cycle   <= 32'd0;
    end else if (running) begin
      cycle <= cycle + 1;
      if (~hold) begin
        if (index + 1 >= n_words) begin
          running <= 1'b0;
          done    <= 1'b1;
          $fclose(fd);
        end
        index <= index + 1;
      end
    end
    if (!start)
      done <= 1'b0;
  end

  assign rst_n       = running & ~word[RESET];
  assign eng_valid   = running & ~hold & word[VALID];
  assign eng_first   = running & ~hold & word[FIRST];
  assign eng_abandon = running & ~hold & word[ABANDON];

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  wire               res_valid;
  wire               res_first;
  wire               res_last;
  wire [1:0]         res_ant;
  wire [17:0]        res_i;
  wire [17:0]        res_q;
  wire               res_sat;
  wire               res_done;
  wire [4:0]         res_exp;
  wire [COUNT_W-1:0] res_sat_count;

  vz_chest_engine #(
    .NUM_ANT        (NUM_ANT),
    .LOG2_NMAX      (LOG2_NMAX)
  ) u_engine (
    .clk            (clk),
    .rst_n          (rst_n),
    .eng_slot       (eng_slot),
    .eng_valid      (eng_valid),
    .eng_first      (eng_first),
    .eng_log2m      (word[LOG2M_LSB +: 4]),
    .eng_inverse    (word[INVERSE]),
    .eng_fixed      (word[FIXED]),
    .eng_i          (word[I_LSB +: 16]),
    .eng_q          (word[Q_LSB +: 16]),
    .eng_abandon    (eng_abandon),
    .eng_busy       (eng_busy),
    .res_valid      (res_valid),
    .res_first      (res_first),
    .res_last       (res_last),
    .res_ant        (res_ant),
    .res_i          (res_i),
    .res_q          (res_q),
    .res_sat        (res_sat),
    .res_done       (res_done),
    .res_exp        (res_exp),
    .res_sat_count  (res_sat_count)
  );

  // ---------------------------------------------------------------------------
  // Capture: one line per cycle with an event
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (running) begin
      busy_seen <= eng_busy;
      if (res_valid | res_done | eng_first | eng_abandon | ~rst_n | (eng_busy != busy_seen))
        $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                cycle, rst_n, eng_slot, eng_busy, eng_first, eng_abandon,
                res_valid, res_first, res_last, res_ant, $signed(res_i), $signed(res_q),
                res_sat, res_done, res_exp, res_sat_count);
    end else begin
      busy_seen <= 1'b0;
    end
  end

endmodule
