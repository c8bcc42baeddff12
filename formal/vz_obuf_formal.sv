// =============================================================================
// vz_obuf_formal.sv : proof harness for the output buffer
// =============================================================================

`include "vz_ports.vh"

// The port rules are proved both with and without soft reset requests
`ifdef VZ_FORMAL_PORT
`define VZ_FORMAL_AXI
`endif
`ifdef VZ_FORMAL_SRST
`define VZ_FORMAL_AXI
`endif

module vz_obuf_formal #(
  parameter LOG2_NMAX = 8,
  parameter BUF_WORDS = 0
) (
  input wire                      clk,
  input wire                      rst_n,
  input wire                      reg_out_mode,
  input wire                      dm_valid,
  input wire                      dm_sos,
  input wire                      dm_eos,
  input wire [`VZ_SC_W-1:0]       dm_sc,
  input wire [`VZ_SB_DATA_W-1:0]  dm_data,
  input wire [`VZ_CSI_W-1:0]      dm_csi,
  input wire [`VZ_DESC_W-1:0]     dm_desc,
  input wire                      sb_tready,
  input wire                      srst_req,
  input wire                      pick_symbol,
  input wire                      pick_beat
);

  `include "vz_defs.vh"
  `include "vz_desc.vh"
  `include "vz_stream.vh"

  localparam CNT_W = 12;

  // colours in the two low bits of the sequence number
  localparam [1:0] COLOUR_BEFORE  = 2'b00;
  localparam [1:0] COLOUR_WATCHED = 2'b01;
  localparam [1:0] COLOUR_AFTER   = 2'b10;

  wire                     sb_tvalid;
  wire [SB_DATA_W-1:0]     sb_tdata;
  wire [SB_USER_W-1:0]     sb_tuser;
  wire                     sb_tlast;
  wire                     ob_drop;
  wire                     ob_sym_out;
  wire                     ob_quiet;
  wire                     reg_srst_req;

`ifdef VZ_FORMAL_SRST
  assign reg_srst_req = srst_req;
`else
  assign reg_srst_req = 1'b0;
`endif

  vz_obuf #(
    .LOG2_NMAX    (LOG2_NMAX),
    .BUF_WORDS    (BUF_WORDS)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_srst_req (reg_srst_req),
    .reg_out_mode (reg_out_mode),
    .dm_valid     (dm_valid),
    .dm_sos       (dm_sos),
    .dm_eos       (dm_eos),
    .dm_sc        (dm_sc),
    .dm_data      (dm_data),
    .dm_csi       (dm_csi),
    .dm_desc      (dm_desc),
    .sb_tvalid    (sb_tvalid),
    .sb_tready    (sb_tready),
    .sb_tdata     (sb_tdata),
    .sb_tuser     (sb_tuser),
    .sb_tlast     (sb_tlast),
    .ob_drop      (ob_drop),
    .ob_sym_out   (ob_sym_out),
    .ob_quiet     (ob_quiet)
  );

  // ---------------------------------------------------------------------------
  // Exact beat count of a symbol
  // ---------------------------------------------------------------------------
  wire [NCODE_W-1:0]  in_ncode = dm_desc[DESC_N_LSB +: NCODE_W];
  wire [DCODE_W-1:0]  in_dcode = dm_desc[DESC_D_LSB +: DCODE_W];
  wire [SYMIDX_W-1:0] in_symidx = dm_desc[DESC_SYM_LSB +: SYMIDX_W];
  wire [TAG_W-1:0]    in_tag = dm_desc[DESC_TAG_LSB +: TAG_W];
  wire [1:0]          in_colour = dm_desc[DESC_SEQ_LSB +: 2];
  wire [SYMIDX_W-1:0] in_phase = (in_symidx - 8'd1) % 8'd3;

  reg  [CNT_W-1:0]    in_count;

`ifdef VZ_FORMAL_SHORT
  // lengths of the short stand-in for vz_obuf_beats
  always @* begin
    in_count = (in_symidx[1:0] == 2'd3) ? 12'd2 : 12'd2 + {10'd0, in_symidx[1:0]};
  end
`else
  always @* begin
    case ({in_ncode, in_dcode, in_phase[1:0]})
      {NCODE_256, DCODE_6,  2'd0}: in_count = 12'd174;
      {NCODE_256, DCODE_6,  2'd1}: in_count = 12'd173;
      {NCODE_256, DCODE_6,  2'd2}: in_count = 12'd173;
      {NCODE_256, DCODE_12, 2'd0}: in_count = 12'd192;
      {NCODE_256, DCODE_12, 2'd1}: in_count = 12'd190;
      {NCODE_256, DCODE_12, 2'd2}: in_count = 12'd190;
      {NCODE_256, DCODE_24, 2'd0}: in_count = 12'd200;
      {NCODE_256, DCODE_24, 2'd1}: in_count = 12'd199;
      {NCODE_256, DCODE_24, 2'd2}: in_count = 12'd199;
      {NCODE_512, DCODE_6,  2'd0}: in_count = 12'd348;
      {NCODE_512, DCODE_6,  2'd1}: in_count = 12'd346;
      {NCODE_512, DCODE_6,  2'd2}: in_count = 12'd346;
      {NCODE_512, DCODE_12, 2'd0}: in_count = 12'd382;
      {NCODE_512, DCODE_12, 2'd1}: in_count = 12'd381;
      {NCODE_512, DCODE_12, 2'd2}: in_count = 12'd381;
      {NCODE_512, DCODE_24, 2'd0}: in_count = 12'd400;
      {NCODE_512, DCODE_24, 2'd1}: in_count = 12'd398;
      {NCODE_512, DCODE_24, 2'd2}: in_count = 12'd398;
      {NCODE_1K,  DCODE_6,  2'd0}: in_count = 12'd694;
      {NCODE_1K,  DCODE_6,  2'd1}: in_count = 12'd693;
      {NCODE_1K,  DCODE_6,  2'd2}: in_count = 12'd693;
      {NCODE_1K,  DCODE_12, 2'd0}: in_count = 12'd764;
      {NCODE_1K,  DCODE_12, 2'd1}: in_count = 12'd762;
      {NCODE_1K,  DCODE_12, 2'd2}: in_count = 12'd762;
      {NCODE_1K,  DCODE_24, 2'd0}: in_count = 12'd798;
      {NCODE_1K,  DCODE_24, 2'd1}: in_count = 12'd797;
      {NCODE_1K,  DCODE_24, 2'd2}: in_count = 12'd797;
      {NCODE_2K,  DCODE_6,  2'd0}: in_count = 12'd1388;
      {NCODE_2K,  DCODE_6,  2'd1}: in_count = 12'd1386;
      {NCODE_2K,  DCODE_6,  2'd2}: in_count = 12'd1386;
      {NCODE_2K,  DCODE_12, 2'd0}: in_count = 12'd1526;
      {NCODE_2K,  DCODE_12, 2'd1}: in_count = 12'd1525;
      {NCODE_2K,  DCODE_12, 2'd2}: in_count = 12'd1525;
      {NCODE_2K,  DCODE_24, 2'd0}: in_count = 12'd1596;
      {NCODE_2K,  DCODE_24, 2'd1}: in_count = 12'd1594;
      {NCODE_2K,  DCODE_24, 2'd2}: in_count = 12'd1594;
      {NCODE_4K,  DCODE_6,  2'd0}: in_count = 12'd2774;
      {NCODE_4K,  DCODE_6,  2'd1}: in_count = 12'd2773;
      {NCODE_4K,  DCODE_6,  2'd2}: in_count = 12'd2773;
      {NCODE_4K,  DCODE_12, 2'd0}: in_count = 12'd3052;
      {NCODE_4K,  DCODE_12, 2'd1}: in_count = 12'd3050;
      {NCODE_4K,  DCODE_12, 2'd2}: in_count = 12'd3050;
      {NCODE_4K,  DCODE_24, 2'd0}: in_count = 12'd3190;
      {NCODE_4K,  DCODE_24, 2'd1}: in_count = 12'd3189;
      {NCODE_4K,  DCODE_24, 2'd2}: in_count = 12'd3189;
      default:                     in_count = 12'd3190;
    endcase
  end
`endif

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
  // Input framing and rate
  // ---------------------------------------------------------------------------
  reg             in_open;
  reg [CNT_W-1:0] in_beats;
  reg [CNT_W-1:0] in_total;
  reg [1:0]       in_gap;

  wire [CNT_W-1:0] in_total_now = dm_sos ? in_count : in_total;
  wire [CNT_W-1:0] in_beats_now = dm_sos ? 12'd0 : in_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open  <= 1'b0;
      in_beats <= 12'd0;
      in_total <= 12'd0;
      in_gap   <= 2'd3;
    end else begin
      if (dm_valid) begin
        in_open  <= !dm_eos;
        in_beats <= in_beats_now + 12'd1;
        in_total <= in_total_now;
        in_gap   <= 2'd0;
      end else if (in_gap != 2'd3) begin
        in_gap   <= in_gap + 2'd1;
      end
    end
  end

  always @* begin
    if (!rst_n) begin
      assume (!dm_valid);
    end
    if (dm_valid) begin
      assume (in_gap == 2'd3);
      assume (dm_sos == !in_open);
      assume (dm_eos == (in_beats_now + 12'd1 == in_total_now));
    end else begin
      assume (!dm_sos);
      assume (!dm_eos);
    end
    if (dm_sos) begin
      assume (in_ncode <= LOG2_NMAX - LOG2_NMIN);
      assume (in_dcode <= DCODE_24);
      assume (in_symidx != 8'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched symbol and beat
  // ---------------------------------------------------------------------------
  // The watched symbol is the first SOS with pick_symbol high, so every
  // admission index can be chosen. Symbols before it carry colour 0, the
  // watched one colour 1 and later ones colour 2. The watched beat is the one
  // beat of the watched symbol with TDATA bit 0 set.
  reg             w_chosen;
  reg             w_open;
  reg [CNT_W-1:0] w_total;
  reg [CNT_W-1:0] w_in;
  reg [CNT_W-1:0] w_out;
  reg [TAG_W-1:0] w_tag;
  reg             w_drop_flag;
  reg             w_dropped;
  reg             w_current;
  reg             w_shown;
  reg             wb_chosen;
  reg [CNT_W-1:0] wb_index;

  wire w_sos  = dm_sos && !w_chosen && pick_symbol;
  wire w_beat = dm_valid && (w_sos || w_open);
  wire wb_now = w_beat && !wb_chosen && pick_beat;

  always @* begin
    if (dm_sos) begin
      assume (in_colour == (w_sos ? COLOUR_WATCHED :
                            w_chosen ? COLOUR_AFTER : COLOUR_BEFORE));
    end
    if (dm_valid) begin
      assume (dm_data[0] == wb_now);
    end
  end

  // drops belong to the latest SOS
  reg sos_seen;
  reg cur_dropped;
  reg prev_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sos_seen     <= 1'b0;
      cur_dropped  <= 1'b0;
      prev_dropped <= 1'b0;
    end else begin
      if (dm_sos) begin
        sos_seen     <= 1'b1;
        cur_dropped  <= 1'b0;
        prev_dropped <= sos_seen && (cur_dropped || ob_drop);
      end else if (ob_drop) begin
        cur_dropped  <= 1'b1;
      end
    end
  end

  wire out_take  = sb_tvalid && sb_tready;
  wire out_abort = sb_tuser[SBU_ABORT_BIT];
  wire [1:0] out_colour = sb_tuser[SBU_SEQ_LSB +: 2];
  wire out_watched = out_colour == COLOUR_WATCHED;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_chosen    <= 1'b0;
      w_open      <= 1'b0;
      w_total     <= 12'd0;
      w_in        <= 12'd0;
      w_out       <= 12'd0;
      w_tag       <= {TAG_W{1'b0}};
      w_drop_flag <= 1'b0;
      w_dropped   <= 1'b0;
      w_current   <= 1'b0;
      w_shown     <= 1'b0;
      wb_chosen   <= 1'b0;
      wb_index    <= 12'd0;
    end else begin
      if (w_sos) begin
        w_chosen    <= 1'b1;
        w_total     <= in_count;
        w_tag       <= in_tag;
        w_drop_flag <= sos_seen && (cur_dropped || ob_drop);
        w_current   <= 1'b1;
      end else if (dm_sos) begin
        w_current   <= 1'b0;
      end
      if (w_beat) begin
        w_open <= !dm_eos;
        w_in   <= w_in + 12'd1;
      end
      if (wb_now) begin
        wb_chosen <= 1'b1;
        wb_index  <= w_in;
      end
      if (ob_drop && w_current) begin
        w_dropped <= 1'b1;
      end
      if (out_take && out_watched && !out_abort) begin
        w_out   <= w_out + 12'd1;
        w_shown <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output packet state
  // ---------------------------------------------------------------------------
  reg       out_open;
  reg [1:0] out_open_colour;
  reg       out_took_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open        <= 1'b0;
      out_open_colour <= 2'd0;
      out_took_last   <= 1'b0;
    end else begin
      if (out_take) begin
        out_open        <= !sb_tlast;
        out_open_colour <= out_colour;
      end
      out_took_last <= out_take && sb_tlast;
    end
  end

`ifdef VZ_FORMAL_SRST
  // ---------------------------------------------------------------------------
  // Soft reset close-out and withdrawal
  // ---------------------------------------------------------------------------
  // The watched symbol is cut when its close-out beat is taken, and it may
  // show no beat afterwards.
  reg req_q;
  reg quiet_q;
  reg valid_q;
  reg take_q;
  reg took_whole;
  reg w_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q      <= 1'b0;
      quiet_q    <= 1'b0;
      valid_q    <= 1'b0;
      take_q     <= 1'b0;
      took_whole <= 1'b0;
      w_cut      <= 1'b0;
    end else begin
      req_q      <= reg_srst_req;
      quiet_q    <= ob_quiet;
      valid_q    <= sb_tvalid;
      take_q     <= out_take;
      took_whole <= out_take && sb_tlast && !out_abort;
      if (out_take && out_watched && out_abort)
        w_cut <= 1'b1;
    end
  end

  // A symbol whose SOS came before a request was withdrawn is delivered
  // whole afterwards, also behind a packet cut by a close-out beat.
  reg withdrawn;
  reg cut_seen;
  reg w_held;
  reg w_held_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdrawn  <= 1'b0;
      cut_seen   <= 1'b0;
      w_held     <= 1'b0;
      w_held_cut <= 1'b0;
    end else begin
      if (req_q && !reg_srst_req)
        withdrawn <= 1'b1;
      if (out_take && out_abort && !out_watched)
        cut_seen <= 1'b1;
      if (req_q && !reg_srst_req && w_chosen && !w_shown) begin
        w_held     <= 1'b1;
        w_held_cut <= cut_seen || (out_take && out_abort && !out_watched);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_withdrawn: cover (withdrawn);
      c_cut: cover (cut_seen);
      c_held_whole: cover (w_held && w_out == w_total && w_total != 12'd0);
      c_cut_held_whole: cover (w_held_cut && w_out == w_total && w_total != 12'd0);
    end
  end
`endif

`ifdef VZ_FORMAL_SHORT
  // whole symbols delivered and drops since reset, for the depth covers
  reg [2:0] out_symbols;
  reg       drop_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_symbols <= 3'd0;
      drop_seen   <= 1'b0;
    end else begin
      if (out_take && sb_tlast && out_symbols != 3'd7)
        out_symbols <= out_symbols + 3'd1;
      if (ob_drop)
        drop_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_one_symbol: cover (out_symbols == 3'd1);
      c_two_symbols: cover (out_symbols == 3'd2);
`ifdef VZ_FORMAL_DROP
      c_drop: cover (drop_seen);
      c_drop_two_symbols: cover (drop_seen && out_symbols == 3'd2);
`endif
    end
  end
`endif

  // AXI4-Stream hold state
  reg                  hold;
  reg [SB_DATA_W-1:0]  hold_data;
  reg [SB_USER_W-1:0]  hold_user;
  reg                  hold_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold      <= 1'b0;
      hold_data <= {SB_DATA_W{1'b0}};
      hold_user <= {SB_USER_W{1'b0}};
      hold_last <= 1'b0;
    end else begin
      hold      <= sb_tvalid && !sb_tready;
      hold_data <= sb_tdata;
      hold_user <= sb_tuser;
      hold_last <= sb_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag step and colour order
  // ---------------------------------------------------------------------------
  // Tags at SOS move by zero or one, as the sequencer issues them. A beat
  // without the drop flag then keeps or advances the tag of the beat before.
  reg             tag_seen;
  reg [TAG_W-1:0] tag_last_in;
  reg             out_seen;
  reg [TAG_W-1:0] tag_last_out;
  reg [1:0]       colour_last;
  wire [TAG_W-1:0] out_tag = sb_tuser[SBU_TAG_LSB +: TAG_W];
  wire [TAG_W-1:0] out_tag_step = out_tag - tag_last_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_seen     <= 1'b0;
      tag_last_in  <= {TAG_W{1'b0}};
      out_seen     <= 1'b0;
      tag_last_out <= {TAG_W{1'b0}};
      colour_last  <= COLOUR_BEFORE;
    end else begin
      if (dm_sos) begin
        tag_seen    <= 1'b1;
        tag_last_in <= in_tag;
      end
      if (out_take) begin
        out_seen     <= 1'b1;
        tag_last_out <= out_tag;
        colour_last  <= out_colour;
      end
    end
  end

`ifdef VZ_FORMAL_TAG_STEP
  wire [TAG_W-1:0] in_tag_step = in_tag - tag_last_in;

  always @* begin
    if (dm_sos && tag_seen) begin
      assume (in_tag_step <= 4'd1);
    end
  end
`endif

`ifdef VZ_FORMAL_HDR
  // ---------------------------------------------------------------------------
  // Header FIFO traffic
  // ---------------------------------------------------------------------------
  // Seen at the ports of the header FIFO (u_hdr). Its word holds seq from
  // bit 0, the tag from bit 16 and the drop flag in bit 20, as elaborated.
  localparam HDR_TAG_LSB  = 16;
  localparam HDR_DROP_BIT = 20;

  wire        hdr_push  = u_dut.u_hdr.wr_en;
  wire        hdr_pop   = u_dut.u_hdr.rd_en;
  wire        hdr_full  = u_dut.u_hdr.full;
  wire [20:0] hdr_in    = u_dut.u_hdr.wr_data;
  wire [20:0] hdr_head  = u_dut.u_hdr.rd_data;

  reg             fate_open;
  reg [1:0]       hdr_owed;
  reg [20:0]      hdr_popped;
  reg [SEQ_W-1:0] sos_seq;
  reg [TAG_W-1:0] sos_tag;

  wire [20:0] hdr_shown = (hdr_owed != 2'd0) ? hdr_popped : hdr_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fate_open  <= 1'b0;
      hdr_owed   <= 2'd0;
      hdr_popped <= 21'd0;
      sos_seq    <= {SEQ_W{1'b0}};
      sos_tag    <= {TAG_W{1'b0}};
    end else begin
      if (dm_sos)
        fate_open <= 1'b1;
      else if (hdr_push || ob_drop)
        fate_open <= 1'b0;
      hdr_owed <= hdr_owed + {1'b0, hdr_pop} - {1'b0, out_take && sb_tlast};
      if (hdr_pop)
        hdr_popped <= hdr_head;
      if (dm_sos) begin
        sos_seq <= dm_desc[DESC_SEQ_LSB +: SEQ_W];
        sos_tag <= in_tag;
      end
    end
  end

  // admission stage of the buffer, for the invariants
  wire             adm_sos   = u_dut.in_sos_a;
  wire             adm_drop  = u_dut.drop_pend;
  wire [1:0]       adm_state = u_dut.state;
  wire [1:0]       adm_seq   = u_dut.in_seq_a[1:0];
  wire [TAG_W-1:0] adm_tag   = u_dut.in_tag_a;
  wire             adm_keep  = u_dut.keep;
  wire             ram_write = u_dut.wr_en;
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_silent: assert (!sb_tvalid);
    end else begin
`ifdef VZ_FORMAL_AXI
      // AXI4-Stream
      if (hold) begin
        a_valid_held: assert (sb_tvalid);
`ifdef VZ_FORMAL_ALL_BITS
        a_data_stable: assert (sb_tdata == hold_data && sb_tuser == hold_user &&
                               sb_tlast == hold_last);
`else
        a_data_stable: assert (sb_tdata[0] == hold_data[0] &&
                               sb_tdata[SBD_MODE_BIT] == hold_data[SBD_MODE_BIT] &&
                               sb_tuser[SBU_SEQ_LSB +: 2] == hold_user[SBU_SEQ_LSB +: 2] &&
                               sb_tuser[SB_USER_W-1:SBU_TAG_LSB] ==
                               hold_user[SB_USER_W-1:SBU_TAG_LSB] &&
                               sb_tlast == hold_last);
`endif
      end
`endif

`ifdef VZ_FORMAL_PORT
      // beat form and counters
      if (sb_tvalid) begin
        a_no_abort: assert (!sb_tuser[SBU_ABORT_BIT]);
        a_pad_zero: assert (sb_tuser[SB_USER_W-1:SBU_FIRST_BIT+1] == 3'd0);
        a_symmode: assert (sb_tuser[SBU_SYMMODE_BIT] == sb_tdata[SBD_MODE_BIT]);
      end
      a_sym_out: assert (ob_sym_out == out_took_last);
      a_not_quiet: assert (!ob_quiet);

      // one drop pulse per symbol, after its SOS
      if (ob_drop) begin
        a_drop_once: assert (sos_seen && !cur_dropped);
      end
`endif

`ifdef VZ_FORMAL_SRST
      // quiet only on request, silent, and left when the request falls
      if (ob_quiet) begin
        a_quiet_silent: assert (!sb_tvalid);
      end
      if (ob_quiet && !quiet_q) begin
        a_quiet_requested: assert (req_q);
      end
      if (quiet_q) begin
        a_quiet_holds: assert (ob_quiet == req_q);
      end

      // no symbol beat started on request, and the close-out beat form
      if (req_q && sb_tvalid && (!valid_q || take_q)) begin
        a_no_start: assert (out_abort);
      end
      if (sb_tvalid && out_abort) begin
        a_abort_form: assert (sb_tlast && sb_tdata == {SB_DATA_W{1'b0}} &&
                              !sb_tuser[SBU_FIRST_BIT] && out_open);
      end
      if (sb_tvalid) begin
        a_pad_zero: assert (sb_tuser[SB_USER_W-1:SBU_FIRST_BIT+1] == 3'd0);
      end
      a_sym_out: assert (ob_sym_out == took_whole);


`ifdef VZ_FORMAL_BEATS
      // nothing of a cut symbol after its close-out beat
      if (sb_tvalid && out_watched) begin
        a_w_cut: assert (!w_cut);
      end

      // Every stored or queued beat belongs to a symbol whose header is held.
      // This needs the true first and last markers, so not the free RAM.
      if (u_dut.used_words != 0 || u_dut.q_count != 3'd0) begin
        a_words_headed: assert (!u_dut.hdr_empty);
      end
`endif
`endif

`ifdef VZ_FORMAL_HDR
      // one outcome per symbol
      if (hdr_push || ob_drop) begin
        a_hdr_fate: assert (fate_open && !(hdr_push && ob_drop) && !dm_sos);
      end
      if (dm_sos) begin
        a_hdr_decided: assert (!fate_open);
      end
      a_hdr_overflow: assert (!(hdr_push && hdr_full));

      // the header of the latest SOS goes in
      if (hdr_push) begin
        a_hdr_in: assert (hdr_in[1:0] == sos_seq[1:0] &&
                          hdr_in[HDR_TAG_LSB +: TAG_W] == sos_tag &&
                          hdr_in[HDR_DROP_BIT] == prev_dropped);
      end

      // one header leaves per packet
      a_hdr_owed: assert (hdr_owed == {1'b0, sb_tvalid && sb_tlast});

      // a refused symbol takes no buffer word
      if (cur_dropped || ob_drop) begin
        a_hdr_unstored: assert (!ram_write);
      end

      // Invariants that make the header claims inductive. The SOS reaches the
      // admission stage one cycle after the input and its drop pulse one
      // cycle later, both inside the four-cycle beat gap.
      i_hdr_run: assert (adm_state == 2'd0);
      i_hdr_fate: assert (fate_open == (adm_sos || ob_drop));
      if (adm_sos) begin
        i_hdr_sos_gap: assert (in_gap == 2'd0 && sos_seen && !ob_drop);
        i_hdr_sos_drop: assert (adm_drop == prev_dropped);
      end else begin
        i_hdr_drop: assert (adm_drop == (cur_dropped || ob_drop));
      end
      if (ob_drop) begin
        i_hdr_drop_gap: assert (in_gap == 2'd1 && sos_seen);
      end
      i_hdr_fields: assert (adm_seq == sos_seq[1:0] && adm_tag == sos_tag);
      if (cur_dropped || ob_drop) begin
        i_hdr_refused: assert (!adm_keep);
      end

`ifdef VZ_FORMAL_BEATS
      // every beat shows the header of its packet
      if (sb_tvalid) begin
        a_hdr_out: assert (sb_tuser[SBU_SEQ_LSB +: SEQ_W] == hdr_shown[SEQ_W-1:0] &&
                           sb_tuser[SBU_TAG_LSB +: TAG_W] == hdr_shown[HDR_TAG_LSB +: TAG_W] &&
                           sb_tuser[SBU_DROP_BIT] == hdr_shown[HDR_DROP_BIT]);
      end
`endif
`endif

`ifdef VZ_FORMAL_ORDER
      // symbols leave in admission order, a dropped one never, and every
      // admitted one before any later one
      if (sb_tvalid) begin
        a_colour_legal: assert (out_colour != 2'b11);
        if (out_seen) begin
          a_order: assert (out_colour >= colour_last);
        end
        if (out_colour == COLOUR_BEFORE && w_chosen) begin
          a_before: assert (!w_shown);
        end
        if (out_colour == COLOUR_AFTER) begin
          a_no_skip: assert (w_dropped || w_shown);
        end
      end

      // a dropped symbol has shown no beat
      if (ob_drop && w_current) begin
        a_drop_unseen: assert (!w_shown);
      end

      // header fields of the watched symbol
      if (sb_tvalid && out_watched) begin
        a_w_known: assert (w_chosen && !w_dropped);
        a_w_tag: assert (out_tag == w_tag);
        a_w_drop: assert (sb_tuser[SBU_DROP_BIT] == w_drop_flag);
      end

`ifdef VZ_FORMAL_TAG_STEP
      // tags along the stream
      if (sb_tvalid && out_seen && !sb_tuser[SBU_DROP_BIT]) begin
        a_tag_step: assert (out_tag_step <= 4'd1);
      end
`endif
`endif

`ifdef VZ_FORMAL_BEATS
      // packet framing
      if (sb_tvalid) begin
        a_first: assert (sb_tuser[SBU_FIRST_BIT] == !out_open);
        if (out_open) begin
          a_colour_held: assert (out_colour == out_open_colour);
        end
      end

      // beats of the watched symbol: each once, in order, all of them
      if (sb_tvalid && out_watched && !out_abort) begin
        a_w_causal: assert (w_out < w_in);
        a_w_count: assert (w_out < w_total);
        a_w_last: assert (sb_tlast == (w_out == w_total - 12'd1));
      end
      if (sb_tvalid && !out_abort) begin
        a_w_beat: assert (sb_tdata[0] == (out_watched && wb_chosen &&
                                          w_out == wb_index));
      end
`ifdef VZ_FORMAL_SRST
      if (sb_tvalid && out_colour == COLOUR_AFTER && !out_abort) begin
        a_after: assert (w_dropped || w_out == w_total || w_cut);
      end
`else
      if (sb_tvalid && out_colour == COLOUR_AFTER) begin
        a_after: assert (w_dropped || w_out == w_total);
      end
`endif
`endif
    end
  end

endmodule
