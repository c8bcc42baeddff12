// =============================================================================
// vz_fft_sva.sv : bound checks for the FFT
// =============================================================================

// -----------------------------------------------------------------------------
// Input protocol, descriptor FIFO and output framing
// -----------------------------------------------------------------------------
module vz_fft_sva #(
  parameter NUM_ANT    = 4,
  parameter DESC_DEPTH = 33
) (
  input wire       clk,
  input wire       rst_n,
  input wire       win_push,
  input wire       win_valid,
  input wire       win_sos,
  input wire [1:0] win_slot,
  input wire [2:0] win_ncode,
  input wire       win_abort,
  input wire       desc_push,
  input wire       desc_abort,
  input wire       desc_pop,
  input wire       desc_full,
  input wire       desc_empty,
  input wire       fft_valid,
  input wire       fft_sos,
  input wire       fft_eos,
  input wire [1:0] fft_ant
);

  wire group_start = win_push && (win_slot == 2'd0);

  // window length and spacing of window starts, in groups
  reg        in_window;
  reg [12:0] groups;
  reg [12:0] size;
  reg [15:0] since_sos;
  reg        seen_sos;
  reg        abort_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window <= 1'b0;
      groups    <= 13'd0;
      size      <= 13'd0;
      since_sos <= 16'd0;
      seen_sos  <= 1'b0;
    end else if (group_start) begin
      if (win_valid && win_sos) begin
        in_window <= 1'b1;
        groups    <= 13'd1;
        size      <= 13'd256 << win_ncode;
        since_sos <= 16'd1;
        seen_sos  <= 1'b1;
      end else begin
        if (win_valid)
          groups <= groups + 13'd1;
        else
          in_window <= 1'b0;
        if (since_sos != 16'hffff)
          since_sos <= since_sos + 16'd1;
      end
    end
  end

  // FLAG_ABORT seen on any valid push of the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      abort_seen <= 1'b0;
    else if (win_push && win_valid && win_sos)
      abort_seen <= win_abort;
    else if (win_push && win_valid && in_window)
      abort_seen <= abort_seen | win_abort;
  end

  a_window_length: assert property (@(posedge clk) disable iff (!rst_n)
    (group_start && in_window && (win_sos || !win_valid)) |-> groups == size);
  a_window_no_excess: assert property (@(posedge clk) disable iff (!rst_n)
    (group_start && in_window && win_valid && !win_sos) |-> groups < size);
  a_window_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    (group_start && win_valid && win_sos && seen_sos) |-> since_sos >= 16'd263);

  // pushes come as whole groups on consecutive slots
  a_slot_range: assert property (@(posedge clk) disable iff (!rst_n)
    win_push |-> win_slot < NUM_ANT);
  a_group_whole: assert property (@(posedge clk) disable iff (!rst_n)
    (win_push && win_slot != 2'd0) |->
      $past(win_push) && ($past(win_slot) == win_slot - 2'd1) &&
      ($past(win_valid) == win_valid));
  a_group_complete: assert property (@(posedge clk) disable iff (!rst_n)
    (win_push && win_slot < NUM_ANT - 1) |=> win_push);

  // at most one group per four-cycle frame
  a_group_rate: assert property (@(posedge clk) disable iff (!rst_n)
    group_start |=> !group_start [*3]);

  // start of symbol on a real sample of slot 0
  a_sos_slot: assert property (@(posedge clk) disable iff (!rst_n)
    (win_push && win_sos) |-> win_valid && win_slot == 2'd0);

  // one descriptor per complete window, queued after its last push with the
  // abort flag of the whole window
  a_desc_at_window_end: assert property (@(posedge clk) disable iff (!rst_n)
    (win_push && win_valid && win_slot == NUM_ANT - 1 && in_window && groups == size)
      |=> desc_push);
  a_desc_only_at_end: assert property (@(posedge clk) disable iff (!rst_n)
    desc_push |-> $past(win_push && win_valid && win_slot == NUM_ANT - 1 && in_window &&
                        groups == size));
  a_desc_abort: assert property (@(posedge clk) disable iff (!rst_n)
    desc_push |-> desc_abort == abort_seen);

  // descriptor FIFO sized by the in-flight bound never overflows
  a_desc_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    !(desc_push && desc_full));
  a_desc_pop_filled: assert property (@(posedge clk) disable iff (!rst_n)
    desc_pop |-> !desc_empty);

  // output framing
  a_out_sos: assert property (@(posedge clk) disable iff (!rst_n)
    fft_sos |-> fft_valid && fft_ant == 2'd0);
  a_out_eos: assert property (@(posedge clk) disable iff (!rst_n)
    fft_eos |-> fft_valid && fft_ant == NUM_ANT - 1);
  a_out_rate: assert property (@(posedge clk) disable iff (!rst_n)
    (fft_valid && fft_ant == 2'd0) |=> !(fft_valid && fft_ant == 2'd0) [*3]);

endmodule

bind vz_fft vz_fft_sva #(
  .NUM_ANT    (NUM_ANT),
  .DESC_DEPTH (DESC_DEPTH)
) u_vz_fft_sva (
  .clk        (clk),
  .rst_n      (rst_n),
  .win_push   (win_push),
  .win_valid  (win_valid),
  .win_sos    (win_sos),
  .win_slot   (win_slot),
  .win_ncode  (win_ncode),
  .win_abort  (win_desc[DESC_FLAG_LSB + FLAG_ABORT]),
  .desc_push  (desc_push),
  .desc_abort (desc_entry[DESC_FLAG_LSB + FLAG_ABORT]),
  .desc_pop   (desc_pop),
  .desc_full  (desc_full),
  .desc_empty (desc_empty),
  .fft_valid  (fft_valid),
  .fft_sos    (fft_sos),
  .fft_eos    (fft_eos),
  .fft_ant    (fft_ant)
);

// -----------------------------------------------------------------------------
// Reorder: read queue, RAM port and read scheduling
// -----------------------------------------------------------------------------
module vz_fft_reorder_sva (
  input wire clk,
  input wire rst_n,
  input wire rq_push,
  input wire rq_full,
  input wire rq_pop,
  input wire rq_empty,
  input wire wr_pend,
  input wire req_r3,
  input wire start,
  input wire rd_act
);

  a_rq_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    !(rq_push && rq_full));
  a_rq_pop_filled: assert property (@(posedge clk) disable iff (!rst_n)
    rq_pop |-> !rq_empty);

  // one access per cycle on the one-port RAM
  a_port_free: assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_pend && req_r3));

  // a symbol read never starts while the previous one is still read
  a_read_no_overlap: assert property (@(posedge clk) disable iff (!rst_n)
    !(start && rd_act));

endmodule

bind vz_fft_reorder vz_fft_reorder_sva u_vz_fft_reorder_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .rq_push  (rq_wr_en),
  .rq_full  (rq_full),
  .rq_pop   (rq_pop),
  .rq_empty (rq_empty),
  .wr_pend  (wr_pend),
  .req_r3   (req_r3),
  .start    (start),
  .rd_act   (rd_act)
);

