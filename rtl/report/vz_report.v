// =============================================================================
// vz_report.v : per-symbol report assembler and AXI4-Stream port
// =============================================================================

`include "vz_ports.vh"

module vz_report #(
  parameter LOG2_NMAX = 12
) (
  input  wire                      clk,
  input  wire                      rst_n,

  input  wire                      reg_srst_req,
  input  wire [`VZ_NCO_W-1:0]      in_nco_inc,

  input  wire                      win_rpt_valid,
  input  wire [`VZ_DESC_W-1:0]     win_rpt_desc,
  input  wire [`VZ_OFFSET_W-1:0]   win_rpt_timing,
  input  wire [`VZ_OFFSET_W-1:0]   win_rpt_spread,
  input  wire                      win_rpt_demod,

  input  wire                      fft_valid,
  input  wire                      fft_sos,
  input  wire [`VZ_DESC_W-1:0]     fft_desc,

  input  wire                      ce_snr_valid,
  input  wire [`VZ_SEQ_W-1:0]      ce_snr_seq,
  input  wire [`VZ_SNR_W-1:0]      ce_snr,

  output reg                       rp_tvalid,
  input  wire                      rp_tready,
  output reg  [`VZ_RP_DATA_W-1:0]  rp_tdata,
  output reg  [`VZ_RP_USER_W-1:0]  rp_tuser,
  output reg                       rp_tlast,

  output reg                       rp_drop,
  output wire                      rp_quiet
);

