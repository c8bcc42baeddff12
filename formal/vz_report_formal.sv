// =============================================================================
// vz_report_formal.sv : proof harness for the report joiner
// =============================================================================

`include "vz_ports.vh"

module vz_report_formal #(
  parameter LOG2_NMAX = 8
) (
  input wire                      clk,
  input wire                      rst_n,
  input wire                      reg_srst_req,
  input wire [`VZ_NCO_W-1:0]      in_nco_inc,
  input wire                      win_rpt_valid,
  input wire [`VZ_DESC_W-1:0]     win_rpt_desc,
  input wire [`VZ_OFFSET_W-1:0]   win_rpt_timing,
  input wire [`VZ_OFFSET_W-1:0]   win_rpt_spread,
  input wire                      win_rpt_demod,
  input wire                      fft_valid,
  input wire                      fft_sos,
  input wire [`VZ_DESC_W-1:0]     fft_desc,
  input wire                      ce_snr_valid,
  input wire [`VZ_SEQ_W-1:0]      ce_snr_seq,
  input wire [`VZ_SNR_W-1:0]      ce_snr,
  input wire                      rp_tready,
  input wire [`VZ_SEQ_W-1:0]      key_seq,
  input wire                      pick
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"
  `include "vz_stream.vh"

  localparam SNR_W = `VZ_SNR_W;

  // colours in the two low bits of the frame number
  localparam [1:0] COLOUR_BEFORE  = 2'b00;
  localparam [1:0] COLOUR_WATCHED = 2'b01;
  localparam [1:0] COLOUR_AFTER   = 2'b10;

  // flags compared on the watched report, all but the FFT saturation flag
  localparam [DESC_FLAG_W-1:0] FLAG_MASK = ~(8'd1 << FLAG_FFT_SAT);

  // longest wait of a resolved head while the port runs with TREADY high
  localparam HOLD_MAX = 3;

  wire                 rp_tvalid;
  wire [RP_DATA_W-1:0] rp_tdata;
  wire [RP_USER_W-1:0] rp_tuser;
  wire                 rp_tlast;
  wire                 rp_drop;
  wire                 rp_quiet;

  vz_report #(
    .LOG2_NMAX      (LOG2_NMAX)
  ) u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_srst_req   (reg_srst_req),
    .in_nco_inc     (in_nco_inc),
    .win_rpt_valid  (win_rpt_valid),
    .win_rpt_desc   (win_rpt_desc),
    .win_rpt_timing (win_rpt_timing),
    .win_rpt_spread (win_rpt_spread),
    .win_rpt_demod  (win_rpt_demod),
    .fft_valid      (fft_valid),
    .fft_sos        (fft_sos),
    .fft_desc       (fft_desc),
    .ce_snr_valid   (ce_snr_valid),
    .ce_snr_seq     (ce_snr_seq),
    .ce_snr         (ce_snr),
    .rp_tvalid      (rp_tvalid),
    .rp_tready      (rp_tready),
    .rp_tdata       (rp_tdata),
    .rp_tuser       (rp_tuser),
    .rp_tlast       (rp_tlast),
    .rp_drop        (rp_drop),
    .rp_quiet       (rp_quiet)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start, watched sequence number
  // ---------------------------------------------------------------------------
  // The watched sequence number is taken once and never reset, so an SNR for
  // it can arrive before, with or after its window report half.
  reg             boot = 1'b1;
  reg [SEQ_W-1:0] w_key;

  always @(posedge clk) begin
    boot <= 1'b0;
    if (boot)
      w_key <= key_seq;
  end

  always @* begin
    if (boot) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched half
  // ---------------------------------------------------------------------------
  // The watched half is the first one taken with pick high, and in the field
  // proof also with the watched sequence number. Halves before it carry
  // colour 0, later ones colour 2.
  wire                   early_full  = u_dut.early_full;
  wire                   emit        = u_dut.emit;
  wire                   out_full    = u_dut.out_full;
  wire [1:0]             head_colour = u_dut.early_head[DESC_FRAME_LSB +: 2];

  wire                   in_take     = win_rpt_valid;
  wire [SEQ_W-1:0]       in_seq      = win_rpt_desc[DESC_SEQ_LSB +: SEQ_W];
  wire [1:0]             in_colour   = win_rpt_desc[DESC_FRAME_LSB +: 2];
  wire [TAG_W-1:0]       in_tag      = win_rpt_desc[DESC_TAG_LSB +: TAG_W];
  wire [DESC_FLAG_W-1:0] in_flags    = win_rpt_desc[DESC_FLAG_LSB +: DESC_FLAG_W];

  reg                    w_chosen;
  reg                    w_dropped;
  reg                    w_shown;
  reg                    w_drop_due;
  reg [TAG_W-1:0]        w_tag;
  reg [DESC_FLAG_W-1:0]  w_flags;
  reg                    w_demod;
  reg                    w_joined;
  reg                    w_got;
  reg [SNR_W-1:0]        w_first;
  reg                    w_sat_got;
  reg                    w_snr_seen;
  reg [SNR_W-1:0]        w_snr;
  reg                    w_sat_seen;

`ifdef VZ_FORMAL_FIELDS
  wire w_now     = in_take && !w_chosen && pick && (in_seq == w_key);
`else
  wire w_now     = in_take && !w_chosen && pick;
`endif
  wire w_lost    = w_now && early_full;
  wire w_emit    = emit && (head_colour == COLOUR_WATCHED);

  // SNR and FFT saturation flag given for the watched half after the cycle
  // it was taken and before its join, the first SNR and any flag
  wire w_held    = w_chosen && !w_dropped && !w_joined;
  wire w_snr_now = ce_snr_valid && ce_snr_seq == w_key && w_held;
  wire w_sat_now = fft_valid && fft_sos && fft_desc[DESC_SEQ_LSB +: SEQ_W] == w_key &&
                   fft_desc[DESC_FLAG_LSB + FLAG_FFT_SAT] &&
                   !fft_desc[DESC_FLAG_LSB + FLAG_TRAIN] && w_held;

  always @* begin
    if (win_rpt_valid) begin
      assume (in_colour == (w_now ? COLOUR_WATCHED :
                            w_chosen ? COLOUR_AFTER : COLOUR_BEFORE));
    end
  end

  // ---------------------------------------------------------------------------
  // Output packets
  // ---------------------------------------------------------------------------
  reg       out_seen;
  reg [1:0] out_beat;
  reg [1:0] colour_last;
  reg [1:0] pkt_colour;
  reg       pkt_snr_ok;

  wire                   xfer        = rp_tvalid && rp_tready;
  wire                   abort_beat  = rp_tuser[RPU_ABORT_BIT];
  wire                   head_beat   = rp_tvalid && !abort_beat && (out_beat == 2'd0);
  wire [1:0]             out_colour  = rp_tdata[RPD_FRAME_LSB +: 2];
  wire [SEQ_W-1:0]       out_seq     = rp_tdata[RPD_SEQ_LSB +: SEQ_W];
  wire [TAG_W-1:0]       out_tag     = rp_tdata[RPD_TAG_LSB +: TAG_W];
  wire [DESC_FLAG_W-1:0] out_flags   = rp_tdata[RPD_FLAG_LSB +: DESC_FLAG_W];
  wire                   out_snr_ok  = rp_tdata[RPD_SNROK_BIT];
  wire                   out_demod   = rp_tdata[RPD_DEMOD_BIT];
  wire [SNR_W-1:0]       out_snr     = rp_tdata[RPD_SNR_LSB +: SNR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_chosen    <= 1'b0;
      w_dropped   <= 1'b0;
      w_shown     <= 1'b0;
      w_drop_due  <= 1'b0;
      w_tag       <= {TAG_W{1'b0}};
      w_flags     <= {DESC_FLAG_W{1'b0}};
      w_demod     <= 1'b0;
      w_joined    <= 1'b0;
      w_got       <= 1'b0;
      w_first     <= {SNR_W{1'b0}};
      w_sat_got   <= 1'b0;
      w_snr_seen  <= 1'b0;
      w_snr       <= {SNR_W{1'b0}};
      w_sat_seen  <= 1'b0;
      out_seen    <= 1'b0;
      out_beat    <= 2'd0;
      colour_last <= COLOUR_BEFORE;
      pkt_colour  <= COLOUR_BEFORE;
      pkt_snr_ok  <= 1'b0;
    end else begin
      if (w_now) begin
        w_chosen <= 1'b1;
        w_tag    <= in_tag;
        w_flags  <= in_flags;
        w_demod  <= win_rpt_demod;
      end
      if (w_lost)
        w_dropped <= 1'b1;
      w_drop_due <= w_lost;

      // what the watched half is owed, and holds when it is joined
      if (w_snr_now && !w_got) begin
        w_got   <= 1'b1;
        w_first <= ce_snr;
      end
      if (w_sat_now)
        w_sat_got <= 1'b1;
      if (w_emit) begin
        w_joined   <= 1'b1;
        w_snr_seen <= w_got;
        w_snr      <= w_first;
        w_sat_seen <= w_sat_got;
      end

      if (xfer) begin
        out_beat <= rp_tlast ? 2'd0 : out_beat + 2'd1;
        if (head_beat) begin
          out_seen    <= 1'b1;
          colour_last <= out_colour;
          pkt_colour  <= out_colour;
          pkt_snr_ok  <= out_snr_ok;
          if (out_colour == COLOUR_WATCHED)
            w_shown <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants on the held entries
  // ---------------------------------------------------------------------------
  // The entries are read from the flip-flop FIFOs by position from the head,
  // so k-induction can close. The depths repeat those of vz_report.
  localparam EARLY_DEPTH = (2 * (1 << LOG2_NMAX) + 64 + 262) / 263 + 1;
  localparam OUT_DEPTH   = 8;
  localparam EARLY_AW    = $clog2(EARLY_DEPTH);
  localparam OUT_AW      = $clog2(OUT_DEPTH);

  wire [EARLY_AW:0]   early_count = u_dut.u_early.count;
  wire [EARLY_AW-1:0] early_rd    = u_dut.u_early.g_flops.rd_ptr;
  wire [EARLY_AW-1:0] early_wr    = u_dut.u_early.g_flops.wr_ptr;
  wire [OUT_AW:0]     out_count   = u_dut.u_out.count;
  wire [OUT_AW-1:0]   out_rd      = u_dut.u_out.g_flops.rd_ptr;
  wire [OUT_AW-1:0]   out_wr      = u_dut.u_out.g_flops.wr_ptr;

  wire [1:0] early_colour [0:EARLY_DEPTH-1];
  wire [1:0] out_colour_q [0:OUT_DEPTH-1];

  // early half and report word layouts
  localparam EH_DEMOD = DESC_W + 2 * OFFSET_W + NCO_W;
  localparam RR_SNR   = EH_DEMOD + 1;
  localparam RR_SNROK = RR_SNR + SNR_W;
  localparam RR_SAT   = RR_SNROK + 1;
  localparam RR_W     = RR_SAT + 1;

  wire [EH_DEMOD:0] early_word [0:EARLY_DEPTH-1];
  wire [RR_W-1:0]   out_word   [0:OUT_DEPTH-1];

  // SNR and flag slots beside the early halves, by position from the head
  wire [EARLY_AW-1:0] slot_rd = u_dut.slot_rd;
  wire [EARLY_AW-1:0] slot_wr = u_dut.slot_wr;
  wire [SEQ_W-1:0]    slot_seq_at [0:EARLY_DEPTH-1];
  wire [SEQ_W-1:0]    slot_seq    [0:EARLY_DEPTH-1];
  wire                slot_ok     [0:EARLY_DEPTH-1];
  wire                slot_sat    [0:EARLY_DEPTH-1];
  wire [SNR_W-1:0]    slot_snr    [0:EARLY_DEPTH-1];

  genvar e;
  generate
    for (e = 0; e < EARLY_DEPTH; e = e + 1) begin : g_early
      wire [EARLY_AW-1:0] slot = early_rd + e;
      assign early_word[e]   = u_dut.u_early.g_flops.mem[slot];
      assign early_colour[e] = early_word[e][DESC_FRAME_LSB +: 2];
      assign slot_seq_at[e]  = u_dut.g_slot[e].g_held.seq;
    end
    for (e = 0; e < EARLY_DEPTH; e = e + 1) begin : g_held
      wire [EARLY_AW-1:0] slot = early_rd + e;
      assign slot_seq[e] = slot_seq_at[slot];
      assign slot_ok[e]  = u_dut.slot_ok[slot];
      assign slot_sat[e] = u_dut.slot_sat[slot];
      assign slot_snr[e] = u_dut.slot_snr[slot*SNR_W +: SNR_W];
    end
    for (e = 0; e < OUT_DEPTH; e = e + 1) begin : g_out
      wire [OUT_AW-1:0] slot = out_rd + e;
      assign out_word[e]     = u_dut.u_out.g_flops.mem[slot];
      assign out_colour_q[e] = out_word[e][DESC_FRAME_LSB +: 2];
    end
  endgenerate

  wire [RR_W-1:0] head_word = out_word[0];

  // watched report taken from the head of the output FIFO, after its last
  // beat or with the close-out beat that cuts it
  reg  w_popped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_popped  <= 1'b0;
    end else begin
      if (u_dut.out_pop && !u_dut.out_empty && out_colour_q[0] == COLOUR_WATCHED)
        w_popped <= 1'b1;
    end
  end

  // Colours held in both FIFOs, oldest first (output FIFO, then early
  // halves), must not fall and hold colour 1 at most once.
  reg       held_sorted;
  reg       held_watched;
  reg       held_before;
  reg       held_after;
  reg [1:0] held_next;
  integer   i;

  always @* begin
    held_sorted  = 1'b1;
    held_watched = 1'b0;
    held_before  = 1'b0;
    held_after   = 1'b0;
    held_next    = 2'd3;
    for (i = EARLY_DEPTH - 1; i >= 0; i = i - 1) begin
      if (i < early_count) begin
        if (early_colour[i] > held_next || early_colour[i] == 2'd3 ||
            (early_colour[i] == COLOUR_WATCHED && held_watched))
          held_sorted = 1'b0;
        held_watched = held_watched | (early_colour[i] == COLOUR_WATCHED);
        held_before  = held_before | (early_colour[i] == COLOUR_BEFORE);
        held_after   = held_after | (early_colour[i] == COLOUR_AFTER);
        held_next    = early_colour[i];
      end
    end
    for (i = OUT_DEPTH - 1; i >= 0; i = i - 1) begin
      if (i < out_count) begin
        if (out_colour_q[i] > held_next || out_colour_q[i] == 2'd3 ||
            (out_colour_q[i] == COLOUR_WATCHED && held_watched))
          held_sorted = 1'b0;
        held_watched = held_watched | (out_colour_q[i] == COLOUR_WATCHED);
        held_before  = held_before | (out_colour_q[i] == COLOUR_BEFORE);
        held_after   = held_after | (out_colour_q[i] == COLOUR_AFTER);
        held_next    = out_colour_q[i];
      end
    end
  end

`ifdef VZ_FORMAL_FIELDS
  reg early_fields_ok;
  reg out_fields_ok;
  reg slots_aligned;
  reg early_watched;
  reg out_watched;

  always @* begin
    early_fields_ok = 1'b1;
    out_fields_ok   = 1'b1;
    slots_aligned   = 1'b1;
    early_watched   = 1'b0;
    out_watched     = 1'b0;
    for (i = 0; i < EARLY_DEPTH; i = i + 1) begin
      if (i < early_count && early_colour[i] == COLOUR_WATCHED)
        early_watched = 1'b1;
      if (i < early_count && slot_seq[i] != early_word[i][DESC_SEQ_LSB +: SEQ_W])
        slots_aligned = 1'b0;
      if (i < early_count && early_colour[i] == COLOUR_WATCHED &&
          !(early_word[i][DESC_SEQ_LSB +: SEQ_W] == w_key &&
            early_word[i][DESC_TAG_LSB +: TAG_W] == w_tag &&
            (early_word[i][DESC_FLAG_LSB +: DESC_FLAG_W] & FLAG_MASK) == (w_flags & FLAG_MASK) &&
            early_word[i][EH_DEMOD] == w_demod &&
            early_word[i][DESC_FLAG_LSB + FLAG_FFT_SAT] == w_flags[FLAG_FFT_SAT] &&
            slot_ok[i] == w_got && (!w_got || slot_snr[i] == w_first) &&
            slot_sat[i] == w_sat_got))
        early_fields_ok = 1'b0;
    end
    for (i = 0; i < OUT_DEPTH; i = i + 1) begin
      if (i < out_count && out_colour_q[i] == COLOUR_WATCHED)
        out_watched = 1'b1;
      if (i < out_count && out_colour_q[i] == COLOUR_WATCHED &&
          !(out_word[i][DESC_SEQ_LSB +: SEQ_W] == w_key &&
            out_word[i][DESC_TAG_LSB +: TAG_W] == w_tag &&
            (out_word[i][DESC_FLAG_LSB +: DESC_FLAG_W] & FLAG_MASK) == (w_flags & FLAG_MASK) &&
            out_word[i][EH_DEMOD] == w_demod &&
            out_word[i][DESC_FLAG_LSB + FLAG_FFT_SAT] == w_flags[FLAG_FFT_SAT] &&
            out_word[i][RR_SNROK] == (w_demod && w_snr_seen) &&
            (!out_word[i][RR_SNROK] || out_word[i][RR_SNR +: SNR_W] == w_snr) &&
            out_word[i][RR_SAT] == (w_demod && w_sat_seen)))
        out_fields_ok = 1'b0;
    end
  end
`endif

  wire [1:0] dut_beat   = u_dut.beat;
  wire [1:0] dut_state  = u_dut.state;
  wire       pkt_open   = u_dut.pkt_open;
  wire       out_empty  = u_dut.out_empty;
  wire       early_none = u_dut.early_empty;

  always @(posedge clk) begin
    if (rst_n) begin
      // FIFO bookkeeping
      i_early_count: assert (early_count <= EARLY_DEPTH &&
                             early_wr == early_rd + early_count[EARLY_AW-1:0] &&
                             early_none == (early_count == 0));
      i_out_count: assert (out_count <= OUT_DEPTH &&
                           out_wr == out_rd + out_count[OUT_AW-1:0] &&
                           out_empty == (out_count == 0));
      i_slot_ptr: assert (slot_rd == early_rd && slot_wr == early_wr);

      // colours held
      i_sorted: assert (held_sorted);
      i_watched_held: assert (held_watched == (w_chosen && !w_dropped && !w_popped));
      if (!w_chosen) begin
        i_none_after: assert (!held_after && !w_shown && !w_dropped && !w_popped && !w_joined &&
                              !w_got && !w_sat_got);
      end
      if (w_shown) begin
        i_none_before: assert (!held_before);
      end
      if (w_popped) begin
        i_popped_shown: assert (w_shown);
      end
      if (w_dropped) begin
        i_dropped_unseen: assert (!w_shown);
      end
      if (out_seen) begin
        i_last_low: assert (held_next >= colour_last);
        i_last_colour: assert (colour_last != 2'd3 &&
                               (colour_last != COLOUR_BEFORE || !w_shown) &&
                               (colour_last != COLOUR_WATCHED || w_shown) &&
                               (colour_last != COLOUR_AFTER || w_shown || w_dropped));
      end else begin
        i_unseen: assert (!w_shown && colour_last == COLOUR_BEFORE && out_beat == 2'd0);
      end

      // port and packet state
      i_close: assert ((dut_state == 2'd2) == (rp_tvalid && abort_beat));
      if (dut_state == 2'd3) begin
        i_quiet: assert (!rp_tvalid && out_beat == 2'd0);
      end
      if (dut_state == 2'd2 || dut_state == 2'd3) begin
        i_beat_idle: assert (dut_beat == 2'd0);
      end
      i_pkt_open: assert (pkt_open == (out_beat != 2'd0));
      if ((dut_state == 2'd0 || dut_state == 2'd1) && !(rp_tvalid && abort_beat)) begin
        i_beat: assert (dut_beat == (rp_tvalid ? ((out_beat == 2'd2) ? 2'd0 : out_beat + 2'd1)
                                               : out_beat));
        if (rp_tvalid && out_beat != 2'd2) begin
          i_head_kept: assert (!out_empty);
        end
        if (!rp_tvalid && out_beat != 2'd0) begin
          i_head_open: assert (!out_empty);
        end
        if (rp_tvalid && out_beat == 2'd0) begin
          i_head_shown: assert (out_colour == out_colour_q[0]);
`ifdef VZ_FORMAL_FIELDS
          i_head_fields: assert (out_seq == head_word[DESC_SEQ_LSB +: SEQ_W] &&
                                 out_tag == head_word[DESC_TAG_LSB +: TAG_W] &&
                                 (out_flags & FLAG_MASK) ==
                                 (head_word[DESC_FLAG_LSB +: DESC_FLAG_W] & FLAG_MASK) &&
                                 out_demod == head_word[EH_DEMOD] &&
                                 out_snr_ok == head_word[RR_SNROK] &&
                                 out_flags[FLAG_FFT_SAT] ==
                                 (head_word[DESC_FLAG_LSB + FLAG_FFT_SAT] || head_word[RR_SAT]));
`endif
        end
`ifdef VZ_FORMAL_FIELDS
        if (rp_tvalid && out_beat == 2'd1) begin
          i_head_snr: assert (out_snr == head_word[RR_SNR +: SNR_W]);
        end
        if (out_beat != 2'd0 && (!rp_tvalid || out_beat != 2'd2)) begin
          i_pkt_snr_ok: assert (pkt_snr_ok == head_word[RR_SNROK]);
        end
`endif
        if (out_beat != 2'd0 && (!rp_tvalid || out_beat != 2'd2)) begin
          i_pkt_colour: assert (pkt_colour == out_colour_q[0]);
        end
      end
`ifdef VZ_FORMAL_FIELDS
      // fields of the watched entry wherever it is held
      i_early_fields: assert (early_fields_ok);
      i_out_fields: assert (out_fields_ok);
      i_slots: assert (slots_aligned);
      if (w_shown && !w_popped) begin
        i_pkt_snr: assert (pkt_snr_ok == (w_demod && w_snr_seen));
      end
      i_joined: assert (early_watched == (w_chosen && !w_dropped && !w_joined) &&
                        (out_watched || w_popped) == (w_chosen && !w_dropped && w_joined));
`endif
      if (w_shown && !w_popped) begin
        i_watched_head: assert (!out_empty && out_colour_q[0] == COLOUR_WATCHED);
      end
      if (w_shown && !w_popped) begin
        i_watched_open: assert ((dut_state == 2'd0 || dut_state == 2'd1) &&
                                out_beat != 2'd0 && pkt_colour == COLOUR_WATCHED &&
                                !(rp_tvalid && out_beat == 2'd2));
      end
      i_pkt_last: assert (pkt_colour == colour_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Port history for the soft reset rules
  // ---------------------------------------------------------------------------
  reg req_q;
  reg quiet_q;
  reg valid_q;
  reg take_q;
  reg refused_q;
  reg [2:0] hold_run;

  // A resolved head that is not joined waits for room in the output FIFO.
  // The count restarts when TREADY is low or the port does not run.
  wire head_waits = !u_dut.early_empty && u_dut.resolved && !emit;
  wire port_runs  = rp_tready && !reg_srst_req && dut_state == 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q     <= 1'b0;
      quiet_q   <= 1'b0;
      valid_q   <= 1'b0;
      take_q    <= 1'b0;
      refused_q <= 1'b0;
      hold_run  <= 3'd0;
    end else begin
      req_q     <= reg_srst_req;
      quiet_q   <= rp_quiet;
      valid_q   <= rp_tvalid;
      take_q    <= xfer;
      refused_q <= win_rpt_valid && early_full;
      if (head_waits && port_runs)
        hold_run <= (hold_run == 3'd7) ? 3'd7 : hold_run + 3'd1;
      else
        hold_run <= 3'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_silent: assert (!rp_tvalid);
    end else begin
      // quiet only on request, silent, and left when the request falls
      if (rp_quiet) begin
        a_quiet_silent: assert (!rp_tvalid);
      end
      if (rp_quiet && !quiet_q) begin
        a_quiet_requested: assert (req_q);
      end
      if (quiet_q) begin
        a_quiet_holds: assert (rp_quiet == req_q);
      end

      // no report beat started on request
      if (req_q && rp_tvalid && (!valid_q || take_q)) begin
        a_no_start: assert (abort_beat);
      end

      // packet framing
      if (rp_tvalid && !abort_beat) begin
        a_last_third: assert (rp_tlast == (out_beat == 2'd2));
      end
      if (rp_tvalid && abort_beat) begin
        a_abort_open: assert (rp_tlast && out_beat != 2'd0);
      end
      a_beat_range: assert (out_beat != 2'd3);

      // halves leave in the order they were taken, each at most once
      if (head_beat) begin
        a_colour_legal: assert (out_colour != 2'b11);
        if (out_seen) begin
          a_order: assert (out_colour >= colour_last);
        end
        if (out_colour == COLOUR_BEFORE && w_chosen) begin
          a_before: assert (!w_shown);
        end
        if (out_colour == COLOUR_AFTER) begin
          a_no_skip: assert (w_shown || w_dropped);
        end
        if (out_colour == COLOUR_WATCHED) begin
          a_w_once: assert (w_chosen && !w_shown && !w_dropped);
        end
`ifdef VZ_FORMAL_FIELDS
        if (out_colour == COLOUR_WATCHED) begin
          a_w_seq: assert (out_seq == w_key);
          a_w_tag: assert (out_tag == w_tag);
          a_w_flags: assert ((out_flags & FLAG_MASK) == (w_flags & FLAG_MASK));
          a_w_demod: assert (out_demod == w_demod);
          // the SNR and flag given while it waited are neither lost nor
          // taken from another symbol
          a_w_snr_kept: assert (out_snr_ok == (w_demod && w_snr_seen));
          a_w_sat: assert (out_flags[FLAG_FFT_SAT] ==
                           (w_flags[FLAG_FFT_SAT] || (w_demod && w_sat_seen)));
        end
`endif
      end

`ifdef VZ_FORMAL_FIELDS
      // the SNR reported with the watched half is the latest one for its seq
      if (rp_tvalid && !abort_beat && out_beat == 2'd1 &&
          pkt_colour == COLOUR_WATCHED && pkt_snr_ok) begin
        a_w_snr: assert (out_snr == w_snr);
      end
`endif

      // a dropped watched half is signalled
      if (w_drop_due) begin
        a_w_drop_pulse: assert (rp_drop);
      end

      // the output FIFO never refuses a report, so a report is dropped only
      // when its half finds the early-half FIFO full
      a_out_room: assert (!(emit && out_full));
      a_drop_cause: assert (rp_drop == refused_q);

      // while the port runs with TREADY high, a resolved head is joined
      // within HOLD_MAX + 1 cycles
      a_hold_short: assert (hold_run <= HOLD_MAX);
      if (hold_run != 3'd0 && out_full) begin
        i_hold_beat: assert (dut_beat >= hold_run);
      end
    end
  end

endmodule