// -----------------------------------------------------------------------------
// Stage delay line in a one-port RAM
// -----------------------------------------------------------------------------
module vz_fft_delay_sp_sva (
  input wire clk,
  input wire rst_n,
  input wire rd_group,
  input wire wr_pend
);

  a_port_free: assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_group && wr_pend));

endmodule

bind vz_fft_delay_sp vz_fft_delay_sp_sva u_vz_fft_delay_sp_sva (
  .clk      (clk),
  .rst_n    (rst_n),
  .rd_group (rd_group),
  .wr_pend  (wr_pend)
);

// -----------------------------------------------------------------------------
// Descriptor order from windows to symbols
// -----------------------------------------------------------------------------
// The checker queues the descriptor of every complete window, with the abort
// flag ORed over the window, and compares each output symbol with the oldest
// one queued. A reset empties the queue, as it does the FFT.
module vz_fft_order_sva #(
  parameter NUM_ANT = 4
) (
  input wire        clk,
  input wire        rst_n,
  input wire        win_push,
  input wire        win_valid,
  input wire        win_sos,
  input wire [1:0]  win_slot,
  input wire [2:0]  win_ncode,
  input wire [91:0] win_desc,
  input wire        fft_valid,
  input wire        fft_sos,
  input wire [91:0] fft_desc
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"

  localparam Q_A   = 6;
  localparam Q_N   = 1 << Q_A;
  localparam KEY_W = SEQ_W + FRAME_W + SYMIDX_W + TAG_W + 1;

  function automatic [KEY_W-1:0] desc_key(input [91:0] desc, input abort);
    desc_key = {desc[DESC_SEQ_LSB +: SEQ_W], desc[DESC_FRAME_LSB +: FRAME_W],
                desc[DESC_SYM_LSB +: SYMIDX_W], desc[DESC_TAG_LSB +: TAG_W], abort};
  endfunction

  reg [KEY_W-1:0] desc_q [0:Q_N-1];
  reg [Q_A:0]     q_wr;
  reg [Q_A:0]     q_rd;
  reg             in_window;
  reg [12:0]      groups;
  reg [12:0]      size;
  reg [91:0]      window_desc;
  reg             window_abort;

  wire win_abort   = win_desc[DESC_FLAG_LSB + FLAG_ABORT];
  wire group_start = win_push && win_valid && win_slot == 2'd0;
  wire window_end  = win_push && win_valid && win_slot == NUM_ANT - 1 &&
                     in_window && groups == size;
  wire abort_now   = window_abort || (win_push && win_valid && win_abort);
  wire q_empty     = q_wr == q_rd;
  wire out_start   = fft_valid && fft_sos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr         <= {(Q_A+1){1'b0}};
      q_rd         <= {(Q_A+1){1'b0}};
      in_window    <= 1'b0;
      groups       <= 13'd0;
      size         <= 13'd0;
      window_abort <= 1'b0;
    end else begin
      if (group_start && win_sos) begin
        in_window    <= 1'b1;
        groups       <= 13'd1;
        size         <= 13'd256 << win_ncode;
        window_desc  <= win_desc;
        window_abort <= win_abort;
      end else begin
        if (group_start && in_window)
          groups <= groups + 13'd1;
        if (win_push && win_valid && in_window)
          window_abort <= abort_now;
        if (window_end)
          in_window <= 1'b0;
      end
      if (window_end) begin
        desc_q[q_wr[Q_A-1:0]] <= desc_key(window_desc, abort_now);
        q_wr <= q_wr + 1'b1;
      end
      if (out_start && !q_empty)
        q_rd <= q_rd + 1'b1;
    end
  end

  // every symbol out belongs to the oldest complete window not yet sent
  a_symbol_owed: assert property (@(posedge clk) disable iff (!rst_n)
    out_start |-> !q_empty);
  a_symbol_order: assert property (@(posedge clk) disable iff (!rst_n)
    (out_start && !q_empty) |-> desc_key(fft_desc, fft_desc[DESC_FLAG_LSB + FLAG_ABORT]) ==
                                desc_q[q_rd[Q_A-1:0]]);

endmodule

bind vz_fft vz_fft_order_sva #(
  .NUM_ANT   (NUM_ANT)
) u_vz_fft_order_sva (
  .clk       (clk),
  .rst_n     (rst_n),
  .win_push  (win_push),
  .win_valid (win_valid),
  .win_sos   (win_sos),
  .win_slot  (win_slot),
  .win_ncode (win_ncode),
  .win_desc  (win_desc),
  .fft_valid (fft_valid),
  .fft_sos   (fft_sos),
  .fft_desc  (fft_desc)
);
