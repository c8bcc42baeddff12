// =============================================================================
// vz_fft_formal.sv : proof harness for the FFT descriptor path
// =============================================================================

`include "vz_ports.vh"

module vz_fft_formal #(
  parameter NUM_ANT   = 2,
  parameter LOG2_NMAX = 4,
  parameter SPACING   = 263
) (
  input wire                    clk,
  input wire                    rst_n,
  input wire                    win_push,
  input wire                    win_valid,
  input wire                    win_sos,
  input wire [1:0]              win_slot,
  input wire [`VZ_SAMPLE_W-1:0] win_i,
  input wire [`VZ_SAMPLE_W-1:0] win_q,
  input wire [`VZ_DESC_W-1:0]   win_desc,
  input wire                    pick
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"

  localparam NMAX    = 1 << LOG2_NMAX;
  localparam GROUP_W = LOG2_NMAX + 1;
  localparam SPACE_W = $clog2(SPACING + 1);

  // colours in the two low bits of the sequence number
  localparam [1:0] COLOUR_BEFORE  = 2'b00;
  localparam [1:0] COLOUR_WATCHED = 2'b01;
  localparam [1:0] COLOUR_AFTER   = 2'b10;

  wire              fft_valid;
  wire              fft_sos;
  wire              fft_eos;
  wire [SC_W-1:0]   fft_sc;
  wire [1:0]        fft_ant;
  wire [SAMPLE_W-1:0] fft_i;
  wire [SAMPLE_W-1:0] fft_q;
  wire [DESC_W-1:0] fft_desc;
  wire              fft_sat;

  vz_fft #(
    .NUM_ANT   (NUM_ANT),
    .LOG2_NMAX (LOG2_NMAX)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .win_push  (win_push),
    .win_valid (win_valid),
    .win_sos   (win_sos),
    .win_slot  (win_slot),
    .win_i     (win_i),
    .win_q     (win_q),
    .win_desc  (win_desc),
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

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg boot = 1'b1;

  always @(posedge clk) begin
    boot <= 1'b0;
  end

  always @* begin
    if (boot) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Groups start on phase 0 of a four-cycle frame and push their slots in
  // consecutive cycles with one win_valid. A window is NMAX valid groups, and
  // window starts are at least SPACING groups apart.
  reg  [1:0]         phase;
  reg                group_valid;
  reg                in_window;
  reg  [GROUP_W-1:0] groups;
  reg  [SPACE_W-1:0] since_sos;
  reg                sos_seen;

  reg  [1:0]         slot_due;
  reg                slot_open;

  wire group_start = win_push && (win_slot == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= 2'd0;
      group_valid <= 1'b0;
      in_window   <= 1'b0;
      groups      <= {GROUP_W{1'b0}};
      since_sos   <= {SPACE_W{1'b0}};
      sos_seen    <= 1'b0;
      slot_due    <= 2'd0;
      slot_open   <= 1'b0;
    end else begin
      phase <= phase + 2'd1;
      slot_open <= win_push && (win_slot != NUM_ANT[1:0] - 2'd1);
      slot_due  <= win_slot + 2'd1;
      if (group_start) begin
        group_valid <= win_valid;
        if (win_valid && win_sos) begin
          in_window <= 1'b1;
          groups    <= {{(GROUP_W-1){1'b0}}, 1'b1};
          since_sos <= {{(SPACE_W-1){1'b0}}, 1'b1};
          sos_seen  <= 1'b1;
        end else begin
          if (win_valid)
            groups <= groups + 1'b1;
          if (groups == NMAX[GROUP_W-1:0] - 1'b1 && win_valid)
            in_window <= 1'b0;
          if (since_sos != SPACING[SPACE_W-1:0])
            since_sos <= since_sos + 1'b1;
        end
      end
    end
  end

  always @* begin
    if (!rst_n) begin
      assume (!win_push);
    end
    if (win_push) begin
      assume (win_slot < NUM_ANT);
      assume (phase == win_slot);
      assume ((win_slot == 2'd0) == !slot_open);
      if (slot_open) begin
        assume (win_slot == slot_due);
      end
      if (win_slot != 2'd0) begin
        assume (win_valid == group_valid);
      end
    end
    if (win_sos) begin
      assume (win_push && win_valid && win_slot == 2'd0);
      assume (!in_window);
      assume (!sos_seen || since_sos == SPACING[SPACE_W-1:0]);
    end
    if (slot_open) begin
      assume (win_push);
    end
    if (group_start && in_window) begin
      assume (win_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched window
  // ---------------------------------------------------------------------------
  // The watched window is the first one started with pick high. Windows
  // before it carry colour 0, the watched one colour 1 and later ones 2.
  wire [1:0]       in_colour = win_desc[DESC_SEQ_LSB +: 2];
  wire             in_abort  = win_desc[DESC_FLAG_LSB + FLAG_ABORT];

  reg              w_chosen;
  reg              w_open;
  reg              w_done;
  reg              w_shown;
  reg [SEQ_W-1:0]  w_seq;
  reg [TAG_W-1:0]  w_tag;
  reg              w_abort;

  wire w_sos = win_sos && !w_chosen && pick;

  always @* begin
    if (win_sos) begin
      assume (in_colour == (w_sos ? COLOUR_WATCHED :
                            w_chosen ? COLOUR_AFTER : COLOUR_BEFORE));
    end
  end

  wire [1:0]       out_colour = fft_desc[DESC_SEQ_LSB +: 2];
  wire             out_start  = fft_valid && fft_sos;
  reg              out_seen;
  reg [1:0]        colour_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_chosen    <= 1'b0;
      w_open      <= 1'b0;
      w_done      <= 1'b0;
      w_shown     <= 1'b0;
      w_seq       <= {SEQ_W{1'b0}};
      w_tag       <= {TAG_W{1'b0}};
      w_abort     <= 1'b0;
      out_seen    <= 1'b0;
      colour_last <= COLOUR_BEFORE;
    end else begin
      if (w_sos) begin
        w_chosen <= 1'b1;
        w_open   <= 1'b1;
        w_seq    <= win_desc[DESC_SEQ_LSB +: SEQ_W];
        w_tag    <= win_desc[DESC_TAG_LSB +: TAG_W];
        w_abort  <= in_abort;
      end else if (w_open && win_push && win_valid) begin
        w_abort  <= w_abort | in_abort;
        if (win_slot == NUM_ANT[1:0] - 2'd1 && groups == NMAX[GROUP_W-1:0]) begin
          w_open <= 1'b0;
          w_done <= 1'b1;
        end
      end
      if (out_start) begin
        out_seen    <= 1'b1;
        colour_last <= out_colour;
        if (out_colour == COLOUR_WATCHED)
          w_shown <= 1'b1;
      end
    end
  end

  // symbols sent since reset, for the depth cover
  reg [1:0] out_symbols;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      out_symbols <= 2'd0;
    else if (fft_valid && fft_eos && out_symbols != 2'd3)
      out_symbols <= out_symbols + 2'd1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_two_symbols: cover (out_symbols == 2'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire [DESC_W-1:0] desc_in  = u_dut.u_desc_fifo.wr_data;
  wire              desc_push = u_dut.desc_push;
  wire              desc_pop  = u_dut.desc_pop;
  wire              desc_full = u_dut.desc_full;
  wire              desc_empty = u_dut.desc_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_silent: assert (!fft_valid);
    end else begin
      // the descriptor FIFO is never written full or read empty
      if (desc_push) begin
        a_desc_room: assert (!desc_full);
      end
      if (desc_pop) begin
        a_desc_ready: assert (!desc_empty);
      end

      // symbols leave in window order, the watched one once and whole
      if (out_start) begin
        a_colour_legal: assert (out_colour != 2'b11);
        if (out_seen) begin
          a_order: assert (out_colour >= colour_last);
        end
        if (out_colour == COLOUR_BEFORE && w_chosen) begin
          a_before: assert (!w_shown);
        end
        if (out_colour == COLOUR_AFTER) begin
          a_no_skip: assert (w_shown);
        end
        if (out_colour == COLOUR_WATCHED) begin
          a_w_once: assert (w_done && !w_shown);
          a_w_seq: assert (fft_desc[DESC_SEQ_LSB +: SEQ_W] == w_seq);
          a_w_tag: assert (fft_desc[DESC_TAG_LSB +: TAG_W] == w_tag);
          a_w_abort: assert (fft_desc[DESC_FLAG_LSB + FLAG_ABORT] == w_abort);
        end
      end
    end
  end

endmodule
