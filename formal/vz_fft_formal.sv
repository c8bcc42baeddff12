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

  localparam NMAX        = 1 << LOG2_NMAX;
  localparam ADDR_W      = LOG2_NMAX + 1;
  localparam GROUP_W     = LOG2_NMAX + 1;
  localparam SPACE_W     = $clog2(SPACING + 1);

  // descriptor FIFO depth as vz_fft sets it
  localparam PIPE_GROUPS = (1 + 3 * LOG2_NMAX + 8 * 5 + 9 + 3) / 4;
  localparam DESC_DEPTH  = (2 * NMAX + PIPE_GROUPS + 262) / 263 + 1;
  localparam DESC_AW     = $clog2(DESC_DEPTH);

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
  // consecutive cycles with one win_valid. A window is NMAX valid groups, no
  // valid group lies outside a window, and window starts are at least SPACING
  // groups apart.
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
    if (group_start && win_valid && !win_sos) begin
      assume (in_window);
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

  // descriptor FIFO ports
  wire              desc_push  = u_dut.desc_push;
  wire              desc_pop   = u_dut.desc_pop;
  wire              desc_full  = u_dut.desc_full;
  wire              desc_empty = u_dut.desc_empty;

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
  // Invariants for k-induction
  // ---------------------------------------------------------------------------
  // Descriptors are held, oldest first, as the symbol being sent, the FIFO
  // entries, the descriptor due to be pushed and the open window. The read
  // side of the reorder is END_LAT cycles behind the window logic, because the
  // stand-ins delay the control by whole cycles.
  wire [ADDR_W-1:0]  wr_count   = u_dut.u_reorder.wr_count;
  wire [ADDR_W-1:0]  rd_count   = u_dut.u_reorder.rd_count;
  wire [ADDR_W-1:0]  head_first = u_dut.u_reorder.head_first;
  wire [ADDR_W-1:0]  sym_first  = u_dut.u_reorder.sym_first;
  wire [4:0]         gtok_d     = u_dut.u_reorder.gtok_d;
  wire [DESC_AW:0]   desc_count = u_dut.u_desc_fifo.count;
  wire [DESC_AW-1:0] desc_rd    = u_dut.u_desc_fifo.g_flops.rd_ptr;
  wire [DESC_AW-1:0] desc_wr    = u_dut.u_desc_fifo.g_flops.wr_ptr;
  wire [DESC_AW-1:0] desc_next  = (desc_rd == DESC_DEPTH - 1) ? {DESC_AW{1'b0}} : desc_rd + 1'b1;
  wire [1:0]         rq_count   = u_dut.u_reorder.u_rq.count;
  wire               rq_rd      = u_dut.u_reorder.u_rq.g_flops.rd_ptr;
  wire               rq_wr      = u_dut.u_reorder.u_rq.g_flops.wr_ptr;
  wire [DESC_W-1:0]  fifo_word0 = u_dut.u_desc_fifo.g_flops.mem[desc_rd];
  wire [DESC_W-1:0]  fifo_word1 = u_dut.u_desc_fifo.g_flops.mem[desc_next];
  wire [DESC_W-1:0]  push_word  = u_dut.desc_entry;
  wire               win_open   = u_dut.win_open;
  wire [DESC_W-1:0]  hold_word  = u_dut.win_hold;
  wire               hold_abort = u_dut.win_hold[DESC_FLAG_LSB + FLAG_ABORT] | u_dut.win_abort;
  wire [DESC_W-1:0]  read_word  = u_dut.u_reorder.desc_r1;

  // The last push of a window reaches the read queue END_LAT cycles later,
  // through the input register, the stage stand-ins, the twiddle stages and
  // rq_push. The history registers keep the window state over that time.
  localparam TWIDDLES = (LOG2_NMAX - 1) / 2;
  localparam END_LAT  = 2 + 3 * LOG2_NMAX + 8 * TWIDDLES;

  reg                 last_group;
  reg [END_LAT-1:0]   end_d;
  reg [LOG2_NMAX-1:0] pos_d   [0:END_LAT-1];
  reg                 open_d  [0:END_LAT-1];
  reg                 valid_d [0:END_LAT-1];
  reg                 last_d  [0:END_LAT-1];
  reg [4:0]           in_transit;
  integer             k;

  wire window_end = win_push && win_slot == NUM_ANT[1:0] - 2'd1 && last_group;

  always @* begin
    in_transit = 5'd0;
    for (k = 1; k < END_LAT; k = k + 1)
      in_transit = in_transit + {4'd0, end_d[k]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group <= 1'b0;
      end_d      <= {END_LAT{1'b0}};
    end else begin
      if (group_start && win_valid && in_window && groups == NMAX[GROUP_W-1:0] - 1'b1)
        last_group <= 1'b1;
      else if (window_end)
        last_group <= 1'b0;
      end_d <= {end_d[END_LAT-2:0], window_end};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < END_LAT; k = k + 1) begin
        pos_d[k]   <= {LOG2_NMAX{1'b0}};
        open_d[k]  <= 1'b0;
        valid_d[k] <= 1'b0;
        last_d[k]  <= 1'b0;
      end
    end else begin
      pos_d[0]   <= u_dut.win_pos;
      open_d[0]  <= u_dut.win_open;
      valid_d[0] <= group_valid;
      last_d[0]  <= u_dut.win_last;
      for (k = 1; k < END_LAT; k = k + 1) begin
        pos_d[k]   <= pos_d[k-1];
        open_d[k]  <= open_d[k-1];
        valid_d[k] <= valid_d[k-1];
        last_d[k]  <= last_d[k-1];
      end
    end
  end

  // A popped descriptor leaves with its first item seven cycles later.
  localparam POP_LAT = 3'd6;

  reg       out_pending;
  reg [1:0] pop_colour;
  reg [2:0] pop_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending <= 1'b0;
      pop_colour  <= COLOUR_BEFORE;
      pop_age     <= 3'd7;
    end else begin
      if (desc_pop)
        pop_age <= 3'd0;
      else if (pop_age != 3'd7)
        pop_age <= pop_age + 3'd1;
      if (desc_pop) begin
        out_pending <= 1'b1;
        pop_colour  <= u_dut.desc_head[DESC_SEQ_LSB +: 2];
      end else if (out_start) begin
        out_pending <= 1'b0;
      end
    end
  end

  function automatic watched_ok(input [DESC_W-1:0] word, input abort);
    watched_ok = word[DESC_SEQ_LSB +: SEQ_W] == w_seq &&
                 word[DESC_TAG_LSB +: TAG_W] == w_tag && abort == w_abort;
  endfunction

  reg       held_sorted;
  reg       held_watched;
  reg       held_after;
  reg       held_fields;
  reg [1:0] held_last;
  reg [1:0] held_colour [0:4];
  reg       held_valid  [0:4];
  reg       held_match  [0:4];
  integer   i;

  always @* begin
    held_valid[0]  = out_pending;
    held_colour[0] = pop_colour;
    held_match[0]  = watched_ok(read_word, read_word[DESC_FLAG_LSB + FLAG_ABORT]);
    held_valid[1]  = desc_count != 0;
    held_colour[1] = fifo_word0[DESC_SEQ_LSB +: 2];
    held_match[1]  = watched_ok(fifo_word0, fifo_word0[DESC_FLAG_LSB + FLAG_ABORT]);
    held_valid[2]  = desc_count == 2;
    held_colour[2] = fifo_word1[DESC_SEQ_LSB +: 2];
    held_match[2]  = watched_ok(fifo_word1, fifo_word1[DESC_FLAG_LSB + FLAG_ABORT]);
    held_valid[3]  = desc_push;
    held_colour[3] = push_word[DESC_SEQ_LSB +: 2];
    held_match[3]  = watched_ok(push_word, push_word[DESC_FLAG_LSB + FLAG_ABORT]);
    held_valid[4]  = win_open;
    held_colour[4] = hold_word[DESC_SEQ_LSB +: 2];
    held_match[4]  = hold_word[DESC_SEQ_LSB +: SEQ_W] == w_seq &&
                     hold_word[DESC_TAG_LSB +: TAG_W] == w_tag &&
                     (w_open || hold_abort == w_abort);

    held_sorted  = 1'b1;
    held_watched = 1'b0;
    held_after   = 1'b0;
    held_fields  = 1'b1;
    held_last    = out_seen ? colour_last : COLOUR_BEFORE;
    for (i = 0; i < 5; i = i + 1) begin
      if (held_valid[i]) begin
        if (held_colour[i] < held_last || held_colour[i] == 2'd3 ||
            (held_colour[i] == COLOUR_WATCHED && held_watched))
          held_sorted = 1'b0;
        if (held_colour[i] == COLOUR_AFTER)
          held_after = 1'b1;
        if (held_colour[i] == COLOUR_WATCHED) begin
          held_watched = 1'b1;
          held_fields  = held_fields & held_match[i] & (i == 4 || w_done);
        end
        held_last = held_colour[i];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // counters and FIFO pointers
      i_counts: assert (rd_count + gtok_d[0] + gtok_d[1] == wr_count);
      i_desc_ptr: assert (desc_count <= 2 &&
                          desc_wr == ((desc_count == 0) ? desc_rd :
                                      (desc_count == 1) ? desc_next :
                                      (desc_next == DESC_DEPTH - 1) ? {DESC_AW{1'b0}} :
                                      desc_next + 1'b1));
      i_rq_ptr: assert (rq_count <= 2'd2 && rq_wr == (rq_rd ^ (rq_count == 2'd1)));

      // window state of the unit against the harness
      i_slots: assert ((!slot_open || (phase == slot_due && slot_due != 2'd0 &&
                                       slot_due < NUM_ANT)) &&
                       (!(in_window || last_group) || group_valid) &&
                       (!last_group || slot_open));
      i_groups: assert (!(in_window && last_group) &&
                        (!in_window || (groups != 0 && groups < NMAX[GROUP_W-1:0])) &&
                        (!last_group || groups == NMAX[GROUP_W-1:0]));
      i_win_open: assert (win_open == (in_window || last_group));
      if (win_open) begin
        i_win_pos: assert ({1'b0, u_dut.win_pos} == groups - 1'b1 &&
                           u_dut.win_last == (groups == NMAX[GROUP_W-1:0]) &&
                           last_group == u_dut.win_last);
      end else begin
        i_win_closed: assert (!last_group);
      end

      // write side of the reorder seven cycles behind the window logic
      i_rq_push: assert (u_dut.u_reorder.rq_push == end_d[END_LAT-1]);
      i_wr_open: assert (u_dut.u_reorder.sym_open ==
                         (open_d[END_LAT-2] || u_dut.u_reorder.rq_push));
      i_wr_group: assert (u_dut.u_reorder.grp_valid == valid_d[END_LAT-2] &&
                          u_dut.u_reorder.grp_eos == (valid_d[END_LAT-2] && last_d[END_LAT-2]));
      if (u_dut.u_reorder.sym_open) begin
        i_wr_pos: assert (u_dut.u_reorder.wpos_q == pos_d[END_LAT-2] &&
                          wr_count - sym_first ==
                          {1'b0, u_dut.u_reorder.wpos_q} + 1'b1);
      end

      // descriptors against windows ended and symbols queued
      i_push_due: assert (desc_push == end_d[0]);
      i_rq_due: assert (u_dut.u_reorder.rq_wr_en == end_d[END_LAT-1]);
      i_level: assert (desc_count == rq_count + in_transit);
      i_ends_apart: assert (in_transit + {4'd0, end_d[0]} <= 5'd1 &&
                            (!window_end || end_d == {END_LAT{1'b0}}));
      i_rq_single: assert (rq_count <= 2'd1);
      if (rq_count != 2'd0) begin
        i_rq_due_soon: assert ((rd_count - head_first == NMAX[ADDR_W-1:0] ||
                                rd_count - head_first == NMAX[ADDR_W-1:0] - 1'b1) &&
                               (wr_count - head_first == NMAX[ADDR_W-1:0] ||
                                wr_count - head_first == NMAX[ADDR_W-1:0] + 1'b1));
        if (u_dut.u_reorder.sym_open) begin
          i_rq_next: assert (sym_first - head_first == NMAX[ADDR_W-1:0] &&
                             u_dut.u_reorder.wpos_q == {LOG2_NMAX{1'b0}});
        end
      end

      // colours held and the watched window
      i_sorted: assert (held_sorted);
      i_watched: assert (held_watched == (w_chosen && !w_shown));
      i_fields: assert (held_fields);
      i_open: assert (w_open == (win_open && hold_word[DESC_SEQ_LSB +: 2] == COLOUR_WATCHED));
      if (w_open) begin
        i_open_abort: assert (hold_abort == w_abort);
      end
      if (!w_chosen) begin
        i_unchosen: assert (!w_shown && !w_done && !w_open && !held_after &&
                            (!out_seen || colour_last == COLOUR_BEFORE));
      end
      if (w_done) begin
        i_done: assert (!w_open);
      end
      if (w_shown) begin
        i_shown: assert (out_seen && colour_last != COLOUR_BEFORE);
      end
      if (out_seen) begin
        i_last: assert (colour_last != 2'd3 && (colour_last == COLOUR_BEFORE || w_shown));
      end

      // one symbol in flight from its pop to its first item
      if (out_start) begin
        i_start_owed: assert (out_pending && out_colour == pop_colour);
      end
      i_pop_age: assert (out_pending == (pop_age <= POP_LAT) &&
                         out_start == (pop_age == POP_LAT));
      if (desc_pop) begin
        i_pop_single: assert (!out_pending);
      end
      if (out_pending) begin
        i_read_colour: assert (read_word[DESC_SEQ_LSB +: 2] == pop_colour &&
                               (u_dut.u_reorder.sos_r1 ||
                                u_dut.u_reorder.out_desc[DESC_SEQ_LSB +: 2] == pop_colour));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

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
