// =============================================================================
// vz_report_sva.sv : bound checks for the report assembler
// =============================================================================

module vz_report_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        rp_tvalid,
  input wire        rp_tready,
  input wire [63:0] rp_tdata,
  input wire        rp_tuser,
  input wire        rp_tlast,
  input wire        rp_quiet,
  input wire        reg_srst_req,
  input wire        win_rpt_valid,
  input wire        early_full,
  input wire        emit,
  input wire        out_full,
  input wire [6:0]  early_count,
  input wire [5:0]  slot_wr,
  input wire [5:0]  slot_rd,
  input wire [1:0]  beat
);

  parameter EARLY_DEPTH = 33;
  parameter OUT_DEPTH   = 8;

  // Cycles after a stall within which the held reports can still fill the
  // early-half FIFO
  localparam STALL_SPAN = 3 * (EARLY_DEPTH + OUT_DEPTH + 1);
  localparam SPAN_W     = $clog2(STALL_SPAN + 1);

  // cycles in a row with TREADY high and no soft reset request
  reg [SPAN_W-1:0] ready_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      ready_run <= {SPAN_W{1'b0}};
    else if (!rp_tready || reg_srst_req)
      ready_run <= {SPAN_W{1'b0}};
    else if (ready_run != STALL_SPAN[SPAN_W-1:0])
      ready_run <= ready_run + 1'b1;
  end

  // AXI4-Stream: a presented beat stays, unchanged, until taken
  a_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tready) |=> rp_tvalid);
  a_data_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tready) |=> ($stable(rp_tdata) && $stable(rp_tuser) && $stable(rp_tlast)));

  // nothing presented in reset or once quiet
  a_reset_silent: assert property (@(posedge clk)
    !rst_n |=> !rp_tvalid);
  a_quiet_silent: assert property (@(posedge clk) disable iff (!rst_n)
    rp_quiet |-> !rp_tvalid);
  a_quiet_holds: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_quiet && reg_srst_req) |=> rp_quiet);
  a_quiet_withdrawn: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_quiet && !reg_srst_req) |=> !rp_quiet);
  a_quiet_requested: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_quiet && !$past(rp_quiet)) |-> $past(reg_srst_req));

  // no report beat is started while the request is out
  a_no_start: assert property (@(posedge clk) disable iff (!rst_n)
    (reg_srst_req && (!rp_tvalid || rp_tready)) |=> (!rp_tvalid || rp_tuser));

  // close-out beat ends the packet; normal packets are three beats
  a_abort_last: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && rp_tuser) |-> (rp_tlast && rp_tdata == 64'd0));
  a_last_third: assert property (@(posedge clk) disable iff (!rst_n)
    (rp_tvalid && !rp_tuser && rp_tlast) |-> (beat == 2'd0));
  a_beat_range: assert property (@(posedge clk) disable iff (!rst_n)
    beat != 2'd3);

  // the output FIFO never refuses a report, and the early-half FIFO, sized
  // for every symbol in flight, refuses a half only after a stall
  a_out_room: assert property (@(posedge clk) disable iff (!rst_n)
    emit |-> !out_full);
  a_early_room: assert property (@(posedge clk) disable iff (!rst_n)
    (win_rpt_valid && early_full) |-> ready_run != STALL_SPAN[SPAN_W-1:0]);

  // the SNR slots move with the early-half entries
  a_slots_follow: assert property (@(posedge clk) disable iff (!rst_n)
    (slot_wr + EARLY_DEPTH - slot_rd) % EARLY_DEPTH == early_count % EARLY_DEPTH);

endmodule

bind vz_report vz_report_sva #(
  .EARLY_DEPTH   (EARLY_DEPTH),
  .OUT_DEPTH     (OUT_DEPTH)
) u_vz_report_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .rp_tvalid     (rp_tvalid),
  .rp_tready     (rp_tready),
  .rp_tdata      (rp_tdata),
  .rp_tuser      (rp_tuser[RPU_ABORT_BIT]),
  .rp_tlast      (rp_tlast),
  .rp_quiet      (rp_quiet),
  .reg_srst_req  (reg_srst_req),
  .win_rpt_valid (win_rpt_valid),
  .early_full    (early_full),
  .emit          (emit),
  .out_full      (out_full),
  .early_count   (7'(early_count)),
  .slot_wr       (6'(slot_wr)),
  .slot_rd       (6'(slot_rd)),
  .beat          (beat)
);

// =============================================================================
// Join order
// =============================================================================

// The checker queues every half taken and every report sent, so each emitted
// half is compared with the oldest one taken and each packet with the oldest
// report kept. The SNR and saturation flag owed to a half are those given
// after the cycle it was taken and before its join, the first SNR and any
// flag. A close-out beat retires the report it cuts, and checking goes on
// through a withdrawn request.
module vz_report_order_sva (
  input wire        clk,
  input wire        rst_n,
  input wire        early_push,
  input wire        early_lost,
  input wire [91:0] win_rpt_desc,
  input wire        win_rpt_demod,
  input wire        emit,
  input wire [91:0] head_desc,
  input wire        head_demod,
  input wire        fft_valid,
  input wire        fft_sos,
  input wire [91:0] fft_desc,
  input wire        ce_snr_valid,
  input wire [15:0] ce_snr_seq,
  input wire [15:0] ce_snr,
  input wire        rp_tvalid,
  input wire        rp_tready,
  input wire [63:0] rp_tdata,
  input wire        rp_abort,
  input wire        rp_tlast,
  input wire        rp_drop
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"
  `include "vz_stream.vh"

  localparam SNR_W = `VZ_SNR_W;
  localparam Q_A   = 6;
  localparam Q_N   = 1 << Q_A;
  localparam KEY_W = SEQ_W + TAG_W + DESC_FLAG_W + 1;

  // flags compared on every report key, all but the FFT saturation flag
  localparam [DESC_FLAG_W-1:0] FLAG_MASK = ~(8'd1 << FLAG_FFT_SAT);

  function automatic [KEY_W-1:0] half_key(input [91:0] desc, input demod);
    half_key = {desc[DESC_SEQ_LSB +: SEQ_W], desc[DESC_TAG_LSB +: TAG_W],
                desc[DESC_FLAG_LSB +: DESC_FLAG_W] & FLAG_MASK, demod};
  endfunction

  wire off = !rst_n;

  // ---------------------------------------------------------------------------
  // Halves taken, reports kept, SNRs and flags owed
  // ---------------------------------------------------------------------------
  reg [KEY_W-1:0] half_q    [0:Q_N-1];
  reg [KEY_W-1:0] rpt_q     [0:Q_N-1];
  reg             rpt_ok_q  [0:Q_N-1];
  reg [SNR_W-1:0] rpt_snr_q [0:Q_N-1];
  reg             rpt_sat_q [0:Q_N-1];
  reg [Q_A:0]     half_wr;
  reg [Q_A:0]     half_rd;
  reg [Q_A:0]     rpt_wr;
  reg [Q_A:0]     rpt_rd;
  reg [1:0]       beat;
  reg             pkt_ok;
  reg             drop_due;

  // held halves by the low byte of their sequence number
  reg             held      [0:255];
  reg [SEQ_W-1:0] held_seq  [0:255];
  reg             held_ok   [0:255];
  reg [SNR_W-1:0] held_snr  [0:255];
  reg             held_sat  [0:255];

  wire [KEY_W-1:0] head_key   = half_key(head_desc, head_demod);
  wire [KEY_W-1:0] half_front = half_q[half_rd[Q_A-1:0]];
  wire [KEY_W-1:0] rpt_front  = rpt_q[rpt_rd[Q_A-1:0]];
  wire [SEQ_W-1:0] head_seq   = head_desc[DESC_SEQ_LSB +: SEQ_W];
  wire [SEQ_W-1:0] in_seq     = win_rpt_desc[DESC_SEQ_LSB +: SEQ_W];
  wire [SEQ_W-1:0] fft_seq    = fft_desc[DESC_SEQ_LSB +: SEQ_W];
  wire             head_ok    = rp_tdata[RPD_SNROK_BIT];
  wire             head_sat   = rp_tdata[RPD_FLAG_LSB + FLAG_FFT_SAT];
  wire [KEY_W-1:0] out_key    = {rp_tdata[RPD_SEQ_LSB +: SEQ_W], rp_tdata[RPD_TAG_LSB +: TAG_W],
                                 rp_tdata[RPD_FLAG_LSB +: DESC_FLAG_W] & FLAG_MASK,
                                 rp_tdata[RPD_DEMOD_BIT]};
  wire             take       = rp_tvalid && rp_tready && !rp_abort;
  wire             cut        = rp_tvalid && rp_tready && rp_abort;
  wire             half_empty = half_wr == half_rd;
  wire             rpt_empty  = rpt_wr == rpt_rd;
  wire             sat_given  = fft_valid && fft_sos && fft_desc[DESC_FLAG_LSB + FLAG_FFT_SAT] &&
                                !fft_desc[DESC_FLAG_LSB + FLAG_TRAIN];

  // what the emitted half is owed
  wire [7:0]       head_index = head_seq[7:0];
  wire             head_held  = held[head_index] && held_seq[head_index] == head_seq;
  wire             owed_ok    = head_demod && head_held && held_ok[head_index];
  wire             owed_sat   = head_desc[DESC_FLAG_LSB + FLAG_FFT_SAT] ||
                                (head_demod && head_held && held_sat[head_index]);

  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_wr  <= {(Q_A+1){1'b0}};
      half_rd  <= {(Q_A+1){1'b0}};
      rpt_wr   <= {(Q_A+1){1'b0}};
      rpt_rd   <= {(Q_A+1){1'b0}};
      beat     <= 2'd0;
      pkt_ok   <= 1'b0;
      drop_due <= 1'b0;
      for (n = 0; n < 256; n = n + 1)
        held[n] <= 1'b0;
    end else begin
      drop_due <= early_lost;

      // SNR and flag given while held, then the join and the take
      if (ce_snr_valid && held[ce_snr_seq[7:0]] && !held_ok[ce_snr_seq[7:0]] &&
          held_seq[ce_snr_seq[7:0]] == ce_snr_seq) begin
        held_ok[ce_snr_seq[7:0]]  <= 1'b1;
        held_snr[ce_snr_seq[7:0]] <= ce_snr;
      end
      if (sat_given && held[fft_seq[7:0]] && held_seq[fft_seq[7:0]] == fft_seq)
        held_sat[fft_seq[7:0]] <= 1'b1;
      if (emit && head_held)
        held[head_index] <= 1'b0;
      if (early_push) begin
        half_q[half_wr[Q_A-1:0]] <= half_key(win_rpt_desc, win_rpt_demod);
        half_wr <= half_wr + 1'b1;
        held[in_seq[7:0]]     <= 1'b1;
        held_seq[in_seq[7:0]] <= in_seq;
        held_ok[in_seq[7:0]]  <= 1'b0;
        held_sat[in_seq[7:0]] <= 1'b0;
      end

      if (emit && !half_empty)
        half_rd <= half_rd + 1'b1;
      if (emit) begin
        rpt_q[rpt_wr[Q_A-1:0]]     <= head_key;
        rpt_ok_q[rpt_wr[Q_A-1:0]]  <= owed_ok;
        rpt_snr_q[rpt_wr[Q_A-1:0]] <= held_snr[head_index];
        rpt_sat_q[rpt_wr[Q_A-1:0]] <= owed_sat;
        rpt_wr <= rpt_wr + 1'b1;
      end
      if (take) begin
        beat <= rp_tlast ? 2'd0 : beat + 2'd1;
        if (beat == 2'd0)
          pkt_ok <= head_ok;
        if (rp_tlast && !rpt_empty)
          rpt_rd <= rpt_rd + 1'b1;
      end
      if (cut) begin
        beat <= 2'd0;
        if (!rpt_empty)
          rpt_rd <= rpt_rd + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // halves are joined in the order they were taken, each once
  a_emit_taken: assert property (@(posedge clk) disable iff (off)
    emit |-> !half_empty);
  a_emit_order: assert property (@(posedge clk) disable iff (off)
    (emit && !half_empty) |-> head_key == half_front);

  // packets follow the kept reports in order, with their own fields
  a_packet_kept: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort) |-> !rpt_empty);
  a_packet_order: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort && beat == 2'd0 && !rpt_empty) |-> out_key == rpt_front);
  a_packet_last: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort) |-> rp_tlast == (beat == 2'd2));

  // a demodulated half carries exactly the SNR and flag owed to it, so none
  // is lost or overwritten while it waits
  a_snr_owed: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort && beat == 2'd0 && !rpt_empty) |->
      head_ok == rpt_ok_q[rpt_rd[Q_A-1:0]]);
  a_snr_value: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort && beat == 2'd1 && !rpt_empty) |->
      rp_tdata[RPD_SNR_LSB +: SNR_W] ==
      (pkt_ok ? rpt_snr_q[rpt_rd[Q_A-1:0]] : {SNR_W{1'b0}}));
  a_sat_owed: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && !rp_abort && beat == 2'd0 && !rpt_empty) |->
      head_sat == rpt_sat_q[rpt_rd[Q_A-1:0]]);

  // a close-out beat only cuts an open packet
  a_cut_open: assert property (@(posedge clk) disable iff (off)
    (rp_tvalid && rp_abort) |-> (beat != 2'd0 && !rpt_empty));

  // every half refused is signalled, and nothing else
  a_drop_signalled: assert property (@(posedge clk) disable iff (off)
    rp_drop == drop_due);

endmodule

bind vz_report vz_report_order_sva u_vz_report_order_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .early_push    (early_push),
  .early_lost    (early_lost),
  .win_rpt_desc  (win_rpt_desc),
  .win_rpt_demod (win_rpt_demod),
  .emit          (emit),
  .head_desc     (early_head[EH_DESC +: DESC_W]),
  .head_demod    (head_demod),
  .fft_valid     (fft_valid),
  .fft_sos       (fft_sos),
  .fft_desc      (fft_desc),
  .ce_snr_valid  (ce_snr_valid),
  .ce_snr_seq    (ce_snr_seq),
  .ce_snr        (ce_snr),
  .rp_tvalid     (rp_tvalid),
  .rp_tready     (rp_tready),
  .rp_tdata      (rp_tdata),
  .rp_abort      (rp_tuser[RPU_ABORT_BIT]),
  .rp_tlast      (rp_tlast),
  .rp_drop       (rp_drop)
);