`include "vz_defs.vh"
`include "vz_desc.vh"
`include "vz_stream.vh"

  localparam SNR_W       = `VZ_SNR_W;

  // Symbols in flight from the window report to the SNR: FFT latency plus
  // pipeline over the shortest symbol spacing of 263 groups
  localparam PIPE        = 64;
  localparam EARLY_DEPTH = (2 * (1 << LOG2_NMAX) + PIPE + 262) / 263 + 1;
  localparam OUT_DEPTH   = 8;

  // early half: {demod, cfo, spread, timing, descriptor}
  localparam EH_DESC     = 0;
  localparam EH_TIMING   = EH_DESC + DESC_W;
  localparam EH_SPREAD   = EH_TIMING + OFFSET_W;
  localparam EH_CFO      = EH_SPREAD + OFFSET_W;
  localparam EH_DEMOD    = EH_CFO + NCO_W;
  localparam EH_W        = EH_DEMOD + 1;

  // finished report: early half, then SNR, SNR present and saturation
  localparam RR_SNR      = EH_W;
  localparam RR_SNROK    = RR_SNR + SNR_W;
  localparam RR_SAT      = RR_SNROK + 1;
  localparam RR_W        = RR_SAT + 1;

  localparam HELD_W      = $clog2(EARLY_DEPTH);

  // close-out states
  localparam [1:0] ST_RUN   = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_CLOSE = 2'd2;
  localparam [1:0] ST_QUIET = 2'd3;

  reg  [1:0] state;

  assign rp_quiet = (state == ST_QUIET);

  // ===========================================================================
  // Early halves
  // ===========================================================================
  wire              early_full;
  wire              early_empty;
  wire [EH_W-1:0]   early_head;
  wire              early_push;
  wire              early_pop;
  wire              early_lost;
  // Count kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(EARLY_DEPTH):0] early_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign early_push = win_rpt_valid & ~early_full;
  assign early_lost = win_rpt_valid & early_full;

  vz_fifo #(
    .DEPTH   (EARLY_DEPTH),
    .WIDTH   (EH_W)
  ) u_early (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (early_push),
    .wr_data ({win_rpt_demod, in_nco_inc, win_rpt_spread, win_rpt_timing, win_rpt_desc}),
    .full    (early_full),
    .rd_en   (early_pop),
    .rd_data (early_head),
    .empty   (early_empty),
    .count   (early_count)
  );

  // ===========================================================================
  // SNR and saturation flag of every held half
  // ===========================================================================
  // The slots move with the early-half FIFO entries. An SNR is written only
  // into a slot without one, because after a long stall an SNR of a symbol
  // 2^16 later carries the same sequence number.
  reg  [HELD_W-1:0]            slot_wr;
  reg  [HELD_W-1:0]            slot_rd;
  wire [(1<<HELD_W)-1:0]       slot_ok;
  wire [(1<<HELD_W)-1:0]       slot_sat;
  wire [(1<<HELD_W)*SNR_W-1:0] slot_snr;
  wire                         sat_seen;
  wire [SEQ_W-1:0]             sat_seq;

  assign sat_seen = fft_valid & fft_sos & ~fft_desc[DESC_FLAG_LSB + FLAG_TRAIN]
                  & fft_desc[DESC_FLAG_LSB + FLAG_FFT_SAT];
  assign sat_seq  = fft_desc[DESC_SEQ_LSB +: SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr <= {HELD_W{1'b0}};
      slot_rd <= {HELD_W{1'b0}};
    end else begin
      if (early_push)
        slot_wr <= (slot_wr == EARLY_DEPTH[HELD_W-1:0] - 1'b1) ? {HELD_W{1'b0}} : slot_wr + 1'b1;
      if (early_pop)
        slot_rd <= (slot_rd == EARLY_DEPTH[HELD_W-1:0] - 1'b1) ? {HELD_W{1'b0}} : slot_rd + 1'b1;
    end
  end

  // slots past EARLY_DEPTH read as empty
  genvar slot;
  generate
    for (slot = 0; slot < (1 << HELD_W); slot = slot + 1) begin : g_slot
      if (slot < EARLY_DEPTH) begin : g_held
        localparam [HELD_W-1:0] INDEX = slot;

        reg  [SEQ_W-1:0] seq;
        reg              ok;
        reg  [SNR_W-1:0] snr;
        reg              sat;
        wire             taken   = early_push & (slot_wr == INDEX);
        wire             snr_hit = ce_snr_valid & ~ok & (seq == ce_snr_seq);
        wire             sat_hit = sat_seen & (seq == sat_seq);

        always @(posedge clk) begin
          if (taken) begin
            seq <= win_rpt_desc[DESC_SEQ_LSB +: SEQ_W];
            ok  <= 1'b0;
            sat <= 1'b0;
          end else begin
            if (snr_hit) begin
              ok  <= 1'b1;
              snr <= ce_snr;
            end
            if (sat_hit)
              sat <= 1'b1;
          end
        end

        assign slot_ok[slot]                 = ok;
        assign slot_sat[slot]                = sat;
        assign slot_snr[slot*SNR_W +: SNR_W] = snr;
      end else begin : g_none
        assign slot_ok[slot]                 = 1'b0;
        assign slot_sat[slot]                = 1'b0;
        assign slot_snr[slot*SNR_W +: SNR_W] = {SNR_W{1'b0}};
      end
    end
  endgenerate

  // ===========================================================================
  // Join
  // ===========================================================================
  reg               snr_pend;
  reg [SEQ_W-1:0]   snr_seq_q;
  wire [SEQ_W-1:0]  head_seq;
  wire              head_demod;
  wire              head_ok;
  wire [SEQ_W-1:0]  snr_ahead;
  wire              snr_match;
  wire              snr_newer;
  wire              snr_stale;
  wire              resolved;
  wire              emit;
  wire              emit_snr;
  wire [RR_W-1:0]   report;
  wire              out_full;
  wire              out_empty;
  wire [RR_W-1:0]   out_head;
  wire              out_pop;
  // Count kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(OUT_DEPTH):0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_seq   = early_head[EH_DESC + DESC_SEQ_LSB +: SEQ_W];
  assign head_demod = early_head[EH_DEMOD];
  assign head_ok    = slot_ok[slot_rd];

  // sequence distances modulo 2^16, read as signed
  assign snr_ahead  = snr_seq_q - head_seq;
  assign snr_match  = snr_pend & (snr_ahead == {SEQ_W{1'b0}});
  assign snr_newer  = snr_pend & ~snr_ahead[SEQ_W-1] & ~snr_match;
  assign snr_stale  = snr_pend & ~early_empty & head_demod & snr_ahead[SEQ_W-1];

  // A demodulated half goes without SNR once the latest SNR is its own or a
  // newer one and none was stored with it. The head is held, never dropped,
  // while the output FIFO is full.
  assign resolved   = ~head_demod | head_ok | snr_match | snr_newer;
  assign emit       = ~early_empty & resolved & ~out_full;
  assign emit_snr   = head_demod & snr_match;
  assign early_pop  = emit;

  assign report = {head_demod & slot_sat[slot_rd], head_demod & head_ok,
                   (head_demod & head_ok) ? slot_snr[slot_rd*SNR_W +: SNR_W] : {SNR_W{1'b0}},
                   early_head};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_pend  <= 1'b0;
      snr_seq_q <= {SEQ_W{1'b0}};
      rp_drop   <= 1'b0;
    end else begin
      if (ce_snr_valid) begin
        snr_pend  <= 1'b1;
        snr_seq_q <= ce_snr_seq;
      end else if ((emit & emit_snr) | snr_stale) begin
        snr_pend  <= 1'b0;
      end
      rp_drop <= early_lost;
    end
  end

  vz_fifo #(
    .DEPTH   (OUT_DEPTH),
    .WIDTH   (RR_W)
  ) u_out (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (emit),
    .wr_data (report),
    .full    (out_full),
    .rd_en   (out_pop),
    .rd_data (out_head),
    .empty   (out_empty),
    .count   (out_count)
  );

  // ===========================================================================
  // Beats of the head report
  // ===========================================================================
  reg  [1:0]             beat;
  reg  [RP_DATA_W-1:0]   beat_data;
  // K and the block exponent are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_W-1:0]      out_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DESC_FLAG_W-1:0] out_flags;

  assign out_desc  = out_head[EH_DESC +: DESC_W];
  assign out_flags = out_desc[DESC_FLAG_LSB +: DESC_FLAG_W]
                   | ({{(DESC_FLAG_W-1){1'b0}}, out_head[RR_SAT]} << FLAG_FFT_SAT);

  always @(*) begin
    beat_data = {RP_DATA_W{1'b0}};
    case (beat)
      2'd0: begin
        beat_data[RPD_SEQ_LSB +: SEQ_W]         = out_desc[DESC_SEQ_LSB +: SEQ_W];
        beat_data[RPD_FRAME_LSB +: FRAME_W]     = out_desc[DESC_FRAME_LSB +: FRAME_W];
        beat_data[RPD_SYM_LSB +: SYMIDX_W]      = out_desc[DESC_SYM_LSB +: SYMIDX_W];
        beat_data[RPD_TAG_LSB +: TAG_W]         = out_desc[DESC_TAG_LSB +: TAG_W];
        beat_data[RPD_FLAG_LSB +: DESC_FLAG_W]  = out_flags;
        beat_data[RPD_SNROK_BIT]                = out_head[RR_SNROK];
        beat_data[RPD_DEMOD_BIT]                = out_head[EH_DEMOD];
      end
      2'd1: begin
        beat_data[RPD_TIMING_LSB +: OFFSET_W]   = out_head[EH_TIMING +: OFFSET_W];
        beat_data[RPD_SPREAD_LSB +: OFFSET_W]   = out_head[EH_SPREAD +: OFFSET_W];
        beat_data[RPD_SNR_LSB +: SNR_W]         = out_head[RR_SNR +: SNR_W];
        beat_data[RPD_MOVE_LSB +: DESC_MOVE_W]  = out_desc[DESC_MOVE_LSB +: DESC_MOVE_W];
      end
      default: begin
        beat_data[RPD_CFO_LSB +: NCO_W]         = out_head[EH_CFO +: NCO_W];
        beat_data[RPD_N_LSB +: NCODE_W]         = out_desc[DESC_N_LSB +: NCODE_W];
        beat_data[RPD_L_LSB +: LCODE_W]         = out_desc[DESC_L_LSB +: LCODE_W];
        beat_data[RPD_B_LSB +: BCODE_W]         = out_desc[DESC_B_LSB +: BCODE_W];
        beat_data[RPD_D_LSB +: DCODE_W]         = out_desc[DESC_D_LSB +: DCODE_W];
        beat_data[RPD_M_LSB +: MCODE_W]         = out_desc[DESC_M_LSB +: MCODE_W];
      end
    endcase
  end

  // ===========================================================================
  // Output register and soft-reset close-out
  // ===========================================================================
  wire xfer;
  wire load;
  wire close;
  wire last_load;
  reg  pkt_open;

  // The cut report is still at the head of the output FIFO when its
  // close-out beat is loaded, so that beat pops it.
  assign xfer      = rp_tvalid & rp_tready;
  assign load      = (~rp_tvalid | rp_tready) & ~out_empty & (state == ST_RUN) & ~reg_srst_req;
  assign close     = (state == ST_DRAIN) & ~rp_tvalid & pkt_open;
  assign last_load = load & (beat == RP_BEATS[1:0] - 2'd1);
  assign out_pop   = last_load | close;

  // TUSER of the close-out beat
  localparam [RP_USER_W-1:0] USER_ABORT = 1 << RPU_ABORT_BIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_RUN;
      beat      <= 2'd0;
      pkt_open  <= 1'b0;
      rp_tvalid <= 1'b0;
      rp_tlast  <= 1'b0;
      rp_tuser  <= {RP_USER_W{1'b0}};
    end else begin
      if (xfer)
        pkt_open <= ~rp_tlast;

      // A request withdrawn during the close-out still completes it
      case (state)
        ST_RUN: begin
          if (reg_srst_req)
            state <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (~rp_tvalid)
            state <= pkt_open ? ST_CLOSE : (reg_srst_req ? ST_QUIET : ST_RUN);
        end
        ST_CLOSE: begin
          if (xfer)
            state <= reg_srst_req ? ST_QUIET : ST_RUN;
        end
        default: begin
          if (~reg_srst_req)
            state <= ST_RUN;
        end
      endcase

      if (load | close)
        beat <= (close | last_load) ? 2'd0 : beat + 2'd1;

      // load and close never meet, so one select serves every field
      if (load | close) begin
        rp_tvalid <= 1'b1;
        rp_tlast  <= close | last_load;
        rp_tuser  <= close ? USER_ABORT : {RP_USER_W{1'b0}};
      end else if (xfer) begin
        rp_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load | close)
      rp_tdata <= close ? {RP_DATA_W{1'b0}} : beat_data;
  end

endmodule
