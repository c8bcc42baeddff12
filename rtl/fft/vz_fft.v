// =============================================================================
// vz_fft.v : run-time size radix-2^2 SDF FFT
// =============================================================================

`include "vz_ports.vh"

module vz_fft #(
  parameter NUM_ANT   = 4,
  parameter LOG2_NMAX = 12
) (
  input  wire                       clk,
  input  wire                       rst_n,

  // windowed samples
  input  wire                       win_push,
  input  wire                       win_valid,
  input  wire                       win_sos,
  input  wire [1:0]                 win_slot,
  input  wire [`VZ_SAMPLE_W-1:0]    win_i,
  input  wire [`VZ_SAMPLE_W-1:0]    win_q,
  input  wire [`VZ_DESC_W-1:0]      win_desc,

  // frequency-domain bus
  output wire                       fft_valid,
  output wire                       fft_sos,
  output wire                       fft_eos,
  output wire [`VZ_SC_W-1:0]        fft_sc,
  output wire [1:0]                 fft_ant,
  output wire [`VZ_SAMPLE_W-1:0]    fft_i,
  output wire [`VZ_SAMPLE_W-1:0]    fft_q,
  output wire [`VZ_DESC_W-1:0]      fft_desc,
  output wire                       fft_sat
);

// The shared include files hold constants for every unit
/* verilator lint_off UNUSEDPARAM */
`include "vz_defs.vh"
`include "vz_desc.vh"
/* verilator lint_on UNUSEDPARAM */

  localparam NMAX        = 1 << LOG2_NMAX;
  localparam DATA_W      = 18;
  localparam IN_SHIFT    = DATA_W - SAMPLE_W;
  localparam STAGE_LAT   = 3;
  localparam TWIDDLE_LAT = 8;
  localparam REORDER_LAT = 9;
  localparam PIPE_CYCLES = 1 + STAGE_LAT * LOG2_NMAX + TWIDDLE_LAT * 5 + REORDER_LAT;
  localparam PIPE_GROUPS = (PIPE_CYCLES + SLOTS - 1) / SLOTS;
  localparam MIN_SPACING = 263;
  localparam DESC_DEPTH  = (2 * NMAX + PIPE_GROUPS + MIN_SPACING - 1) / MIN_SPACING + 1;

  // ===========================================================================
  // Input register
  // ===========================================================================
  reg               in_tok;
  reg  [1:0]        in_slot;
  reg               in_valid;
  reg               in_sos;
  reg  [2:0]        in_ncode;
  reg  [2:0]        sym_ncode;
  reg  [DATA_W-1:0] in_re;
  reg  [DATA_W-1:0] in_im;
  wire [2:0]        win_ncode;

  assign win_ncode = win_desc[DESC_N_LSB +: NCODE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tok    <= 1'b0;
      in_slot   <= 2'd0;
      in_valid  <= 1'b0;
      in_sos    <= 1'b0;
      sym_ncode <= NCODE_256;
    end else begin
      in_tok   <= win_push;
      in_slot  <= win_slot;
      in_valid <= win_push & win_valid;
      in_sos   <= win_push & win_valid & win_sos;
      if (win_push & win_valid & win_sos)
        sym_ncode <= win_ncode;
    end
  end

  always @(posedge clk) begin
    in_ncode <= win_sos ? win_ncode : sym_ncode;
    in_re    <= {win_i, {IN_SHIFT{1'b0}}};
    in_im    <= {win_q, {IN_SHIFT{1'b0}}};
  end

  // ===========================================================================
  // Descriptor FIFO
  // ===========================================================================
  // The descriptor is queued after the last push of its window, because window
  // control may set FLAG_ABORT in win_desc after win_sos. The flag is ORed over
  // every valid push of the window.
  wire                      push_sample;
  wire                      push_group;
  wire                      push_last_slot;
  reg                       win_open;
  reg  [LOG2_NMAX-1:0]      win_pos;
  reg                       win_last;
  wire [LOG2_NMAX-1:0]      pos_next;
  reg  [LOG2_NMAX-1:0]      pos_final;
  wire [2:0]                ncode_next;
  reg  [DESC_W-1:0]         win_hold;
  reg                       win_abort;
  reg  [DESC_W-1:0]         desc_entry;
  reg                       desc_push;
  wire                      desc_pop;
  wire [DESC_W-1:0]         desc_head;
  // Level and flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      desc_full;
  wire                      desc_empty;
  wire [$clog2(DESC_DEPTH):0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_sample    = win_push & win_valid;
  assign push_group     = push_sample & (win_slot == 2'd0);
  assign push_last_slot = push_sample & (win_slot == NUM_ANT[1:0] - 2'd1);
  assign pos_next       = win_sos ? {LOG2_NMAX{1'b0}} : win_pos + 1'b1;
  assign ncode_next     = win_sos ? win_ncode : sym_ncode;

  // last group position by N code
  always @(*) begin
    case (ncode_next)
      NCODE_256: pos_final = 255;
      NCODE_512: pos_final = 511;
      NCODE_1K:  pos_final = 1023;
      NCODE_2K:  pos_final = 2047;
      default:   pos_final = NMAX[LOG2_NMAX-1:0] - 1'b1;
    endcase
  end

  // window position and abort flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open  <= 1'b0;
      win_pos   <= {LOG2_NMAX{1'b0}};
      win_last  <= 1'b0;
      win_abort <= 1'b0;
      desc_push <= 1'b0;
    end else begin
      if (push_group & (win_sos | win_open)) begin
        win_pos  <= pos_next;
        win_last <= (pos_next == pos_final);
      end

      if (push_sample & win_sos)
        win_abort <= 1'b0;
      else if (push_sample & win_open)
        win_abort <= win_abort | win_desc[DESC_FLAG_LSB + FLAG_ABORT];

      if (push_sample & win_sos)
        win_open <= 1'b1;
      else if (push_last_slot & win_last)
        win_open <= 1'b0;

      desc_push <= push_last_slot & win_open & win_last;
    end
  end

  always @(posedge clk) begin
    if (push_sample & win_sos)
      win_hold <= win_desc;
  end

  always @(*) begin
    desc_entry = win_hold;
    desc_entry[DESC_FLAG_LSB + FLAG_ABORT] = win_hold[DESC_FLAG_LSB + FLAG_ABORT] | win_abort;
  end

  vz_fifo #(
    .DEPTH   (DESC_DEPTH),
    .WIDTH   (DESC_W)
  ) u_desc_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (desc_push),
    .wr_data (desc_entry),
    .full    (desc_full),
    .rd_en   (desc_pop),
    .rd_data (desc_head),
    .empty   (desc_empty),
    .count   (desc_count)
  );

  // ===========================================================================
  // Stages, largest delay first
  // ===========================================================================
  wire              link_tok   [0:LOG2_NMAX];
  wire [1:0]        link_slot  [0:LOG2_NMAX];
  wire              link_valid [0:LOG2_NMAX];
  wire              link_sos   [0:LOG2_NMAX];
  wire [2:0]        link_ncode [0:LOG2_NMAX];
  wire              link_sat   [0:LOG2_NMAX];
  wire [DATA_W-1:0] link_re    [0:LOG2_NMAX];
  wire [DATA_W-1:0] link_im    [0:LOG2_NMAX];

  wire              mid_tok    [0:LOG2_NMAX-1];
  wire [1:0]        mid_slot   [0:LOG2_NMAX-1];
  wire              mid_valid  [0:LOG2_NMAX-1];
  wire              mid_sos    [0:LOG2_NMAX-1];
  wire [2:0]        mid_ncode  [0:LOG2_NMAX-1];
  wire              mid_sat    [0:LOG2_NMAX-1];
  wire [DATA_W-1:0] mid_re     [0:LOG2_NMAX-1];
  wire [DATA_W-1:0] mid_im     [0:LOG2_NMAX-1];

  assign link_tok[0]   = in_tok;
  assign link_slot[0]  = in_slot;
  assign link_valid[0] = in_valid;
  assign link_sos[0]   = in_sos;
  assign link_ncode[0] = in_ncode;
  assign link_sat[0]   = 1'b0;
  assign link_re[0]    = in_re;
  assign link_im[0]    = in_im;

  genvar j;
  generate
    for (j = 0; j < LOG2_NMAX; j = j + 1) begin : g_stage
      localparam D = LOG2_NMAX - 1 - j;

      vz_fft_stage #(
        .NUM_ANT    (NUM_ANT),
        .LOG2_DELAY (D),
        .DATA_W     (DATA_W)
      ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_tok     (link_tok[j]),
        .in_slot    (link_slot[j]),
        .in_valid   (link_valid[j]),
        .in_sos     (link_sos[j]),
        .in_ncode   (link_ncode[j]),
        .in_sat     (link_sat[j]),
        .in_re      (link_re[j]),
        .in_im      (link_im[j]),
        .out_tok    (mid_tok[j]),
        .out_slot   (mid_slot[j]),
        .out_valid  (mid_valid[j]),
        .out_sos    (mid_sos[j]),
        .out_ncode  (mid_ncode[j]),
        .out_sat    (mid_sat[j]),
        .out_re     (mid_re[j]),
        .out_im     (mid_im[j])
      );

      // twiddles after the stages of delay 4^k, k = 1 to 5
      if ((D % 2 == 0) && (D >= 2)) begin : g_twiddle
        vz_fft_twiddle #(
          .LOG2_DELAY (D),
          .DATA_W     (DATA_W)
        ) u_twiddle (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_tok     (mid_tok[j]),
          .in_slot    (mid_slot[j]),
          .in_valid   (mid_valid[j]),
          .in_sos     (mid_sos[j]),
          .in_ncode   (mid_ncode[j]),
          .in_sat     (mid_sat[j]),
          .in_re      (mid_re[j]),
          .in_im      (mid_im[j]),
          .out_tok    (link_tok[j+1]),
          .out_slot   (link_slot[j+1]),
          .out_valid  (link_valid[j+1]),
          .out_sos    (link_sos[j+1]),
          .out_ncode  (link_ncode[j+1]),
          .out_sat    (link_sat[j+1]),
          .out_re     (link_re[j+1]),
          .out_im     (link_im[j+1])
        );
      end else begin : g_direct
        assign link_tok[j+1]   = mid_tok[j];
        assign link_slot[j+1]  = mid_slot[j];
        assign link_valid[j+1] = mid_valid[j];
        assign link_sos[j+1]   = mid_sos[j];
        assign link_ncode[j+1] = mid_ncode[j];
        assign link_sat[j+1]   = mid_sat[j];
        assign link_re[j+1]    = mid_re[j];
        assign link_im[j+1]    = mid_im[j];
      end
    end
  endgenerate

  // ===========================================================================
  // Reorder and block floating point
  // ===========================================================================
  wire              nat_valid;
  wire              nat_sos;
  wire              nat_eos;
  wire [1:0]        nat_ant;
  wire [SC_W-1:0]   nat_sc;
  wire [4:0]        nat_shift;
  wire [DATA_W-1:0] nat_re;
  wire [DATA_W-1:0] nat_im;
  wire [DESC_W-1:0] nat_desc;
  wire              nat_sat;

  vz_fft_reorder #(
    .NUM_ANT   (NUM_ANT),
    .LOG2_NMAX (LOG2_NMAX),
    .DATA_W    (DATA_W)
  ) u_reorder (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_tok    (link_tok[LOG2_NMAX]),
    .in_slot   (link_slot[LOG2_NMAX]),
    .in_valid  (link_valid[LOG2_NMAX]),
    .in_sos    (link_sos[LOG2_NMAX]),
    .in_ncode  (link_ncode[LOG2_NMAX]),
    .in_sat    (link_sat[LOG2_NMAX]),
    .in_re     (link_re[LOG2_NMAX]),
    .in_im     (link_im[LOG2_NMAX]),
    .desc_head (desc_head),
    .desc_pop  (desc_pop),
    .out_valid (nat_valid),
    .out_sos   (nat_sos),
    .out_eos   (nat_eos),
    .out_ant   (nat_ant),
    .out_sc    (nat_sc),
    .out_shift (nat_shift),
    .out_re    (nat_re),
    .out_im    (nat_im),
    .out_desc  (nat_desc),
    .out_sat   (nat_sat)
  );

  vz_fft_bfp #(
    .DATA_W    (DATA_W)
  ) u_bfp (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (nat_valid),
    .in_sos    (nat_sos),
    .in_eos    (nat_eos),
    .in_ant    (nat_ant),
    .in_sc     (nat_sc),
    .in_shift  (nat_shift),
    .in_re     (nat_re),
    .in_im     (nat_im),
    .in_desc   (nat_desc),
    .in_sat    (nat_sat),
    .fft_valid (fft_valid),
    .fft_sos   (fft_sos),
    .fft_eos   (fft_eos),
    .fft_sc    (fft_sc),
    .fft_ant   (fft_ant),
    .fft_i     (fft_i),
    .fft_q     (fft_q),
    .fft_desc  (fft_desc),
    .fft_sat   (fft_sat)
  );

endmodule
